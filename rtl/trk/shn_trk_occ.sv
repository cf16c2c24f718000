// Tracker occupancy per partition

module shn_trk_occ
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned COUNT_W  = $clog2(TRACKERS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic              admit_valid,
    input logic [PART_W-1:0] admit_part,
    input logic              end_valid,
    input logic [PART_W-1:0] end_part,

    // Reservations of credit grants
    input logic [NUM_AGENTS-1:0][ PART_W-1:0] agent_part,
    input logic [NUM_AGENTS-1:0][COUNT_W-1:0] reserved,

    output logic [NUM_PARTS-1:0][TRK_W:0] held,
    output logic [      TRK_W:0]          free_count
);

  logic [NUM_PARTS-1:0][TRK_W:0] admitted;
  logic [      TRK_W:0]          idle;
  logic [NUM_PARTS-1:0][TRK_W:0] reserved_part;
  logic [      TRK_W:0]          reserved_total;

  // Count trackers by their recorded partition
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted <= '0;
      idle     <= (TRK_W + 1)'(TRACKERS);
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        admitted[part] <= admitted[part]
            + (TRK_W + 1)'(admit_valid && admit_part == PART_W'(part))
            - (TRK_W + 1)'(end_valid && end_part == PART_W'(part));
      end
      idle <= idle - (TRK_W + 1)'(admit_valid) + (TRK_W + 1)'(end_valid);
    end
  end

  // Sum reservations by the agents' partitions
  always_comb begin
    reserved_part  = '0;
    reserved_total = '0;
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      reserved_part[agent_part[agent]] = reserved_part[agent_part[agent]] + (TRK_W + 1)'(reserved[agent]);
      reserved_total = reserved_total + (TRK_W + 1)'(reserved[agent]);
    end
  end

  // Count a reserved tracker as its partition's and not as free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held       <= '0;
      free_count <= (TRK_W + 1)'(TRACKERS);
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        held[part] <= admitted[part] + reserved_part[part];
      end
      free_count <= idle - reserved_total;
    end
  end

endmodule
