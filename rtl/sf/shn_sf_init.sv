// Filter init walker

module shn_sf_init #(
    parameter int unsigned ROWS = 512,
    localparam int unsigned ROW_INDEX_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    output logic                   active,
    output logic [ROW_INDEX_W-1:0] index
);

  logic done;

  assign active = !done;

  // Walk every row once after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done  <= 1'b0;
      index <= '0;
    end else if (!done) begin
      if (index == ROW_INDEX_W'(ROWS - 1)) begin
        done <= 1'b1;
      end
      index <= index + 1'b1;
    end
  end

endmodule
