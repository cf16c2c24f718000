// Ingress assertions

module shn_rx_checker
  import shn_pkg::*;
#(
    localparam int unsigned REQ_COUNT_W = $clog2(REQ_CREDITS + 1),
    localparam int unsigned DAT_COUNT_W = $clog2(DAT_IN_CREDITS + 1)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic         [ NUM_AGENTS-1:0][REQ_COUNT_W-1:0] credits_held,
    input logic         [ NUM_AGENTS-1:0]                  push,
    input logic         [ NUM_AGENTS-1:0]                  push_ready,
    input logic         [ NUM_AGENTS-1:0]                  head_valid,
    input logic         [ NUM_AGENTS-1:0]                  grant,
    input logic                                            grant_valid,
    input logic                                            out_valid,
    input logic                                            load,
    input req_flit_t                                       out_flit,
    input logic                                            crd_valid,
    input logic                                            rsp_in_crd_rtn,
    input logic                                            dat_in_crd_rtn,
    input logic         [DAT_COUNT_W-1:0]                  beats_held,
    input logic                                            read_inflight,
    input logic                                            stage_ready,
    input logic                                            stage_valid,
    input logic                                            beat_pop,
    input dat_in_flit_t                                    stage_head
);

  // Request credits stay within what each agent was given
  for (genvar agent = 0; agent < NUM_AGENTS; agent++) begin : g_agent
    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      credits_held[agent] <= REQ_COUNT_W'(REQ_CREDITS));
  end

  a_request_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) (push & ~push_ready) == '0);

  // Grant one requester that asked
  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~head_valid) == '0);

  a_grant_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (grant != '0));

  // Hold the request while the pipeline input stalls
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !load |=> out_valid && $stable(
      out_flit
  ));

  // Data buffer never overflows
  a_data_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) beats_held <= DAT_COUNT_W'(DAT_IN_CREDITS));

  a_data_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_inflight |-> stage_ready);

  // Hold the data beat while its sink stalls
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid && !beat_pop |=> stage_valid && $stable(
      stage_head
  ));

  // Return no credit out of reset
  a_no_credit_in_reset :
  assert property (@(posedge clk) !rst_n |=> !crd_valid && !rsp_in_crd_rtn && !dat_in_crd_rtn);

  // Fill a request buffer and hold the pipeline input
  cov_rx_request_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) push_ready != '1);
  cov_rx_request_held :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !load);

  // Fill the data beat buffer and hold its output stage
  cov_rx_beats_full :
  cover property (@(posedge clk) disable iff (!rst_n) beats_held == DAT_COUNT_W'(DAT_IN_CREDITS));
  cov_rx_beat_held :
  cover property (@(posedge clk) disable iff (!rst_n) stage_valid && !beat_pop);

endmodule

bind shn_rx shn_rx_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .credits_held(credits_held),
    .push(push),
    .push_ready(push_ready),
    .head_valid(head_valid),
    .grant(grant),
    .grant_valid(grant_valid),
    .out_valid(out_valid),
    .load(load),
    .out_flit(out_flit),
    .crd_valid(crd_valid),
    .rsp_in_crd_rtn(rsp_in_crd_rtn),
    .dat_in_crd_rtn(dat_in_crd_rtn),
    .beats_held(beats_held),
    .read_inflight(read_inflight),
    .stage_ready(stage_ready),
    .stage_valid(stage_valid),
    .beat_pop(beat_pop),
    .stage_head(stage_head)
);
