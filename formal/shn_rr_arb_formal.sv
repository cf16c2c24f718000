// Round-robin arbiter proof harness

module shn_rr_arb_formal #(
    parameter int unsigned N = 5
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  logic [N-1:0] grant;
  logic         grant_valid;
  logic         started = 1'b0;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  shn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_valid(grant_valid)
  );

endmodule
