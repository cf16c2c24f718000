// Round-robin arbiter checker

module shn_rr_arb_checker #(
    parameter  int unsigned N       = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W  = $clog2(N + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] req,
    input logic               advance,
    input logic [      N-1:0] grant,
    input logic               grant_valid,
    input logic [INDEX_W-1:0] pointer
);

  logic [N-1:0][WAIT_W-1:0] waited;
  logic                     waits_bounded;
  logic                     waits_ahead;

  // Count grants to others while a request is held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        if (!req[index] || (advance && grant[index])) begin
          waited[index] <= '0;
        end else if (advance && grant_valid && waited[index] != WAIT_W'(N)) begin
          waited[index] <= waited[index] + 1'b1;
        end
      end
    end
  end

  // Check each requester's wait against its distance from the pointer
  // Every grant to another requester moves the pointer at least one place closer, so the wait plus
  // the distance never exceeds N - 1. This is the inductive form of the bound.
  always_comb begin
    int unsigned distance;
    waits_bounded = 1'b1;
    waits_ahead   = 1'b1;
    for (int unsigned index = 0; index < N; index++) begin
      distance = (index >= 32'(pointer)) ? index - 32'(pointer) : index + N - 32'(pointer);
      if (32'(waited[index]) >= N) begin
        waits_bounded = 1'b0;
      end
      if (32'(waited[index]) + distance >= N) begin
        waits_ahead = 1'b0;
      end
    end
  end

  // Grant at most one requester
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0)
  else $error("shn_rr_arb granted more than one requester");

  // Grant only a requester, and one whenever any requests
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("shn_rr_arb granted a requester that does not request");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid == (req != '0) && (grant != '0) == (req != '0))
  else $error("shn_rr_arb grant_valid or grant missing");

  // Grant every held request within N grants
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waits_bounded)
  else $error("shn_rr_arb requester passed over N times");

  a_wait_distance :
  assert property (@(posedge clk) disable iff (!rst_n) waits_ahead && 32'(pointer) < N)
  else $error("shn_rr_arb wait exceeds the distance from the pointer");

endmodule

bind shn_rr_arb shn_rr_arb_checker #(
    .N(N)
) u_shn_rr_arb_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_valid(grant_valid),
    .pointer    (pointer)
);
