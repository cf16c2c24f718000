// Balanced adder tree

module shn_tree_sum #(
    parameter int unsigned COUNT = 2,
    parameter int unsigned WIDTH = 8
) (
    input  logic [COUNT-1:0][WIDTH-1:0] values,
    output logic [WIDTH-1:0]            sum
);

  localparam int unsigned LEAVES = 1 << $clog2(COUNT);

  // Add pairs level by level
  // Unused leaves are zero, so any count maps as a tree of log2 adders.
  always_comb begin
    logic [LEAVES-1:0][WIDTH-1:0] level;
    level = '0;
    for (int unsigned index = 0; index < COUNT; index++) begin
      level[index] = values[index];
    end
    for (int unsigned width = LEAVES / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        level[index] = level[2*index] + level[2*index+1];
      end
    end
    sum = level[0];
  end

endmodule
