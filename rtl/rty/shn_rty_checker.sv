// Retry engine assertions

module shn_rty_checker
  import shn_pkg::*;
#(
    parameter  int unsigned AGENTS    = NUM_AGENTS,
    localparam int unsigned PENDING_W = 8
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     retry,
    input logic [          AGENT_W-1:0]                             retry_agent,
    input logic                                                     retry_qos,
    input logic                                                     grant,
    input logic [          AGENT_W-1:0]                             grant_agent,
    input logic                                                     grant_qos,
    input logic                                                     grant_ready,
    input logic [           AGENTS-1:0][NUM_QOS-1:0][PENDING_W-1:0] pending,
    input logic [           AGENTS-1:0][NUM_QOS-1:0]                queued,
    input logic                                                     err_event,
    input logic [        2*NUM_QOS-1:0]                             push_valid,
    input logic [        2*NUM_QOS-1:0][AGENT_W-1:0]                push_agent,
    input logic                                                     load,
    input logic [        2*NUM_QOS-1:0]                             head_valid,
    input logic [        2*NUM_QOS-1:0]                             aged,
    input logic [$clog2(2*NUM_QOS)-1:0]                             chosen_queue,

    // Cover points
    input logic aged_offer,
    input logic round_offer
);

  // Requeue a refused agent at the round-robin tail of its class
  refused_requeued :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(grant && !grant_ready) || (push_valid[NUM_QOS+32'(grant_qos)]
                                 && (push_agent[NUM_QOS+32'(grant_qos)] == grant_agent)));

  // Offer only agents with retries pending
  grant_has_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !grant || (pending[grant_agent][grant_qos] != '0));

  logic [AGENTS-1:0][NUM_QOS-1:0] has_pending;

  // Queue exactly the agents with retries pending
  always_comb begin
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
        has_pending[agent][qos] = pending[agent][qos] != '0;
      end
    end
  end

  queued_matches_pending :
  assert property (@(posedge clk) disable iff (!rst_n) queued == has_pending);

  logic                                          retry_legal;
  logic                                          retry_dropped;
  logic                                          retry_counted;
  logic                                          dropped_last;
  logic                                          grant_taken;
  logic [AGENTS-1:0][NUM_QOS-1:0][PENDING_W-1:0] expected_pending;
  logic                                          expected_valid;
  logic                                          joins_match;

  assign retry_legal   = retry && (32'(retry_agent) < AGENTS);
  assign retry_dropped = retry_legal && (pending[retry_agent][retry_qos] == '1);
  assign retry_counted = retry_legal && !retry_dropped;
  assign grant_taken   = grant && grant_ready;

  // Report exactly the retries dropped at a full count, one cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped_last <= 1'b0;
    end else begin
      dropped_last <= retry_dropped;
    end
  end

  dropped_reported :
  assert property (@(posedge clk) disable iff (!rst_n) err_event == dropped_last);

  // Count each retry and each taken grant in a pending count of its own
  // A retry into a full count is dropped and reported, also when a grant to the same agent
  // and class is taken in that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_valid <= 1'b0;
    end else begin
      expected_valid   <= 1'b1;
      expected_pending <= pending;
      if (grant_taken) begin
        expected_pending[grant_agent][grant_qos] <= pending[grant_agent][grant_qos] - 1'b1
            + PENDING_W'(retry_counted && retry_agent == grant_agent && retry_qos == grant_qos);
      end
      if (retry_counted && !(grant_taken && retry_agent == grant_agent && retry_qos == grant_qos))
      begin
        expected_pending[retry_agent][retry_qos] <= pending[retry_agent][retry_qos] + 1'b1;
      end
    end
  end

  // Join the queues by the rules of the specification
  // A first retry of an agent joins the first-retry FIFO of its class. A refused grant, or a
  // taken one that leaves retries pending, joins the round-robin FIFO of its class.
  always_comb begin
    logic [PENDING_W-1:0] left;
    logic                 again;
    joins_match = 1'b1;
    for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
      if (push_valid[qos] != (retry_counted && retry_qos == 1'(qos)
                              && pending[retry_agent][qos] == '0)
          || (push_valid[qos] && push_agent[qos] != retry_agent)) begin
        joins_match = 1'b0;
      end
    end
    left = pending[grant_agent][grant_qos] - 1'b1
         + PENDING_W'(retry_counted && retry_agent == grant_agent && retry_qos == grant_qos);
    again = grant && (!grant_ready || left != '0);
    for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
      if (push_valid[NUM_QOS+qos] != (again && grant_qos == 1'(qos))
          || (push_valid[NUM_QOS+qos] && push_agent[NUM_QOS+qos] != grant_agent)) begin
        joins_match = 1'b0;
      end
    end
  end

  // Change each pending count only by its retries and taken grants
  pending_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !expected_valid || pending == expected_pending);

  // Queue agents only by the join rules
  queue_joins :
  assert property (@(posedge clk) disable iff (!rst_n) joins_match);

  // Serve the first-retry FIFO of a class before its round-robin FIFO, unless that head is aged
  first_before_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      !load || 32'(chosen_queue) < NUM_QOS || aged[chosen_queue]
      || !head_valid[32'(chosen_queue)-NUM_QOS]);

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

bind shn_rty shn_rty_checker #(
    .AGENTS(AGENTS)
) u_shn_rty_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .retry       (rty.retry),
    .retry_agent (rty.retry_agent),
    .retry_qos   (rty.retry_qos),
    .grant       (rty.grant),
    .grant_agent (rty.grant_agent),
    .grant_qos   (rty.grant_qos),
    .grant_ready (rty.grant_ready),
    .pending     (pending),
    .queued      (queued),
    .err_event   (err_events[0]),
    .push_valid  (push_valid),
    .push_agent  (push_agent),
    .load        (load),
    .head_valid  (head_valid),
    .aged        (aged),
    .chosen_queue(chosen_queue),

    // Cover points
    .aged_offer (load && aged[chosen_queue]),
    .round_offer(load && (32'(chosen_queue) >= ROUND_BASE))
);
