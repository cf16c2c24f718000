// Ingress unit testbench

module shn_rx_tb;
  import shn_pkg::*;

  // Size the tracker and victim ranges
  // Both are smaller than the package gives, so that every steering boundary has htid values on
  // its far side that must be dropped.
  localparam int unsigned TRACKERS = 24;
  localparam int unsigned VICTIMS = 6;
  localparam int unsigned VICTIM_BASE = NUM_TRK;
  localparam int unsigned AGE_LIMIT_MAX = 1023;

  // Error event bits, with the code each one is logged under
  localparam int unsigned EVENT_REQ_NO_CREDIT = 0;  // code 10
  localparam int unsigned EVENT_REQ_SOURCE = 1;  // code 11
  localparam int unsigned EVENT_REQ_RULE = 2;  // code 11
  localparam int unsigned EVENT_RSP_OPCODE = 3;  // code 13
  localparam int unsigned EVENT_DAT_NO_CREDIT = 4;  // code 10
  localparam int unsigned EVENT_DAT_HTID = 5;  // code 14
  localparam int unsigned EVENTS = 6;

  // Sinks of a beat
  localparam int SINK_NONE = -1;
  localparam int SINK_DBUF = 0;
  localparam int SINK_WBB = 1;

  logic clk;
  logic rst_n = 1'b0;
  cfg_t cfg;

  logic req_valid = 1'b0;
  req_flit_t req_flit = '0;
  logic crd_valid;
  logic [AGENT_W-1:0] crd_agent;
  logic rsp_in_valid = 1'b0;
  rsp_in_flit_t rsp_in_flit = '0;
  logic rsp_in_crd_rtn;
  logic dat_in_valid = 1'b0;
  dat_in_flit_t dat_in_flit = '0;
  logic dat_in_crd_rtn;
  logic [EVENTS-1:0] err_events;

  shn_req_if req ();
  shn_rspin_if rspin ();
  shn_datin_if datin ();

  logic req_ready = 1'b0;
  logic ready_dbuf = 1'b0;
  logic ready_wbb = 1'b0;
  assign req.ready = req_ready;
  assign datin.ready_dbuf = ready_dbuf;
  assign datin.ready_wbb = ready_wbb;
  assign datin.stray = 1'b0;
  assign datin.discard = 1'b0;
  assign datin.hold = 1'b0;

  shn_rx #(
      .TRACKERS(TRACKERS),
      .VICTIMS (VICTIMS)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .req_valid     (req_valid),
      .req_flit      (req_flit),
      .crd_valid     (crd_valid),
      .crd_agent     (crd_agent),
      .rsp_in_valid  (rsp_in_valid),
      .rsp_in_flit   (rsp_in_flit),
      .rsp_in_crd_rtn(rsp_in_crd_rtn),
      .dat_in_valid  (dat_in_valid),
      .dat_in_flit   (dat_in_flit),
      .dat_in_crd_rtn(dat_in_crd_rtn),
      .req           (req),
      .rspin         (rspin),
      .datin         (datin),
      .err_events    (err_events)
  );

  int unsigned errors;
  int unsigned errors_shown = 30;
  longint cycle;

  function automatic void fail(input string text);
    errors++;
    if (errors <= errors_shown) $display("ERROR %0d %s", cycle, text);
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Knobs set by the test sequence on a rising edge and read by the driver on the falling edge
  int req_percent = 0;
  int req_error_percent = 0;
  int resend_percent = 50;
  bit saturate = 1'b0;
  bit class_by_agent = 1'b0;
  int ready_percent = 100;
  int rsp_percent = 0;
  int rsp_error_percent = 0;
  int dat_percent = 0;
  int dat_error_percent = 0;
  int sink_percent = 100;
  int reset_per_million = 0;
  int reset_cycles = 0;
  bit break_next = 1'b0;
  req_flit_t req_script[$];
  dat_in_flit_t dat_script[$];
  logic [3:0] weight[2] = '{4'd1, 4'd1};
  logic [9:0] aging_limit = 10'd128;

  always_comb begin
    cfg = cfg_default();
    cfg.qos_weight[0] = weight[0];
    cfg.qos_weight[1] = weight[1];
    cfg.aging_limit = aging_limit;
  end

  // Request rules of the specification
  function automatic bit request_legal(input req_flit_t flit);
    bit from_ca;
    bit line_aligned;
    from_ca = flit.src < AGENT_W'(NUM_CA);
    line_aligned = flit.addr[LINE_OFFSET_W-1:0] == '0;
    case (flit.opcode)
      REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE, REQ_WRITE_BACK, REQ_EVICT: return from_ca && line_aligned;
      REQ_RD_ONCE, REQ_WR_FULL, REQ_WR_PARTIAL: return !from_ca && line_aligned;
      REQ_ATOMIC: begin
        if (flit.amo == AMO_CAS) return flit.addr[3:0] == '0;
        return int'(flit.amo) <= int'(AMO_CAS) && flit.addr[2:0] == '0;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit response_legal(input rsp_in_flit_t flit);
    return flit.opcode inside {RSPI_SNP_ACK, RSPI_SNP_FWD, RSPI_SNP_DATA, RSPI_COMP_ACK, RSPI_STASH_TAKE,
                               RSPI_STASH_DECLINE};
  endfunction

  function automatic int beat_sink(input dat_in_flit_t flit);
    if (int'(flit.htid) < VICTIM_BASE) return (int'(flit.htid) < TRACKERS) ? SINK_DBUF : SINK_NONE;
    return (int'(flit.htid) < VICTIM_BASE + VICTIMS) ? SINK_WBB : SINK_NONE;
  endfunction

  // Random flits
  function automatic logic [127:0] random_bits();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic int qos_of(input int agent);
    return (agent % 3 == 0) ? 1 : 0;
  endfunction

  function automatic req_flit_t legal_request(input int agent);
    req_flit_t flit;
    logic [127:0] bits;
    int choice;
    bits = random_bits();
    flit = bits[REQ_FLIT_W-1:0];
    flit.src = AGENT_W'(agent);
    flit.allow_retry = $urandom_range(1, 100) > resend_percent;
    if (class_by_agent) flit.qos = 1'(qos_of(agent));
    choice = $urandom_range(0, 5);
    if (choice == 5) begin
      flit.opcode = REQ_ATOMIC;
      flit.amo = amo_op_e'($urandom_range(0, int'(AMO_CAS)));
      flit.addr[2:0] = '0;
      if (flit.amo == AMO_CAS) flit.addr[3] = 1'b0;
    end else begin
      if (agent < NUM_CA) begin
        flit.opcode = req_op_e'(4'(int'(REQ_RD_SHARED) + $urandom_range(0, 4)));
      end else begin
        flit.opcode = req_op_e'(4'(int'(REQ_RD_ONCE) + $urandom_range(0, 2)));
      end
      flit.addr[LINE_OFFSET_W-1:0] = '0;
    end
    return flit;
  endfunction

  // Break one rule of a request
  function automatic req_flit_t broken_request(input int agent);
    req_flit_t flit;
    logic [3:0] code;
    flit = legal_request(agent);
    case ($urandom_range(0, 5))
      0: begin
        do code = 4'($urandom()); while (code inside {4'h1, 4'h2, 4'h3, 4'h4, 4'h5, 4'h8, 4'h9, 4'hA, 4'hC});
        flit.opcode = req_op_e'(code);
      end
      1: flit.opcode = (agent < NUM_CA) ? req_op_e'(4'(int'(REQ_RD_ONCE) + $urandom_range(0, 2)))
                                          : req_op_e'(4'(int'(REQ_RD_SHARED) + $urandom_range(0, 4)));
      2: begin
        flit.opcode = (agent < NUM_CA) ? REQ_RD_UNIQUE : REQ_WR_PARTIAL;
        flit.addr[LINE_OFFSET_W-1:0] = 6'(1 << $urandom_range(0, LINE_OFFSET_W - 1));
      end
      3: begin
        flit.opcode = REQ_ATOMIC;
        flit.amo = amo_op_e'(3'd7);
        flit.addr[2:0] = '0;
      end
      4: begin
        flit.opcode = REQ_ATOMIC;
        flit.amo = amo_op_e'($urandom_range(0, int'(AMO_SWAP)));
        flit.addr[2:0] = 3'(1 << $urandom_range(0, 2));
      end
      default: begin
        flit.opcode = REQ_ATOMIC;
        flit.amo = AMO_CAS;
        flit.addr[3:0] = 4'b1000;
      end
    endcase
    return flit;
  endfunction

  function automatic rsp_in_flit_t random_response(input bit legal);
    rsp_in_flit_t flit;
    logic [127:0] bits;
    bits = random_bits();
    flit = bits[RSP_IN_FLIT_W-1:0];
    flit.opcode = rsp_in_op_e'(3'(legal ? $urandom_range(1, 6) : 7 * $urandom_range(0, 1)));
    return flit;
  endfunction

  function automatic dat_in_flit_t random_beat(input bit legal);
    dat_in_flit_t flit;
    logic [383:0] bits;
    bits = {random_bits(), random_bits(), random_bits()};
    flit = bits[DAT_IN_FLIT_W-1:0];
    if (legal) begin
      flit.htid = ($urandom_range(0, 3) == 0) ? HTID_W'(VICTIM_BASE + $urandom_range(0, VICTIMS - 1))
                                               : HTID_W'($urandom_range(0, TRACKERS - 1));
    end else begin
      case ($urandom_range(0, 3))
        0: flit.htid = HTID_W'(TRACKERS);
        1: flit.htid = HTID_W'(VICTIM_BASE + VICTIMS);
        2: flit.htid = HTID_W'($urandom_range(TRACKERS, VICTIM_BASE - 1));
        default: flit.htid = HTID_W'($urandom_range(VICTIM_BASE + VICTIMS, 255));
      endcase
    end
    return flit;
  endfunction

  // Reference model state
  req_flit_t waiting[NUM_AGENTS][$];
  longint arrived[NUM_AGENTS][$];
  longint head_start[NUM_AGENTS];
  bit head_replaced[NUM_AGENTS];
  int agent_credits[NUM_AGENTS];
  int drop_owed[NUM_AGENTS];
  int others_picked[NUM_AGENTS];
  logic [NUM_AGENTS-1:0] class_seen[NUM_AGENTS];
  logic [NUM_AGENTS-1:0] aged_seen[NUM_AGENTS];
  dat_in_flit_t beats[$];
  int dat_pool;
  int rsp_pool;
  logic [EVENTS-1:0] events_due;

  // Heads seen in the previous cycle, where the next pick is judged
  bit snap_head[NUM_AGENTS];
  int snap_index[NUM_AGENTS];
  req_flit_t snap_flit[NUM_AGENTS];
  longint snap_age[NUM_AGENTS];
  int snap_class[NUM_AGENTS];

  // Picks in order, for the directed tests
  typedef struct {
    req_flit_t flit;
    bit aged;
    int aged_heads;
  } pick_t;
  pick_t picks[$];

  // Previous cycle
  bit last_reset = 1'b1;
  bit last_load;
  bit last_out_valid;
  req_flit_t last_out_flit;
  bit last_rsp_valid;
  rsp_in_flit_t last_rsp_flit;
  bit last_beat_valid;
  bit last_beat_taken;
  dat_in_flit_t last_beat_flit;

  // Weighted round-robin runs of contested picks
  int run_class = -1;
  int run_length;
  bit run_first;

  // Counts of what the run exercised
  int picks_checked;
  int aged_picks;
  int resent_passed_picks;
  int heads_replaced;
  int replaced_aged_picks;
  int runs_checked;
  int class_rounds_checked;
  int req_no_credit_sent;
  int req_source_sent;
  int req_rule_sent;
  int drop_credits_returned;
  int rsp_error_sent;
  int rsp_passed;
  int dat_no_credit_sent;
  int beats_discarded;
  int beats_passed;
  int wbb_beats_passed;
  int resets_in_traffic;
  int first_cycle_flits;
  int buffers_full_seen;
  int dat_full_seen;
  int req_held_cycles;
  int beat_held_cycles;
  int first_cycle_after_reset;
  int resets_with_credit_owed;

  function automatic void clear_model();
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      waiting[agent].delete();
      arrived[agent].delete();
      agent_credits[agent] = REQ_CREDITS;
      drop_owed[agent] = 0;
      others_picked[agent] = 0;
      class_seen[agent] = '0;
      aged_seen[agent] = '0;
      snap_head[agent] = 1'b0;
    end
    beats.delete();
    dat_pool = DAT_IN_CREDITS;
    rsp_pool = RSP_IN_CREDITS;
    events_due = '0;
    last_load = 1'b1;
    last_out_valid = 1'b0;
    last_rsp_valid = 1'b0;
    last_beat_valid = 1'b0;
    last_beat_taken = 1'b0;
    run_class = -1;
  endfunction

  function automatic bit model_idle();
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      if (waiting[agent].size() != 0 || agent_credits[agent] != REQ_CREDITS || drop_owed[agent] != 0) return 1'b0;
    end
    return beats.size() == 0 && dat_pool == DAT_IN_CREDITS && rsp_pool == RSP_IN_CREDITS && !last_out_valid;
  endfunction

  // Start a head's wait
  function automatic void start_head(input int agent, input longint start);
    head_start[agent] = start;
    head_replaced[agent] = 1'b0;
    others_picked[agent] = 0;
    class_seen[agent] = '0;
    aged_seen[agent] = '0;
  endfunction

  // Find the head among an agent's waiting requests
  // The oldest resent request goes first, and fresh requests keep their arrival order.
  function automatic int head_of(input int agent);
    foreach (waiting[agent][index]) if (!waiting[agent][index].allow_retry) return index;
    return 0;
  endfunction

  // End a stretch of contested picks
  function automatic void end_run();
    run_class = -1;
  endfunction

  // Count a contested pick into the class runs
  // Every run but the first and last of a stretch must use exactly its class weight.
  function automatic void count_run(input int pick_class);
    int limit;
    limit = int'(weight[pick_class]);
    if (run_class < 0) begin
      run_class = pick_class;
      run_length = 1;
      run_first = 1'b1;
    end else if (pick_class == run_class) begin
      run_length++;
      if (run_length > limit) begin
        fail($sformatf("class %0d picked %0d times in a row while both classes waited, weight %0d",
                       pick_class, run_length, limit));
      end
    end else begin
      if (!run_first) begin
        runs_checked++;
        if (run_length != int'(weight[run_class])) begin
          fail($sformatf("class %0d run of %0d picks while both classes waited, weight %0d", run_class,
                         run_length, weight[run_class]));
        end
      end
      run_class = pick_class;
      run_length = 1;
      run_first = 1'b0;
    end
  endfunction

  // Judge the pick of the previous cycle against the heads seen then
  function automatic void judge_pick(input int agent, input req_flit_t flit);
    bit aged_any;
    bit class_present[2];
    int limit;
    int pick_class;
    limit = int'(aging_limit);
    aged_any = 1'b0;
    class_present = '{1'b0, 1'b0};
    for (int other = 0; other < NUM_AGENTS; other++) begin
      if (snap_head[other]) begin
        if (snap_age[other] >= limit) aged_any = 1'b1;
        class_present[snap_class[other]] = 1'b1;
      end
    end
    picks_checked++;
    pick_class = snap_class[agent];
    begin
      pick_t pick;
      pick.flit = flit;
      pick.aged = snap_age[agent] >= limit;
      pick.aged_heads = 0;
      for (int other = 0; other < NUM_AGENTS; other++) begin
        if (snap_head[other] && snap_age[other] >= limit) pick.aged_heads++;
      end
      picks.push_back(pick);
      if (snap_index[agent] != 0) resent_passed_picks++;
      if (head_replaced[agent] && pick.aged) replaced_aged_picks++;
    end

    // Pick aged heads first, by round-robin among them
    if (aged_any) begin
      if (snap_age[agent] < limit) begin
        fail($sformatf("agent %0d picked at age %0d while an aged head waited", agent, snap_age[agent]));
      end
      aged_picks++;
      end_run();
      for (int other = 0; other < NUM_AGENTS; other++) begin
        if (other != agent && snap_head[other] && snap_age[other] >= limit) begin
          if (aged_seen[other][agent]) begin
            fail($sformatf("aged agent %0d picked twice while aged agent %0d waited", agent, other));
          end
          aged_seen[other][agent] = 1'b1;
        end
      end
    end else begin
      // Rotate among the agents of one class
      for (int other = 0; other < NUM_AGENTS; other++) begin
        if (other != agent && snap_head[other] && snap_class[other] == pick_class) begin
          class_rounds_checked++;
          if (class_seen[other][agent]) begin
            fail($sformatf("agent %0d of class %0d picked twice while agent %0d of its class waited", agent,
                           pick_class, other));
          end
          class_seen[other][agent] = 1'b1;
        end
      end
      if (class_present[0] && class_present[1]) count_run(pick_class);
      else end_run();
    end

    // Bound the picks of other agents during each wait
    for (int other = 0; other < NUM_AGENTS; other++) begin
      if (other != agent && snap_head[other]) begin
        others_picked[other]++;
        if (others_picked[other] > limit + NUM_AGENTS - 1) begin
          fail($sformatf("agent %0d waited through %0d picks of others, aging limit %0d", other,
                         others_picked[other], limit));
        end
      end
    end
  endfunction

  // Check the outputs of this cycle
  function automatic void check_outputs();
    bit new_flit;
    bit discarded;
    int sink;

    // Reset empties everything
    if (last_reset) begin
      if (crd_valid || rsp_in_crd_rtn || dat_in_crd_rtn || req.valid || rspin.valid || datin.valid
          || err_events != '0) begin
        fail("output or credit return active after a reset cycle");
      end
      clear_model();
      return;
    end

    // Hold the stalled request
    if (last_out_valid && !last_load) begin
      req_held_cycles++;
      if (!req.valid || req.flit != last_out_flit) fail("request changed while the pipeline input stalled");
    end

    // Judge a new request and its credit
    new_flit = req.valid && last_load;
    if (new_flit) begin
      int agent;
      req_flit_t want;
      agent = int'(req.flit.src);
      if (agent >= NUM_AGENTS || waiting[agent].size() == 0) begin
        fail($sformatf("request from agent %0d with nothing buffered: %h", agent, req.flit));
      end else if (!snap_head[agent]) begin
        fail($sformatf("agent %0d request picked in the cycle it arrived", agent));
        void'(waiting[agent].pop_front());
        void'(arrived[agent].pop_front());
      end else begin
        int taken;
        want = waiting[agent][snap_index[agent]];
        taken = snap_index[agent];
        if (req.flit != want) begin
          // Follow the request that left, so that one misorder is reported once
          foreach (waiting[agent][index]) if (waiting[agent][index] == req.flit) taken = index;
          if (taken == snap_index[agent]) begin
            fail($sformatf("request %h, expected %h", req.flit, want));
          end else if (arrived[agent][taken] == cycle - 1) begin
            fail($sformatf("agent %0d request %h picked in the cycle it arrived, expected head %h", agent,
                           req.flit, want));
          end else begin
            fail($sformatf("agent %0d picked its request %0d (allow_retry %0d), expected request %0d (allow_retry %0d)",
                           agent, taken, req.flit.allow_retry, snap_index[agent], want.allow_retry));
          end
        end
        judge_pick(agent, req.flit);
        waiting[agent].delete(taken);
        arrived[agent].delete(taken);
        if (waiting[agent].size() != 0) start_head(agent, cycle);
        if (!crd_valid || int'(crd_agent) != agent) begin
          fail($sformatf("no credit pulse for agent %0d one cycle after its pick", agent));
        end
      end
    end else begin
      bit heads;
      heads = 1'b0;
      for (int agent = 0; agent < NUM_AGENTS; agent++) heads |= snap_head[agent];
      if (last_load && heads) fail("no request picked while heads waited and the pipeline input was free");
      if (crd_valid) begin
        if (int'(crd_agent) >= NUM_AGENTS || drop_owed[crd_agent] == 0) begin
          fail($sformatf("credit pulse for agent %0d that is owed no dropped credit", crd_agent));
        end else begin
          drop_owed[crd_agent]--;
          drop_credits_returned++;
        end
      end
    end
    // Count a returned credit at once
    // A sender may use a credit in the cycle of its return pulse, so the count rises before this
    // cycle's flit is driven.
    if (crd_valid && int'(crd_agent) < NUM_AGENTS) begin
      agent_credits[crd_agent]++;
      if (agent_credits[crd_agent] > REQ_CREDITS) fail($sformatf("agent %0d given a credit too many", crd_agent));
    end

    // Pass each response on and return its credit
    if (rsp_in_crd_rtn != last_rsp_valid) fail("RSP_IN credit return not one cycle after the flit");
    if (rsp_in_crd_rtn) rsp_pool++;
    if (rspin.valid != (last_rsp_valid && response_legal(last_rsp_flit))) begin
      fail($sformatf("response broadcast %0d for a flit %0d with opcode %0d", rspin.valid, last_rsp_valid,
                     last_rsp_flit.opcode));
    end
    if (rspin.valid) begin
      rsp_passed++;
      if (rspin.flit != last_rsp_flit) fail($sformatf("response %h, expected %h", rspin.flit, last_rsp_flit));
    end

    // Take the beat dropped in the last cycle off the buffer model
    discarded = err_events[EVENT_DAT_HTID];
    if (discarded) begin
      if (beats.size() == 0 || beat_sink(beats[0]) != SINK_NONE) begin
        fail("beat dropped that names a tracker or victim, or none buffered");
      end else begin
        if (last_beat_flit != beats[0]) fail($sformatf("dropped beat %h, expected %h", last_beat_flit, beats[0]));
        void'(beats.pop_front());
        beats_discarded++;
      end
    end

    // Return a beat credit for each beat that left
    if (dat_in_crd_rtn != (last_beat_taken || discarded)) begin
      fail($sformatf("DAT_IN credit return %0d after a beat taken %0d or dropped %0d", dat_in_crd_rtn,
                     last_beat_taken, discarded));
    end
    if (dat_in_crd_rtn) dat_pool++;

    // Hold the stalled beat and show the oldest one
    if (last_beat_valid && !last_beat_taken) begin
      beat_held_cycles++;
      if (!datin.valid || datin.flit != last_beat_flit) fail("beat changed while its sink stalled");
    end
    if (datin.valid) begin
      sink = (beats.size() != 0) ? beat_sink(beats[0]) : SINK_NONE;
      if (beats.size() == 0) fail($sformatf("beat %h with nothing buffered", datin.flit));
      else if (datin.flit != beats[0]) fail($sformatf("beat %h, expected %h", datin.flit, beats[0]));
      else if (sink == SINK_NONE) fail("beat that names no tracker or victim offered to the sinks");
    end

    // Report each event one cycle after its flit
    if (err_events[EVENT_DAT_HTID-1:0] != events_due[EVENT_DAT_HTID-1:0]) begin
      fail($sformatf("error events %b, expected %b", err_events[EVENT_DAT_HTID-1:0],
                     events_due[EVENT_DAT_HTID-1:0]));
    end
  endfunction

  // Record the heads of this cycle for the pick judged in the next
  // A resent request that takes the place of a waiting head keeps the age, and a head that changes
  // class starts its round-robin checks afresh.
  function automatic void snapshot_heads();
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      bit had_head;
      int last_class;
      req_flit_t last_flit;
      had_head = snap_head[agent] && head_start[agent] < cycle;
      last_class = snap_class[agent];
      last_flit = snap_flit[agent];
      snap_head[agent] = waiting[agent].size() != 0 && head_start[agent] <= cycle;
      snap_index[agent] = snap_head[agent] ? head_of(agent) : 0;
      snap_flit[agent] = snap_head[agent] ? waiting[agent][snap_index[agent]] : '0;
      snap_age[agent] = cycle - head_start[agent];
      snap_class[agent] = snap_head[agent] ? int'(snap_flit[agent].qos) : 0;
      if (snap_head[agent] && had_head && snap_flit[agent] != last_flit) begin
        heads_replaced++;
        head_replaced[agent] = 1'b1;
        if (snap_class[agent] != last_class) class_seen[agent] = '0;
      end
    end
  endfunction

  // Send one request and work out its fate
  function automatic void send_request(input req_flit_t flit);
    int agent;
    agent = int'(flit.src);
    req_valid = 1'b1;
    req_flit = flit;
    if (agent >= NUM_AGENTS) begin
      events_due[EVENT_REQ_SOURCE] = 1'b1;
      req_source_sent++;
    end else if (agent_credits[agent] == 0) begin
      events_due[EVENT_REQ_NO_CREDIT] = 1'b1;
      req_no_credit_sent++;
    end else begin
      agent_credits[agent]--;
      if (!request_legal(flit)) begin
        events_due[EVENT_REQ_RULE] = 1'b1;
        drop_owed[agent]++;
        req_rule_sent++;
      end else begin
        if (waiting[agent].size() == 0) start_head(agent, cycle + 1);
        waiting[agent].push_back(flit);
        arrived[agent].push_back(cycle);
        if (waiting[agent].size() == REQ_CREDITS) buffers_full_seen++;
      end
    end
  endfunction

  function automatic int agent_with_credit();
    int agents[$];
    for (int agent = 0; agent < NUM_AGENTS; agent++) if (agent_credits[agent] != 0) agents.push_back(agent);
    if (agents.size() == 0) return -1;
    return agents[$urandom_range(0, agents.size() - 1)];
  endfunction

  function automatic int agent_without_credit();
    int agents[$];
    for (int agent = 0; agent < NUM_AGENTS; agent++) if (agent_credits[agent] == 0) agents.push_back(agent);
    if (agents.size() == 0) return -1;
    return agents[$urandom_range(0, agents.size() - 1)];
  endfunction

  // Drive the request channel
  function automatic void drive_request(input bit first_cycle);
    int agent;
    agent = agent_with_credit();
    if (break_next && !first_cycle && agent >= 0) begin
      send_request(broken_request(agent));
      break_next = 1'b0;
    end else if (req_script.size() != 0) begin
      send_request(req_script.pop_front());
    end else if (first_cycle || saturate || $urandom_range(1, 100) <= req_percent) begin
      if (!first_cycle && $urandom_range(1, 100) <= req_error_percent) begin
        case ($urandom_range(0, 2))
          0: send_request(legal_request(NUM_AGENTS + $urandom_range(0, (1 << AGENT_W) - NUM_AGENTS - 1)));
          1: begin
            agent = agent_without_credit();
            if (agent >= 0) send_request(($urandom_range(0, 1) == 0) ? legal_request(agent) : broken_request(agent));
          end
          default: begin
            agent = agent_with_credit();
            if (agent >= 0) send_request(broken_request(agent));
          end
        endcase
      end else begin
        agent = agent_with_credit();
        if (agent >= 0) begin
          send_request(legal_request(agent));
          if (first_cycle) first_cycle_flits++;
        end
      end
    end
  endfunction

  // Drive the response channel
  function automatic void drive_response(input bit first_cycle);
    bit legal;
    if (rsp_pool == 0 || !(first_cycle || $urandom_range(1, 100) <= rsp_percent)) return;
    legal = first_cycle || $urandom_range(1, 100) > rsp_error_percent;
    rsp_in_valid = 1'b1;
    rsp_in_flit = random_response(legal);
    rsp_pool--;
    if (!legal) begin
      events_due[EVENT_RSP_OPCODE] = 1'b1;
      rsp_error_sent++;
    end
  endfunction

  // Drive the data channel
  function automatic void drive_beat(input bit first_cycle);
    dat_in_flit_t flit;
    if (dat_pool == 0) begin
      dat_full_seen++;
      if (!first_cycle && $urandom_range(1, 100) <= dat_error_percent) begin
        dat_in_valid = 1'b1;
        dat_in_flit = random_beat($urandom_range(0, 1));
        events_due[EVENT_DAT_NO_CREDIT] = 1'b1;
        dat_no_credit_sent++;
      end
      return;
    end
    if (dat_script.size() != 0) begin
      flit = dat_script.pop_front();
    end else if (first_cycle || $urandom_range(1, 100) <= dat_percent) begin
      flit = random_beat(first_cycle || $urandom_range(1, 100) > dat_error_percent);
    end else begin
      return;
    end
    dat_in_valid = 1'b1;
    dat_in_flit = flit;
    dat_pool--;
    beats.push_back(flit);
  endfunction

  // Drive junk while in reset
  function automatic void drive_junk();
    req_valid = $urandom_range(0, 1);
    req_flit = legal_request($urandom_range(0, NUM_AGENTS - 1));
    rsp_in_valid = $urandom_range(0, 1);
    rsp_in_flit = random_response(1'b1);
    dat_in_valid = $urandom_range(0, 1);
    dat_in_flit = random_beat(1'b1);
  endfunction

  // Check this cycle's outputs, then drive this cycle's inputs
  function automatic void step();
    bit first_cycle;
    bit in_traffic;
    int sink;
    check_outputs();
    snapshot_heads();
    first_cycle = last_reset;

    // Reset on request or at random in mid-traffic
    if (reset_cycles == 0 && reset_per_million != 0 && $urandom_range(1, 1000000) <= reset_per_million) begin
      reset_cycles = $urandom_range(1, 4);
    end
    if (reset_cycles != 0) begin
      in_traffic = !model_idle();
      if (in_traffic && rst_n) resets_in_traffic++;
      for (int agent = 0; agent < NUM_AGENTS; agent++) begin
        if (rst_n && drop_owed[agent] != 0) begin
          resets_with_credit_owed++;
          break;
        end
      end
      rst_n = 1'b0;
      reset_cycles--;
      drive_junk();
      req_ready = $urandom_range(0, 1);
      ready_dbuf = $urandom_range(0, 1);
      ready_wbb = $urandom_range(0, 1);
      events_due = '0;
      last_reset = 1'b1;
      last_out_valid = req.valid;
      last_load = 1'b1;
      last_beat_valid = 1'b0;
      last_beat_taken = 1'b0;
      last_rsp_valid = 1'b0;
      cycle++;
      return;
    end
    rst_n = 1'b1;
    if (first_cycle) first_cycle_after_reset++;

    // Inputs of this cycle
    events_due = '0;
    req_valid = 1'b0;
    rsp_in_valid = 1'b0;
    dat_in_valid = 1'b0;
    drive_request(first_cycle);
    drive_response(first_cycle);
    drive_beat(first_cycle);
    req_ready = $urandom_range(1, 100) <= ready_percent;
    ready_dbuf = $urandom_range(1, 100) <= sink_percent;
    ready_wbb = $urandom_range(1, 100) <= sink_percent;

    // Remember this cycle for the next
    last_reset = 1'b0;
    last_out_valid = req.valid;
    last_out_flit = req.flit;
    last_load = !req.valid || req_ready;
    last_rsp_valid = rsp_in_valid;
    last_rsp_flit = rsp_in_flit;
    last_beat_valid = datin.valid;
    last_beat_flit = datin.flit;
    sink = beat_sink(datin.flit);
    last_beat_taken = datin.valid && ((sink == SINK_DBUF && ready_dbuf) || (sink == SINK_WBB && ready_wbb));
    if (last_beat_taken && beats.size() != 0 && datin.flit == beats[0]) begin
      void'(beats.pop_front());
      beats_passed++;
      if (sink == SINK_WBB) wbb_beats_passed++;
    end
    cycle++;
  endfunction

  always @(negedge clk) step();

  // Test sequence

  task automatic quiet();
    req_percent = 0;
    req_error_percent = 0;
    saturate = 1'b0;
    rsp_percent = 0;
    rsp_error_percent = 0;
    dat_percent = 0;
    dat_error_percent = 0;
    reset_per_million = 0;
  endtask

  // Stop sending and wait until every flit has left and every credit is back
  task automatic drain(input string what);
    int waited;
    quiet();
    ready_percent = 100;
    sink_percent = 100;
    waited = 0;
    while (req_script.size() != 0 || dat_script.size() != 0 || reset_cycles != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    while (!model_idle() && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    if (!model_idle()) begin
      fail($sformatf("%s: not drained, %0d beats buffered, dat pool %0d", what, beats.size(), dat_pool));
      for (int agent = 0; agent < NUM_AGENTS; agent++) begin
        if (waiting[agent].size() != 0 || agent_credits[agent] != REQ_CREDITS || drop_owed[agent] != 0) begin
          fail($sformatf("%s: agent %0d has %0d waiting, %0d credits, %0d dropped credits owed", what, agent,
                         waiting[agent].size(), agent_credits[agent], drop_owed[agent]));
        end
      end
    end
    $display("  %s drained at cycle %0d", what, cycle);
  endtask

  task automatic pulse_reset(input int cycles);
    reset_cycles = cycles;
    while (reset_cycles != 0) @(posedge clk);
  endtask

  // Fill every request buffer, then overflow a few agents and send from no agent
  task automatic test_request_credits();
    $display("request credits and full buffers");
    ready_percent = 0;
    for (int round = 0; round < REQ_CREDITS; round++) begin
      for (int agent = 0; agent < NUM_AGENTS; agent++) req_script.push_back(legal_request(agent));
    end
    req_script.push_back(legal_request(0));
    req_script.push_back(broken_request(NUM_CA - 1));
    req_script.push_back(legal_request(NUM_AGENTS - 1));
    req_script.push_back(legal_request(NUM_AGENTS));
    req_script.push_back(legal_request((1 << AGENT_W) - 1));
    while (req_script.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    ready_percent = 50;
    drain("full request buffers");

    // Drop a broken request of each kind with its credit returned
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      req_script.push_back(broken_request(agent));
      req_script.push_back(legal_request(agent));
      req_script.push_back(broken_request(agent));
    end
    drain("broken requests");
  endtask

  // Build a request fresh or resent on a credit grant
  function automatic req_flit_t request_of(input int agent, input bit resent, input int tag);
    req_flit_t flit;
    flit = legal_request(agent);
    flit.allow_retry = !resent;
    flit.txn = TXN_W'(tag);
    return flit;
  endfunction

  // Compare the picks of one agent with the order given
  function automatic void check_order(input string what, input int agent, input req_flit_t order[$]);
    req_flit_t seen[$];
    foreach (picks[index]) if (int'(picks[index].flit.src) == agent) seen.push_back(picks[index].flit);
    if (seen.size() != order.size()) begin
      fail($sformatf("%s: agent %0d had %0d picks, expected %0d", what, agent, seen.size(), order.size()));
      return;
    end
    foreach (order[index]) begin
      if (seen[index] != order[index]) begin
        fail($sformatf("%s: pick %0d of agent %0d is txn %0d allow_retry %0d, expected txn %0d allow_retry %0d",
                       what, index, agent, seen[index].txn, seen[index].allow_retry, order[index].txn,
                       order[index].allow_retry));
      end
    end
  endfunction

  // Hold the pipeline input with one request, queue the given ones behind it, then release
  task automatic hold_and_release(input int holder, input req_flit_t queued[$]);
    req_flit_t first;
    ready_percent = 0;
    picks.delete();
    first = request_of(holder, 1'b0, 200);
    req_script.push_back(first);
    foreach (queued[index]) req_script.push_back(queued[index]);
    while (req_script.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!req.valid || req.flit != first || picks.size() != 1) begin
      fail($sformatf("pipeline input not held by agent %0d, %0d picks", holder, picks.size()));
    end
    ready_percent = 100;
    drain("held requests");
  endtask

  // Pick resent requests of an agent before its fresh ones, and keep its age across them
  task automatic test_resend_order();
    req_flit_t queued[$];
    req_flit_t order[$];
    int unsigned errors_before;
    localparam int unsigned AGENT = 2;
    localparam int unsigned HOLDER = 7;
    localparam int unsigned SHORT_LIMIT = 12;
    $display("resent requests ahead of fresh ones");
    quiet();
    aging_limit = 10'(AGE_LIMIT_MAX);

    // Send one resend behind three fresh requests
    queued = '{request_of(AGENT, 1'b0, 1), request_of(AGENT, 1'b0, 2), request_of(AGENT, 1'b0, 3),
               request_of(AGENT, 1'b1, 4)};
    order = '{queued[3], queued[0], queued[1], queued[2]};
    errors_before = errors;
    hold_and_release(HOLDER, queued);
    check_order("one resend", AGENT, order);
    $display("  one resend behind three fresh requests: %0d errors", errors - errors_before);

    // Send two resends among fresh requests
    queued = '{request_of(AGENT, 1'b0, 5), request_of(AGENT, 1'b1, 6), request_of(AGENT, 1'b0, 7),
               request_of(AGENT, 1'b1, 8)};
    order = '{queued[1], queued[3], queued[0], queued[2]};
    errors_before = errors;
    hold_and_release(HOLDER, queued);
    check_order("two resends", AGENT, order);
    $display("  two resends among fresh requests: %0d errors", errors - errors_before);

    // Age one agent past the limit, then give it a resend while younger heads of others wait
    // Only the age kept across the new head makes this agent the sole aged one, so it must be
    // picked before every other.
    aging_limit = 10'(SHORT_LIMIT);
    for (int trial = 0; trial < 3; trial++) begin
      int aged_agent;
      int holder;
      req_flit_t first;
      req_flit_t resend;
      errors_before = errors;
      aged_agent = 4 * trial + 1;
      holder = NUM_AGENTS - 1 - trial;
      ready_percent = 0;
      picks.delete();
      first = request_of(holder, 1'b0, 200);
      req_script.push_back(first);
      order = '{request_of(aged_agent, 1'b0, 10), request_of(aged_agent, 1'b0, 11)};
      foreach (order[index]) req_script.push_back(order[index]);
      while (req_script.size() != 0) @(posedge clk);
      repeat (2 * SHORT_LIMIT) @(posedge clk);
      for (int young = 0; young < NUM_AGENTS && req_script.size() < 8; young++) begin
        if (young != aged_agent && young != holder) req_script.push_back(request_of(young, 1'b0, 20));
      end
      resend = request_of(aged_agent, 1'b1, 12);
      req_script.push_back(resend);
      while (req_script.size() != 0) @(posedge clk);
      ready_percent = 100;
      drain("aged resend");
      if (picks.size() < 2 || picks[0].flit != first) begin
        fail($sformatf("aged resend trial %0d: pipeline input not held", trial));
      end else begin
        if (picks[1].flit != resend) begin
          fail($sformatf("aged resend trial %0d: first pick agent %0d txn %0d, expected the resend of aged agent %0d",
                         trial, picks[1].flit.src, picks[1].flit.txn, aged_agent));
        end
        if (!picks[1].aged || picks[1].aged_heads != 1) begin
          fail($sformatf("aged resend trial %0d: first pick aged %0d with %0d aged heads, expected the only aged one",
                         trial, picks[1].aged, picks[1].aged_heads));
        end
      end
      order.push_front(resend);
      check_order("aged resend", aged_agent, order);
      $display("  aged resend of agent %0d: %0d errors", aged_agent, errors - errors_before);
    end
    aging_limit = 10'(AGE_LIMIT_MAX);
  endtask

  // Fill the beat buffer with the sinks stalled, then overflow it
  task automatic test_beat_buffer();
    $display("beat buffer full, stalled sinks and dropped beats");
    sink_percent = 0;
    for (int beat = 0; beat < DAT_IN_CREDITS; beat++) dat_script.push_back(random_beat(beat % 5 != 4));
    while (dat_script.size() != 0) @(posedge clk);
    dat_error_percent = 100;
    repeat (3) @(posedge clk);
    dat_error_percent = 0;
    repeat (10) @(posedge clk);
    sink_percent = 30;
    drain("full beat buffer");
  endtask

  // Stream beats back to back into ready sinks
  task automatic test_beat_rate();
    longint start;
    int passed_before;
    localparam int unsigned STREAM_BEATS = 120;
    $display("beat stream at one beat per cycle");
    sink_percent = 100;
    passed_before = beats_passed;
    for (int beat = 0; beat < STREAM_BEATS; beat++) dat_script.push_back(random_beat(1'b1));
    @(posedge clk);
    start = cycle;
    while (beats_passed - passed_before < STREAM_BEATS && cycle - start < 4 * STREAM_BEATS) @(posedge clk);
    $display("  %0d beats passed in %0d cycles", beats_passed - passed_before, cycle - start);
    if (cycle - start > STREAM_BEATS + DAT_IN_CREDITS) begin
      fail($sformatf("%0d beats took %0d cycles with every sink ready", STREAM_BEATS, cycle - start));
    end
    drain("beat stream");
  endtask

  // Fill every buffer, then keep it full with fixed classes
  // A request is sent for each one picked, so every buffer stays nearly full while the input
  // takes one a cycle.
  task automatic test_weights(input int weight0, input int weight1, input int limit, input int ready,
                              input int cycles);
    $display("weights %0d and %0d, aging limit %0d, ready %0d%%", weight0, weight1, limit, ready);
    weight[0] = 4'(weight0);
    weight[1] = 4'(weight1);
    aging_limit = 10'(limit);
    class_by_agent = 1'b1;
    saturate = 1'b1;
    ready_percent = 0;
    while (agent_with_credit() >= 0) @(posedge clk);
    ready_percent = ready;
    repeat (cycles) @(posedge clk);
    drain("weighted traffic");
    class_by_agent = 1'b0;
  endtask

  // Reset with every buffer full, then send on every channel in the first cycle after it
  task automatic test_reset_full(input int cycles);
    $display("reset of %0d cycles with full buffers", cycles);
    ready_percent = 0;
    sink_percent = 0;
    saturate = 1'b1;
    dat_percent = 100;
    rsp_percent = 100;
    repeat (120) @(posedge clk);
    pulse_reset(cycles);
    saturate = 1'b0;
    dat_percent = 0;
    rsp_percent = 0;
    repeat (30) @(posedge clk);
    drain("reset with full buffers");
  endtask

  // Reset while a dropped request's credit is owed
  // With every buffer full and the input taking a request each cycle, the credit waits for a
  // cycle without a pick, so the reset finds it owed.
  task automatic test_reset_owed();
    $display("reset with a dropped request's credit owed");
    saturate = 1'b1;
    ready_percent = 0;
    while (agent_with_credit() >= 0) @(posedge clk);
    ready_percent = 100;
    repeat (50) @(posedge clk);
    break_next = 1'b1;
    while (break_next) @(posedge clk);
    repeat (3) @(posedge clk);
    pulse_reset(2);
    repeat (50) @(posedge clk);
    drain("reset with a credit owed");
  endtask

  // Random traffic with random knobs
  task automatic test_random(input int phase, input int cycles);
    weight[0] = 4'($urandom_range(1, 15));
    weight[1] = 4'($urandom_range(1, 15));
    case ($urandom_range(0, 3))
      0: aging_limit = 10'($urandom_range(0, 8));
      1: aging_limit = 10'($urandom_range(9, 100));
      2: aging_limit = 10'($urandom_range(101, AGE_LIMIT_MAX));
      default: aging_limit = 10'(AGE_LIMIT_MAX);
    endcase
    class_by_agent = $urandom_range(0, 1);
    saturate = $urandom_range(0, 3) == 0;
    req_percent = $urandom_range(10, 100);
    req_error_percent = $urandom_range(0, 15);
    case ($urandom_range(0, 7))
      0: resend_percent = 0;
      1: resend_percent = 100;
      default: resend_percent = $urandom_range(10, 90);
    endcase
    ready_percent = $urandom_range(20, 100);
    rsp_percent = $urandom_range(0, 100);
    rsp_error_percent = $urandom_range(0, 20);
    dat_percent = $urandom_range(0, 100);
    dat_error_percent = $urandom_range(0, 20);
    sink_percent = $urandom_range(10, 100);
    reset_per_million = ($urandom_range(0, 1) == 0) ? 0 : 1000;
    $display("random phase %0d: weights %0d %0d, aging limit %0d, requests %0d%%, resent %0d%%, ready %0d%%, %s",
             phase, weight[0], weight[1], aging_limit, req_percent, resend_percent, ready_percent,
             $sformatf("beats %0d%%", dat_percent));
    repeat (cycles) @(posedge clk);
    drain($sformatf("random phase %0d", phase));
    class_by_agent = 1'b0;
    resend_percent = 50;
  endtask

  // Watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("FAIL shn_rx unit test: watchdog expired at cycle %0d", cycle);
    $finish;
  end

  // Require a count of the run to be above zero
  function automatic void require(input string what, input int count);
    $display("  %-50s %0d", what, count);
    if (count == 0) fail($sformatf("no %s in the run", what));
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("errors_shown=%d", errors_shown));
    void'($urandom(seed));
    $display("shn_rx unit test, seed %0d", seed);
    clear_model();
    reset_cycles = 4;
    while (reset_cycles != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    drain("first cycle after reset");

    test_request_credits();
    test_resend_order();
    test_beat_buffer();
    test_beat_rate();
    test_weights(3, 2, AGE_LIMIT_MAX, 100, 1500);
    test_weights(1, 7, AGE_LIMIT_MAX, 100, 1500);
    test_weights(15, 1, AGE_LIMIT_MAX, 80, 1500);
    test_weights(2, 2, 0, 60, 800);
    test_weights(4, 1, 5, 40, 1500);
    test_weights(1, 3, 60, 20, 2000);
    test_reset_full(1);
    test_reset_full(3);
    test_reset_owed();
    for (int phase = 0; phase < 24; phase++) test_random(phase, 3000);

    $display("counts");
    require("picks checked", picks_checked);
    require("aged picks", aged_picks);
    require("resent requests picked ahead of older fresh ones", resent_passed_picks);
    require("resent requests that took a waiting head's place", heads_replaced);
    require("aged picks of a resend that took the head's place", replaced_aged_picks);
    require("class runs checked at their weight", runs_checked);
    require("round-robin checks within a class", class_rounds_checked);
    require("requests without a credit", req_no_credit_sent);
    require("requests from no agent", req_source_sent);
    require("requests that break a rule", req_rule_sent);
    require("credits of dropped requests returned", drop_credits_returned);
    require("responses passed", rsp_passed);
    require("responses with a reserved opcode", rsp_error_sent);
    require("beats passed", beats_passed);
    require("beats passed to the write-back buffer", wbb_beats_passed);
    require("beats without a credit", dat_no_credit_sent);
    require("beats dropped for their htid", beats_discarded);
    require("resets in mid-traffic", resets_in_traffic);
    require("resets with a dropped request's credit owed", resets_with_credit_owed);
    require("cycles first after a reset", first_cycle_after_reset);
    require("requests in the first cycle after reset", first_cycle_flits);
    require("request buffers filled", buffers_full_seen);
    require("cycles with the beat buffer full", dat_full_seen);
    require("cycles a request was held", req_held_cycles);
    require("cycles a beat was held", beat_held_cycles);
    $display("%0d cycles", cycle);
    if (errors == 0) $display("PASS shn_rx unit test");
    else $display("FAIL shn_rx unit test: %0d errors", errors);
    $finish;
  end

endmodule
