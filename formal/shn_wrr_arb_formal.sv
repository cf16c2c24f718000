// Weighted arbiter with aging proof harness

module shn_wrr_arb_formal #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 2,
    parameter int unsigned AGE_W = 3
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [    N-1:0]               req,
    input logic [    N-1:0]               req_class,
    input logic [      1:0][WEIGHT_W-1:0] weight,
    input logic [AGE_W-1:0]               aging_limit,
    input logic                           advance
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

  shn_wrr_arb #(
      .N       (N),
      .WEIGHT_W(WEIGHT_W),
      .AGE_W   (AGE_W)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .req_class  (req_class),
      .weight     (weight),
      .aging_limit(aging_limit),
      .advance    (advance),
      .grant      (grant),
      .grant_valid(grant_valid)
  );

endmodule
