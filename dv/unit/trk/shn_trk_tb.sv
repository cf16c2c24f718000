// Tracker unit testbench

module shn_trk_tb
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
);

  localparam int unsigned ERR_NO_RESERVATION = 0;
  localparam int unsigned ERR_BAD_REQUEST = 1;
  localparam int unsigned ERR_ACK = 2;
  localparam int unsigned ERR_WRITE_DATA = 3;
  localparam int unsigned ERR_EVENT = 4;
  localparam int unsigned ERR_ACTION = 5;
  localparam int unsigned ERR_RSP_RETURN = 7;
  localparam int unsigned ERR_DAT_RETURN = 8;
  localparam int unsigned ERR_BITS = 9;
  localparam int unsigned LINES = 24;
  localparam int unsigned PHASE_CYCLES = 12000;
  localparam int unsigned LONE_AGENT = 3;
  localparam int unsigned DRAIN_CYCLES = 20000;
  localparam int unsigned CFG_SETTLE_CYCLES = 6;
  localparam int unsigned MOVES = 40;
  localparam int unsigned GRANT_WAIT_LIMIT = 4;
  localparam int unsigned REQUEST_WAIT_LIMIT = 6;
  localparam int unsigned WAIT_LEVELS = 8;
  localparam int unsigned LEVEL_HOLD_CYCLES = 200;

  // Transaction progress
  localparam int unsigned T_QUEUED = 0;
  localparam int unsigned T_RETRIED = 1;
  localparam int unsigned T_ADMITTED = 2;
  localparam int unsigned T_LOOKED = 3;
  localparam int unsigned T_ACTIVE = 4;
  localparam int unsigned T_COMPLETE = 5;

  typedef struct {
    req_flit_t   flit;
    int unsigned progress;
    int          trk;
    act_kind_e   kind;
    grant_e      grant;
    bit          snooped;
    bit          fwd_unique;
    bit          snoop_given;
    bit          fill_given;
    bit          fill_err;
    int unsigned beats;
    bit          rsp_seen;
    bit          ack_sent;
    int unsigned write_beats;
    bit          mwr_seen;
    bit          mwr_done;
    bit          chained;
    int unsigned sent;
    int          part;
    bit          swept;
    bit          stash_blocked;
  } txn_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  cfg_t cfg_last;

  shn_req_if req ();
  shn_look_if look ();
  shn_busy_if busy ();
  shn_act_if act ();
  shn_vic_if vic ();
  shn_snpdone_if snpdone ();
  shn_mrd_if mrd ();
  shn_mwr_if mwr ();
  shn_rspin_if rspin ();
  shn_datin_if datin ();
  shn_dbr_if dbr ();
  shn_dbctl_if dbctl ();
  shn_rty_if rty ();
  shn_io_if io ();
  shn_amo_if amo ();
  shn_stash_if stash ();

  // The unit test sends no I/O writes or atomics
  assign io.ordered = '1;
  assign amo.exec_ready = 1'b0;
  assign amo.done = 1'b0;
  assign amo.done_trk = '0;
  assign amo.done_err = 1'b0;
  assign amo.old_data = '0;
  assign amo.old_beat = 1'b0;
  assign stash.ready = 1'b1;

  // Without atomics or partial writes no line is handed on early
  assign dbctl.copy_ready = 1'b0;
  assign dbctl.copy_done = 1'b0;
  assign dbctl.copy_done_line = '0;

  logic                                   rsp_out_valid;
  rsp_out_flit_t                          rsp_out_flit;
  logic                                   rsp_out_crd_rtn;
  logic                                   dat_out_valid;
  dat_out_flit_t                          dat_out_flit;
  logic                                   dat_out_crd_rtn;
  logic          [ ERR_BITS-1:0]          err_events;
  logic [NUM_STASH_EVENTS-1:0][1:0] stash_hits;
  logic          [NUM_PARTS-1:0][TRK_W:0] trk_held;
  logic          [      TRK_W:0]          trk_free;
  logic          [          0:0]          rty_err_events;

  shn_trk #(
      .TRACKERS(TRACKERS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .req            (req),
      .look           (look),
      .busy           (busy),
      .act            (act),
      .vic            (vic),
      .snpdone        (snpdone),
      .mrd            (mrd),
      .mwr            (mwr),
      .rspin          (rspin),
      .datin          (datin),
      .dbr            (dbr),
      .dbctl          (dbctl),
      .rty            (rty),
      .io             (io),
      .amo            (amo),
      .stash          (stash),
      .rsp_out_valid  (rsp_out_valid),
      .rsp_out_flit   (rsp_out_flit),
      .rsp_out_crd_rtn(rsp_out_crd_rtn),
      .dat_out_valid  (dat_out_valid),
      .dat_out_flit   (dat_out_flit),
      .dat_out_crd_rtn(dat_out_crd_rtn),
      .err_events     (err_events),
      .stash_hits     (stash_hits),
      .occupancy      (trk_held),
      .free_count     (trk_free)
  );

  shn_rty u_rty (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .rty       (rty),
      .err_events(rty_err_events)
  );

  // Testbench state
  txn_t                     txns               [int];
  int                       trk_key            [int];
  int                       request_queue      [         $];
  int                       resend_queue       [         $];
  int                       retried            [NUM_AGENTS] [  NUM_QOS] [$];
  int unsigned              next_txn           [NUM_AGENTS];
  int unsigned              outstanding        [NUM_AGENTS];
  longint                   cyc;
  int unsigned              errors;
  int unsigned              phase;
  bit                       moved_only;
  bit                       generate_on;
  int unsigned              load_percent;
  int unsigned              outstanding_limit;
  int unsigned              hold_ack_percent;
  bit                       credit_hold;
  bit                       rsp_credit_hold;
  bit                       rsp_return_now;
  bit                       requests_paused;
  int                       full_part;

  // Retry and grant flits waiting for RSP_OUT
  int                       response_waiting;
  bit                       room_refused;
  int unsigned              stat_request_room_held;
  int unsigned              stat_offer_waiting [WAIT_LEVELS];

  // Reference admission counts
  int                       model_free;
  int                       model_held         [NUM_AGENTS] [NUM_PARTS];
  int                       model_resv         [NUM_AGENTS];
  int                       model_pool         [ NUM_PARTS];
  int                       model_pending      [NUM_AGENTS] [  NUM_QOS];
  int                       model_unsent       [NUM_AGENTS] [  NUM_QOS];
  int                       pending_last       [NUM_AGENTS] [  NUM_QOS];
  int unsigned              sent_count;
  int                       admitted_last      [NUM_AGENTS] [  NUM_QOS];
  longint                   cfg_changed_at;
  bit                       release_due;
  int                       release_agent;
  int                       release_part;
  int unsigned              stat_blocked;
  int unsigned              stat_own_blocked;
  int unsigned              stat_own_decisive;
  int unsigned              stat_paused;
  longint                   cfg_moved_at;
  int unsigned              stat_pool_held;
  int unsigned              stat_pool_granted;
  int unsigned              stat_pool_fresh;
  int unsigned              stat_excess_judged;
  int unsigned              stat_first_free;
  int unsigned              stat_moved_first;
  int unsigned              stat_first_held;
  int unsigned              stat_returned;

  // Line order and filter model
  int                       line_order         [     LINES] [        $];
  int                       line_active        [     LINES];
  int                       line_owner         [     LINES];
  bit          [NUM_CA-1:0] line_sharers       [     LINES];
  int                       line_record_key    [     LINES];
  longint                   line_record_since  [     LINES];
  int                       line_last_key      [     LINES];
  int                       line_way           [     LINES];
  longint                   line_idle_since    [     LINES];
  int                       victim_line        [   NUM_VIC];
  longint                   victim_due         [   NUM_VIC];

  // Pipeline model
  int                       hp_key             [         4];
  bit                       hp_valid           [         4];

  // Scheduled events
  longint                   snoop_due          [int];
  longint                   fill_due           [int];
  longint                   ack_due            [int];
  longint                   mwr_due            [int];
  int                       beat_queue         [         $];
  longint                   beat_due           [         $];
  int                       bogus_ack_queue    [         $];
  int                       rsp_credit_debt;
  int                       dat_credit_debt;
  int                       rsp_credits_held;
  int                       dat_credits_held;

  // Data buffer reads
  int                       read_line_queue    [         $];
  int                       read_beat_queue    [         $];
  bit                       read_err_queue     [         $];
  bit                       dbr_pending;
  int                       dbr_pending_line;
  int                       dbr_pending_beat;
  bit                       dbr_pending_err;

  // Expected errors
  int                       expect_err         [  ERR_BITS] [longint];
  int unsigned              seen_err           [  ERR_BITS];
  int unsigned              want_err           [  ERR_BITS];
  bit                       rsp_extra_due;
  bit                       dat_extra_due;

  // Statistics
  int unsigned              stat_admitted;
  int unsigned              stat_retried;
  int unsigned              stat_granted;
  int unsigned              stat_completed;
  int unsigned              stat_replays;
  int unsigned              stat_victims;
  int unsigned              stat_stash_barred;
  int unsigned              stat_chained;

  function automatic txn_t blank_txn();
    txn_t txn;
    txn.flit = '0;
    txn.progress = T_QUEUED;
    txn.trk = -1;
    txn.kind = ACT_REPLAY;
    txn.grant = ST_I;
    txn.snooped = 1'b0;
    txn.fwd_unique = 1'b0;
    txn.snoop_given = 1'b0;
    txn.fill_given = 1'b0;
    txn.fill_err = 1'b0;
    txn.beats = 0;
    txn.rsp_seen = 1'b0;
    txn.ack_sent = 1'b0;
    txn.write_beats = 0;
    txn.mwr_seen = 1'b0;
    txn.mwr_done = 1'b0;
    txn.chained = 1'b0;
    txn.sent = 0;
    txn.part = -1;
    txn.swept = 1'b0;
    txn.stash_blocked = 1'b0;
    return txn;
  endfunction

  function automatic int key_of(int agent, int txn);
    return agent * 256 + txn;
  endfunction

  function automatic int line_index(logic [LINE_W-1:0] line);
    return int'(line[4:0]) % LINES;
  endfunction

  function automatic logic [LINE_W-1:0] line_of_index(int index);
    return LINE_W'(index) | (LINE_W'(index) << 11);
  endfunction

  function automatic logic [BEAT_W-1:0] pattern(int line, int beat, longint generation);
    return {8{line[7:0], beat[7:0], generation[15:0]}};
  endfunction

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR %s", cyc, message);
    if (errors > 20) begin
      $display("FAIL shn_trk unit test: too many errors");
      $finish;
    end
  endtask

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Trackers of an agent counted under a partition
  // Admitted trackers stay under the partition they were recorded in, and reservations
  // count under the agent's current partition.
  function automatic int count_in(cfg_t config_now, int agent, int part);
    int count;
    count = model_held[agent][part];
    if (int'(config_now.agent_part[agent]) == part) begin
      count += model_resv[agent];
    end
    return count;
  endfunction

  function automatic int total_of(int agent);
    int total;
    total = model_resv[agent];
    for (int part = 0; part < NUM_PARTS; part++) begin
      total += model_held[agent][part];
    end
    return total;
  endfunction

  // Shortfall of a partition below its minimum, negative above it
  // Each agent's first tracker in the partition does not count.
  function automatic int deficit_in(cfg_t config_now, int part);
    int beyond;
    beyond = model_pool[part];
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      if (count_in(config_now, agent, part) > 0) begin
        beyond += count_in(config_now, agent, part) - 1;
      end
    end
    return int'(config_now.trk_min[part]) - beyond;
  endfunction

  function automatic int deficit_of(int part);
    return deficit_in(cfg, part);
  endfunction

  // Trackers held for a partition beyond its minimum
  function automatic int excess_in(cfg_t config_now, int part);
    int deficit;
    deficit = deficit_in(config_now, part);
    if (deficit >= 0) begin
      return 0;
    end
    return (model_pool[part] < -deficit) ? model_pool[part] : -deficit;
  endfunction

  // Free trackers as the rule counts them
  function automatic int spendable_of(cfg_t config_now);
    int spendable;
    spendable = model_free;
    for (int part = 0; part < NUM_PARTS; part++) begin
      spendable += excess_in(config_now, part);
    end
    return spendable;
  endfunction

  // Owed by the rule of the tracker admission contract
  function automatic int owed_of(cfg_t config_now);
    int owed;
    owed = 0;
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      if (total_of(agent) == 0) begin
        owed++;
      end
    end
    for (int part = 0; part < NUM_PARTS; part++) begin
      if (deficit_in(config_now, part) > 0) begin
        owed += deficit_in(config_now, part);
      end
    end
    return owed;
  endfunction

  // Judge one admission by taking the tracker and comparing free and owed
  // A tracker that settles something owed may take any free tracker.
  function automatic bit admissible(int agent, bit reservation);
    int owed_before;
    int owed_after;
    int spendable;
    int part;
    bit result;
    part = int'(cfg_last.agent_part[agent]);
    owed_before = owed_of(cfg_last);
    spendable = spendable_of(cfg_last);
    if (reservation) begin
      model_resv[agent]++;
    end else begin
      model_held[agent][part]++;
    end
    owed_after = owed_of(cfg_last);
    result = (spendable - 1 >= owed_after) || ((owed_after < owed_before) && (spendable >= 1));
    if (reservation) begin
      model_resv[agent]--;
    end else begin
      model_held[agent][part]--;
    end
    return result;
  endfunction

  // Take a held tracker without the rule while the partition is at or below its minimum
  function automatic bit pool_ready(int part);
    return (model_pool[part] > 0) && (deficit_in(cfg_last, part) >= 0);
  endfunction

  // Return up to two trackers held beyond a minimum, the lowest partition first
  // This follows the cycle's admissions and grants, and precedes the decision to hold an
  // ended tracker.
  // The trackers returned are those beyond a minimum at the start of the cycle, and they are
  // returned after the cycle's admissions and grants, ahead of the decision to hold an ended
  // tracker.
  function automatic void count_returns(output int returns[NUM_PARTS]);
    int left;
    left = 2;
    for (int part = 0; part < NUM_PARTS; part++) begin
      returns[part] = excess_in(cfg_last, part);
      if (returns[part] > left) begin
        returns[part] = left;
      end
      left -= returns[part];
    end
  endfunction

  function automatic void return_held(int returns[NUM_PARTS]);
    for (int part = 0; part < NUM_PARTS; part++) begin
      model_pool[part] -= returns[part];
      model_free += returns[part];
      stat_returned += returns[part];
    end
  endfunction

  // Expect an error pulse; inputs sampled at this edge show one edge later, inputs driven
  // now are sampled at the next edge and show the edge after
  task automatic expect_error(int bit_index, int delay);
    expect_err[bit_index][cyc+longint'(delay)]++;
    want_err[bit_index]++;
  endtask

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Create a new request from a random agent
  task automatic new_request(int chosen = -1);
    int   agent;
    int   key;
    int   line;
    int   roll;
    txn_t txn;
    agent = (chosen < 0) ? random_range(0, NUM_AGENTS - 1) : chosen;
    if ((chosen < 0) && (phase == 6) && (random_range(0, 1) == 0)) begin
      agent = LONE_AGENT;
    end
    if (outstanding[agent] >= outstanding_limit) begin
      return;
    end
    key = key_of(agent, int'(next_txn[agent]));
    if (txns.exists(key)) begin
      return;
    end
    next_txn[agent] = (next_txn[agent] + 1) % 256;
    line = random_range(0, LINES - 1);
    txn = blank_txn();
    txn.flit = '0;
    txn.flit.src = AGENT_W'(agent);
    txn.flit.txn = TXN_W'(key % 256);
    txn.flit.addr = {line_of_index(line), 6'd0};
    txn.flit.qos = 1'($urandom_range(1));
    txn.flit.allow_retry = 1'b1;
    txn.trk = -1;
    txn.sent = sent_count++;
    roll = random_range(0, 99);
    if (agent >= NUM_CA) begin
      txn.flit.opcode = REQ_RD_ONCE;
    end else if (roll < 30) begin
      txn.flit.opcode = REQ_RD_SHARED;
    end else if (roll < 50) begin
      txn.flit.opcode = REQ_RD_UNIQUE;
    end else if (roll < 65) begin
      txn.flit.opcode = REQ_UPGRADE;
    end else if (roll < 85) begin
      txn.flit.opcode = REQ_WRITE_BACK;
    end else begin
      txn.flit.opcode = REQ_EVICT;
    end
    txns[key] = txn;
    outstanding[agent]++;
    request_queue.push_back(key);
  endtask

  // Decide the action as the filter would
  task automatic decide(int key, output act_t record);
    txn_t txn;
    int line;
    int agent;
    bit listed;
    bit [NUM_CA-1:0] others;
    txn = txns[key];
    line = line_index(txn.flit.addr[PA_W-1:LINE_OFFSET_W]);
    agent = int'(txn.flit.src);
    record = '0;
    record.trk = TRK_W'(txn.trk);
    record.record_valid = 1'b1;
    record.set = set_of(txn.flit.addr[PA_W-1:LINE_OFFSET_W]);
    record.way = WAY_W'(line_way[line]);
    others = line_sharers[line];
    if (agent < NUM_CA) begin
      others[agent] = 1'b0;
    end
    listed = (agent < NUM_CA) && (line_sharers[line][agent] || (line_owner[line] == agent));
    unique case (txn.flit.opcode)
      REQ_RD_SHARED: begin
        if ((line_owner[line] >= 0) && (line_owner[line] != agent)) begin
          record.kind = ACT_READ_FWD;
          record.snooped = 1'b1;
        end else begin
          record.kind  = ACT_READ_MEM;
          record.grant = (line_sharers[line] != '0) ? ST_S : ST_E;
          if (record.grant == ST_E) begin
            line_owner[line] = agent;
          end
        end
        line_sharers[line][agent] = 1'b1;
      end
      REQ_RD_UNIQUE, REQ_UPGRADE: begin
        if ((txn.flit.opcode == REQ_UPGRADE) && listed) begin
          record.kind = ACT_UPGRADE;
          record.grant = ((line_owner[line] >= 0) && (line_owner[line] != agent)) ? ST_M : ST_E;
          record.snooped = others != '0;
        end else if ((line_owner[line] >= 0) && (line_owner[line] != agent)) begin
          record.kind = ACT_READ_FWD;
          record.snooped = 1'b1;
          record.fwd_unique = 1'b1;
          record.grant = ST_M;
        end else begin
          record.kind = ACT_READ_MEM;
          record.grant = ST_E;
          record.snooped = others != '0;
        end
        line_owner[line] = agent;
        line_sharers[line] = '0;
        line_sharers[line][agent] = 1'b1;
      end
      REQ_WRITE_BACK: begin
        if (line_owner[line] == agent) begin
          record.kind = ACT_WRITE_BACK;
          line_owner[line] = -1;
        end else begin
          record.kind = ACT_STALE;
        end
        line_sharers[line][agent] = 1'b0;
      end
      REQ_EVICT: begin
        record.kind = ACT_EVICT;
        line_sharers[line][agent] = 1'b0;
        if (line_owner[line] == agent) begin
          line_owner[line] = -1;
        end
      end
      default: begin
        if (line_owner[line] >= 0) begin
          record.kind = ACT_READ_FWD;
          record.snooped = 1'b1;
        end else begin
          record.kind  = ACT_READ_MEM;
          record.grant = ST_I;
        end
      end
    endcase
  endtask

  // Find a free victim entry
  function automatic int free_victim();
    for (int index = 0; index < NUM_VIC; index++) begin
      if (victim_line[index] < 0) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic bit any_victim_live();
    for (int index = 0; index < NUM_VIC; index++) begin
      if (victim_line[index] >= 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Count transactions past HP4 that will end without a replay
  function automatic int live_transactions();
    int count;
    count = 0;
    for (int line = 0; line < LINES; line++) begin
      if ((line_active[line] >= 0) && (txns[line_active[line]].progress == T_ACTIVE)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Mark a transaction complete at the ports
  task automatic complete(int key);
    int line;
    line = line_index(txns[key].flit.addr[PA_W-1:LINE_OFFSET_W]);
    if (line_active[line] != key) begin
      fail($sformatf("completion of %0h that is not active on line %0d", key, line));
    end
    line_active[line] = -1;
    line_last_key[line] = key;
    line_idle_since[line] = cyc;
    txns[key].progress = T_COMPLETE;
    stat_completed++;
  endtask

  // Check whether a transaction has everything it needs
  task automatic check_complete(int key);
    txn_t txn;
    bit   finished;
    txn = txns[key];
    if (txn.progress != T_ACTIVE) begin
      return;
    end
    unique case (txn.kind)
      ACT_READ_MEM:   finished = txn.ack_sent;
      ACT_READ_FWD:   finished = txn.ack_sent && txn.snoop_given;
      ACT_UPGRADE:    finished = txn.ack_sent;
      ACT_WRITE_BACK: finished = txn.mwr_done;
      default:        finished = txn.rsp_seen;
    endcase
    if (finished) begin
      complete(key);
    end
  endtask

  // Schedule the acknowledgment of a read
  task automatic schedule_ack(int key);
    int delay;
    delay = (random_range(0, 99) < int'(hold_ack_percent)) ? random_range(200, 700) :
        random_range(1, 20);
    ack_due[key] = cyc + longint'(delay);
  endtask

  // Sample everything at the clock edge
  always @(posedge clk) begin
    if (!rst_n) begin
      cyc = 0;
    end else begin
      cyc++;
      sample ();
    end
  end

  task automatic sample ();
    int resv_before[NUM_AGENTS];
    int pending_before[NUM_AGENTS][NUM_QOS];
    int unsent_before[NUM_AGENTS][NUM_QOS];
    int returns[NUM_PARTS];
    bit settled;
    int waiting_before;
    bit room_refused_before;

    // Take the home's counts while a configuration change settles
    // For a few cycles after a change the home may decide under either value, as the
    // admission contract allows, so the model follows the home's decisions there and checks
    // every decision exactly outside that window.
    settled = (cyc - cfg_changed_at) > longint'(CFG_SETTLE_CYCLES);
    if (!settled) begin
      model_free = int'(u_dut.u_admit.free_count);
      for (int part = 0; part < NUM_PARTS; part++) begin
        model_pool[part] = int'(u_dut.u_admit.part_held[part]);
      end
    end else begin
      // Compare the free trackers and those held for each partition every cycle
      bit same;
      same = model_free == int'(u_dut.u_admit.free_count);
      for (int part = 0; part < NUM_PARTS; part++) begin
        same = same && (model_pool[part] == int'(u_dut.u_admit.part_held[part]));
      end
      if (!same) begin
        fail($sformatf(
             "free %0d held %0d %0d %0d %0d, model free %0d held %0d %0d %0d %0d",
             u_dut.u_admit.free_count,
             u_dut.u_admit.part_held[0],
             u_dut.u_admit.part_held[1],
             u_dut.u_admit.part_held[2],
             u_dut.u_admit.part_held[3],
             model_free,
             model_pool[0],
             model_pool[1],
             model_pool[2],
             model_pool[3]
             ));
        model_free = int'(u_dut.u_admit.free_count);
        for (int part = 0; part < NUM_PARTS; part++) begin
          model_pool[part] = int'(u_dut.u_admit.part_held[part]);
        end
      end
    end
    // Take no request and give no grant in the four cycles from a change of the minimums or
    // the partition map
    if ((cfg.agent_part != cfg_last.agent_part) || (cfg.trk_min != cfg_last.trk_min)) begin
      cfg_moved_at = cyc;
    end
    if ((cyc - cfg_moved_at) < 4) begin
      stat_paused++;
      if ((req.valid && req.ready) || rty.grant_ready) begin
        fail($sformatf(
             "request or grant taken %0d cycles after a configuration change", cyc - cfg_moved_at));
      end
    end
    count_returns(returns);
    resv_before = model_resv;
    unsent_before = model_unsent;
    // The home sees the waiting agents one cycle after the retry engine records them
    pending_before = pending_last;
    pending_last = model_pending;
    // Check expected error pulses
    for (int bit_index = 0; bit_index < ERR_BITS; bit_index++) begin
      bit expected;
      expected = expect_err[bit_index].exists(cyc);
      if (err_events[bit_index]) begin
        seen_err[bit_index]++;
      end
      if (err_events[bit_index] != expected) begin
        fail($sformatf(
             "err_events[%0d] = %0b, expected %0b", bit_index, err_events[bit_index], expected));
      end
    end

    // Take off the retry and grant flits that reached RSP_OUT
    // A flit on the port left the queue in the cycle before, so what remains is what waits
    // in this cycle.
    if (rsp_out_valid && ((rsp_out_flit.opcode == RSPO_RETRY)
                          || (rsp_out_flit.opcode == RSPO_CREDIT_GRANT))) begin
      response_waiting--;
      if (response_waiting < 0) begin
        fail("retry or grant flit on RSP_OUT with none waiting");
        response_waiting = 0;
      end
    end
    waiting_before = response_waiting;

    // Note an offer refused for room, which holds new requests above four flits in the next cycle
    room_refused_before = room_refused;
    room_refused = rty.grant && (waiting_before > int'(GRANT_WAIT_LIMIT));
    if (req.valid && look.ready && room_refused_before && (waiting_before > int'(GRANT_WAIT_LIMIT))
        && (waiting_before <= int'(REQUEST_WAIT_LIMIT))) begin
      stat_request_room_held++;
    end

    // Credit grants from the retry engine
    // A partition at or below its minimum gives its held trackers first, except that an
    // agent's first tracker in the partition takes a free one when the rule allows it. An
    // offer is refused while more than four retry and grant flits wait.
    if (rty.grant) begin
      bit expected;
      bit rule;
      bit ready;
      bit first;
      bit pool_grant;
      int agent;
      int part;
      agent = int'(rty.grant_agent);
      part = int'(cfg.agent_part[agent]);
      ready = pool_ready(part);
      rule = admissible(agent, 1'b1);
      first = count_in(cfg_last, agent, part) == 0;
      expected = (waiting_before <= int'(GRANT_WAIT_LIMIT)) && (ready || rule);
      if (settled && (ready || rule) && (waiting_before < int'(WAIT_LEVELS))) begin
        stat_offer_waiting[waiting_before]++;
      end
      if (settled && (expected != rty.grant_ready)) begin
        fail($sformatf(
             "grant for agent %0d: ready %0b, model %0b (%0d retry and grant flits wait, free %0d spendable %0d owed %0d)",
             agent,
             rty.grant_ready,
             expected,
             waiting_before,
             model_free,
             spendable_of(
                 cfg_last
             ),
             owed_of(
                 cfg_last
             )
             ));
      end
      pool_grant = ready && !(first && rule);
      if (rty.grant_ready) begin
        if (settled && ready && first && rule) begin
          stat_first_free++;
        end
        if (settled && !ready && (excess_in(cfg_last, part) > 0)) begin
          stat_excess_judged++;
        end
        if (pool_grant) begin
          model_pool[part]--;
          stat_pool_granted++;
          stat_first_held += int'(first);
        end else begin
          model_free--;
        end
        model_resv[agent]++;
        model_pending[agent][rty.grant_qos]--;
        stat_granted++;
        response_waiting++;
      end
    end

    // Requests taken at HP1
    if (req.valid && req.ready) begin
      int key;
      int agent;
      int part;
      bit expect_admit;
      bit expect_retry;
      key = request_queue.pop_front();
      agent = int'(req.flit.src);
      part = int'(cfg.agent_part[agent]);
      expect_retry = 1'b0;

      // Hold new requests while more than six retry and grant flits wait, or more than four
      // after an offer refused for room
      if ((waiting_before > int'(REQUEST_WAIT_LIMIT))
          || (room_refused_before && (waiting_before > int'(GRANT_WAIT_LIMIT)))) begin
        fail($sformatf(
             "request %0h taken while %0d retry and grant flits wait, offer refused for room %0b",
             key, waiting_before, room_refused_before));
      end

      // Admit one agent's requests of one class in the order they were sent
      // This follows the home's own decision, so it holds whatever the model expects.
      if ((req.flit.opcode != req_op_e'(4'hF))
          && (req.flit.allow_retry ? !rty.retry : (resv_before[agent] > 0))) begin
        int qos;
        qos = int'(req.flit.qos);
        if (int'(txns[key].sent) < admitted_last[agent][qos]) begin
          fail($sformatf(
               "request %0h of agent %0d class %0d admitted after a later one", key, agent, qos));
        end else begin
          admitted_last[agent][qos] = int'(txns[key].sent);
        end
      end
      if (req.flit.opcode == req_op_e'(4'hF)) begin
        expect_error(ERR_BAD_REQUEST, 1);
        expect_admit = 1'b0;
        txns.delete(key);
      end else if (!req.flit.allow_retry) begin
        expect_admit = resv_before[agent] > 0;
        if (!expect_admit) begin
          expect_error(ERR_NO_RESERVATION, 1);
          txns.delete(key);
          outstanding[agent]--;
        end else begin
          model_resv[agent]--;
          model_held[agent][part]++;
          if (model_unsent[agent][req.flit.qos] > 0) begin
            model_unsent[agent][req.flit.qos]--;
          end
        end
      end else begin
        bit blocked;
        bit own_blocked;
        bit ready;
        bit rule;
        bit first;

        // Retry while another agent of the partition waits in this class, or while the
        // agent's own retried requests of the class are not all resent
        blocked = 1'b0;
        for (int other = 0; other < NUM_AGENTS; other++) begin
          if ((other != agent) && (cfg.agent_part[other] == cfg.agent_part[agent])
              && (pending_before[other][req.flit.qos] > 0)) begin
            blocked = 1'b1;
          end
        end
        own_blocked = unsent_before[agent][req.flit.qos] > 0;
        ready = pool_ready(part);
        rule = admissible(agent, 1'b0);
        first = count_in(cfg_last, agent, part) == 0;
        expect_admit = !blocked && !own_blocked && (ready || rule);
        if (own_blocked && !blocked && (ready || rule) && settled) begin
          stat_own_decisive++;
        end
        if (!settled) begin
          expect_admit = !rty.retry;
        end
        expect_retry = !expect_admit;
        if (blocked && settled) begin
          stat_blocked++;
        end
        if (own_blocked && !blocked && settled) begin
          stat_own_blocked++;
        end
        if (expect_admit && settled) begin
          if (ready && first && rule) begin
            stat_first_free++;
          end
          if (!ready && (excess_in(cfg_last, part) > 0)) begin
            stat_excess_judged++;
          end
          if (first && (total_of(agent) > 0)) begin
            stat_moved_first++;
          end
        end
        if (expect_admit && ready && !(first && rule)) begin
          model_pool[part]--;
          model_held[agent][part]++;
          stat_pool_fresh++;
          stat_first_held += int'(first);
        end else if (expect_admit) begin
          model_free--;
          model_held[agent][part]++;
        end else begin
          model_pending[agent][req.flit.qos]++;
          model_unsent[agent][req.flit.qos]++;
        end
      end
      if (rty.retry != expect_retry) begin
        fail($sformatf(
             "request %0h: retry %0b, model %0b (free %0d spendable %0d owed %0d)",
             key,
             rty.retry,
             expect_retry,
             model_free,
             spendable_of(
                 cfg_last
             ),
             owed_of(
                 cfg_last
             )
             ));
      end
      if (expect_retry) begin
        txns[key].progress = T_RETRIED;
        stat_retried++;

        // Queue the retry unless the agent's pending count is full, which drops the request
        if (!rty.full[agent][req.flit.qos]) begin
          response_waiting++;
        end
      end else if (expect_admit) begin
        int line;
        int qos;
        line = line_index(req.flit.addr[PA_W-1:LINE_OFFSET_W]);
        qos = int'(req.flit.qos);
        txns[key].progress = T_ADMITTED;
        txns[key].part = part;
        line_order[line].push_back(key);
        stat_admitted++;
        if (!look.valid) begin
          stat_chained++;
          txns[key].chained = 1'b1;
        end
      end
    end

    // Free or hold the tracker that ended last cycle
    // It counts as its agent's until then, and it is held for its recorded partition when
    // that partition would be short after every other change of the cycle.
    return_held(returns);
    if (release_due) begin
      model_held[release_agent][release_part]--;
      if (deficit_in(cfg_last, release_part) > 0) begin
        model_pool[release_part]++;
        stat_pool_held++;
      end else begin
        model_free++;
      end
      release_due = 1'b0;
    end

    // Trackers ended
    if (u_dut.end_valid) begin
      int trk;
      trk = int'(u_dut.end_trk);
      if (!trk_key.exists(trk)) begin
        fail($sformatf("tracker %0d ended with no transaction", trk));
      end else begin
        int key;
        key = trk_key[trk];
        release_agent = int'(txns[key].flit.src);
        release_part = txns[key].part;
        release_due = 1'b1;
        if (txns[key].progress != T_COMPLETE) begin
          fail($sformatf("tracker %0d ended before its transaction %0h completed", trk, key));
        end
        outstanding[release_agent]--;
        trk_key.delete(trk);
        txns.delete(key);
      end
    end

    // Lookups entering HP1
    for (int stage = 3; stage > 0; stage--) begin
      hp_valid[stage] = hp_valid[stage-1];
      hp_key[stage]   = hp_key[stage-1];
    end
    hp_valid[0] = 1'b0;
    if (look.valid && look.ready) begin
      int key;
      int line;
      key  = key_of(int'(look.look.agent), int'(look.look.txn));
      line = line_index(look.look.line);
      if (!txns.exists(key)) begin
        fail($sformatf("lookup for unknown transaction %0h", key));
      end else begin
        // A replay behind a victim sets swept, and only one behind an error or sweep victim
        // bars the stash
        if (look.look.swept != txns[key].swept) begin
          fail($sformatf("lookup of %0h swept %0d expected %0d", key, look.look.swept,
                         txns[key].swept));
        end
        if (look.look.stash_blocked != txns[key].stash_blocked) begin
          fail($sformatf("lookup of %0h stash_blocked %0d expected %0d", key,
                         look.look.stash_blocked, txns[key].stash_blocked));
        end
        if (look.look.stash_blocked) stat_stash_barred++;
        if (line_active[line] == key) begin
          if ((txns[key].trk != int'(look.look.trk)) || (txns[key].progress != T_LOOKED)) begin
            fail($sformatf("re-entry of %0h on tracker %0d", key, look.look.trk));
          end
        end else begin
          if (line_active[line] >= 0) begin
            fail($sformatf(
                 "lookup of %0h while %0h is active on line %0d", key, line_active[line], line));
          end
          if ((line_order[line].size() == 0) || (line_order[line][0] != key)) begin
            fail($sformatf("lookup of %0h out of order on line %0d", key, line));
          end else begin
            void'(line_order[line].pop_front());
          end
          if (trk_key.exists(int'(look.look.trk))) begin
            fail($sformatf("tracker %0d given twice", look.look.trk));
          end
          trk_key[int'(look.look.trk)] = key;
          txns[key].trk = int'(look.look.trk);
          // A woken successor inherits its predecessor's way record
          if (txns[key].chained && (line_last_key[line] >= 0)
              && (line_record_key[line] == line_last_key[line])) begin
            line_record_key[line]   = key;
            line_record_since[line] = cyc;
          end else if (line_record_key[line] != key) begin
            line_record_key[line] = -1;
          end
          txns[key].progress = T_LOOKED;
          line_active[line]  = key;
        end
        for (int index = 0; index < NUM_VIC; index++) begin
          if (victim_line[index] == line) begin
            fail($sformatf("lookup of %0h while victim %0d holds line %0d", key, index, line));
          end
        end
        hp_valid[0] = 1'b1;
        hp_key[0]   = key;
      end
    end

    // Busy ways seen by HP2
    if (hp_valid[1]) begin
      int line;
      line = line_index(txns[hp_key[1]].flit.addr[PA_W-1:LINE_OFFSET_W]);
      for (int other = 0; other < LINES; other++) begin
        if ((other != line) && (line_active[other] >= 0)
            && (line_record_key[other] == line_active[other]) && (cyc > line_record_since[other])
            && (set_of(
                line_of_index(other)
            ) == set_of(
                line_of_index(line)
            )) && !busy.busy[line_way[other]]) begin
          fail($sformatf("way %0d of line %0d not busy", line_way[other], other));
        end
      end
    end

    // Responses out
    if (rsp_out_valid) begin
      if (rsp_credits_held == 0) begin
        fail("RSP_OUT without a credit");
      end
      rsp_credits_held--;
      rsp_credit_debt++;
      check_rsp(rsp_out_flit);
    end

    // Data out
    if (dat_out_valid) begin
      if (dat_credits_held == 0) begin
        fail("DAT_OUT without a credit");
      end
      dat_credits_held--;
      dat_credit_debt++;
      check_dat(dat_out_flit);
    end

    // Data buffer reads
    dbr_pending = 1'b0;
    if (dbr.valid && dbr.ready) begin
      int key;
      dbr_pending = 1'b1;
      dbr_pending_line = int'(dbr.line);
      dbr_pending_beat = int'(dbr.beat);
      dbr_pending_err = random_range(0, 199) == 0;
      read_line_queue.push_back(dbr_pending_line);
      read_beat_queue.push_back(dbr_pending_beat);
      read_err_queue.push_back(dbr_pending_err);
      if (!trk_key.exists(dbr_pending_line)) begin
        fail($sformatf("data read of idle tracker %0d", dbr_pending_line));
      end else begin
        key = trk_key[dbr_pending_line];
        if (!txns[key].fill_given || (txns[key].snooped && !txns[key].snoop_given)) begin
          fail($sformatf("data read of tracker %0d before its fill and snoops", dbr_pending_line));
        end
      end
    end

    // Memory writes
    if (mwr.valid && mwr.ready) begin
      int trk;
      trk = int'(mwr.htid);
      if (!trk_key.exists(
              trk
          ) || (txns[trk_key[trk]].kind != ACT_WRITE_BACK) ||
              (txns[trk_key[trk]].write_beats != 2) || txns[trk_key[trk]].mwr_seen) begin
        fail($sformatf("unexpected memory write from %0d", trk));
      end else begin
        txns[trk_key[trk]].mwr_seen = 1'b1;
        if (mwr.line != txns[trk_key[trk]].flit.addr[PA_W-1:LINE_OFFSET_W]) begin
          fail($sformatf("memory write line wrong for %0d", trk));
        end
        mwr_due[trk] = cyc + longint'(random_range(2, 60));
      end
    end

    // Write beats taken
    if (datin.valid && datin.ready_dbuf && (datin.flit.kind == DATI_WRITE)) begin
      int entry;
      entry = beat_queue.pop_front();
      void'(beat_due.pop_front());
      if (entry >= 0) begin
        txns[entry].write_beats++;
      end

      // Keep an unexpected beat out of the data buffer, and pass an expected one
      if ((entry < 0) && !datin.stray) begin
        fail($sformatf(
             "unexpected write beat for tracker %0d not marked stray", int'(datin.flit.htid)));
      end
      if ((entry >= 0) && datin.stray) begin
        fail($sformatf("expected write beat for tracker %0d marked stray", int'(datin.flit.htid)));
      end
    end
  endtask

  // Check a response against the transaction's expected sequence
  task automatic check_rsp(rsp_out_flit_t flit);
    int key;
    unique case (flit.opcode)
      RSPO_RETRY: begin
        key = key_of(int'(flit.dst), int'(flit.txn));
        if (!txns.exists(key) || (txns[key].progress != T_RETRIED)) begin
          fail($sformatf("unexpected retry to %0h", key));
        end else begin
          retried[int'(flit.dst)][int'(flit.qos)].push_back(key);
        end
      end
      RSPO_CREDIT_GRANT: begin
        if (retried[int'(flit.dst)][int'(flit.qos)].size() == 0) begin
          fail($sformatf("credit grant to agent %0d with nothing retried", flit.dst));
        end else begin
          key = retried[int'(flit.dst)][int'(flit.qos)].pop_front();
          txns[key].flit.allow_retry = 1'b0;
          txns[key].progress = T_QUEUED;
          resend_queue.push_back(key);
        end
      end
      default: begin
        if (!trk_key.exists(int'(flit.htid))) begin
          fail($sformatf("response to idle tracker %0d", flit.htid));
          return;
        end
        key = trk_key[int'(flit.htid)];
        if ((txns[key].progress != T_ACTIVE) || txns[key].rsp_seen
            || (flit.dst != txns[key].flit.src) || (flit.txn != txns[key].flit.txn)) begin
          fail($sformatf("unexpected response %0d to %0h", flit.opcode, key));
          return;
        end
        txns[key].rsp_seen = 1'b1;
        unique case (txns[key].kind)
          ACT_WRITE_BACK: begin
            if (flit.opcode != RSPO_DBUF_GRANT) begin
              fail($sformatf("write-back %0h got opcode %0d", key, flit.opcode));
            end
            for (int beat = 0; beat < 2; beat++) begin
              beat_queue.push_back(key);
              beat_due.push_back(cyc + longint'(random_range(1, 12)));
            end
          end
          ACT_STALE: begin
            if (flit.opcode != RSPO_COMP_STALE) begin
              fail($sformatf("stale write-back %0h got opcode %0d", key, flit.opcode));
            end
          end
          ACT_EVICT: begin
            if ((flit.opcode != RSPO_COMP) || (flit.state != ST_I)) begin
              fail($sformatf("evict %0h got opcode %0d", key, flit.opcode));
            end
          end
          ACT_UPGRADE: begin
            if ((flit.opcode != RSPO_COMP) || (flit.state != txns[key].grant)
                || (txns[key].snooped && !txns[key].snoop_given)) begin
              fail($sformatf("upgrade %0h got opcode %0d state %0d", key, flit.opcode, flit.state));
            end
            schedule_ack(key);
          end
          ACT_READ_FWD: begin
            if (!txns[key].fwd_unique || (flit.opcode != RSPO_COMP) || (flit.state != ST_M)
                || !txns[key].snoop_given) begin
              fail($sformatf("forwarded read %0h got opcode %0d", key, flit.opcode));
            end
            schedule_ack(key);
          end
          default: begin
            fail($sformatf("read %0h got response opcode %0d", key, flit.opcode));
          end
        endcase
        check_complete(key);
      end
    endcase
  endtask

  // Check a data beat against the fill and the transaction
  task automatic check_dat(dat_out_flit_t flit);
    int key;
    int line;
    int beat;
    bit read_err;
    line = read_line_queue.pop_front();
    beat = read_beat_queue.pop_front();
    read_err = read_err_queue.pop_front();
    if (!trk_key.exists(
            int'(flit.htid)
        ) || (int'(flit.htid) != line) || (int'(flit.beat) != beat)) begin
      fail($sformatf("data beat for tracker %0d beat %0d out of read order", flit.htid, flit.beat));
      return;
    end
    key = trk_key[line];
    if ((txns[key].kind != ACT_READ_MEM) || (flit.dst != txns[key].flit.src)
        || (flit.txn != txns[key].flit.txn) || (flit.state != txns[key].grant)
        || (flit.err != (txns[key].fill_err || read_err))
        || (flit.data != pattern(
            line, beat, longint'(key)
        )) || (txns[key].beats != int'(flit.beat))) begin
      fail($sformatf("bad data beat %0d for %0h", flit.beat, key));
    end
    txns[key].beats++;
    if (txns[key].beats == 2) begin
      schedule_ack(key);
    end
  endtask

  // Drive inputs between clock edges
  always @(negedge clk) begin
    if (rst_n) begin
      drive();
    end
  end

  task automatic drive();
    act_t record;
    // Generate and present requests
    if (generate_on && (random_range(0, 99) < int'(load_percent))) begin
      new_request();
    end
    // Resend behind the resends already waiting, so that each agent resends its oldest
    // retried request of a class first
    while ((resend_queue.size() != 0) && (random_range(
        0, 3
    ) == 0)) begin
      int position;
      position = 0;
      while ((position < request_queue.size()) && !txns[request_queue[position]].flit.allow_retry) begin
        position++;
      end
      request_queue.insert(position, resend_queue.pop_front());
    end
    if ((request_queue.size() != 0) && (random_range(0, 9) != 0)) begin
      req.valid = 1'b1;
      req.flit  = txns[request_queue[0]].flit;
    end else if (generate_on && (random_range(0, 999) == 0)) begin
      int key;
      // Present a request with a reserved opcode
      key = key_of(NUM_AGENTS - 1, 255);
      if (!txns.exists(key)) begin
        txns[key] = blank_txn();
        txns[key].flit = '0;
        txns[key].flit.opcode = req_op_e'(4'hF);
        txns[key].flit.src = AGENT_W'(NUM_AGENTS - 1);
        txns[key].flit.txn = 8'd255;
        txns[key].flit.allow_retry = 1'b1;
        request_queue.push_front(key);
        req.valid = 1'b1;
        req.flit  = txns[key].flit;
      end else begin
        req.valid = 1'b0;
      end
    end else begin
      req.valid = 1'b0;
    end
    if (requests_paused) begin
      req.valid = 1'b0;
    end
    drop_bad_requests();

    // Answer the busy query at HP2
    busy.query_set = hp_valid[0] ? set_of(txns[hp_key[0]].flit.addr[PA_W-1:LINE_OFFSET_W]) :
        SET_W'($urandom);

    // Produce the action at HP4
    act.valid = 1'b0;
    act.act = '0;
    vic.alloc = 1'b0;
    vic.victim = '0;
    if (hp_valid[2]) begin
      int key;
      int line;
      int roll;
      int victim;
      key = hp_key[2];
      line = line_index(txns[key].flit.addr[PA_W-1:LINE_OFFSET_W]);
      roll = random_range(0, 99);
      victim = free_victim();
      act.valid = 1'b1;
      if ((roll < 3) && (victim >= 0)) begin
        // Place a victim for the lookup's own line ahead of it
        act.act = '0;
        act.act.trk = TRK_W'(txns[key].trk);
        act.act.kind = ACT_REPLAY;
        act.act.replay = RPL_VICTIM_AHEAD;
        act.act.replay_vic = VIC_W'(victim);
        act.act.replay_sweep = random_range(0, 1) == 0;
        txns[key].swept = 1'b1;
        txns[key].stash_blocked |= act.act.replay_sweep;
        vic.alloc = 1'b1;
        vic.victim.vic = VIC_W'(victim);
        vic.victim.line = txns[key].flit.addr[PA_W-1:LINE_OFFSET_W];
        vic.victim.behind_lookup = 1'b1;
        victim_line[victim] = line;
        victim_due[victim] = cyc + longint'(random_range(1, 40));
        line_active[line] = -1;
        line_order[line].push_front(key);
        txns[key].progress = T_ADMITTED;
        trk_key.delete(txns[key].trk);
        stat_replays++;
        stat_victims++;
      end else if ((roll < 6) && (live_transactions() > 0)) begin
        act.act = '0;
        act.act.trk = TRK_W'(txns[key].trk);
        act.act.kind = ACT_REPLAY;
        act.act.replay = RPL_ALL_BUSY;
        stat_replays++;
      end else if ((roll < 8) && any_victim_live()) begin
        act.act = '0;
        act.act.trk = TRK_W'(txns[key].trk);
        act.act.kind = ACT_REPLAY;
        act.act.replay = RPL_NO_VICTIM;
        stat_replays++;
      end else begin
        decide(key, record);
        act.act = record;
        txns[key].kind = record.kind;
        txns[key].grant = record.grant;
        txns[key].snooped = record.snooped || (record.kind == ACT_READ_FWD);
        txns[key].fwd_unique = record.fwd_unique;
        txns[key].progress = T_ACTIVE;
        line_record_key[line] = key;
        line_record_since[line] = cyc + 1;
        if (txns[key].snooped) begin
          snoop_due[key] = cyc + longint'(random_range(2, 40));
        end
        if (record.kind == ACT_READ_MEM) begin
          fill_due[key] = cyc + longint'(random_range(3, 80));
        end
        if ((record.kind == ACT_READ_FWD) && !record.fwd_unique) begin
          ack_due[key] = cyc + longint'(random_range(4, 60));
        end
      end
    end

    // Create an ordinary victim on an idle line
    if (!vic.alloc && (random_range(0, 99) < 2)) begin
      int line;
      int victim;
      line   = random_range(0, LINES - 1);
      victim = free_victim();
      if ((victim >= 0) && (line_active[line] < 0) && (line_order[line].size() == 0)
          && (cyc - line_idle_since[line] > 20) && !victim_holds(
              line
          ) && !(req.valid && (line_index(
              req.flit.addr[PA_W-1:LINE_OFFSET_W]
          ) == line))) begin
        vic.alloc = 1'b1;
        vic.victim.vic = VIC_W'(victim);
        vic.victim.line = line_of_index(line);
        vic.victim.behind_lookup = 1'b0;
        victim_line[victim] = line;
        victim_due[victim] = cyc + longint'(random_range(5, 60));
        line_owner[line] = -1;
        line_sharers[line] = '0;
        line_record_key[line] = -1;
        stat_victims++;
      end
    end

    // Release one victim
    vic.done = 1'b0;
    vic.done_vic = '0;
    for (int index = 0; index < NUM_VIC; index++) begin
      if ((victim_line[index] >= 0) && (victim_due[index] <= cyc)
          && !(vic.alloc && (vic.victim.vic == VIC_W'(index)))) begin
        vic.done = 1'b1;
        vic.done_vic = VIC_W'(index);
        victim_line[index] = -1;
        break;
      end
    end

    drive_completions();
  endtask

  function automatic bit victim_holds(int line);
    for (int index = 0; index < NUM_VIC; index++) begin
      if (victim_line[index] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Send no-retry requests without a reservation now and then
  task automatic drop_bad_requests();
    if (req.valid && generate_on && (random_range(0, 499) == 0)) begin
      int agent;
      agent = int'(req.flit.src);
      // An agent with retries pending could get a reservation before the request is taken,
      // which the request would then use, so only an agent with none is picked.
      if (req.flit.allow_retry && (model_resv[agent] == 0) && (model_pending[agent][0] == 0)
          && (model_pending[agent][1] == 0) && (req.flit.opcode != req_op_e'(4'hF))) begin
        // The request is dropped as a protocol error, so a fresh one takes its place later
        txns[request_queue[0]].flit.allow_retry = 1'b0;
        req.flit.allow_retry = 1'b0;
      end
    end
  endtask

  task automatic drive_completions();
    // Snoop completions
    snpdone.valid = 1'b0;
    snpdone.tracker = '0;
    snpdone.data = 1'b0;
    snpdone.dirty = 1'b0;
    snpdone.lost = 1'b0;
    foreach (snoop_due[key]) begin
      if (snoop_due[key] <= cyc) begin
        snpdone.valid = 1'b1;
        snpdone.tracker = TRK_W'(txns[key].trk);
        txns[key].snoop_given = 1'b1;
        snoop_due.delete(key);
        check_complete(key);
        break;
      end
    end

    // Fills
    mrd.done = 1'b0;
    mrd.done_trk = '0;
    mrd.done_err = 1'b0;
    foreach (fill_due[key]) begin
      if (fill_due[key] <= cyc) begin
        mrd.done = 1'b1;
        mrd.done_trk = TRK_W'(txns[key].trk);
        mrd.done_err = random_range(0, 49) == 0;
        txns[key].fill_given = 1'b1;
        txns[key].fill_err = mrd.done_err;
        fill_due.delete(key);
        break;
      end
    end

    // Memory write responses
    mwr.done = 1'b0;
    mwr.done_htid = '0;
    mwr.done_err = 1'b0;
    foreach (mwr_due[trk]) begin
      if (mwr_due[trk] <= cyc) begin
        mwr.done = 1'b1;
        mwr.done_htid = HTID_W'(trk);
        txns[trk_key[trk]].mwr_done = 1'b1;
        check_complete(trk_key[trk]);
        mwr_due.delete(trk);
        break;
      end
    end
    mwr.ready   = random_range(0, 3) != 0;

    // Acknowledgments, with an unexpected one now and then
    rspin.valid = 1'b0;
    rspin.flit  = '0;
    foreach (ack_due[key]) begin
      if (ack_due[key] <= cyc) begin
        rspin.valid = 1'b1;
        rspin.flit.opcode = RSPI_COMP_ACK;
        rspin.flit.src = txns[key].flit.src;
        rspin.flit.htid = HTID_W'(txns[key].trk);
        txns[key].ack_sent = 1'b1;
        ack_due.delete(key);
        check_complete(key);
        break;
      end
    end
    if (!rspin.valid && generate_on && (random_range(0, 999) == 0)) begin
      int trk;
      trk = random_range(0, TRACKERS - 1);
      if (!trk_key.exists(trk) || (txns[trk_key[trk]].progress < T_ACTIVE)) begin
        rspin.valid = 1'b1;
        rspin.flit.opcode = RSPI_COMP_ACK;
        rspin.flit.src = trk_key.exists(trk) ? txns[trk_key[trk]].flit.src : AGENT_W'(0);
        rspin.flit.htid = HTID_W'(trk);
        expect_error(ERR_ACK, 2);
      end
    end
    if (!rspin.valid && (random_range(0, 3) == 0)) begin
      // Snoop responses for other units pass by
      rspin.valid = 1'b1;
      rspin.flit.opcode = RSPI_SNP_ACK;
      rspin.flit.htid = HTID_W'($urandom_range(TRACKERS - 1));
    end

    // Write data beats
    datin.valid = 1'b0;
    datin.flit = '0;
    datin.ready_dbuf = random_range(0, 4) != 0;
    datin.ready_wbb = 1'b1;
    if ((beat_queue.size() != 0) && (beat_due[0] <= cyc)) begin
      int key;
      key = beat_queue[0];
      datin.valid = 1'b1;
      datin.flit.kind = DATI_WRITE;
      datin.flit.src = txns[key].flit.src;
      datin.flit.htid = HTID_W'(txns[key].trk);
      datin.flit.beat = 1'(txns[key].write_beats == 1);
    end else if (generate_on && (random_range(0, 999) == 0)) begin
      int trk;
      trk = random_range(0, TRACKERS - 1);
      if (!trk_key.exists(
              trk
          ) || (txns[trk_key[trk]].progress < T_ACTIVE) ||
              (txns[trk_key[trk]].kind != ACT_WRITE_BACK)) begin
        datin.valid = 1'b1;
        datin.ready_dbuf = 1'b1;
        datin.flit.kind = DATI_WRITE;
        datin.flit.htid = HTID_W'(trk);
        datin.flit.src = trk_key.exists(trk) ? txns[trk_key[trk]].flit.src : AGENT_W'(0);
        beat_queue.push_front(-1);
        beat_due.push_front(cyc);
        expect_error(ERR_WRITE_DATA, 2);
      end
    end else if (random_range(0, 3) == 0) begin
      // Snoop data for other units passes by
      datin.valid = 1'b1;
      datin.flit.kind = DATI_SNOOP;
      datin.flit.htid = HTID_W'($urandom_range(TRACKERS - 1));
    end

    // Data buffer read port
    dbr.ready = random_range(0, 4) != 0;
    dbr.rsp_valid = dbr_pending;
    dbr.rsp_err = dbr_pending && dbr_pending_err;
    dbr.rsp_data = dbr_pending ? pattern(dbr_pending_line, dbr_pending_beat,
                                         longint'(trk_key[dbr_pending_line])) : BEAT_W'($urandom);

    // Credit returns
    rsp_out_crd_rtn = 1'b0;
    dat_out_crd_rtn = 1'b0;
    if (rsp_return_now && (rsp_credit_debt > 0)) begin
      rsp_return_now  = 1'b0;
      rsp_out_crd_rtn = 1'b1;
      rsp_credit_debt--;
      rsp_credits_held++;
    end else if (!credit_hold && !rsp_credit_hold && (rsp_credit_debt > 0)
                 && (random_range(0, 2) != 0)) begin
      rsp_out_crd_rtn = 1'b1;
      rsp_credit_debt--;
      rsp_credits_held++;
    end
    if (!credit_hold && (dat_credit_debt > 0) && (random_range(0, 3) != 0)) begin
      dat_out_crd_rtn = 1'b1;
      dat_credit_debt--;
      dat_credits_held++;
    end

    // Return a credit beyond the initial count, which the home drops and reports
    if (rsp_extra_due) begin
      rsp_extra_due   = 1'b0;
      rsp_out_crd_rtn = 1'b1;
      expect_error(ERR_RSP_RETURN, 2);
    end
    if (dat_extra_due) begin
      dat_extra_due   = 1'b0;
      dat_out_crd_rtn = 1'b1;
      expect_error(ERR_DAT_RETURN, 2);
    end
  endtask

  // Keep the registered copy of the configuration
  always @(posedge clk) begin
    cfg_last <= cfg;
  end

  // Spread agents over partitions with minimums
  task automatic configure(int unsigned minimum);
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      cfg.agent_part[agent] = PART_W'(agent % NUM_PARTS);
    end
    cfg.trk_min = '{default: (TRK_W + 1)'(minimum)};
    cfg_changed_at = cyc;
  endtask

  // Raise or lower the minimums and move a few agents A moved agent keeps its trackers under its old partition.
  task automatic reconfigure(bit high);
    if (high) begin
      full_part = random_range(0, NUM_PARTS - 1);
    end
    for (int part = 0; part < NUM_PARTS; part++) begin
      cfg.trk_min[part] = (TRK_W + 1)'(random_range(0, 5));
      if (high && (part == full_part)) begin
        cfg.trk_min[part] = (TRK_W + 1)'(random_range(40, 90));
      end
    end
    for (int move = random_range(0, 2); move > 0; move--) begin
      cfg.agent_part[random_range(0, NUM_AGENTS-1)] = PART_W'(random_range(0, NUM_PARTS - 1));
    end
    cfg_changed_at = cyc;
  endtask

  // Run the phases
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("shn_trk unit test, seed %0d, %0d trackers", seed, TRACKERS);
    cfg = cfg_default();
    rst_n = 1'b0;
    errors = 0;
    generate_on = 1'b0;
    credit_hold = 1'b0;
    rsp_credit_hold = 1'b0;
    rsp_return_now = 1'b0;
    requests_paused = 1'b0;
    response_waiting = 0;
    room_refused = 1'b0;
    stat_request_room_held = 0;
    stat_offer_waiting = '{default: 0};
    full_part = 0;
    load_percent = 60;
    outstanding_limit = 24;
    hold_ack_percent = 0;
    model_free = TRACKERS;
    model_pool = '{default: 0};
    cfg_changed_at = -1000;
    cfg_moved_at = -1000;
    stat_own_decisive = 0;
    stat_paused = 0;
    release_due = 1'b0;
    sent_count = 0;
    stat_blocked = 0;
    stat_own_blocked = 0;
    stat_excess_judged = 0;
    stat_first_free = 0;
    stat_moved_first = 0;
    stat_first_held = 0;
    stat_returned = 0;
    stat_pool_held = 0;
    stat_pool_granted = 0;
    stat_pool_fresh = 0;
    rsp_credits_held = RSP_OUT_CREDITS;
    dat_credits_held = DAT_OUT_CREDITS;
    rsp_credit_debt = 0;
    dat_credit_debt = 0;
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      model_held[agent] = '{default: 0};
      model_resv[agent] = 0;
      model_pending[agent] = '{default: 0};
      model_unsent[agent] = '{default: 0};
      admitted_last[agent] = '{default: -1};
      pending_last[agent] = '{default: 0};
      next_txn[agent] = 0;
      outstanding[agent] = 0;
    end
    for (int line = 0; line < LINES; line++) begin
      line_active[line] = -1;
      line_owner[line] = -1;
      line_sharers[line] = '0;
      line_record_key[line] = -1;
      line_last_key[line] = -1;
      line_way[line] = line % SF_WAYS;
      line_idle_since[line] = 0;
    end
    for (int index = 0; index < NUM_VIC; index++) begin
      victim_line[index] = -1;
    end
    for (int stage = 0; stage < 4; stage++) begin
      hp_valid[stage] = 1'b0;
    end
    req.valid = 1'b0;
    req.flit = '0;
    look.ready = 1'b1;
    act.valid = 1'b0;
    busy.resv_valid = 1'b0;
    busy.resv_line = '0;
    busy.resv_release = 1'b0;
    vic.alloc = 1'b0;
    vic.done = 1'b0;
    snpdone.valid = 1'b0;
    mrd.done = 1'b0;
    mwr.ready = 1'b0;
    mwr.done = 1'b0;
    rspin.valid = 1'b0;
    datin.valid = 1'b0;
    dbr.ready = 1'b0;
    dbr.rsp_valid = 1'b0;
    rsp_out_crd_rtn = 1'b0;
    dat_out_crd_rtn = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Run the moved-agent case alone, at a size where the trackers run out
    moved_only = $test$plusargs("moved_agents");
    if (moved_only) begin
      phase = 7;
      $display("[%0d] phase 7: minimum 2, one agent moved at a time under saturating load", cyc);
      moved_agents();
    end else begin
      all_phases();
    end

    phase = 8;
    @(negedge clk);
    generate_on = 1'b0;
    credit_hold = 1'b0;
    look.ready  = 1'b1;
    $display("[%0d] drain", cyc);
    for (int count = 0; count < DRAIN_CYCLES; count++) begin
      @(posedge clk);
      if ((txns.size() == 0) && (request_queue.size() == 0)) begin
        break;
      end
    end
    finish_test();
  end

  task automatic all_phases();
    extra_credit_returns();

    phase = 1;
    generate_on = 1'b1;
    $display("[%0d] phase 1: default configuration, colliding lines", cyc);
    run_phase();

    phase = 2;
    configure(8);
    load_percent = 90;
    hold_ack_percent = 40;
    $display("[%0d] phase 2: four partitions, minimum 8, held acknowledgments", cyc);
    run_phase();

    phase = 3;
    configure(20);
    hold_ack_percent = 60;
    $display("[%0d] phase 3: minimum 20, credit back-pressure", cyc);
    run_phase();

    phase = 4;
    credit_hold = 1'b0;
    hold_ack_percent = 50;
    $display("[%0d] phase 4: minimums raised and lowered, agents moved", cyc);
    run_phase();

    phase = 5;
    $display("[%0d] phase 5: trackers held for a partition whose minimum is lowered", cyc);
    held_minimum_lowered();

    // Leave one agent alone in its partition beside a high minimum, so that its own retried
    // requests are the only ones that hold back its fresh requests
    phase = 6;
    @(negedge clk);
    generate_on = 1'b1;
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      cfg.agent_part[agent] = PART_W'(agent % (NUM_PARTS - 1));
    end
    cfg.agent_part[LONE_AGENT] = PART_W'(NUM_PARTS - 1);
    cfg.trk_min = '0;
    cfg.trk_min[0] = (TRK_W + 1)'(90);
    cfg_changed_at = cyc;
    hold_ack_percent = 50;
    $display("[%0d] phase 6: one agent alone in its partition beside a minimum of 90", cyc);
    run_phase();

    grant_queue_limit();
  endtask

  // Return one credit beyond the initial count on RSP_OUT and on DAT_OUT at idle
  // Every further return is then held until both channels have spent their 16 credits, so a
  // home that counted the extra return sends a 17th flit, which the credit check above fails.
  task automatic extra_credit_returns();
    int empty_cycles;
    $display("[%0d] extra credit returns at idle, then every return held", cyc);
    repeat (10) @(negedge clk);
    if ((rsp_credits_held != RSP_OUT_CREDITS) || (dat_credits_held != DAT_OUT_CREDITS)) begin
      fail("credits out before the extra returns");
    end
    rsp_extra_due = 1'b1;
    repeat (3) @(negedge clk);
    dat_extra_due = 1'b1;
    repeat (3) @(negedge clk);
    credit_hold = 1'b1;
    generate_on = 1'b1;
    empty_cycles = 0;
    for (int count = 0; (count < 20000) && (empty_cycles < 200); count++) begin
      @(negedge clk);
      look.ready = 1'b1;
      empty_cycles = ((rsp_credits_held == 0) && (dat_credits_held == 0)) ? empty_cycles + 1 : 0;
    end
    $display("[%0d] RSP_OUT credits held %0d, DAT_OUT credits held %0d, %0d cycles with none", cyc,
             rsp_credits_held, dat_credits_held, empty_cycles);
    if (empty_cycles < 200) begin
      fail("the channels never spent every credit while returns were held");
    end
    if ((seen_err[ERR_RSP_RETURN] != 1) || (seen_err[ERR_DAT_RETURN] != 1)) begin
      fail($sformatf("extra returns reported %0d times on RSP_OUT and %0d times on DAT_OUT, expected once each",
                     seen_err[ERR_RSP_RETURN], seen_err[ERR_DAT_RETURN]));
    end
    credit_hold = 1'b0;
  endtask

  // Make grant offers while five and six retry and grant flits wait
  // RSP_OUT credits are held while the trackers are full, so retries fill the queue and the
  // retried agents keep waiting. New requests are then paused while the trackers end, and
  // single credit returns take the queue down to six and then five flits. There every offer
  // that a free tracker would allow must still be refused.
  task automatic grant_queue_limit();
    int unsigned offers_before[WAIT_LEVELS];
    @(negedge clk);
    phase = 0;
    generate_on = 1'b0;
    credit_hold = 1'b0;
    look.ready = 1'b1;
    hold_ack_percent = 0;
    drain_all();
    configure(0);
    repeat (100) @(negedge clk);
    $display("[%0d] grant offers while RSP_OUT credits are held and the retry and grant queue fills",
             cyc);
    offers_before = stat_offer_waiting;

    // Fill the trackers with reads acknowledged late
    load_percent = 100;
    hold_ack_percent = 100;
    generate_on = 1'b1;
    repeat (400) @(negedge clk);

    // Hold RSP_OUT credits until six flits wait, then pause new requests
    rsp_credit_hold = 1'b1;
    for (int count = 0; count < 2000; count++) begin
      if (response_waiting >= int'(REQUEST_WAIT_LIMIT)) break;
      @(negedge clk);
    end
    generate_on = 1'b0;
    requests_paused = 1'b1;
    $display("[%0d] %0d retry and grant flits wait, %0d trackers free in the model", cyc,
             response_waiting, model_free);
    if (response_waiting < int'(REQUEST_WAIT_LIMIT)) begin
      fail("the retry and grant queue never reached six flits while RSP_OUT credits were held");
    end

    // Let the trackers whose reads are done end
    repeat (1000) @(negedge clk);

    // Return single credits down to each level and stay there
    for (int level = int'(REQUEST_WAIT_LIMIT); level > int'(GRANT_WAIT_LIMIT); level--) begin
      for (int count = 0; (count < 200) && (response_waiting > level); count++) begin
        rsp_return_now = 1'b1;
        repeat (4) @(negedge clk);
      end
      $display("[%0d] %0d retry and grant flits wait, %0d trackers free in the model", cyc,
               response_waiting, model_free);
      repeat (LEVEL_HOLD_CYCLES) @(negedge clk);
    end

    // Release the credits and the requests
    rsp_credit_hold = 1'b0;
    requests_paused = 1'b0;
    hold_ack_percent = 0;
    drain_all();
    $display("grant queue limit: %0d offers that a tracker allowed with 5 flits waiting, %0d with 6",
             stat_offer_waiting[5] - offers_before[5], stat_offer_waiting[6] - offers_before[6]);
    if ((stat_offer_waiting[5] == offers_before[5])
        || (stat_offer_waiting[6] == offers_before[6])) begin
      fail("no offer that a tracker allowed was made with 5 or 6 retry and grant flits waiting");
    end
  endtask

  // Wait until every transaction has ended
  task automatic drain_all();
    for (int count = 0; count < DRAIN_CYCLES; count++) begin
      @(negedge clk);
      if ((txns.size() == 0) && (request_queue.size() == 0) && (resend_queue.size() == 0)) begin
        break;
      end
    end
  endtask

  // Fill the trackers held for partition 0, then lower its minimum and send its requests
  // The partition's agents take trackers under a minimum of 60 and their transactions end,
  // so the ended trackers are held. An idle agent's first request then takes a free tracker
  // beside them. With the minimum lowered to 0 the held trackers count as free while they
  // are returned, and the partition's requests are judged under the rule.
  task automatic held_minimum_lowered();
    @(negedge clk);
    generate_on = 1'b0;
    credit_hold = 1'b0;
    look.ready = 1'b1;
    hold_ack_percent = 100;
    drain_all();
    configure(0);
    cfg.trk_min[0] = (TRK_W + 1)'(60);
    repeat (2 * CFG_SETTLE_CYCLES) @(negedge clk);
    for (int count = 0; count < 70; count++) begin
      new_request(NUM_PARTS * (count % (NUM_AGENTS / NUM_PARTS)));
      @(negedge clk);
    end
    drain_all();
    $display("[%0d] held for partition 0: %0d, free %0d", cyc, model_pool[0], model_free);
    if (model_pool[0] < 20) begin
      fail($sformatf("only %0d trackers held for partition 0", model_pool[0]));
    end
    hold_ack_percent = 0;
    new_request(NUM_PARTS);
    drain_all();
    cfg.trk_min[0] = '0;
    cfg_changed_at = cyc;
    repeat (CFG_SETTLE_CYCLES + 1) @(negedge clk);
    for (int count = 0; count < 30; count++) begin
      new_request(NUM_PARTS * (count % (NUM_AGENTS / NUM_PARTS)));
      @(negedge clk);
    end
    drain_all();
  endtask

  // Move one agent at a time while every agent keeps its requests outstanding
  // With a minimum of 2 and no tracker free, a moved agent's first tracker in its new
  // partition can only come from the trackers held there.
  task automatic moved_agents();
    @(negedge clk);
    configure(2);
    generate_on = 1'b1;
    credit_hold = 1'b0;
    load_percent = 100;
    outstanding_limit = 12;
    hold_ack_percent = 0;
    for (int move = 0; move < int'(MOVES); move++) begin
      int agent;
      int part;
      int gap;
      gap = random_range(50, 250);
      for (int count = 0; count < gap; count++) begin
        @(negedge clk);
        look.ready = random_range(0, 19) != 0;
      end
      agent = random_range(0, NUM_AGENTS - 1);
      part = (int'(cfg.agent_part[agent]) + random_range(1, NUM_PARTS - 1)) % NUM_PARTS;
      cfg.agent_part[agent] = PART_W'(part);
      cfg_changed_at = cyc;
    end
    repeat (500) @(negedge clk);
    outstanding_limit = 24;
  endtask

  task automatic run_phase();
    for (int count = 0; count < PHASE_CYCLES; count++) begin
      @(negedge clk);
      if (phase == 3) begin
        credit_hold = (count % 1000) > 800;
      end
      if ((phase == 4) && ((count % 600) == 0)) begin
        reconfigure((count / 600) % 2 == 0);
      end
      look.ready = random_range(0, 19) != 0;
      if ((count % 4000) == 0) begin
        $display(
            "[%0d] admitted %0d retried %0d granted %0d completed %0d chained %0d replays %0d victims %0d live %0d",
            cyc, stat_admitted, stat_retried, stat_granted, stat_completed, stat_chained,
            stat_replays, stat_victims, txns.size());
      end
    end
  endtask

  task automatic finish_test();
    repeat (10) @(posedge clk);
    $display(
        "[%0d] admitted %0d retried %0d granted %0d completed %0d chained %0d replays %0d victims %0d",
        cyc, stat_admitted, stat_retried, stat_granted, stat_completed, stat_chained, stat_replays,
        stat_victims);
    if (txns.size() != 0) begin
      fail($sformatf("%0d transactions never completed", txns.size()));
      foreach (txns[key]) begin
        $display("  %0h progress %0d trk %0d kind %0d rsp %0b beats %0d/%0d mwr %0b%0b ack %0b",
                 key, txns[key].progress, txns[key].trk, txns[key].kind, txns[key].rsp_seen,
                 txns[key].beats, txns[key].write_beats, txns[key].mwr_seen, txns[key].mwr_done,
                 txns[key].ack_sent);
      end
    end
    busy.query_set = '0;
    #1;
    if (busy.busy != '0) begin
      fail($sformatf("ways %04h still busy after the drain", busy.busy));
    end
    // Trackers held for partitions below their minimum stay held after the drain
    begin
      int held_back;
      held_back = 0;
      for (int part = 0; part < NUM_PARTS; part++) begin
        held_back += model_pool[part];
        if (model_pool[part] > int'(cfg.trk_min[part])) begin
          fail($sformatf(
               "%0d trackers held for partition %0d above its minimum %0d",
               model_pool[part],
               part,
               cfg.trk_min[part]
               ));
        end
      end
      if (model_free + held_back != TRACKERS) begin
        fail($sformatf(
             "free count %0d and %0d held for partitions at the end", model_free, held_back));
      end
      if (int'(u_dut.u_admit.free_count) != model_free) begin
        fail($sformatf(
             "home's free count %0d, model %0d at the end", u_dut.u_admit.free_count, model_free));
      end
    end
    $display("admission: %0d first trackers of a partition taken from its held trackers",
             stat_first_held);
    $display("requests held above four flits after an offer refused for room: %0d cycles",
             stat_request_room_held);
    if (stat_request_room_held == 0) begin
      fail("no request waited above four flits after an offer refused for room");
    end
    $display("grant offers that a tracker allowed, by retry and grant flits waiting 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
             stat_offer_waiting[0], stat_offer_waiting[1], stat_offer_waiting[2],
             stat_offer_waiting[3], stat_offer_waiting[4], stat_offer_waiting[5],
             stat_offer_waiting[6], stat_offer_waiting[7]);
    if (moved_only) begin
      if ((stat_first_held == 0) || (stat_paused == 0)) begin
        fail("the run never moved an agent or took a first tracker from the held ones");
      end
    end else begin
      check_phase_cases();
    end
    for (int bit_index = 0; bit_index < ERR_BITS; bit_index++) begin
      if (seen_err[bit_index] != want_err[bit_index]) begin
        fail($sformatf(
             "err_events[%0d]: %0d pulses, %0d expected",
             bit_index,
             seen_err[bit_index],
             want_err[bit_index]
             ));
      end
    end
    $display(
        "protocol errors injected: no reservation %0d, bad request %0d, ack %0d, write data %0d",
        want_err[ERR_NO_RESERVATION], want_err[ERR_BAD_REQUEST], want_err[ERR_ACK],
        want_err[ERR_WRITE_DATA]);
    if (errors == 0) begin
      $display("PASS shn_trk unit test");
    end else begin
      $display("FAIL shn_trk unit test: %0d errors", errors);
    end
    $finish;
  endtask

  // Check that the phases reached every admission case
  task automatic check_phase_cases();
    $display("lookups with the stash barred behind an error or sweep victim: %0d",
             stat_stash_barred);
    if (stat_stash_barred == 0) fail("no lookup re-entered with its stash barred");
    $display(
        "admission: %0d fresh requests retried behind a waiting agent, %0d ended trackers held for a partition, %0d grants and %0d fresh requests on them",
        stat_blocked, stat_pool_held, stat_pool_granted, stat_pool_fresh);
    if ((stat_blocked == 0) || (stat_pool_held == 0) || (stat_pool_granted == 0)) begin
      fail("the run never retried behind a waiting agent or held an ended tracker for a partition");
    end
    $display(
        "admission: %0d fresh requests retried behind the agent's own retried ones, %0d held trackers returned, %0d takes judged by the rule while held trackers were beyond a minimum, %0d first trackers taken free beside held ones, %0d first trackers of moved agents",
        stat_own_blocked, stat_returned, stat_excess_judged, stat_first_free, stat_moved_first);
    if ((stat_own_blocked == 0) || (stat_returned == 0) || (stat_excess_judged == 0)
        || (stat_first_free == 0) || (stat_moved_first == 0)) begin
      fail(
          "the run missed one of the admission cases of trackers held beyond a minimum, first trackers, moved agents or own retries");
    end
    $display("admission: %0d cycles paused after a change of the minimums or the partition map",
             stat_paused);
    if (stat_paused == 0) begin
      fail("the run never changed the minimums or the partition map");
    end
    $display(
        "admission: %0d fresh requests that the rule would admit retried behind the agent's own retried ones",
        stat_own_decisive);
    if (stat_own_decisive == 0) begin
      fail("no fresh request was held back by its agent's own retried ones alone");
    end
  endtask

endmodule
