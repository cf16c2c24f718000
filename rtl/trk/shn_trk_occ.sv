// Tracker occupancy per partition

module shn_trk_occ
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk,
    input logic rst_n,

    input logic              admit_valid,
    input logic [PART_W-1:0] admit_part,
    input logic              end_valid,
    input logic [PART_W-1:0] end_part,

    output logic [NUM_PARTS-1:0][TRK_W:0] held,
    output logic [      TRK_W:0]          free_count
);

  // Count trackers by their recorded partition
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held       <= '0;
      free_count <= (TRK_W + 1)'(TRACKERS);
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        held[part] <= held[part]
            + (TRK_W + 1)'(admit_valid && admit_part == PART_W'(part))
            - (TRK_W + 1)'(end_valid && end_part == PART_W'(part));
      end
      free_count <= free_count - (TRK_W + 1)'(admit_valid) + (TRK_W + 1)'(end_valid);
    end
  end

endmodule
