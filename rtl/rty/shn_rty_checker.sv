// Retry engine assertions

module shn_rty_checker
  import shn_pkg::*;
#(
    localparam int unsigned PENDING_W = 8
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              grant,
    input logic [   AGENT_W-1:0]                             grant_agent,
    input logic                                              grant_qos,
    input logic                                              grant_ready,
    input logic [NUM_AGENTS-1:0][NUM_QOS-1:0][PENDING_W-1:0] pending,
    input logic [NUM_AGENTS-1:0][NUM_QOS-1:0]                queued,
    input logic [ 2*NUM_QOS-1:0]                             push_valid,
    input logic [ 2*NUM_QOS-1:0][AGENT_W-1:0]                push_agent,

    // Cover points
    input logic aged_offer,
    input logic round_offer
);

  // Requeue a refused agent at the round-robin tail of its class
  refused_requeued :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant && !grant_ready) |-> (push_valid[NUM_QOS+32'(grant_qos)]
                                 && (push_agent[NUM_QOS+32'(grant_qos)] == grant_agent)));

  // Offer only agents with retries pending
  grant_has_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant |-> (pending[grant_agent][grant_qos] != '0));

  logic [NUM_AGENTS-1:0][NUM_QOS-1:0] has_pending;

  // Queue exactly the agents with retries pending
  always_comb begin
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
        has_pending[agent][qos] = pending[agent][qos] != '0;
      end
    end
  end

  queued_matches_pending :
  assert property (@(posedge clk) disable iff (!rst_n) queued == has_pending);

  // Offer grants in both classes, and have one refused
  cov_rty_grant_class0 :
  cover property (@(posedge clk) disable iff (!rst_n) grant && grant_ready && !grant_qos);
  cov_rty_grant_class1 :
  cover property (@(posedge clk) disable iff (!rst_n) grant && grant_ready && grant_qos);
  cov_rty_grant_refused :
  cover property (@(posedge clk) disable iff (!rst_n) grant && !grant_ready);

  // Serve an aged head and a round-robin queue
  cov_rty_aged_head :
  cover property (@(posedge clk) disable iff (!rst_n) aged_offer);
  cov_rty_round_robin :
  cover property (@(posedge clk) disable iff (!rst_n) round_offer);

endmodule

bind shn_rty shn_rty_checker u_shn_rty_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .grant      (rty.grant),
    .grant_agent(rty.grant_agent),
    .grant_qos  (rty.grant_qos),
    .grant_ready(rty.grant_ready),
    .pending    (pending),
    .queued     (queued),
    .push_valid (push_valid),
    .push_agent (push_agent),

    // Cover points
    .aged_offer (load && aged[chosen_queue]),
    .round_offer(load && (32'(chosen_queue) >= ROUND_BASE))
);
