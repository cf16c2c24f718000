// Fabric model between the agents and the home

module shn_fabric
  import shn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Home REQ and CRD
    output logic                    req_valid,
    output req_flit_t               req_flit,
    input  logic                    crd_valid,
    input  logic      [AGENT_W-1:0] crd_agent,

    // Home RSP in
    output logic         rsp_in_valid,
    output rsp_in_flit_t rsp_in_flit,
    input  logic         rsp_in_crd_rtn,

    // Home DAT in
    output logic         dat_in_valid,
    output dat_in_flit_t dat_in_flit,
    input  logic         dat_in_crd_rtn,

    // Home SNP
    input  logic      snp_valid,
    input  snp_flit_t snp_flit,
    output logic      snp_crd_rtn,

    // Home RSP out
    input  logic          rsp_out_valid,
    input  rsp_out_flit_t rsp_out_flit,
    output logic          rsp_out_crd_rtn,

    // Home DAT out
    input  logic          dat_out_valid,
    input  dat_out_flit_t dat_out_flit,
    output logic          dat_out_crd_rtn,

    // Agent side, agent to home
    input logic         [NUM_AGENTS-1:0] agent_req_valid,
    input req_flit_t    [NUM_AGENTS-1:0] agent_req_flit,
    input logic         [NUM_AGENTS-1:0] agent_rsp_valid,
    input rsp_in_flit_t [NUM_AGENTS-1:0] agent_rsp_flit,
    input logic         [NUM_AGENTS-1:0] agent_dat_valid,
    input dat_in_flit_t [NUM_AGENTS-1:0] agent_dat_flit,

    // Agent side, forwarded data from a CA
    input logic          [NUM_AGENTS-1:0] agent_fwd_valid,
    input dat_out_flit_t [NUM_AGENTS-1:0] agent_fwd_flit,

    // Agent side, home to agent
    output logic          [NUM_AGENTS-1:0] to_agent_snp_valid,
    output snp_flit_t     [NUM_AGENTS-1:0] to_agent_snp_flit,
    output logic          [NUM_AGENTS-1:0] to_agent_rsp_valid,
    output rsp_out_flit_t [NUM_AGENTS-1:0] to_agent_rsp_flit,
    output logic          [NUM_AGENTS-1:0] to_agent_dat_valid,
    output logic          [NUM_AGENTS-1:0] to_agent_dat_forwarded,
    output dat_out_flit_t [NUM_AGENTS-1:0] to_agent_dat_flit,

    // Request sent in the first cycle after reset
    input logic      post_reset_req_valid,
    input req_flit_t post_reset_req_flit,
    input logic      reset_ending,

    // Random flits driven while reset is asserted
    input logic poke_in_reset,

    output logic [31:0] error_count
);

  typedef struct packed {
    longint unsigned due;
    req_flit_t       flit;
  } req_item_t;

  typedef struct packed {
    longint unsigned due;
    rsp_in_flit_t    flit;
  } rsp_in_item_t;

  typedef struct packed {
    longint unsigned due;
    dat_in_flit_t    flit;
  } dat_in_item_t;

  typedef struct packed {
    longint unsigned due;
    snp_flit_t       flit;
  } snp_item_t;

  typedef struct packed {
    longint unsigned due;
    rsp_out_flit_t   flit;
  } rsp_out_item_t;

  typedef struct packed {
    longint unsigned due;
    dat_out_flit_t   flit;
  } dat_out_item_t;

  // Latency settings
  // With reorder_delay_max above zero, every home-to-agent flit takes its own delay of up to
  // latency_max + reorder_delay_max cycles, so flits of one channel and one agent overtake each
  // other. RSPO_RETRY flits to one agent still arrive in the order the home sent them.
  int unsigned latency_max;
  int unsigned credit_delay_max;
  int unsigned reorder_delay_max;
  // With resend_first set, a request resent on a credit grant (allow_retry clear) passes the
  // fresh requests that its agent queued before it and waits only behind earlier resends, so it
  // goes to the home on the agent's next request credit.
  bit          resend_first;
  // With same_cycle set, the fabric steps on the falling clock edge, so a flit with no latency reaches
  // its receiver in the cycle in which it was sent, and a credit returned in a cycle is used from the next.
  // A home reset and a test that changes the fabric's queues on the falling edge would race with it,
  // so the mode is only for runs without either.
  bit          same_cycle;

  initial begin
    resend_first = $test$plusargs("resend_first");
    same_cycle = $test$plusargs("fab_same_cycle");
    if (!$value$plusargs("fab_lat=%d", latency_max)) latency_max = 6;
    if (!$value$plusargs("crd_lat=%d", credit_delay_max)) credit_delay_max = 4;
    if (!$value$plusargs("fab_reorder=%d", reorder_delay_max)) reorder_delay_max = 0;
  end

  longint unsigned cycle;

  // Inbound queues per source agent
  req_item_t       req_queue           [NUM_AGENTS] [$];
  rsp_in_item_t    rsp_in_queue        [NUM_AGENTS] [$];
  dat_in_item_t    dat_in_queue        [NUM_AGENTS] [$];

  // Outbound queues per destination agent
  snp_item_t       snp_queue           [NUM_AGENTS] [$];
  rsp_out_item_t   rsp_out_queue       [NUM_AGENTS] [$];
  dat_out_item_t   dat_out_queue       [NUM_AGENTS] [$];
  dat_out_item_t   fwd_queue           [NUM_AGENTS] [$];

  // Credit returns waiting to be sent to the home
  longint unsigned snp_return_queue    [         $];
  longint unsigned rsp_out_return_queue[         $];
  longint unsigned dat_out_return_queue[         $];

  // Credits held by the agents and the fabric
  int unsigned     req_credits         [NUM_AGENTS];
  int unsigned     rsp_in_credits;
  int unsigned     dat_in_credits;

  // Home credits in use
  int unsigned     snp_used;
  int unsigned     rsp_out_used;
  int unsigned     dat_out_used;

  // Outbound credit faults set by tests
  // An extra return is pulsed beyond the credits in use, so the home must drop it. A hold keeps every
  // due return queued until it is cleared.
  int unsigned     rsp_out_extra_returns;
  int unsigned     dat_out_extra_returns;
  logic            rsp_out_hold;
  logic            dat_out_hold;

  // Per-queue last due cycle keeps each queue in order
  longint unsigned req_last            [NUM_AGENTS];
  longint unsigned rsp_in_last         [NUM_AGENTS];
  longint unsigned dat_in_last         [NUM_AGENTS];
  longint unsigned snp_last            [NUM_AGENTS];
  longint unsigned rsp_out_last        [NUM_AGENTS];
  longint unsigned dat_out_last        [NUM_AGENTS];
  longint unsigned fwd_last            [NUM_AGENTS];
  longint unsigned retry_last          [NUM_AGENTS];

  // Flits delivered ahead of one sent earlier, by channel
  int unsigned     snp_overtakes;
  int unsigned     rsp_out_overtakes;
  int unsigned     dat_out_overtakes;
  int unsigned     grant_overtakes;
  int unsigned     write_comp_overtakes;
  int unsigned     order_ack_overtakes;

  int unsigned     req_pointer;
  int unsigned     rsp_in_pointer;
  int unsigned     dat_in_pointer;

  int unsigned     errors;
  assign error_count = errors;

  function automatic longint unsigned due_after(input longint unsigned last);
    longint unsigned due;
    due = cycle + (same_cycle ? 0 : 1) + longint'($urandom_range(latency_max, 0));
    return (due < last) ? last : due;
  endfunction

  // Give a home-to-agent flit its delivery cycle, in order unless reordering is on
  function automatic longint unsigned outbound_due(inout longint unsigned last);
    if (reorder_delay_max == 0) begin
      last = due_after(last);
      return last;
    end
    return cycle + (same_cycle ? 0 : 1) + longint'($urandom_range(latency_max + reorder_delay_max, 0));
  endfunction

  // Pick the queued flit due first among those due now, or -1
  // Ties go to the flit sent first, which keeps RSPO_RETRY flits of one agent in order.
  function automatic int pick_due(input longint unsigned due[$]);
    int pick;
    pick = -1;
    foreach (due[index]) begin
      if (due[index] <= cycle && (pick < 0 || due[index] < due[pick])) pick = index;
    end
    return pick;
  endfunction

  // Count the overtakes that the agent models must accept: a grant ahead of its retry, and a write's
  // completion ahead of its order ack or its order ack ahead of its data-buffer grant
  function automatic void note_response_overtake(input rsp_out_item_t queue[$], input int pick);
    rsp_out_flit_t flit;
    flit = queue[pick].flit;
    for (int index = 0; index < pick; index++) begin
      if (flit.opcode == RSPO_CREDIT_GRANT && queue[index].flit.opcode == RSPO_RETRY) begin
        grant_overtakes++;
        break;
      end
      if (queue[index].flit.txn == flit.txn &&
          ((flit.opcode == RSPO_WRITE_COMP && queue[index].flit.opcode == RSPO_ORDER_ACK) ||
           (flit.opcode == RSPO_ORDER_ACK && queue[index].flit.opcode == RSPO_DBUF_GRANT))) begin
        if (flit.opcode == RSPO_WRITE_COMP) write_comp_overtakes++;
        else order_ack_overtakes++;
        break;
      end
    end
  endfunction

  function automatic longint unsigned return_due();
    return cycle + 1 + longint'($urandom_range(credit_delay_max, 0));
  endfunction

  function automatic void fail(input string message);
    errors++;
    $display("ERROR %0t fabric: %s", $time, message);
  endfunction

  // Pick the next source with a ready head, round-robin from a pointer
  function automatic int pick_req();
    for (int step = 0; step < NUM_AGENTS; step++) begin
      int agent;
      agent = (req_pointer + step) % NUM_AGENTS;
      if (req_queue[agent].size() != 0 && req_queue[agent][0].due <= cycle &&
          req_credits[agent] != 0) begin
        return agent;
      end
    end
    return -1;
  endfunction

  function automatic int pick_rsp_in();
    for (int step = 0; step < NUM_AGENTS; step++) begin
      int agent;
      agent = (rsp_in_pointer + step) % NUM_AGENTS;
      if (rsp_in_queue[agent].size() != 0 && rsp_in_queue[agent][0].due <= cycle) begin
        return agent;
      end
    end
    return -1;
  endfunction

  function automatic int pick_dat_in();
    for (int step = 0; step < NUM_AGENTS; step++) begin
      int agent;
      agent = (dat_in_pointer + step) % NUM_AGENTS;
      if (dat_in_queue[agent].size() != 0 && dat_in_queue[agent][0].due <= cycle) begin
        return agent;
      end
    end
    return -1;
  endfunction

  task automatic clear_all();
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      req_queue[agent].delete();
      rsp_in_queue[agent].delete();
      dat_in_queue[agent].delete();
      snp_queue[agent].delete();
      rsp_out_queue[agent].delete();
      dat_out_queue[agent].delete();
      fwd_queue[agent].delete();
      req_credits[agent] = REQ_CREDITS;
      req_last[agent] = 0;
      rsp_in_last[agent] = 0;
      dat_in_last[agent] = 0;
      snp_last[agent] = 0;
      rsp_out_last[agent] = 0;
      dat_out_last[agent] = 0;
      fwd_last[agent] = 0;
      retry_last[agent] = 0;
    end
    snp_return_queue.delete();
    rsp_out_return_queue.delete();
    dat_out_return_queue.delete();
    rsp_in_credits = RSP_IN_CREDITS;
    dat_in_credits = DAT_IN_CREDITS;
    snp_used = 0;
    rsp_out_used = 0;
    dat_out_used = 0;
    rsp_out_extra_returns = 0;
    dat_out_extra_returns = 0;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    req_pointer = 0;
    rsp_in_pointer = 0;
    dat_in_pointer = 0;
    rsp_out_hold = 1'b0;
    dat_out_hold = 1'b0;
    snp_overtakes = 0;
    rsp_out_overtakes = 0;
    dat_out_overtakes = 0;
    grant_overtakes = 0;
    write_comp_overtakes = 0;
    order_ack_overtakes = 0;
    clear_all();
  end

  // Take credit returns from the home
  function automatic void take_credits();
    if (crd_valid) begin
      if (crd_agent >= NUM_AGENTS) fail($sformatf("CRD for agent %0d", crd_agent));
      else if (req_credits[crd_agent] >= REQ_CREDITS) fail($sformatf("CRD overflow for agent %0d", crd_agent));
      else req_credits[crd_agent]++;
    end
    if (rsp_in_crd_rtn) begin
      if (rsp_in_credits >= RSP_IN_CREDITS) fail("RSP_IN credit overflow");
      else rsp_in_credits++;
    end
    if (dat_in_crd_rtn) begin
      if (dat_in_credits >= DAT_IN_CREDITS) fail("DAT_IN credit overflow");
      else dat_in_credits++;
    end
  endfunction

  // Step on the rising edge, or on the falling edge with same_cycle set
  always @(posedge clk or negedge clk) begin
    if (same_cycle ? !clk : clk) step();
  end

  task automatic step();
    cycle <= cycle + 1;
    to_agent_snp_valid <= '0;
    to_agent_rsp_valid <= '0;
    to_agent_dat_valid <= '0;
    snp_crd_rtn <= 1'b0;
    rsp_out_crd_rtn <= 1'b0;
    dat_out_crd_rtn <= 1'b0;
    req_valid <= 1'b0;
    rsp_in_valid <= 1'b0;
    dat_in_valid <= 1'b0;

    if (!rst_n) begin
      clear_all();

      // Send the armed request so that it is sampled with the first high rst_n
      if (reset_ending && post_reset_req_valid) begin
        req_valid <= 1'b1;
        req_flit  <= post_reset_req_flit;
        req_credits[post_reset_req_flit.src]--;
      end else if (poke_in_reset) begin
        // Drive junk that the home must ignore while in reset
        req_valid <= 1'b1;
        req_flit <= req_flit_t'({$urandom, $urandom, $urandom});
        rsp_in_valid <= 1'b1;
        rsp_in_flit <= rsp_in_flit_t'($urandom);
        dat_in_valid <= 1'b1;
        dat_in_flit <= dat_in_flit_t'({
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        });
      end
    end else begin
      if (!same_cycle) take_credits();

      // Queue flits from the agents
      for (int agent = 0; agent < NUM_AGENTS; agent++) begin
        if (agent_req_valid[agent]) begin
          req_last[agent] = due_after(req_last[agent]);
          if (resend_first && !agent_req_flit[agent].allow_retry) begin
            int place;
            place = 0;
            while (place < req_queue[agent].size() && !req_queue[agent][place].flit.allow_retry) place++;
            req_queue[agent].insert(place, '{due: req_last[agent], flit: agent_req_flit[agent]});
          end else begin
            req_queue[agent].push_back('{due: req_last[agent], flit: agent_req_flit[agent]});
          end
        end
        if (agent_rsp_valid[agent]) begin
          rsp_in_last[agent] = due_after(rsp_in_last[agent]);
          rsp_in_queue[agent].push_back('{due: rsp_in_last[agent], flit: agent_rsp_flit[agent]});
        end
        if (agent_dat_valid[agent]) begin
          dat_in_last[agent] = due_after(dat_in_last[agent]);
          dat_in_queue[agent].push_back('{due: dat_in_last[agent], flit: agent_dat_flit[agent]});
        end
        if (agent_fwd_valid[agent]) begin
          int destination;
          destination = int'(agent_fwd_flit[agent].dst);
          if (destination >= NUM_AGENTS) begin
            fail($sformatf("forwarded data from %0d to agent %0d", agent, destination));
          end else begin
            fwd_last[destination] = due_after(fwd_last[destination]);
            fwd_queue[destination].push_back('{due: fwd_last[destination],
                                             flit: agent_fwd_flit[agent]});
          end
        end
      end

      // Send one request to the home
      begin
        int agent;
        agent = pick_req();
        if (agent >= 0) begin
          req_valid <= 1'b1;
          req_flit  <= req_queue[agent][0].flit;
          void'(req_queue[agent].pop_front());
          req_credits[agent]--;
          req_pointer <= (agent + 1 + $urandom_range(1, 0)) % NUM_AGENTS;
        end
      end

      // Send one response and one data beat to the home
      if (rsp_in_credits != 0) begin
        int agent;
        agent = pick_rsp_in();
        if (agent >= 0) begin
          rsp_in_valid <= 1'b1;
          rsp_in_flit  <= rsp_in_queue[agent][0].flit;
          void'(rsp_in_queue[agent].pop_front());
          rsp_in_credits--;
          rsp_in_pointer <= (agent + 1) % NUM_AGENTS;
        end
      end
      if (dat_in_credits != 0) begin
        int agent;
        agent = pick_dat_in();
        if (agent >= 0) begin
          dat_in_valid <= 1'b1;
          dat_in_flit  <= dat_in_queue[agent][0].flit;
          void'(dat_in_queue[agent].pop_front());
          dat_in_credits--;
          dat_in_pointer <= (agent + 1) % NUM_AGENTS;
        end
      end
      if (same_cycle) take_credits();

      // Route outbound flits from the home
      if (snp_valid) begin
        snp_used++;
        if (snp_used > SNP_CREDITS) fail("SNP sent without a credit");
        if (snp_flit.dst >= NUM_CA) begin
          fail($sformatf("SNP to agent %0d", snp_flit.dst));
        end else begin
          snp_queue[snp_flit.dst].push_back('{due: outbound_due(snp_last[snp_flit.dst]), flit: snp_flit});
        end
        snp_return_queue.push_back(return_due());
      end
      if (rsp_out_valid) begin
        rsp_out_used++;
        if (rsp_out_used > RSP_OUT_CREDITS) fail("RSP_OUT sent without a credit");
        if (rsp_out_flit.dst >= NUM_AGENTS) begin
          fail($sformatf("RSP_OUT to agent %0d", rsp_out_flit.dst));
        end else begin
          longint unsigned due;
          due = outbound_due(rsp_out_last[rsp_out_flit.dst]);

          // Keep the retries of one agent in order
          if (rsp_out_flit.opcode == RSPO_RETRY) begin
            if (due < retry_last[rsp_out_flit.dst]) due = retry_last[rsp_out_flit.dst];
            retry_last[rsp_out_flit.dst] = due;
          end
          rsp_out_queue[rsp_out_flit.dst].push_back('{due: due, flit: rsp_out_flit});
        end
        rsp_out_return_queue.push_back(return_due());
      end
      if (dat_out_valid) begin
        dat_out_used++;
        if (dat_out_used > DAT_OUT_CREDITS) fail("DAT_OUT sent without a credit");
        if (dat_out_flit.dst >= NUM_AGENTS) begin
          fail($sformatf("DAT_OUT to agent %0d", dat_out_flit.dst));
        end else begin
          dat_out_queue[dat_out_flit.dst].push_back('{due: outbound_due(dat_out_last[dat_out_flit.dst]),
                                                    flit: dat_out_flit});
        end
        dat_out_return_queue.push_back(return_due());
      end

      // Return home credits, one pulse per channel per cycle
      if (snp_return_queue.size() != 0 && snp_return_queue[0] <= cycle) begin
        void'(snp_return_queue.pop_front());
        snp_crd_rtn <= 1'b1;
        snp_used--;
      end
      if (rsp_out_extra_returns != 0) begin
        rsp_out_extra_returns--;
        rsp_out_crd_rtn <= 1'b1;
      end else if (!rsp_out_hold && rsp_out_return_queue.size() != 0 && rsp_out_return_queue[0] <= cycle) begin
        void'(rsp_out_return_queue.pop_front());
        rsp_out_crd_rtn <= 1'b1;
        rsp_out_used--;
      end
      if (dat_out_extra_returns != 0) begin
        dat_out_extra_returns--;
        dat_out_crd_rtn <= 1'b1;
      end else if (!dat_out_hold && dat_out_return_queue.size() != 0 && dat_out_return_queue[0] <= cycle) begin
        void'(dat_out_return_queue.pop_front());
        dat_out_crd_rtn <= 1'b1;
        dat_out_used--;
      end

      // Deliver to the agents, one flit per channel per agent per cycle
      for (int agent = 0; agent < NUM_AGENTS; agent++) begin
        longint unsigned due[$];
        int pick;
        due.delete();
        foreach (snp_queue[agent][index]) due.push_back(snp_queue[agent][index].due);
        pick = pick_due(due);
        if (pick >= 0) begin
          if (pick > 0) snp_overtakes++;
          to_agent_snp_valid[agent] <= 1'b1;
          to_agent_snp_flit[agent]  <= snp_queue[agent][pick].flit;
          snp_queue[agent].delete(pick);
        end
        due.delete();
        foreach (rsp_out_queue[agent][index]) due.push_back(rsp_out_queue[agent][index].due);
        pick = pick_due(due);
        if (pick >= 0) begin
          if (pick > 0) begin
            rsp_out_overtakes++;
            note_response_overtake(rsp_out_queue[agent], pick);
          end
          to_agent_rsp_valid[agent] <= 1'b1;
          to_agent_rsp_flit[agent]  <= rsp_out_queue[agent][pick].flit;
          rsp_out_queue[agent].delete(pick);
        end

        // Home data and forwarded data share the agent's data input
        due.delete();
        foreach (dat_out_queue[agent][index]) due.push_back(dat_out_queue[agent][index].due);
        pick = pick_due(due);
        if (pick >= 0) begin
          if (pick > 0) dat_out_overtakes++;
          to_agent_dat_valid[agent] <= 1'b1;
          to_agent_dat_forwarded[agent] <= 1'b0;
          to_agent_dat_flit[agent] <= dat_out_queue[agent][pick].flit;
          dat_out_queue[agent].delete(pick);
        end else if (fwd_queue[agent].size() != 0 && fwd_queue[agent][0].due <= cycle) begin
          to_agent_dat_valid[agent] <= 1'b1;
          to_agent_dat_forwarded[agent] <= 1'b1;
          to_agent_dat_flit[agent] <= fwd_queue[agent][0].flit;
          void'(fwd_queue[agent].pop_front());
        end
      end
    end
  endtask

endmodule
