// Weighted arbiter with aging assertions

module shn_wrr_arb_checker #(
    parameter  int unsigned N       = 4,
    parameter  int unsigned AGE_W   = 10,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W  = $clog2((1 << AGE_W) + N) + 1,
    localparam int unsigned AGED_W  = $clog2(N + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [    N-1:0]            req,
    input logic [AGE_W-1:0]            aging_limit,
    input logic                        advance,
    input logic [    N-1:0]            grant,
    input logic                        grant_valid,
    input logic [    N-1:0][AGE_W-1:0] age,
    input logic [    N-1:0]            aged,
    input logic [    N-1:0]            aged_eligible
);

  localparam int unsigned AGE_MAX = (1 << AGE_W) - 1;

  logic                           take;
  logic [      N-1:0][WAIT_W-1:0] waited;
  logic [      N-1:0][AGED_W-1:0] aged_waited;
  logic [      N-1:0][WAIT_W-1:0] saturated_waited;
  logic [      N-1:0]             limit_moved;
  logic [  AGE_W-1:0]             limit_q;
  logic                           limit_changed;
  logic [INDEX_W-1:0]             aged_pointer;
  logic                           waits_aged;
  logic                           waits_saturated;
  logic                           waits_ahead;
  logic                           waits_limited;
  logic                           waits_bounded;
  logic                           waits_within_limit;

  assign take          = advance && grant_valid;
  assign limit_changed = aging_limit != limit_q;

  // Count grants to others while a request waits
  // The counts restart with each request, like the age. A wait that saw the limit change is
  // only held to the bound of the largest limit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited           <= '0;
      aged_waited      <= '0;
      saturated_waited <= '0;
      limit_moved      <= '0;
      limit_q          <= '0;
    end else begin
      limit_q <= aging_limit;
      for (int unsigned index = 0; index < N; index++) begin
        if (!req[index] || (take && grant[index])) begin
          waited[index]           <= '0;
          aged_waited[index]      <= '0;
          saturated_waited[index] <= '0;
          limit_moved[index]      <= 1'b0;
        end else begin
          limit_moved[index] <= limit_moved[index] || limit_changed;
          if (take && waited[index] != '1) begin
            waited[index] <= waited[index] + 1'b1;
          end
          if (!aged[index]) begin
            aged_waited[index] <= '0;
          end else if (take && aged_waited[index] != '1) begin
            aged_waited[index] <= aged_waited[index] + 1'b1;
          end
          if (32'(age[index]) != AGE_MAX) begin
            saturated_waited[index] <= '0;
          end else if (take && saturated_waited[index] != '1) begin
            saturated_waited[index] <= saturated_waited[index] + 1'b1;
          end
        end
      end
    end
  end

  // Read the aged arbiter's pointer from its mask
  always_comb begin
    aged_pointer = '0;
    for (int unsigned index = 0; index + 1 < N; index++) begin
      if (!aged_eligible[index]) begin
        aged_pointer = INDEX_W'(index + 1);
      end
    end
  end

  // Bound each wait by the age and, once aged, by the distance from the aged pointer
  // A wait counts at most one grant per cycle, so it stays within the age until the age
  // saturates. From then the requester is aged for any limit, and every grant goes through the
  // aged arbiter, which passes it over fewer than N times.
  always_comb begin
    int unsigned distance;
    waits_aged         = 1'b1;
    waits_saturated    = 1'b1;
    waits_ahead        = 1'b1;
    waits_limited      = 1'b1;
    waits_bounded      = 1'b1;
    waits_within_limit = 1'b1;
    for (int unsigned index = 0; index < N; index++) begin
      distance = (index >= 32'(aged_pointer)) ? index - 32'(aged_pointer)
               : index + N - 32'(aged_pointer);
      if (req[index]) begin
        if (32'(waited[index]) > 32'(age[index]) + 32'(saturated_waited[index])) begin
          waits_aged = 1'b0;
        end
        if (32'(age[index]) == AGE_MAX && (!aged[index]
                                           || saturated_waited[index] > WAIT_W'(aged_waited[index]))) begin
          waits_saturated = 1'b0;
        end
        if (aged[index] && 32'(aged_waited[index]) + distance >= N) begin
          waits_ahead = 1'b0;
        end
        if (!limit_moved[index] && !limit_changed && aged[index]
            && 32'(waited[index]) > 32'(aging_limit) + 32'(aged_waited[index])) begin
          waits_limited = 1'b0;
        end
        if (32'(waited[index]) >= AGE_MAX + N) begin
          waits_bounded = 1'b0;
        end
        if (!limit_moved[index] && !limit_changed && 32'(waited[index]) >= 32'(aging_limit) + N) begin
          waits_within_limit = 1'b0;
        end
      end
    end
  end

  // Grant at most one requester, only a requester, and one whenever any requests
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0)
  else $error("shn_wrr_arb granted more than one requester");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant & ~req) == '0 && grant_valid == (req != '0) && (grant != '0) == (req != '0))
  else $error("shn_wrr_arb granted a requester that does not request, or none");

  // Keep the inductive form of the bound
  a_wait_age :
  assert property (@(posedge clk) disable iff (!rst_n) waits_aged)
  else $error("shn_wrr_arb wait exceeds the age");

  a_wait_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) waits_saturated)
  else $error("shn_wrr_arb saturated requester is not aged");

  a_wait_aged_distance :
  assert property (@(posedge clk) disable iff (!rst_n) waits_ahead && 32'(aged_pointer) < N)
  else $error("shn_wrr_arb aged wait exceeds the distance from the aged pointer");

  a_wait_limited :
  assert property (@(posedge clk) disable iff (!rst_n) waits_limited)
  else $error("shn_wrr_arb aged wait exceeds the aging limit");

  // Grant a held request before the largest limit plus N grants go to others
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waits_bounded)
  else $error("shn_wrr_arb requester passed over past the largest aging limit");

  // Grant it before the aging limit plus N grants go to others while the limit is unchanged
  a_wait_limit :
  assert property (@(posedge clk) disable iff (!rst_n) waits_within_limit)
  else $error("shn_wrr_arb requester passed over past the aging limit");

endmodule

bind shn_wrr_arb shn_wrr_arb_checker #(
    .N    (N),
    .AGE_W(AGE_W)
) u_shn_wrr_arb_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .req          (req),
    .aging_limit  (aging_limit),
    .advance      (advance),
    .grant        (grant),
    .grant_valid  (grant_valid),
    .age          (age),
    .aged         (aged),
    .aged_eligible(u_aged_arb.eligible)
);
