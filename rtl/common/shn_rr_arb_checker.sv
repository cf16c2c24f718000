// Round-robin arbiter checker

module shn_rr_arb_checker #(
    parameter  int unsigned N       = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W  = $clog2(N + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant,
    input logic         grant_valid,
    input logic [N-1:0] eligible
);

  logic [      N-1:0][WAIT_W-1:0] waited;
  logic                           waits_bounded;
  logic                           waits_ahead;
  logic [INDEX_W-1:0]             pointer;
  logic                           mask_shaped;
  logic [INDEX_W-1:0]             model_pointer;
  logic [      N-1:0]             model_grant;
  logic [INDEX_W-1:0]             model_index;

  // Read the pointer from the mask
  // The mask must be set from the pointer to the top and clear below it.
  always_comb begin
    pointer     = '0;
    mask_shaped = eligible[N-1];
    for (int unsigned index = 0; index + 1 < N; index++) begin
      if (!eligible[index]) begin
        pointer = INDEX_W'(index + 1);
      end
      if (eligible[index] && !eligible[index+1]) begin
        mask_shaped = 1'b0;
      end
    end
  end

  // Model the arbiter as a pointer and a scan from it
  always_comb begin
    int unsigned position;
    model_grant = '0;
    model_index = '0;
    for (int unsigned offset = N; offset > 0; offset--) begin
      position = 32'(model_pointer) + offset - 1;
      if (position >= N) begin
        position = position - N;
      end
      if (req[position]) begin
        model_grant = '0;
        model_grant[position] = 1'b1;
        model_index = INDEX_W'(position);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_pointer <= '0;
    end else if (advance && (req != '0)) begin
      model_pointer <= (32'(model_index) == N - 1) ? '0 : model_index + 1'b1;
    end
  end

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

  // Keep the mask a run of ones from the pointer up
  a_mask_shape :
  assert property (@(posedge clk) disable iff (!rst_n) mask_shaped)
  else $error("shn_rr_arb pointer mask is not contiguous up to the top requester");

  // Match the pointer model
  a_model_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) pointer == model_pointer)
  else $error("shn_rr_arb pointer differs from the pointer model");

  a_model_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant == model_grant)
  else $error("shn_rr_arb grant differs from the pointer model");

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
    .eligible   (eligible)
);
