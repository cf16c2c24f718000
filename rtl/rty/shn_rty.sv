// Retry and credit-grant engine

module shn_rty
  import shn_pkg::*;
#(
    // Fewer agents are used only by the proof harness.
    parameter  int unsigned AGENTS    = NUM_AGENTS,
    localparam int unsigned PENDING_W = 8,
    localparam logic [PENDING_W-1:0] PENDING_MAX = '1,
    localparam int unsigned QUEUES = 2 * NUM_QOS,
    localparam int unsigned AGE_W = 10,
    localparam int unsigned WEIGHT_W = 4,
    localparam int unsigned ERR_W = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Only the QoS weights and the aging limit are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           shn_rty_if.rty             rty,
    output logic          [ERR_W-1:0] err_events
);

  // Queue numbering: first-retry queue of class c is c, round-robin queue of class c is
  // NUM_QOS + c.
  localparam int unsigned FIRST_BASE = 0;
  localparam int unsigned ROUND_BASE = NUM_QOS;

  logic [        AGENTS-1:0][ NUM_QOS-1:0][PENDING_W-1:0] pending;
  // A nonzero count kept as a flop, because admission reads it late in the cycle
  logic [        AGENTS-1:0][ NUM_QOS-1:0]                queued;
  logic [        AGENTS-1:0][ NUM_QOS-1:0]                full;

  logic [        QUEUES-1:0]                              push_valid;
  logic [        QUEUES-1:0][ AGENT_W-1:0]                push_agent;
  logic [        QUEUES-1:0]                              head_valid;
  logic [        QUEUES-1:0][ AGENT_W-1:0]                head_agent;
  logic [        QUEUES-1:0]                              pop;
  logic [        QUEUES-1:0][   AGE_W-1:0]                age;
  logic [        QUEUES-1:0]                              aged;
  logic [        QUEUES-1:0]                              aged_pick;
  logic                                                   aged_valid;
  logic [$clog2(QUEUES)-1:0]                              aged_queue;

  logic                                                   offer_valid;
  logic [       AGENT_W-1:0]                              offer_agent;
  logic                                                   offer_qos;
  logic                                                   accept;
  logic                                                   refuse;
  logic                                                   load;
  logic                                                   retry_legal;
  logic                                                   retry_full;
  logic                                                   retry_counted;
  logic                                                   accept_again;
  logic [     PENDING_W-1:0]                              accept_pending;

  logic                                                   current_class;
  logic [      WEIGHT_W-1:0]                              served;
  logic [       NUM_QOS-1:0]                              class_ready;
  logic [       NUM_QOS-1:0][WEIGHT_W-1:0]                weight;
  logic                                                   chosen_valid;
  logic [$clog2(QUEUES)-1:0]                              chosen_queue;
  logic                                                   chosen_class;
  logic                                                   turn_class;

  // Flag the pending counts at their limit
  always_comb begin
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
        full[agent][qos] = pending[agent][qos] == PENDING_MAX;
      end
    end
  end

  assign retry_legal     = rty.retry && (rty.retry_agent < AGENT_W'(AGENTS));
  assign retry_full      = full[rty.retry_agent][rty.retry_qos];
  assign retry_counted   = retry_legal && !retry_full;
  assign accept          = offer_valid && rty.grant_ready;
  assign refuse          = offer_valid && !rty.grant_ready;

  // Offer one grant at a time
  assign rty.grant       = offer_valid;
  assign rty.grant_agent = offer_agent;
  assign rty.grant_qos   = offer_qos;

  // Drive the waiting and full flags, clear above a reduced agent count
  always_comb begin
    rty.waiting             = '0;
    rty.waiting[AGENTS-1:0] = queued;
    rty.full                = '0;
    rty.full[AGENTS-1:0]    = full;
  end

  // Queue agents whose first retry arrives
  always_comb begin
    push_valid = '0;
    push_agent = '0;
    for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
      push_agent[FIRST_BASE+qos] = rty.retry_agent;
      push_agent[ROUND_BASE+qos] = offer_agent;
      if (retry_counted && (rty.retry_qos == 1'(qos)) && !queued[rty.retry_agent][qos]) begin
        push_valid[FIRST_BASE+qos] = 1'b1;
      end
    end

    // Requeue an agent that still has retries pending after its grant, or whose grant was
    // refused. A refused head goes to the tail, so that an agent that cannot be reserved now
    // never holds back one that can, for example one of a partition below its minimum.
    if ((accept && accept_again) || refuse) begin
      push_valid[ROUND_BASE+32'(offer_qos)] = 1'b1;
    end
  end

  // Count what the granted agent still waits for
  assign accept_pending = pending[offer_agent][offer_qos] - PENDING_W'(1)
                          + PENDING_W'(retry_counted && (rty.retry_agent == offer_agent)
                                       && (rty.retry_qos == offer_qos));
  assign accept_again = accept_pending != '0;

  // Every agent sits at most once in the queues of a class, so a queue never fills and
  // its push_ready and count outputs stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    shn_fifo #(
        .WIDTH(AGENT_W),
        .DEPTH(AGENTS)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid[queue]),
        .push_ready(),
        .push_data (push_agent[queue]),
        .pop_valid (head_valid[queue]),
        .pop_ready (pop[queue]),
        .pop_data  (head_agent[queue]),
        .count     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Age the head
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        age[queue] <= '0;
      end else if (pop[queue] || !head_valid[queue]) begin
        age[queue] <= '0;
      end else if (age[queue] != '1) begin
        age[queue] <= age[queue] + 1'b1;
      end
    end
    assign aged[queue] = head_valid[queue] && (age[queue] >= cfg.aging_limit);
  end

  // Rotate among aged heads
  // At a short limit every head is aged, so a fixed order could hold back the last FIFO for
  // as long as the others refill. In rotation an aged head waits at most three offers.
  shn_rr_arb #(
      .N(QUEUES)
  ) u_aged_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (aged),
      .advance    (load && aged_valid),
      .grant      (aged_pick),
      .grant_valid(aged_valid)
  );

  shn_onehot_enc #(
      .N(QUEUES)
  ) u_aged_enc (
      .onehot(aged_pick),
      .index (aged_queue)
  );

  // Treat a zero weight as one
  always_comb begin
    for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
      weight[qos]      = (cfg.qos_weight[qos] == '0) ? WEIGHT_W'(1) : cfg.qos_weight[qos];
      class_ready[qos] = head_valid[FIRST_BASE+qos] || head_valid[ROUND_BASE+qos];
    end
  end

  // Choose the next agent to offer
  // An aged head goes first; otherwise the classes share by weight and the first-retry
  // queue of a class goes before its round-robin queue.
  always_comb begin
    chosen_valid = aged_valid;
    chosen_queue = aged_queue;
    chosen_class = current_class;
    turn_class   = current_class;
    if (!aged_valid && (|class_ready)) begin
      chosen_valid = 1'b1;
      if (served < weight[current_class]) begin
        turn_class = current_class;
      end else begin
        turn_class = !current_class;
      end
      chosen_class = class_ready[turn_class] ? turn_class : !turn_class;
      chosen_queue = head_valid[FIRST_BASE+32'(chosen_class)] ? ($clog2(QUEUES))
          '(FIRST_BASE + 32'(chosen_class)) : ($clog2(QUEUES))'(ROUND_BASE + 32'(chosen_class));
    end
  end

  assign load = chosen_valid && (!offer_valid || accept || refuse);

  always_comb begin
    pop = '0;
    if (load) begin
      pop[chosen_queue] = 1'b1;
    end
  end

  // Hold the offer for one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
      offer_agent <= '0;
      offer_qos   <= 1'b0;
    end else if (load) begin
      offer_valid <= 1'b1;
      offer_agent <= head_agent[chosen_queue];
      offer_qos   <= chosen_queue[0];
    end else begin
      offer_valid <= 1'b0;
    end
  end

  // Count the class turn on taken grants
  // A refused grant ends its class's turn, so the other class is offered after the next.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_class <= 1'b0;
      served        <= '0;
    end else if (refuse) begin
      current_class <= offer_qos;
      served        <= weight[offer_qos];
    end else if (accept) begin
      if (offer_qos != current_class) begin
        current_class <= offer_qos;
        served        <= WEIGHT_W'(1);
      end else if (served >= weight[current_class]) begin
        served <= WEIGHT_W'(1);
      end else begin
        served <= served + 1'b1;
      end
    end
  end

  // Count pending retries
  // A refused request that meets a full count is dropped by the tracker and reported here.
  // The count before the cycle decides, so a grant taken in the same cycle does not make
  // room for it, and a taken grant always leaves the count below full.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending    <= '0;
      queued     <= '0;
      err_events <= '0;
    end else begin
      err_events <= '0;
      if (retry_legal && retry_full) begin
        err_events[0] <= 1'b1;
      end
      if (retry_counted) begin
        pending[rty.retry_agent][rty.retry_qos] <= pending[rty.retry_agent][rty.retry_qos] + 1'b1;
        queued[rty.retry_agent][rty.retry_qos]  <= 1'b1;
      end
      if (accept) begin
        pending[offer_agent][offer_qos] <= accept_pending;
        queued[offer_agent][offer_qos]  <= accept_again;
      end
    end
  end

endmodule
