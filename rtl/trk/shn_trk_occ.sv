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

    // Reservations of credit grants and trackers held for partitions
    input logic [NUM_AGENTS-1:0][ PART_W-1:0] agent_part,
    input logic [NUM_AGENTS-1:0][COUNT_W-1:0] reserved,
    input logic [ NUM_PARTS-1:0][COUNT_W-1:0] part_held,
    input logic [   COUNT_W-1:0]              free_in,

    output logic [NUM_PARTS-1:0][TRK_W:0] held,
    output logic [      TRK_W:0]          free_count
);

  logic [NUM_PARTS-1:0][TRK_W:0] admitted;
  logic [NUM_PARTS-1:0][TRK_W:0] admitted_late;
  logic [NUM_PARTS-1:0][TRK_W:0] part_held_late;
  logic [NUM_PARTS-1:0][TRK_W:0] reserved_part;
  logic [NUM_PARTS-1:0][TRK_W:0] reserved_sum;
  logic [      TRK_W:0]          free_late;

  // Count trackers by their recorded partition
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted <= '0;
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        admitted[part] <= admitted[part]
            + (TRK_W + 1)'(admit_valid && admit_part == PART_W'(part))
            - (TRK_W + 1)'(end_valid && end_part == PART_W'(part));
      end
    end
  end

  // Sum reservations by the agents' partitions
  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_reserved
    logic [NUM_AGENTS-1:0][TRK_W:0] masked;

    always_comb begin
      for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
        masked[agent] = (agent_part[agent] == PART_W'(part)) ? (TRK_W + 1)'(reserved[agent]) : '0;
      end
    end

    shn_tree_sum #(
        .COUNT(NUM_AGENTS),
        .WIDTH(TRK_W + 1)
    ) u_sum (
        .values(masked),
        .sum   (reserved_sum[part])
    );
  end

  // Align the counts one stage behind the reservation sums
  // Every count reaches the outputs two cycles after the admission module registers it, so
  // the four partition counts and the free count always add up to the tracker total.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted_late  <= '0;
      part_held_late <= '0;
      reserved_part  <= '0;
      free_late      <= (TRK_W + 1)'(TRACKERS);
    end else begin
      admitted_late <= admitted;
      reserved_part <= reserved_sum;
      free_late     <= (TRK_W + 1)'(free_in);
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        part_held_late[part] <= (TRK_W + 1)'(part_held[part]);
      end
    end
  end

  // Count a reserved or held-back tracker as its partition's and not as free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held       <= '0;
      free_count <= (TRK_W + 1)'(TRACKERS);
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        held[part] <= admitted_late[part] + reserved_part[part] + part_held_late[part];
      end
      free_count <= free_late;
    end
  end

endmodule
