// Filter set walk counter

module shn_sf_set_walk #(
    parameter  int unsigned SETS     = 2048,
    localparam int unsigned SET_BITS = $clog2(SETS)
) (
    input logic clk,
    input logic rst_n,

    input  logic                start,
    input  logic                step,
    output logic                active,
    output logic [SET_BITS-1:0] set,
    output logic                done
);

  // Visit every set once per start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      set    <= '0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start && !active) begin
        active <= 1'b1;
        set    <= '0;
      end else if (step) begin
        set <= set + 1'b1;
        if (set == SET_BITS'(SETS - 1)) begin
          active <= 1'b0;
          done   <= 1'b1;
        end
      end
    end
  end

endmodule
