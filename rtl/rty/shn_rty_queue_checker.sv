// Retry queue checker

module shn_rty_queue_checker
  import shn_pkg::*;
#(
    parameter  int unsigned AGENTS    = NUM_AGENTS,
    parameter  int unsigned PENDING_W = 8,
    parameter  int unsigned QUEUES    = 2 * NUM_QOS,
    parameter  int unsigned AGE_W     = 10,
    localparam int unsigned COUNT_W   = $clog2(AGENTS + 1),
    localparam int unsigned POINTER_W = $clog2(AGENTS),
    localparam int unsigned QUEUE_W   = $clog2(QUEUES),
    localparam int unsigned WAIT_W    = $clog2(AGENTS * ((1 << AGE_W) + QUEUES) + 1),
    localparam int unsigned BUDGET_W  = WAIT_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic retry,
    input logic [AGENT_W-1:0] retry_agent,
    input logic retry_qos,
    input logic grant,
    input logic [AGENT_W-1:0] grant_agent,
    input logic grant_qos,
    input logic grant_ready,
    input logic [AGENTS-1:0][NUM_QOS-1:0][PENDING_W-1:0] pending,
    input logic [AGENTS-1:0][NUM_QOS-1:0] queued,
    input logic [AGENT_W-1:0] queue_entries[QUEUES][AGENTS],
    input logic [QUEUES-1:0][POINTER_W-1:0] queue_read_pointer,
    input logic [QUEUES-1:0][COUNT_W-1:0] queue_count,

    // Aging
    input logic [AGE_W-1:0] aging_limit,
    input logic [QUEUES-1:0] push_valid,
    input logic [QUEUES-1:0][AGENT_W-1:0] push_agent,
    input logic [QUEUES-1:0] pop,
    input logic [QUEUES-1:0][AGE_W-1:0] age,
    input logic [QUEUES-1:0] aged,
    input logic [QUEUES-1:0] aged_eligible
);

  logic [AGENTS-1:0][NUM_QOS-1:0][        1:0] copies;
  logic                                        stray;
  logic                                        exact;

  logic [AGENTS-1:0][NUM_QOS-1:0]              in_fifo;
  logic [AGENTS-1:0][NUM_QOS-1:0][QUEUE_W-1:0] member_queue;
  logic [AGENTS-1:0][NUM_QOS-1:0][COUNT_W-1:0] member_slot;

  // Count a copy, stopping at two
  function automatic logic [1:0] add_copy(input logic [1:0] count);
    return (count == 2'd2) ? 2'd2 : count + 1'b1;
  endfunction

  // Count each agent's places in the queues of a class and in the offer
  always_comb begin
    int unsigned position;
    int unsigned class_index;
    logic [AGENT_W-1:0] agent;
    copies       = '0;
    stray        = 1'b0;
    in_fifo      = '0;
    member_queue = '0;
    member_slot  = '0;
    for (int unsigned queue = 0; queue < QUEUES; queue++) begin
      class_index = (queue >= NUM_QOS) ? queue - NUM_QOS : queue;
      for (int unsigned slot = 0; slot < AGENTS; slot++) begin
        position = 32'(queue_read_pointer[queue]) + slot;
        if (position >= AGENTS) begin
          position = position - AGENTS;
        end
        agent = queue_entries[queue][position];
        if (slot < 32'(queue_count[queue])) begin
          if (32'(agent) >= AGENTS) begin
            stray = 1'b1;
          end else begin
            copies[agent][class_index]       = add_copy(copies[agent][class_index]);
            in_fifo[agent][class_index]      = 1'b1;
            member_queue[agent][class_index] = QUEUE_W'(queue);
            member_slot[agent][class_index]  = COUNT_W'(slot);
          end
        end
      end
    end
    if (grant) begin
      if (32'(grant_agent) >= AGENTS) begin
        stray = 1'b1;
      end else begin
        copies[grant_agent][grant_qos] = add_copy(copies[grant_agent][grant_qos]);
      end
    end
  end

  // Expect one place for every agent and class with retries pending
  always_comb begin
    exact = !stray;
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
        if (copies[agent][qos] != {1'b0, queued[agent][qos]}
            || queued[agent][qos] != (pending[agent][qos] != '0)) begin
          exact = 1'b0;
        end
      end
    end
  end

  // Keep every waiting agent exactly once in its class
  a_no_agent_lost :
  assert property (@(posedge clk) disable iff (!rst_n) exact)
  else $error("shn_rty lost, duplicated or invented a retried agent");

  logic [  AGE_W-1:0]                          limit_q;
  logic                                        limit_changed;
  logic [ QUEUES-1:0][  QUEUE_W:0]             aged_time;
  logic [ AGENTS-1:0][NUM_QOS-1:0][WAIT_W-1:0] waited;
  logic [ AGENTS-1:0][NUM_QOS-1:0]             limit_moved;
  logic [QUEUE_W-1:0]                          aged_pointer;
  logic                                        heads_ahead;
  logic                                        waits_placed;
  logic                                        waits_bounded;

  assign limit_changed = aging_limit != limit_q;

  // Time each aged head and each agent's stay in a FIFO
  // A stay that sees the limit change is held to no bound.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_q     <= aging_limit;
      aged_time   <= '0;
      waited      <= '0;
      limit_moved <= '0;
    end else begin
      limit_q <= aging_limit;
      for (int unsigned queue = 0; queue < QUEUES; queue++) begin
        if (!aged[queue] || pop[queue]) begin
          aged_time[queue] <= '0;
        end else if (aged_time[queue] != '1) begin
          aged_time[queue] <= aged_time[queue] + 1'b1;
        end
      end
      for (int unsigned agent = 0; agent < AGENTS; agent++) begin
        for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
          logic joined;
          logic stays;
          joined = (push_valid[qos] && 32'(push_agent[qos]) == agent)
                   || (push_valid[NUM_QOS+qos] && 32'(push_agent[NUM_QOS+qos]) == agent);
          stays = in_fifo[agent][qos]
                  && !(pop[member_queue[agent][qos]] && member_slot[agent][qos] == '0);
          if (joined) begin
            waited[agent][qos]      <= WAIT_W'(1);
            limit_moved[agent][qos] <= limit_changed;
          end else if (stays) begin
            if (waited[agent][qos] != '1) begin
              waited[agent][qos] <= waited[agent][qos] + 1'b1;
            end
            limit_moved[agent][qos] <= limit_moved[agent][qos] || limit_changed;
          end else begin
            waited[agent][qos]      <= '0;
            limit_moved[agent][qos] <= 1'b0;
          end
        end
      end
    end
  end

  // Read the aged arbiter's pointer from its mask
  always_comb begin
    aged_pointer = '0;
    for (int unsigned queue = 0; queue + 1 < QUEUES; queue++) begin
      if (!aged_eligible[queue]) begin
        aged_pointer = QUEUE_W'(queue + 1);
      end
    end
  end

  // Bound the stays
  // A head that is not aged leaves within the limit less its age plus QUEUES - 1 cycles, and
  // an aged head, offered in rotation one a cycle, within QUEUES - 1 less the cycles it has
  // been aged. Each agent ahead in the FIFO adds at most the limit plus QUEUES cycles once it
  // reaches the head, so an agent's stay so far, its place and the head's remaining time
  // together stay within AGENTS times the limit plus QUEUES.
  always_comb begin
    logic [BUDGET_W-1:0] step;
    logic [BUDGET_W-1:0] bound;
    logic [BUDGET_W-1:0] remaining;
    logic [BUDGET_W-1:0] budget;
    logic [ QUEUE_W-1:0] queue;
    logic [ QUEUE_W-1:0] distance;
    step  = BUDGET_W'(aging_limit) + BUDGET_W'(QUEUES);
    bound = '0;
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      bound = bound + step;
    end
    heads_ahead   = 1'b1;
    waits_placed  = 1'b1;
    waits_bounded = 1'b1;
    for (int unsigned index = 0; index < QUEUES; index++) begin
      distance = QUEUE_W'(index) - aged_pointer;
      if (aged[index] && ({1'b0, aged_time[index]} + (QUEUE_W + 2)'(distance))
                         > (QUEUE_W + 2)'(QUEUES - 1)) begin
        heads_ahead = 1'b0;
      end
    end
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
        queue = member_queue[agent][qos];
        if (aged[queue]) begin
          remaining = BUDGET_W'(QUEUES - 1) - BUDGET_W'(aged_time[queue]);
        end else begin
          remaining = step - BUDGET_W'(age[queue]) - 1'b1;
        end
        budget = BUDGET_W'(waited[agent][qos]) + remaining;
        for (int unsigned slot = 0; slot + 1 < AGENTS; slot++) begin
          if (COUNT_W'(slot) < member_slot[agent][qos]) begin
            budget = budget + step;
          end
        end
        if (in_fifo[agent][qos] && !limit_moved[agent][qos] && !limit_changed && budget > bound) begin
          waits_placed = 1'b0;
        end
        if (!in_fifo[agent][qos] && waited[agent][qos] != '0) begin
          waits_placed = 1'b0;
        end
        if (!limit_moved[agent][qos] && !limit_changed
            && BUDGET_W'(waited[agent][qos]) > bound) begin
          waits_bounded = 1'b0;
        end
      end
    end
  end

  logic [AGENTS-1:0][NUM_QOS-1:0][WAIT_W-1:0] grant_wait;
  logic [AGENTS-1:0][NUM_QOS-1:0]             grant_limit_moved;
  logic [AGENTS-1:0][NUM_QOS-1:0]             offered;
  logic [AGENTS-1:0][NUM_QOS-1:0]             restart;
  logic                                       grant_waits_placed;
  logic                                       grant_waits_bounded;

  // Find the grant waits that start again
  // A wait starts with the retry that makes a pending count nonzero, and again after an offer
  // that is refused or that is taken with retries still pending. Only the engine's ports are read.
  always_comb begin
    logic [PENDING_W-1:0] left;
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
        offered[agent][qos] = grant && 32'(grant_agent) == agent && grant_qos == 1'(qos);
        left = pending[agent][qos] - 1'b1
             + PENDING_W'(retry && 32'(retry_agent) == agent && retry_qos == 1'(qos)
                          && pending[agent][qos] != '1);
        restart[agent][qos] = (retry && 32'(retry_agent) == agent && retry_qos == 1'(qos)
                               && pending[agent][qos] == '0)
                              || (offered[agent][qos] && (!grant_ready || left != '0));
      end
    end
  end

  // Time each wait from its start to the offer that ends it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_wait        <= '0;
      grant_limit_moved <= '0;
    end else begin
      for (int unsigned agent = 0; agent < AGENTS; agent++) begin
        for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
          if (restart[agent][qos]) begin
            grant_wait[agent][qos]        <= WAIT_W'(1);
            grant_limit_moved[agent][qos] <= limit_changed;
          end else if (!offered[agent][qos] && pending[agent][qos] != '0) begin
            if (grant_wait[agent][qos] != '1) begin
              grant_wait[agent][qos] <= grant_wait[agent][qos] + 1'b1;
            end
            grant_limit_moved[agent][qos] <= grant_limit_moved[agent][qos] || limit_changed;
          end else begin
            grant_wait[agent][qos]        <= '0;
            grant_limit_moved[agent][qos] <= 1'b0;
          end
        end
      end
    end
  end

  // Bound the grant waits
  // A wait runs with the agent's stay in its FIFO and lasts one cycle more, for the offer.
  always_comb begin
    logic [BUDGET_W-1:0] step;
    logic [BUDGET_W-1:0] bound;
    step  = BUDGET_W'(aging_limit) + BUDGET_W'(QUEUES);
    bound = BUDGET_W'(1);
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      bound = bound + step;
    end
    grant_waits_placed  = 1'b1;
    grant_waits_bounded = 1'b1;
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
        if (in_fifo[agent][qos] && (grant_wait[agent][qos] != waited[agent][qos]
                                    || grant_limit_moved[agent][qos] != limit_moved[agent][qos])) begin
          grant_waits_placed = 1'b0;
        end
        if (!in_fifo[agent][qos] && !offered[agent][qos] && grant_wait[agent][qos] != '0) begin
          grant_waits_placed = 1'b0;
        end
        if (offered[agent][qos] && grant_wait[agent][qos] == '0) begin
          grant_waits_placed = 1'b0;
        end
        if (!grant_limit_moved[agent][qos] && !limit_changed
            && BUDGET_W'(grant_wait[agent][qos]) > bound) begin
          grant_waits_bounded = 1'b0;
        end
      end
    end
  end

  // Offer a grant within AGENTS times the aging limit plus QUEUES cycles, plus one, of the
  // retry, of a refused offer or of a taken grant that leaves retries pending
  a_grant_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) grant_waits_bounded)
  else $error("shn_rty agent waited for a grant offer past the aging bound");

  a_grant_wait_placed :
  assert property (@(posedge clk) disable iff (!rst_n) grant_waits_placed)
  else $error("shn_rty grant wait out of step with the agent's place");

  // Offer every agent within AGENTS times the aging limit plus QUEUES cycles of joining a FIFO
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waits_bounded)
  else $error("shn_rty agent waited in a FIFO past the aging bound");

  // Keep the inductive forms of the bound
  a_aged_distance :
  assert property (@(posedge clk) disable iff (!rst_n) heads_ahead)
  else $error("shn_rty aged head passed over more than the rotation allows");

  a_wait_placed :
  assert property (@(posedge clk) disable iff (!rst_n) waits_placed)
  else $error("shn_rty agent waited longer than the heads ahead of it allow");

endmodule

bind shn_rty shn_rty_queue_checker #(
    .AGENTS   (AGENTS),
    .PENDING_W(PENDING_W),
    .QUEUES   (QUEUES),
    .AGE_W    (AGE_W)
) u_shn_rty_queue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .retry(rty.retry),
    .retry_agent(rty.retry_agent),
    .retry_qos(rty.retry_qos),
    .grant(rty.grant),
    .grant_agent(rty.grant_agent),
    .grant_qos(rty.grant_qos),
    .grant_ready(rty.grant_ready),
    .pending(pending),
    .queued(queued),
    .queue_entries(
    '{
        g_queue[0].u_fifo.entries,
        g_queue[1].u_fifo.entries,
        g_queue[2].u_fifo.entries,
        g_queue[3].u_fifo.entries
    }
    ),
    .queue_read_pointer({
      g_queue[3].u_fifo.read_pointer,
      g_queue[2].u_fifo.read_pointer,
      g_queue[1].u_fifo.read_pointer,
      g_queue[0].u_fifo.read_pointer
    }),
    .queue_count({
      g_queue[3].u_fifo.count,
      g_queue[2].u_fifo.count,
      g_queue[1].u_fifo.count,
      g_queue[0].u_fifo.count
    }),
    .aging_limit(cfg.aging_limit),
    .push_valid(push_valid),
    .push_agent(push_agent),
    .pop(pop),
    .age(age),
    .aged(aged),
    .aged_eligible(u_aged_arb.eligible)
);
