// Snoop unit testbench

module shn_snp_tb
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = 16,
    parameter int unsigned VICTIMS  = 8
);

  localparam int unsigned ENTRIES = TRACKERS + VICTIMS;
  localparam int unsigned ERR_W = 6;
  localparam int unsigned ERR_RSP_UNMATCHED = 0;
  localparam int unsigned ERR_BEAT_UNMATCHED = 1;
  localparam int unsigned ERR_CREDIT_EXCESS = 3;
  localparam int unsigned ERR_BEATS_DISOWNED = 4;
  localparam int unsigned PHASE_CYCLES = 8000;
  localparam int unsigned DRAIN_CYCLES = 4000;
  localparam int unsigned DONE_BOUND = 200;

  // Name the answers a snooped CA can give
  localparam int ANSWER_ACK = 1;
  localparam int ANSWER_CLEAN = 2;
  localparam int ANSWER_DIRTY = 3;
  localparam int ANSWER_FWD = 4;
  localparam int ANSWER_DISOWN = 5;
  localparam int ANSWER_FWD_ACK = 6;

  typedef struct {
    int           due;
    rsp_in_flit_t flit;
  } rsp_event_t;

  typedef struct {
    int           due;
    dat_in_flit_t flit;
  } beat_event_t;

  typedef struct {
    int                due;
    logic [HTID_W-1:0] htid;
  } write_event_t;

  typedef struct {
    logic [CA_W-1:0]   target;
    logic [TRK_W-1:0]  tracker;
    logic [LINE_W-1:0] line;
  } offer_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  shn_snpjob_if snpjob ();
  shn_vic_if vic ();
  shn_snpdone_if snpdone ();
  shn_rspin_if rspin ();
  shn_datin_if datin ();
  shn_stash_if stash ();
  shn_mwr_if mwr ();

  logic                  snp_valid;
  snp_flit_t             snp_flit;
  logic                  snp_crd_rtn;
  logic      [ERR_W-1:0] err_events;

  shn_snp #(
      .TRACKERS(TRACKERS),
      .VICTIMS (VICTIMS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .snpjob(snpjob),
      .vic(vic),
      .snpdone(snpdone),
      .rspin(rspin),
      .datin(datin),
      .stash(stash),
      .mwr(mwr),
      .snp_valid(snp_valid),
      .snp_flit(snp_flit),
      .snp_crd_rtn(snp_crd_rtn),
      .err_events(err_events)
  );

  // Model the data buffer and the write-back buffer
  // The data buffer takes every beat that the snoop unit discards.
  logic dbuf_open;
  logic wbb_running;

  assign datin.ready_dbuf = dbuf_open || (datin.valid && datin.discard);
  assign datin.ready_wbb  = wbb_running && !datin.hold;
  assign datin.stray      = 1'b0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model the entries, trackers first, then victims
  bit                        busy               [  ENTRIES];
  logic         [LINE_W-1:0] model_line         [  ENTRIES];
  int                        model_part         [  ENTRIES];
  logic         [NUM_CA-1:0] want_inv           [  ENTRIES];
  logic         [NUM_CA-1:0] want_home          [  ENTRIES];
  bit                        want_fwd           [  ENTRIES];
  snp_flit_t                 fwd_flit           [  ENTRIES];
  logic         [NUM_CA-1:0] owed               [  ENTRIES];
  int                        answer             [  ENTRIES] [NUM_CA];
  int                        beats_due          [  ENTRIES];
  bit                        got_data           [  ENTRIES];
  bit                        got_dirty          [  ENTRIES];
  bit                        got_lost           [  ENTRIES];
  int                        dirty_ca           [  ENTRIES];
  int                        write_state        [  ENTRIES];
  int                        ready_since        [  ENTRIES];
  int                        salt               [  ENTRIES];
  bit                        stash_pending      [ TRACKERS];
  logic         [NUM_CA-1:0] home_target        [ TRACKERS];
  logic         [BEAT_W-1:0] wbb_data           [  VICTIMS] [     2];
  logic         [BEAT_W-1:0] dirty_data         [  VICTIMS] [     2];
  bit                        dirty_taken        [  VICTIMS] [     2];

  // Keep the port order
  int                        part_order         [NUM_PARTS] [     $];
  int                        fwd_order          [        $];
  bit                        early_beat         [  ENTRIES] [NUM_CA] [2];
  int                        fwd_ca             [  ENTRIES];
  int                        mc_sent            [  ENTRIES];
  int                        others_since       [NUM_PARTS];
  offer_t                    offers_sent        [        $];

  // Queue the traffic of the agent and memory models
  rsp_event_t                rsp_pending        [        $];
  rsp_event_t                rsp_parked         [        $];
  beat_event_t               beat_pending       [        $];
  beat_event_t               beat_parked        [        $];
  dat_in_flit_t              rx_fifo            [        $];
  write_event_t              write_pending      [        $];
  int                        credit_due         [        $];
  bit                        answers_paused;

  // Count the credits of the home
  int                        home_credits;
  bit                        credit_return_last;

  // Control the run and count its corners
  int                        cyc;
  int                        errors;
  bit                        traffic_on;
  int                        job_percent;
  int                        victim_percent;
  int                        credit_delay;
  int                        seen_err           [    ERR_W];
  int                        want_err           [    ERR_W];
  int                        stat_flits;
  int                        stat_pool_flits;
  int                        stat_jobs;
  int                        stat_victims;
  int                        stat_writes;
  int                        stat_offers;
  int                        stat_no_credit;
  int                        stat_last_credit;
  int                        stat_victims_full;
  int                        stat_offer_wait;
  int                        stat_write_stall;
  int                        stat_beat_first;
  int                        stat_clean_stored;
  int                        stat_first_cycle;
  int                        stat_burst_jobs;
  int                        stat_disowned;
  int                        stat_hold;
  int                        stat_fwd_acked;
  int                        stat_turn_wait;
  int                        stat_fwd_behind;

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic logic [BEAT_W-1:0] pattern(int entry, int ca, int beat, int count);
    return {8{entry[7:0], ca[7:0], beat[7:0], 8'h5a}} ^ BEAT_W'(count);
  endfunction

  function automatic logic [HTID_W-1:0] htid_of(int entry);
    if (entry < TRACKERS) begin
      return HTID_W'(entry);
    end
    return HTID_W'(NUM_TRK + entry - TRACKERS);
  endfunction

  // Map a home transaction ID to a model entry, or -1
  function automatic int entry_of(logic [HTID_W-1:0] htid);
    if (htid < HTID_W'(TRACKERS)) begin
      return int'(htid);
    end
    if ((htid >= HTID_W'(NUM_TRK)) && (htid < HTID_W'(NUM_TRK + VICTIMS))) begin
      return TRACKERS + int'(htid) - NUM_TRK;
    end
    return -1;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR %s", cyc, message);
    if (errors == 21) begin
      $display("FAIL shn_snp unit test: too many errors");
      $finish;
    end
  endtask

  // Clear the models at reset
  task automatic clear_models();
    for (int entry = 0; entry < ENTRIES; entry++) begin
      busy[entry]        = 1'b0;
      want_inv[entry]    = '0;
      want_home[entry]   = '0;
      want_fwd[entry]    = 1'b0;
      owed[entry]        = '0;
      beats_due[entry]   = 0;
      write_state[entry] = 0;
    end
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      stash_pending[tracker] = 1'b0;
    end
    for (int part = 0; part < NUM_PARTS; part++) begin
      part_order[part].delete();
      others_since[part] = 0;
    end
    fwd_order.delete();
    offers_sent.delete();
    rsp_pending.delete();
    rsp_parked.delete();
    beat_pending.delete();
    beat_parked.delete();
    rx_fifo.delete();
    write_pending.delete();
    credit_due.delete();
    home_credits       = SNP_CREDITS;
    credit_return_last = 1'b0;
  endtask

  // Quiet every input
  task automatic quiet_inputs();
    snpjob.valid  = 1'b0;
    snpjob.job    = '0;
    vic.alloc     = 1'b0;
    vic.victim    = '0;
    rspin.valid   = 1'b0;
    rspin.flit    = '0;
    datin.valid   = 1'b0;
    datin.flit    = '0;
    stash.valid   = 1'b0;
    stash.tracker = '0;
    stash.target  = '0;
    stash.line    = '0;
    mwr.ready     = 1'b0;
    mwr.done      = 1'b0;
    mwr.done_htid = '0;
    mwr.done_err  = 1'b0;
    snp_crd_rtn   = 1'b0;
    dbuf_open     = 1'b0;
    wbb_running   = 1'b0;
  endtask

  // Sample

  always @(posedge clk) begin
    if (!rst_n) begin
      check_quiet_in_reset();
    end else begin
      cyc++;
      sample ();
    end
  end

  // Outputs stay idle once reset has been seen
  bit reset_seen;

  task automatic check_quiet_in_reset();
    if (reset_seen && (snp_valid || snpdone.valid || vic.done || mwr.valid || (err_events != '0))) begin
      fail("an output is active during reset");
    end
    reset_seen = 1'b1;
  endtask

  task automatic sample ();
    check_victim_offer();
    check_port();
    take_response();
    take_beat();
    take_write();
    take_write_done();
    take_snoop_done();
    take_victim_done();
    take_stash_offer();
    take_jobs();
    check_progress();
    for (int bit_index = 0; bit_index < ERR_W; bit_index++) begin
      seen_err[bit_index] += int'(err_events[bit_index]);
    end
  endtask

  // Keep one victim entry for every partition that holds none, and offer a free entry
  task automatic check_victim_offer();
    int free_count;
    int held[NUM_PARTS];
    int empty_others;
    bit want_avail;
    free_count = 0;
    held = '{default: 0};
    for (int slot = 0; slot < VICTIMS; slot++) begin
      if (busy[TRACKERS+slot]) begin
        held[model_part[TRACKERS+slot]]++;
      end else begin
        free_count++;
      end
    end
    if (free_count == 0) begin
      stat_victims_full++;
    end
    for (int part = 0; part < NUM_PARTS; part++) begin
      empty_others = 0;
      for (int other = 0; other < NUM_PARTS; other++) begin
        if ((other != part) && (held[other] == 0)) begin
          empty_others++;
        end
      end
      want_avail = free_count > empty_others;
      if (vic.avail[part] != want_avail) begin
        fail($sformatf(
             "avail[%0d] is %0d with %0d free entries and holdings %0d %0d %0d %0d",
             part,
             vic.avail[part],
             free_count,
             held[0],
             held[1],
             held[2],
             held[3]
             ));
      end
    end
    if ((free_count != 0) && ((int'(vic.next_vic) >= VICTIMS) || busy[TRACKERS+int'(vic.next_vic)])) begin
      fail($sformatf("next_vic %0d is not a free entry", vic.next_vic));
    end
  endtask

  // Check each snoop flit against the jobs and plan its answer
  task automatic check_port();
    int entry;
    int ca;
    bit pool;
    bit taken;
    snp_flit_t flit;

    // Judge the send by the credits the home had in its cycle
    taken = credit_return_last && ((home_credits != SNP_CREDITS) || snp_valid);
    if (snp_valid) begin
      flit = snp_flit;
      pool = flit.opcode != SNP_FWD_SHARED && flit.opcode != SNP_FWD_UNIQUE
          && flit.opcode != SNP_FWD_ONCE;
      if (home_credits == 0) begin
        fail("a snoop was sent without a credit");
      end else if (pool && (home_credits == 1)) begin
        fail($sformatf("opcode %0d took the credit kept for forwarding snoops", flit.opcode));
      end
      if (home_credits == 1) begin
        stat_last_credit++;
      end
      stat_flits++;
      stat_pool_flits += int'(pool);
      credit_due.push_back(cyc + random_range(1, credit_delay));
    end
    if (home_credits == 0) begin
      stat_no_credit++;
    end
    home_credits = home_credits + int'(taken) - int'(snp_valid);
    credit_return_last = snp_crd_rtn;
    if (!snp_valid) begin
      return;
    end

    // Match stash snoops to the offers in the order accepted
    if (flit.opcode == SNP_STASH) begin
      if (offers_sent.size() == 0) begin
        fail("a stash snoop was sent with no offer accepted");
      end else if ((flit.dst != AGENT_W'(offers_sent[0].target))
          || (flit.htid != HTID_W'(offers_sent[0].tracker)) || (flit.line != offers_sent[0].line)
          || (flit.fwd_agent != '0) || (flit.fwd_txn != '0)) begin
        fail($sformatf("stash snoop dst %0d htid %0d differs from its offer", flit.dst, flit.htid));
        void'(offers_sent.pop_front());
      end else begin
        stash_pending[offers_sent[0].tracker] = 1'b0;
        schedule_stash_answer(offers_sent.pop_front());
      end
      return;
    end

    // Match the snoops of a job
    entry = entry_of(flit.htid);
    ca = int'(flit.dst);
    if ((entry < 0) || !busy[entry] || (ca >= NUM_CA)) begin
      fail($sformatf(
           "snoop opcode %0d htid %0d dst %0d names no job", flit.opcode, flit.htid, flit.dst));
      return;
    end
    if (flit.line != model_line[entry]) begin
      fail($sformatf("snoop htid %0d has the wrong line", flit.htid));
    end
    case (flit.opcode)
      SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE: begin
        if (!want_fwd[entry] || (flit != fwd_flit[entry])) begin
          fail($sformatf("forwarding snoop htid %0d dst %0d is not the one owed", flit.htid, ca));
          return;
        end
        if ((fwd_order.size() == 0) || (fwd_order[0] != entry)) begin
          fail($sformatf("forwarding snoop htid %0d overtook an older one", flit.htid));
        end else begin
          void'(fwd_order.pop_front());
        end
        want_fwd[entry] = 1'b0;
        schedule_answer(entry, ca,
                        (answer[entry][ca] == ANSWER_FWD_ACK) ? ANSWER_FWD_ACK : ANSWER_FWD);
      end
      SNP_INV, SNP_INV_HOME: begin
        if ((flit.fwd_agent != '0) || (flit.fwd_txn != '0)) begin
          fail($sformatf("snoop htid %0d sends forwarding fields", flit.htid));
        end
        if (flit.opcode == SNP_INV ? !want_inv[entry][ca] : !want_home[entry][ca]) begin
          fail($sformatf("snoop opcode %0d htid %0d dst %0d is not owed", flit.opcode, flit.htid, ca
               ));
          return;
        end
        if ((part_order[model_part[entry]].size() == 0)
            || (part_order[model_part[entry]][0] != entry)) begin
          fail($sformatf(
               "snoop htid %0d left ahead of an older job of partition %0d",
               flit.htid,
               model_part[entry]
               ));
        end
        if (flit.opcode == SNP_INV) begin
          want_inv[entry][ca] = 1'b0;
          schedule_answer(entry, ca, ANSWER_ACK);
        end else begin
          want_home[entry][ca] = 1'b0;
          schedule_answer(entry, ca, answer[entry][ca]);
        end
        if (((want_inv[entry] | want_home[entry]) == '0)
            && (part_order[model_part[entry]].size() != 0)
            && (part_order[model_part[entry]][0] == entry)) begin
          void'(part_order[model_part[entry]].pop_front());
        end
        mc_sent[entry]++;
        check_turns(model_part[entry]);
      end
      default: fail($sformatf("snoop opcode %0d is reserved", flit.opcode));
    endcase
  endtask

  // Serve the partitions one flit at a time
  // A partition in the middle of a job waits for at most one flit of each other partition.
  task automatic check_turns(int sender);
    int head;
    others_since[sender] = 0;
    for (int part = 0; part < NUM_PARTS; part++) begin
      if (part == sender) begin
        continue;
      end
      head = (part_order[part].size() != 0) ? part_order[part][0] : -1;
      if ((head < 0) || (mc_sent[head] == 0)) begin
        others_since[part] = 0;
      end else begin
        others_since[part]++;
        if (others_since[part] > stat_turn_wait) begin
          stat_turn_wait = others_since[part];
        end
        if (others_since[part] > NUM_PARTS - 1) begin
          fail($sformatf(
               "partition %0d waited for %0d flits of other partitions", part, others_since[part]));
        end
      end
    end
  endtask

  // Send an answer, with beats ahead of it or behind it
  task automatic schedule_answer(int entry, int ca, int kind);
    rsp_event_t  event_rsp;
    beat_event_t event_beat;
    event_rsp.due        = cyc + ((kind == ANSWER_DISOWN) ? 80 : random_range(1, 30));
    event_rsp.flit       = '0;
    event_rsp.flit.src   = AGENT_W'(ca);
    event_rsp.flit.htid  = htid_of(entry);
    event_rsp.flit.txn   = TXN_W'($urandom);
    event_rsp.flit.dirty = kind == ANSWER_DIRTY;
    case (kind)
      ANSWER_FWD: event_rsp.flit.opcode = RSPI_SNP_FWD;
      ANSWER_CLEAN, ANSWER_DIRTY: event_rsp.flit.opcode = RSPI_SNP_DATA;
      default: event_rsp.flit.opcode = RSPI_SNP_ACK;
    endcase
    if (kind == ANSWER_FWD_ACK) begin
      // Acknowledge the forwarding snoop first, which the home must drop, then answer it
      event_rsp.flit.opcode = RSPI_SNP_ACK;
      event_rsp.due = cyc + 5;
      rsp_pending.push_back(event_rsp);
      event_rsp.flit.opcode = RSPI_SNP_FWD;
      event_rsp.due = cyc + 60;
    end
    if (answers_paused) begin
      rsp_parked.push_back(event_rsp);
    end else begin
      rsp_pending.push_back(event_rsp);
    end
    if ((kind == ANSWER_CLEAN) || (kind == ANSWER_DIRTY) || (kind == ANSWER_DISOWN)) begin
      salt[entry]++;
      for (int beat = 0; beat < 2; beat++) begin
        event_beat.due        = cyc + ((kind == ANSWER_DISOWN) ? beat + 1 : random_range(1, 30));
        event_beat.flit       = '0;
        event_beat.flit.src   = AGENT_W'(ca);
        event_beat.flit.htid  = htid_of(entry);
        event_beat.flit.beat  = beat[0];
        event_beat.flit.kind  = DATI_SNOOP;
        event_beat.flit.dirty = (kind == ANSWER_DIRTY) || (kind == ANSWER_DISOWN);
        event_beat.flit.be    = '1;
        event_beat.flit.data  = pattern(entry, ca, beat, salt[entry]);
        if ((kind == ANSWER_DIRTY) && (entry >= TRACKERS)) begin
          dirty_data[entry-TRACKERS][beat] = event_beat.flit.data;
        end
        if (event_beat.due < event_rsp.due) begin
          stat_beat_first++;
        end
        if (answers_paused) begin
          beat_parked.push_back(event_beat);
        end else begin
          beat_pending.push_back(event_beat);
        end
      end
      beats_due[entry] += 2;
    end
  endtask

  // Answer a stash snoop, which the trackers take and this unit ignores
  task automatic schedule_stash_answer(offer_t offer);
    rsp_event_t event_rsp;
    event_rsp.due         = cyc + random_range(1, 20);
    event_rsp.flit        = '0;
    event_rsp.flit.opcode = $urandom_range(1) ? RSPI_STASH_TAKE : RSPI_STASH_DECLINE;
    event_rsp.flit.src    = AGENT_W'(offer.target);
    event_rsp.flit.htid   = HTID_W'(offer.tracker);
    event_rsp.flit.txn    = TXN_W'($urandom);
    rsp_pending.push_back(event_rsp);
  endtask

  // Record the answer delivered in this cycle
  task automatic take_response();
    int entry;
    int ca;
    if (!rspin.valid || !(rspin.flit.opcode inside {RSPI_SNP_ACK, RSPI_SNP_FWD, RSPI_SNP_DATA})) begin
      return;
    end
    entry = entry_of(rspin.flit.htid);
    ca = int'(rspin.flit.src);
    if ((entry < 0) || (ca >= NUM_CA) || !busy[entry] || !owed[entry][ca]) begin
      want_err[ERR_RSP_UNMATCHED]++;
      return;
    end
    if ((entry < TRACKERS) && (fwd_ca[entry] == ca) && (rspin.flit.opcode == RSPI_SNP_ACK)) begin
      // Drop an acknowledgment of a forwarding snoop
      want_err[ERR_RSP_UNMATCHED]++;
      stat_fwd_acked++;
      return;
    end
    owed[entry][ca] = 1'b0;

    // Report the beats taken ahead of an acknowledgment, one event a beat
    if (rspin.flit.opcode == RSPI_SNP_ACK) begin
      for (int half = 0; half < 2; half++) begin
        if (early_beat[entry][ca][half]) begin
          want_err[ERR_BEATS_DISOWNED+half]++;
          stat_disowned++;
        end
      end
    end
    if (rspin.flit.opcode == RSPI_SNP_DATA) begin
      got_data[entry]  = 1'b1;
      got_dirty[entry] = got_dirty[entry] || rspin.flit.dirty;
    end else if ((rspin.flit.opcode == RSPI_SNP_ACK) && (entry < TRACKERS)
        && home_target[entry][ca]) begin
      // The owner acknowledged without data
      got_lost[entry] = 1'b1;
      want_err[ERR_RSP_UNMATCHED]++;
    end
  endtask

  // Take the beat on DAT_IN and keep what the write-back buffer stores
  task automatic take_beat();
    int entry;
    int slot;
    int ca;
    bit taken;
    dat_in_flit_t beat;
    if (!datin.valid) begin
      return;
    end
    stat_hold += int'(datin.hold);
    beat  = datin.flit;
    entry = entry_of(beat.htid);
    ca    = int'(beat.src);
    taken = htid_is_victim(beat.htid) ? datin.ready_wbb : datin.ready_dbuf;
    if (!taken) begin
      return;
    end
    void'(rx_fifo.pop_front());
    if ((entry < 0) || !busy[entry] || (ca >= NUM_CA) || (beats_due[entry] == 0)) begin
      want_err[ERR_BEAT_UNMATCHED]++;
      if (!datin.discard) begin
        fail($sformatf("an unexpected beat htid %0d from %0d was kept", beat.htid, ca));
      end
      return;
    end
    beats_due[entry]--;
    if (owed[entry][ca]) begin
      early_beat[entry][ca][beat.beat] = 1'b1;
    end
    if (entry < TRACKERS) begin
      if (datin.discard) begin
        fail($sformatf("a snoop beat owed to tracker %0d was discarded", entry));
      end
      return;
    end
    slot = entry - TRACKERS;
    if ((write_state[entry] != 0) && !datin.discard) begin
      fail($sformatf("victim %0d stored a beat after its write left", slot));
    end
    if (ca == dirty_ca[entry]) begin
      if (datin.discard) begin
        fail($sformatf("victim %0d discarded the dirty beat %0d from CA %0d", slot, beat.beat, ca));
      end
      dirty_taken[slot][beat.beat] = 1'b1;
    end else if (!datin.discard) begin
      stat_clean_stored++;
    end
    if (!datin.discard) begin
      wbb_data[slot][beat.beat] = beat.data;
    end
  endtask

  // Check the memory write of a dirty victim
  task automatic take_write();
    int entry;
    int slot;
    write_event_t event_write;
    if (mwr.valid && !mwr.ready) begin
      stat_write_stall++;
    end
    if (!mwr.valid || !mwr.ready) begin
      return;
    end
    entry = entry_of(mwr.htid);
    if ((entry < int'(TRACKERS)) || !busy[entry] || (dirty_ca[entry] < 0)
        || (write_state[entry] != 0)) begin
      fail($sformatf("memory write htid %0d is not owed", mwr.htid));
      return;
    end
    slot = entry - TRACKERS;
    if (mwr.line != model_line[entry]) begin
      fail($sformatf("victim %0d writes the wrong line", slot));
    end
    for (int beat = 0; beat < 2; beat++) begin
      if (!dirty_taken[slot][beat]) begin
        fail($sformatf("victim %0d writes before dirty beat %0d arrived", slot, beat));
      end else if (wbb_data[slot][beat] != dirty_data[slot][beat]) begin
        fail($sformatf("victim %0d writes half %0d of a clean answer", slot, beat));
      end
    end
    write_state[entry] = 1;
    stat_writes++;
    event_write.due  = cyc + random_range(1, 40);
    event_write.htid = mwr.htid;
    write_pending.push_back(event_write);
  endtask

  task automatic take_write_done();
    int entry;
    if (!mwr.done) begin
      return;
    end
    entry = entry_of(mwr.done_htid);
    if ((entry < int'(TRACKERS)) || (write_state[entry] != 1)) begin
      fail($sformatf("memory model answered htid %0d with no write", mwr.done_htid));
      return;
    end
    write_state[entry] = 2;
  endtask

  // Check a tracker's snoop completion
  task automatic take_snoop_done();
    int entry;
    if (!snpdone.valid) begin
      return;
    end
    entry = int'(snpdone.tracker);
    if ((entry >= TRACKERS) || !busy[entry]) begin
      fail($sformatf("snoop done for idle tracker %0d", snpdone.tracker));
      return;
    end
    if ((owed[entry] != '0) || (beats_due[entry] != 0) || want_fwd[entry]
        || ((want_inv[entry] | want_home[entry]) != '0)) begin
      fail(
          $sformatf(
          "tracker %0d done with answers %h or %0d beats owed", entry, owed[entry], beats_due[entry]
          ));
    end
    if ((snpdone.data != got_data[entry]) || (snpdone.dirty != got_dirty[entry])
        || (snpdone.lost != got_lost[entry])) begin
      fail($sformatf(
           "tracker %0d done with data %0d dirty %0d lost %0d, want %0d %0d %0d",
           entry,
           snpdone.data,
           snpdone.dirty,
           snpdone.lost,
           got_data[entry],
           got_dirty[entry],
           got_lost[entry]
           ));
    end
    busy[entry] = 1'b0;
  endtask

  // Check a victim's release
  task automatic take_victim_done();
    int entry;
    if (!vic.done) begin
      return;
    end
    entry = TRACKERS + int'(vic.done_vic);
    if ((int'(vic.done_vic) >= VICTIMS) || !busy[entry]) begin
      fail($sformatf("victim %0d released while free", vic.done_vic));
      return;
    end
    if ((owed[entry] != '0) || (beats_due[entry] != 0)
        || ((want_inv[entry] | want_home[entry]) != '0)) begin
      fail($sformatf(
           "victim %0d released with answers %h or %0d beats owed",
           vic.done_vic,
           owed[entry],
           beats_due[entry]
           ));
    end
    if (write_state[entry] != ((dirty_ca[entry] >= 0) ? 2 : 0)) begin
      fail($sformatf(
           "victim %0d released in write state %0d, dirty CA %0d",
           vic.done_vic,
           write_state[entry],
           dirty_ca[entry]
           ));
    end
    busy[entry] = 1'b0;
  endtask

  task automatic take_stash_offer();
    if (stash.valid && !stash.ready) begin
      stat_offer_wait++;
    end
    if (stash.valid && stash.ready) begin
      offers_sent.push_back('{stash.target, stash.tracker, stash.line});
      stat_offers++;
    end
  endtask

  // Register the jobs of this cycle, the tracker job first
  task automatic take_jobs();
    int entry;
    snoop_job_t job;
    victim_t victim;
    logic [NUM_CA-1:0] owner_bit;
    if (snpjob.valid) begin
      job   = snpjob.job;
      entry = int'(job.htid);
      start_entry(entry, job.line, int'(job.part));
      want_inv[entry]    = job.inv_mask;
      want_home[entry]   = job.home_mask;
      home_target[entry] = job.home_mask;
      want_fwd[entry]    = job.fwd_valid;
      owed[entry]        = job.inv_mask | job.home_mask;
      if (job.fwd_valid) begin
        fwd_flit[entry]             = '0;
        fwd_flit[entry].opcode      = job.fwd_op;
        fwd_flit[entry].dst         = AGENT_W'(job.fwd_target);
        fwd_flit[entry].htid        = job.htid;
        fwd_flit[entry].line        = job.line;
        fwd_flit[entry].fwd_agent   = job.req_agent;
        fwd_flit[entry].fwd_txn     = job.req_txn;
        owed[entry][job.fwd_target] = 1'b1;
        fwd_ca[entry]               = int'(job.fwd_target);
        stat_fwd_behind += int'(fwd_order.size() >= 2);
        fwd_order.push_back(entry);
      end
      if ((job.inv_mask | job.home_mask) != '0) begin
        part_order[job.part].push_back(entry);
      end
      stat_jobs++;
    end
    if (vic.alloc) begin
      victim = vic.victim;
      entry  = TRACKERS + int'(victim.vic);
      start_entry(entry, victim.line, int'(victim.part));
      owner_bit        = victim.owner.valid ? (NUM_CA'(1) << victim.owner.ca) : '0;
      want_inv[entry]  = victim.broadcast ? '0 : (victim.holders & ~owner_bit);
      want_home[entry] = victim.broadcast ? '1 : owner_bit;
      owed[entry]      = want_inv[entry] | want_home[entry];
      if (owed[entry] != '0) begin
        part_order[victim.part].push_back(entry);
      end
      for (int half = 0; half < 2; half++) begin
        dirty_taken[victim.vic][half] = 1'b0;
        wbb_data[victim.vic][half]    = '0;
      end
      stat_victims++;
    end
  endtask

  task automatic start_entry(int entry, logic [LINE_W-1:0] line, int part);
    if (busy[entry]) begin
      fail($sformatf("entry %0d started while busy", entry));
    end
    busy[entry]        = 1'b1;
    model_line[entry]  = line;
    model_part[entry]  = part;
    want_fwd[entry]    = 1'b0;
    beats_due[entry]   = 0;
    got_data[entry]    = 1'b0;
    got_dirty[entry]   = 1'b0;
    got_lost[entry]    = 1'b0;
    write_state[entry] = 0;
    ready_since[entry] = -1;
    mc_sent[entry]     = 0;
    fwd_ca[entry]      = -1;
    early_beat[entry]  = '{default: '{default: 1'b0}};
  endtask

  // Bound the wait of an entry whose answers are all in
  // An entry whose write waits for the memory model is not counted.
  task automatic check_progress();
    bit ready;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      ready = busy[entry] && (owed[entry] == '0) && (beats_due[entry] == 0)
          && (write_state[entry] != 1);
      if (!ready) begin
        ready_since[entry] = -1;
      end else if (ready_since[entry] < 0) begin
        ready_since[entry] = cyc;
      end else if (cyc - ready_since[entry] > DONE_BOUND) begin
        fail($sformatf("entry %0d waits %0d cycles with every answer in", entry, DONE_BOUND));
        ready_since[entry] = cyc;
      end
    end
  endtask

  // Drive

  always @(negedge clk) begin
    if (rst_n) begin
      drive();
    end
  end

  task automatic drive();
    // Leave last cycle's pulses
    snpjob.valid = 1'b0;
    vic.alloc    = 1'b0;
    rspin.valid  = 1'b0;
    mwr.done     = 1'b0;
    snp_crd_rtn  = 1'b0;
    if (stash.valid && stash_taken_last) begin
      stash.valid = 1'b0;
    end
    if (traffic_on) begin
      drive_job();
      drive_victim();
      drive_offer();
    end
    drive_answers();
    drive_memory();
    drive_credits();
  endtask

  // Drop an offer the cycle after it was taken
  bit stash_taken_last;

  always @(posedge clk) begin
    stash_taken_last <= stash.valid && stash.ready;
  end

  // Pick an idle tracker, or -1
  function automatic int idle_tracker();
    int start;
    int tracker;
    start = random_range(0, TRACKERS - 1);
    for (int step = 0; step < TRACKERS; step++) begin
      tracker = (start + step) % TRACKERS;
      if (!busy[tracker] && !stash_pending[tracker]
          && !(stash.valid && (int'(stash.tracker) == tracker))
          && !(snpjob.valid && (int'(snpjob.job.htid) == tracker))) begin
        return tracker;
      end
    end
    return -1;
  endfunction

  // Mask of CAs, each with the given chance, never one of the excluded
  function automatic logic [NUM_CA-1:0] random_mask(int percent, logic [NUM_CA-1:0] excluded);
    logic [NUM_CA-1:0] mask;
    for (int ca = 0; ca < NUM_CA; ca++) begin
      mask[ca] = random_range(0, 99) < percent;
    end
    return mask & ~excluded;
  endfunction

  // Issue a tracker job as HP4 does
  task automatic drive_job(int chosen = -1, int kind = -1);
    int tracker;
    int target;
    snoop_job_t job;
    if ((chosen < 0) && (random_range(0, 99) >= job_percent)) begin
      return;
    end
    tracker = (chosen < 0) ? idle_tracker() : chosen;
    if (tracker < 0) begin
      return;
    end
    if (kind < 0) begin
      kind = random_range(0, 9);
    end
    job      = '0;
    job.htid = HTID_W'(tracker);
    job.line = {$urandom, $urandom};
    job.part = PART_W'($urandom_range(NUM_PARTS - 1));
    target   = random_range(0, NUM_CA - 1);
    for (int ca = 0; ca < NUM_CA; ca++) begin
      answer[tracker][ca] = ANSWER_ACK;
    end
    if ((kind < 4) || (kind == 13)) begin
      // Forwarding snoop, with invalidations for a unique read
      job.fwd_valid  = 1'b1;
      job.fwd_target = CA_W'(target);
      job.req_agent  = AGENT_W'(random_range(0, NUM_AGENTS - 1));
      job.req_txn    = TXN_W'($urandom);
      case (random_range(
          0, 2
      ))
        0: job.fwd_op = SNP_FWD_SHARED;
        1: job.fwd_op = SNP_FWD_UNIQUE;
        default: job.fwd_op = SNP_FWD_ONCE;
      endcase
      if (kind == 13) begin
        answer[tracker][target] = ANSWER_FWD_ACK;
      end
      if (job.fwd_op == SNP_FWD_UNIQUE) begin
        job.inv_mask = random_mask(random_range(0, 1) ? 20 : 90, NUM_CA'(1) << target);
      end
    end else if ((kind < 7) || (kind == 11)) begin
      // Invalidations, every CA but one on a broadcast entry
      job.inv_mask = (kind == 11) || (random_range(0, 3) == 0) ? ~(NUM_CA'(1) << target) :
          random_mask(30, '0);
      if (job.inv_mask == '0) begin
        job.inv_mask[target] = 1'b1;
      end
    end else begin
      // Owner's data to the home, the other holders invalidated
      job.home_mask = NUM_CA'(1) << target;
      job.inv_mask = random_mask(25, NUM_CA'(1) << target);
      answer[tracker][target] = random_range(0, 1) ? ANSWER_DIRTY : ANSWER_CLEAN;
      if (kind == 10) begin
        answer[tracker][target] = ANSWER_ACK;
      end else if (kind == 12) begin
        answer[tracker][target] = ANSWER_DISOWN;
      end
    end
    snpjob.valid = 1'b1;
    snpjob.job   = job;
  endtask

  // Allocate a victim entry as HP4 does
  task automatic drive_victim(int chosen_part = -1, int shape = 0);
    int part;
    int entry;
    int owner;
    victim_t victim;
    if ((chosen_part < 0) && (random_range(0, 99) >= victim_percent)) begin
      return;
    end
    part = (chosen_part < 0) ? random_range(0, NUM_PARTS - 1) : chosen_part;
    if (!vic.avail[part]) begin
      return;
    end
    victim               = '0;
    victim.vic           = vic.next_vic;
    victim.line          = {$urandom, $urandom};
    victim.part          = PART_W'(part);
    victim.behind_lookup = $urandom_range(1);
    entry                = TRACKERS + int'(vic.next_vic);
    dirty_ca[entry]      = -1;
    owner                = random_range(0, NUM_CA - 1);
    for (int ca = 0; ca < NUM_CA; ca++) begin
      answer[entry][ca] = ANSWER_ACK;
    end
    case ((shape == 0) ? random_range(
        0, 19
    ) : ((shape == 1) ? 1 : 19))
      0: begin
        // Nothing to snoop
      end
      1, 2, 3, 4, 5, 6, 7, 8, 9, 10: begin
        // Sharers and maybe an owner
        victim.holders = random_mask(30, '0);
        if (random_range(0, 2) != 0) begin
          victim.owner.valid = 1'b1;
          victim.owner.ca = CA_W'(owner);
          victim.holders[owner] = 1'b1;
          if (random_range(0, 1) != 0) begin
            answer[entry][owner] = ANSWER_DIRTY;
            dirty_ca[entry] = owner;
          end else begin
            answer[entry][owner] = ANSWER_CLEAN;
          end
        end
        if ((shape == 1) && (victim.holders == '0)) begin
          victim.holders[owner] = 1'b1;
        end
      end
      default: begin
        // Broadcast, at most one dirty answer and clean copies from eviction buffers
        victim.broadcast = 1'b1;
        victim.holders   = random_mask(50, '0);
        for (int ca = 0; ca < NUM_CA; ca++) begin
          answer[entry][ca] = (random_range(0, 3) == 0) ? ANSWER_CLEAN : ANSWER_ACK;
        end
        if (random_range(0, 1) != 0) begin
          answer[entry][owner] = ANSWER_DIRTY;
          dirty_ca[entry] = owner;
        end
      end
    endcase
    vic.alloc  = 1'b1;
    vic.victim = victim;
  endtask

  // Offer a stash for an idle tracker
  task automatic drive_offer();
    int tracker;
    if (stash.valid || (random_range(0, 99) >= 4)) begin
      return;
    end
    tracker = idle_tracker();
    if (tracker < 0) begin
      return;
    end
    stash.valid   = 1'b1;
    stash.tracker = TRK_W'(tracker);
    stash.target  = CA_W'(random_range(0, NUM_CA - 1));
    stash.line    = {$urandom, $urandom};
    stash_pending[tracker] = 1'b1;
  endtask

  // Deliver answers and beats, one of each a cycle
  task automatic drive_answers();
    int index;
    dbuf_open = random_range(0, 99) < 70;
    wbb_running = random_range(0, 99) < 70;
    index = -1;
    for (int item = 0; item < rsp_pending.size(); item++) begin
      if (rsp_pending[item].due <= cyc) begin
        index = item;
        break;
      end
    end
    if ((index >= 0) && (random_range(0, 99) < 85)) begin
      rspin.valid = 1'b1;
      rspin.flit  = rsp_pending[index].flit;
      rsp_pending.delete(index);
    end

    // Move beats that arrived into the inbound buffer
    for (int item = beat_pending.size() - 1; item >= 0; item--) begin
      if (beat_pending[item].due <= cyc) begin
        rx_fifo.push_back(beat_pending[item].flit);
        beat_pending.delete(item);
      end
    end
    datin.valid = rx_fifo.size() != 0;
    if (datin.valid) begin
      datin.flit = rx_fifo[0];
    end
  endtask

  // Accept victim writes and answer them
  task automatic drive_memory();
    mwr.ready = random_range(0, 99) < 60;
    for (int item = 0; item < write_pending.size(); item++) begin
      if (write_pending[item].due <= cyc) begin
        mwr.done      = 1'b1;
        mwr.done_htid = write_pending[item].htid;
        mwr.done_err  = random_range(0, 9) == 0;
        write_pending.delete(item);
        break;
      end
    end
  endtask

  // Return SNP credits as the fabric does
  task automatic drive_credits();
    for (int item = 0; item < credit_due.size(); item++) begin
      if (credit_due[item] <= cyc) begin
        snp_crd_rtn = 1'b1;
        credit_due.delete(item);
        break;
      end
    end
  endtask

  // Release the answers held back
  task automatic release_answers();
    answers_paused = 1'b0;
    while (rsp_parked.size() != 0) begin
      rsp_parked[0].due = cyc + random_range(1, 10);
      rsp_pending.push_back(rsp_parked.pop_front());
    end
    while (beat_parked.size() != 0) begin
      beat_parked[0].due = cyc + random_range(1, 10);
      beat_pending.push_back(beat_parked.pop_front());
    end
  endtask

  // Tell whether every job, answer and credit is done
  function automatic bit idle();
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (busy[entry]) begin
        return 1'b0;
      end
    end
    return !stash.valid && (offers_sent.size() == 0) && (rsp_pending.size() == 0)
        && (beat_pending.size() == 0) && (rx_fifo.size() == 0) && (credit_due.size() == 0)
        && (write_pending.size() == 0) && (home_credits == SNP_CREDITS);
  endfunction

  task automatic drain(string name);
    int waited;
    traffic_on = 1'b0;
    waited = 0;

    // Judge between edges, after the models have sampled
    @(negedge clk);
    while (!idle() && (waited < DRAIN_CYCLES)) begin
      @(negedge clk);
      waited++;
    end
    if (!idle()) begin
      fail($sformatf("watchdog: %s did not drain in %0d cycles", name, DRAIN_CYCLES));
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (busy[entry]) begin
          $display("  entry %0d owes answers %h, %0d beats, flits %h %h %0d, write %0d", entry,
                   owed[entry], beats_due[entry], want_inv[entry], want_home[entry],
                   want_fwd[entry], write_state[entry]);
        end
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic reset_block(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    quiet_inputs();
    reset_seen = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_models();
    rst_n = 1'b1;
    #1;
  endtask

  // Directed cases

  // Act after the drive of this negative edge
  task automatic next_cycle();
    @(negedge clk);
    #1;
  endtask

  // Take victims of one partition, each into an empty buffer
  task automatic victim_one_partition();
    $display("victims of one partition: %0d victims of partition 0, one at a time", 2 * VICTIMS);
    for (int round = 0; round < 2 * VICTIMS; round++) begin
      next_cycle();
      drive_victim(0, 1'b1);
      if (!vic.alloc) begin
        fail($sformatf("partition 0 found no victim entry in an empty buffer, victim %0d", round));
        return;
      end
      drain("victim of partition 0");
    end
  endtask

  // Fill the victim buffer from one partition, then from the others
  task automatic victim_reserve();
    int taken;
    $display("victim reserve: one victim of partition 1 ends, then partition 0 fills");
    next_cycle();
    drive_victim(1, 1'b1);
    if (!vic.alloc) begin
      fail("partition 1 found no victim entry in an empty buffer");
    end
    drain("victim of partition 1");
    answers_paused = 1'b1;
    taken = 0;
    for (int step = 0; step < VICTIMS + 2; step++) begin
      next_cycle();
      drive_victim(0, 1'b1);
      taken += int'(vic.alloc);
    end
    if (taken != VICTIMS - (NUM_PARTS - 1)) begin
      fail($sformatf(
           "partition 0 took %0d victim entries, want %0d", taken, VICTIMS - (NUM_PARTS - 1)));
    end
    for (int part = 1; part < NUM_PARTS; part++) begin
      next_cycle();
      drive_victim(part, 1'b1);
      if (!vic.alloc) begin
        fail($sformatf("partition %0d found its kept victim entry taken", part));
      end
    end
    repeat (30) next_cycle();
    release_answers();
    drain("full victim buffer");
  endtask

  // Send forwarding jobs on back-to-back cycles behind broadcast invalidations
  // The lane alternates with the multicast queues, so its backlog fills and drains while jobs
  // keep arriving.
  task automatic forward_burst();
    $display(
        "forwarding and stash bursts: one job or offer a cycle behind broadcast invalidations");
    for (int round = 0; round < 6; round++) begin
      for (int tracker = 0; tracker < 3; tracker++) begin
        next_cycle();
        drive_job(tracker, 11);
      end
      for (int tracker = 3; tracker < TRACKERS; tracker++) begin
        next_cycle();
        if (round % 2 == 0) begin
          drive_job(tracker, 0);
          stat_burst_jobs++;
        end else begin
          // Offer stashes back to back, each as soon as the one before is taken
          while (stash.valid) begin
            next_cycle();
          end
          drive_offer_now(tracker);
        end
      end
      drain("forwarding burst");
    end
  endtask

  // Send an owner's beats ahead of its acknowledgment
  // On the broadcast victim, the dirty beats of CA 5 must wait behind the kept ones of CA 2 and
  // take their place once CA 2 acknowledges.
  task automatic disowned_beats();
    int entry;
    $display(
        "disowned beats: an owner's beats ahead of its acknowledgment, then a dirty beat held");
    next_cycle();
    drive_job(7, 12);
    drain("tracker beats ahead of an acknowledgment");
    next_cycle();
    drive_victim(3, 2);
    entry = TRACKERS + int'(vic.victim.vic);
    for (int ca = 0; ca < NUM_CA; ca++) begin
      answer[entry][ca] = ANSWER_ACK;
    end
    answer[entry][2] = ANSWER_DISOWN;
    answer[entry][5] = ANSWER_DIRTY;
    dirty_ca[entry]  = 5;
    drain("dirty beats held behind disowned ones");
    if ((stat_disowned != 4) || (stat_hold == 0)) begin
      fail($sformatf(
           "%0d disowned beats and %0d held cycles, want 4 and some", stat_disowned, stat_hold));
    end
  endtask

  // Protocol faults the unit reports
  task automatic faults();
    rsp_event_t  event_rsp;
    beat_event_t event_beat;
    $display("faults: excess credit, stray answer, stray beat, owner without data");

    // A credit return with every credit home
    next_cycle();
    snp_crd_rtn = 1'b1;
    want_err[ERR_CREDIT_EXCESS]++;
    repeat (4) next_cycle();

    // An answer and a beat for an idle tracker
    event_rsp.due = cyc;
    event_rsp.flit = '0;
    event_rsp.flit.opcode = RSPI_SNP_ACK;
    event_rsp.flit.src = AGENT_W'(2);
    event_rsp.flit.htid = HTID_W'(3);
    rsp_pending.push_back(event_rsp);
    event_beat.due = cyc;
    event_beat.flit = '0;
    event_beat.flit.src = AGENT_W'(2);
    event_beat.flit.htid = HTID_W'(NUM_TRK + 1);
    event_beat.flit.kind = DATI_SNOOP;
    beat_pending.push_back(event_beat);
    event_beat.flit.htid = HTID_W'(5);
    beat_pending.push_back(event_beat);
    drain("stray answer and beats");

    // A forwarding snoop acknowledged without data
    $display("faults: a forwarding snoop acknowledged without data");
    next_cycle();
    drive_job(8, 13);
    drain("acknowledged forwarding snoop");
    if (stat_fwd_acked != 1) begin
      fail($sformatf("%0d acknowledged forwarding snoops, want 1", stat_fwd_acked));
    end

    // An owner that acknowledges the SNP_INV_HOME of a tracker
    next_cycle();
    drive_job(6, 10);
    drain("owner without data");
  endtask

  // Run

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("shn_snp unit test, seed %0d, %0d trackers, %0d victim entries", seed, TRACKERS,
             VICTIMS);
    cfg = cfg_default();
    errors = 0;
    cyc = 0;
    traffic_on = 1'b0;
    answers_paused = 1'b0;
    seen_err = '{default: 0};
    want_err = '{default: 0};
    for (int entry = 0; entry < ENTRIES; entry++) begin
      salt[entry] = 0;
      dirty_ca[entry] = -1;
      for (int ca = 0; ca < NUM_CA; ca++) begin
        answer[entry][ca] = ANSWER_ACK;
      end
    end
    for (int tracker = 0; tracker < TRACKERS; tracker++) begin
      home_target[tracker] = '0;
    end
    rst_n = 1'b0;
    quiet_inputs();
    clear_models();
    reset_seen = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Run only the victim cases at a reduced size
    if ($test$plusargs("victims_only")) begin
      credit_delay = 12;
      victim_one_partition();
      victim_reserve();
      report_victims();
    end else begin
      run_all();
    end
  end

  // Random and directed cases at the testbench's own sizes
  task automatic run_all();
    // Random traffic, then a reset in mid-traffic
    $display("phase 1: random jobs, victims and stash offers with credits and back-pressure");
    job_percent = 35;
    victim_percent = 12;
    credit_delay = 12;
    traffic_on = 1'b1;
    repeat (PHASE_CYCLES) @(negedge clk);
    $display("reset in mid-traffic at cycle %0d, with %0d flits in flight", cyc,
             SNP_CREDITS - home_credits);
    traffic_on = 1'b0;
    reset_block(3);

    // Jobs, a victim and an offer in the first cycle after reset
    drive_job(0, 7);
    drive_victim(2, 1'b1);
    drive_offer_now(1);
    stat_first_cycle = int'(snpjob.valid) + int'(vic.alloc) + int'(stash.valid);
    traffic_on = 1'b1;

    $display("phase 2: heavy traffic");
    job_percent = 60;
    victim_percent = 30;
    credit_delay = 40;
    repeat (PHASE_CYCLES) @(negedge clk);
    drain("phase 2");

    victim_reserve();
    forward_burst();
    faults();
    disowned_beats();

    $display("phase 3: light traffic after the directed cases");
    job_percent = 15;
    victim_percent = 6;
    traffic_on = 1'b1;
    repeat (PHASE_CYCLES / 2) @(negedge clk);
    drain("phase 3");
    report();
  endtask

  task automatic drive_offer_now(int tracker);
    stash.valid   = 1'b1;
    stash.tracker = TRK_W'(tracker);
    stash.target  = CA_W'(random_range(0, NUM_CA - 1));
    stash.line    = {$urandom, $urandom};
    stash_pending[tracker] = 1'b1;
  endtask

  task automatic report_errors();
    for (int bit_index = 0; bit_index < ERR_W; bit_index++) begin
      if (seen_err[bit_index] != want_err[bit_index]) begin
        fail($sformatf(
             "err_events[%0d]: %0d pulses, %0d expected",
             bit_index,
             seen_err[bit_index],
             want_err[bit_index]
             ));
      end
    end
    if (errors == 0) begin
      $display("PASS shn_snp unit test");
    end else begin
      $display("FAIL shn_snp unit test: %0d errors", errors);
    end
    $finish;
  endtask

  task automatic report_victims();
    $display("jobs: %0d victims, %0d victim writes", stat_victims, stat_writes);
    if (stat_victims < 2 * VICTIMS) begin
      fail($sformatf("%0d victims taken, want at least %0d", stat_victims, 2 * VICTIMS));
    end
    report_errors();
  endtask

  task automatic report();
    $display(
        "port: %0d flits, %0d from the pool side, %0d cycles with no credit, %0d flits on the last credit",
        stat_flits, stat_pool_flits, stat_no_credit, stat_last_credit);
    $display("jobs: %0d tracker jobs, %0d victims, %0d victim writes, %0d stash offers", stat_jobs,
             stat_victims, stat_writes, stat_offers);
    $display(
        "corners: %0d cycles with every victim entry held, %0d offer waits, %0d write stalls, %0d beats ahead of their answer, %0d clean victim beats stored, %0d inputs in the first cycle after reset",
        stat_victims_full, stat_offer_wait, stat_write_stall, stat_beat_first, stat_clean_stored,
        stat_first_cycle);
    $display("forwarding: %0d burst jobs, %0d jobs behind two or more unsent forwarding snoops",
             stat_burst_jobs, stat_fwd_behind);
    $display("partitions: at most %0d flits of other partitions sent while one was in mid-job",
             stat_turn_wait);
    if ((stat_turn_wait != NUM_PARTS - 1) || (stat_fwd_behind == 0) || (stat_no_credit == 0) || (stat_last_credit == 0) || (stat_victims_full == 0)
        || (stat_offer_wait == 0) || (stat_write_stall == 0) || (stat_beat_first == 0)
        || (stat_writes == 0) || (stat_first_cycle != 3)) begin
      fail(
          "the run missed a corner: credits run out, the last credit, a full victim buffer, an offer wait, a write stall, an early beat or the first cycle after reset");
    end
    report_errors();
  endtask

endmodule
