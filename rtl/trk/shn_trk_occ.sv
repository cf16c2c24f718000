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

  localparam int unsigned TREE = 32;

  logic [NUM_PARTS-1:0][TRK_W:0] admitted;
  logic [NUM_PARTS-1:0][TRK_W:0] admitted_late;
  logic [NUM_PARTS-1:0][TRK_W:0] part_held_late;
  logic [NUM_PARTS-1:0][TRK_W:0] reserved_part;
  logic [NUM_PARTS-1:0][TRK_W:0] reserved_sum;
  logic [      TRK_W:0]          free_late;

  // Add up to 32 counts in a balanced tree
  function automatic logic [TRK_W:0] tree_sum(input logic [TREE-1:0][TRK_W:0] values);
    logic [TREE-1:0][TRK_W:0] level;
    level = values;
    for (int unsigned width = TREE / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        level[index] = level[2*index] + level[2*index+1];
      end
    end
    return level[0];
  endfunction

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
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      logic [TREE-1:0][TRK_W:0] masked;
      masked = '0;
      for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
        if (agent_part[agent] == PART_W'(part)) begin
          masked[agent] = (TRK_W + 1)'(reserved[agent]);
        end
      end
      reserved_sum[part] = tree_sum(masked);
    end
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
