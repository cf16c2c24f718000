// I/O write and atomic unit testbench

module shn_ioamo_tb;
  import shn_pkg::*;

  localparam int unsigned TRACKERS = NUM_TRK;
  localparam int unsigned LINE_BITS = 512;
  localparam int unsigned HP_DEPTH = 3;

  logic clk;
  logic rst_n;
  cfg_t cfg;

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
  shn_dbr_if out_rd ();
  shn_dbr_if mem_rd ();
  shn_dbw_if fill ();
  shn_dbctl_if dbctl ();
  shn_rty_if rty ();
  shn_io_if io ();
  shn_amo_if amo ();
  shn_stash_if stash ();

  logic rsp_out_valid;
  rsp_out_flit_t rsp_out_flit;
  logic rsp_out_crd_rtn;
  logic dat_out_valid;
  dat_out_flit_t dat_out_flit;
  logic dat_out_crd_rtn;
  logic [8:0] trk_err_events;
  logic [NUM_STASH_EVENTS-1:0][1:0] stash_hits;

  logic stash_ready = 1'b0;
  assign stash.ready = stash_ready;
  logic [2:0] dbuf_err_events;
  logic [0:0] io_err_events;
  logic [0:0] amo_err_events;

  shn_trk #(
      .TRACKERS(TRACKERS)
  ) u_trk (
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
      .dbr            (out_rd),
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
      .err_events     (trk_err_events),
      .stash_hits     (stash_hits)
  );

  shn_dbuf u_dbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .datin     (datin),
      .fill      (fill),
      .dbctl     (dbctl),
      .out_rd    (out_rd),
      .mem_rd    (mem_rd),
      .amo       (amo),
      .err_events(dbuf_err_events)
  );

  shn_io #(
      .TRACKERS(TRACKERS)
  ) u_io (
      .clk       (clk),
      .rst_n     (rst_n),
      .io        (io),
      .datin     (datin),
      .err_events(io_err_events)
  );

  shn_amo #(
      .TRACKERS(TRACKERS)
  ) u_amo (
      .clk       (clk),
      .rst_n     (rst_n),
      .datin     (datin),
      .amo       (amo),
      .err_events(amo_err_events)
  );

  // Snoop response collection, which judges snoop answers and beats as in the home
  // Its completions go nowhere, because the snoop model below reports each job to the trackers.
  shn_snpdone_if collect_done ();
  logic collect_start;
  logic [TRK_W-1:0] collect_index;
  logic [NUM_CA-1:0] collect_targets;
  logic [NUM_CA-1:0] collect_home;
  logic collect_response_unmatched;
  logic collect_beat_unmatched;
  logic [1:0] collect_beats_disowned;
  logic collect_start_conflict;

  shn_snp_collect #(
      .TRACKERS(TRACKERS),
      .VICTIMS (NUM_VIC)
  ) u_collect (
      .clk               (clk),
      .rst_n             (rst_n),
      .track_start       (collect_start),
      .track_index       (collect_index),
      .track_targets     (collect_targets),
      .track_home        (collect_home),
      .track_fwd_valid   (1'b0),
      .track_fwd_target  ('0),
      .victim_start      (1'b0),
      .victim_index      ('0),
      .victim_targets    ('0),
      .victim_home       ('0),
      .rspin             (rspin),
      .datin             (datin),
      .snpdone           (collect_done),
      .victim_complete   (),
      .victim_data       (),
      .victim_dirty      (),
      .victim_retire     ('0),
      .response_unmatched(collect_response_unmatched),
      .beat_unmatched    (collect_beat_unmatched),
      .beats_disowned    (collect_beats_disowned),
      .start_conflict    (collect_start_conflict)
  );

  int unsigned errors;
  longint cycle;

  task automatic fail(input string text);
    errors++;
    $display("ERROR %0d %s", cycle, text);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Unused channels
  assign cfg = cfg_default();
  assign busy.query_set = '0;
  assign vic.alloc = 1'b0;
  assign vic.victim = '0;
  assign vic.done = 1'b0;
  assign vic.done_vic = '0;
  assign rty.grant = 1'b0;
  assign rty.grant_agent = '0;
  assign rty.grant_qos = 1'b0;
  assign look.ready = 1'b1;
  assign out_rd.rsp_valid = 1'b0;

  // Memory and the filter's view of each line
  logic [LINE_BITS-1:0] memory[logic [LINE_W-1:0]];
  logic [LINE_BITS-1:0] owner_line[logic [LINE_W-1:0]];
  bit sharers[logic [LINE_W-1:0]];

  function automatic logic [LINE_BITS-1:0] memory_of(input logic [LINE_W-1:0] line);
    if (!memory.exists(line)) begin
      memory[line] = {16{line[31:0] ^ 32'h5a5a_0000}};
    end
    return memory[line];
  endfunction

  // Request driver
  req_flit_t req_queue[$];
  logic req_valid = 1'b0;
  req_flit_t req_head;
  assign req.valid = req_valid;
  assign req.flit  = req_head;
  always @(posedge clk) begin
    if (req_valid && req.ready) begin
      void'(req_queue.pop_front());
    end
    req_valid <= req_queue.size() != 0;
    req_head  <= req_queue.size() != 0 ? req_queue[0] : '0;
  end

  // Inbound data driver
  dat_in_flit_t dat_queue[$];
  logic dat_valid = 1'b0;
  dat_in_flit_t dat_head;
  assign datin.valid = dat_valid;
  assign datin.flit = dat_head;
  assign datin.ready_wbb = 1'b0;
  always @(posedge clk) begin
    if (dat_valid && datin.ready_dbuf) begin
      void'(dat_queue.pop_front());
    end
    dat_valid <= dat_queue.size() != 0;
    dat_head  <= dat_queue.size() != 0 ? dat_queue[0] : '0;
  end

  // Credits come back the cycle after each flit
  // A test may return response credits only one every rsp_credit_gap cycles.
  int rsp_credit_gap;
  int rsp_credit_owed;
  always @(posedge clk) begin
    rsp_credit_owed = rsp_credit_owed + int'(rsp_out_valid);
    rsp_out_crd_rtn <= rsp_credit_owed != 0 && (rsp_credit_gap == 0 || cycle % rsp_credit_gap == 0);
    if (rsp_credit_owed != 0 && (rsp_credit_gap == 0 || cycle % rsp_credit_gap == 0)) rsp_credit_owed--;
    dat_out_crd_rtn <= dat_out_valid;
  end

  // Home pipeline model: one action per lookup, three cycles later
  // A fill job with a delay of 0 waits a random time
  typedef struct {
    logic [TRK_W-1:0] trk;
    logic [LINE_W-1:0] line;
    bit owner;
    int agent;
    int delay;
  } job_t;
  job_t snoop_jobs[$];
  job_t fill_jobs[$];
  logic [HP_DEPTH-2:0] pipe_valid;
  look_t pipe_look[HP_DEPTH-1];
  logic act_valid = 1'b0;
  bit snoop_pending[TRACKERS];
  act_t act_record;
  logic [LINE_BITS-1:0] owner_snapshot[TRACKERS];
  assign act.valid = act_valid;
  assign act.act = act_record;

  // Decide snoops and memory reads at HP4, then invalidate the entry
  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid    <= '0;
      act_valid     <= 1'b0;
      collect_start <= 1'b0;
    end else begin
      collect_start <= 1'b0;
      pipe_valid   <= {pipe_valid[HP_DEPTH-3:0], look.valid};
      pipe_look[0] <= look.look;
      for (int stage = 1; stage < HP_DEPTH - 1; stage++) pipe_look[stage] <= pipe_look[stage-1];
      act_valid <= pipe_valid[HP_DEPTH-2];
      if (pipe_valid[HP_DEPTH-2]) begin
        job_t job;
        look_t hp4;
        act_t record;
        hp4 = pipe_look[HP_DEPTH-2];
        record = '0;
        record.trk = hp4.trk;
        record.kind = (hp4.opcode == REQ_ATOMIC) ? ACT_ATOMIC : ACT_WRITE;
        record.grant = ST_I;
        record.snooped = owner_line.exists(hp4.line) || sharers.exists(hp4.line);

        // Decide the stash as the plan of the line says
        if (hp4.stash && !(plan.exists(hp4.line) && plan[hp4.line].legal)) fail("lookup carries a refused stash");
        if (hp4.stash && hp4.stash_target != plan[hp4.line].target[CA_W-1:0]) fail("lookup carries the wrong stash target");
        record.stash_go = hp4.stash && plan[hp4.line].go;
        if (hp4.install) begin
          install_lookups++;
          if (!plan.exists(hp4.line) || !plan[hp4.line].take) fail("install lookup without a take");
          if (hp4.opcode != REQ_RD_UNIQUE || hp4.stash || hp4.agent != AGENT_W'(plan[hp4.line].target))
            fail("install lookup fields");
          record.kind = plan[hp4.line].cancel ? ACT_CANCEL : ACT_INSTALL;
          record.grant = ST_M;
          record.snooped = 1'b0;
          record.record_valid = !plan[hp4.line].cancel;
          record.set = SET_W'(hp4.line);
          record.way = WAY_W'(hp4.trk);
        end
        act_record <= record;
        job.trk = hp4.trk;
        job.line = hp4.line;
        job.delay = 0;
        job.owner = owner_line.exists(hp4.line) && hp4.opcode != REQ_WR_FULL;
        job.agent = owner_line.exists(hp4.line) ? 3 : 4;
        if (job.owner) owner_snapshot[hp4.trk] = owner_line[hp4.line];
        if (record.snooped && !hp4.install) begin
          snoop_jobs.push_back(job);
          snoop_pending[hp4.trk] = 1'b1;
          collect_start   <= 1'b1;
          collect_index   <= hp4.trk;
          collect_targets <= NUM_CA'(1) << job.agent;
          collect_home    <= job.owner ? NUM_CA'(1) << job.agent : '0;
        end
        // A lookup whose line waits in the data buffer reads no memory
        if (hp4.opcode != REQ_WR_FULL && !owner_line.exists(hp4.line) && !hp4.buffered && !hp4.install) begin
          if (writes_open.exists(hp4.line)) fail($sformatf("memory read of line %h with a write outstanding", hp4.line));
          fill_jobs.push_back(job);
        end
        if (hp4.buffered) buffered_lookups++;
        if (owner_line.exists(hp4.line)) owner_line.delete(hp4.line);
        if (sharers.exists(hp4.line)) sharers.delete(hp4.line);
      end
    end
  end

  // Snoop model: owner data as two snoop beats and the answer, then the done once the job retired
  always begin
    job_t job;
    rsp_in_flit_t answer;
    while (snoop_jobs.size() == 0) @(posedge clk);
    job = snoop_jobs.pop_front();
    repeat ($urandom_range(2, 30)) @(posedge clk);
    if (job.owner) begin
      for (int beat = 0; beat < 2; beat++) begin
        dat_in_flit_t flit;
        flit = '0;
        flit.src = 5'd3;
        flit.htid = HTID_W'(job.trk);
        flit.beat = 1'(beat);
        flit.kind = DATI_SNOOP;
        flit.be = '1;
        flit.data = owner_snapshot[job.trk][beat*BEAT_W+:BEAT_W];
        dat_queue.push_back(flit);
      end
      while (snoop_beats_pending(job.trk)) @(posedge clk);
      @(posedge clk);
    end
    answer = '0;
    answer.opcode = job.owner ? RSPI_SNP_DATA : RSPI_SNP_ACK;
    answer.src = AGENT_W'(job.agent);
    answer.htid = HTID_W'(job.trk);
    answer.dirty = job.owner;
    rspin_queue.push_back(answer);
    @(posedge clk);
    while (u_collect.active[job.trk]) @(posedge clk);
    @(negedge clk);
    snpdone_tracker = job.trk;
    snpdone_data = job.owner;
    snpdone_pulse = 1'b1;
    @(negedge clk);
    snoop_pending[job.trk] = 1'b0;
    snpdone_pulse = 1'b0;
  end

  logic snpdone_pulse = 1'b0;
  logic [TRK_W-1:0] snpdone_tracker;
  logic snpdone_data;
  assign snpdone.valid = snpdone_pulse;
  assign snpdone.tracker = snpdone_tracker;
  assign snpdone.data = snpdone_data;
  assign snpdone.dirty = snpdone_data;
  assign snpdone.lost = 1'b0;

  function automatic bit snoop_beats_pending(input logic [TRK_W-1:0] trk);
    foreach (dat_queue[index]) begin
      if (dat_queue[index].kind == DATI_SNOOP && dat_queue[index].htid == HTID_W'(trk)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Memory read model
  logic fill_valid = 1'b0;
  logic [TRK_W-1:0] fill_line;
  logic fill_beat;
  logic [BEAT_W-1:0] fill_data;
  logic mrd_done = 1'b0;
  logic [TRK_W-1:0] mrd_done_trk;
  assign fill.valid = fill_valid;
  assign fill.line = fill_line;
  assign fill.beat = fill_beat;
  assign fill.data = fill_data;
  assign mrd.done = mrd_done;
  assign mrd.done_trk = mrd_done_trk;
  logic mrd_done_err = 1'b0;
  assign mrd.done_err = mrd_done_err;
  assign mrd.issue = 1'b0;
  assign mrd.issue_trk = '0;
  assign mrd.issue_line = '0;
  assign mrd.cancel = 1'b0;
  assign mrd.cancel_trk = '0;

  always begin
    job_t job;
    logic [LINE_BITS-1:0] data;
    int first;
    while (fill_jobs.size() == 0) @(posedge clk);
    job = fill_jobs.pop_front();
    repeat ((job.delay > 0) ? job.delay : $urandom_range(1, 40)) @(posedge clk);
    data = memory_of(job.line);
    first = $urandom_range(0, 1);
    for (int index = 0; index < 2; index++) begin
      @(negedge clk);
      fill_valid = 1'b1;
      fill_line = job.trk;
      fill_beat = 1'(index ^ first);
      fill_data = data[(index^first)*BEAT_W+:BEAT_W];
      @(posedge clk);
      while (!fill.ready) @(posedge clk);
    end
    @(negedge clk);
    fill_valid = 1'b0;
    mrd_done = 1'b1;
    mrd_done_trk = job.trk;
    mrd_done_err = plan.exists(job.line) && (plan[job.line].fill_err || plan[job.line].late_fill);
    @(negedge clk);
    mrd_done = 1'b0;
    mrd_done_err = 1'b0;
  end

  // Memory write model: read the line, answer B after a random delay
  typedef struct {
    logic [HTID_W-1:0] htid;
    logic [LINE_W-1:0] line;
    int delay;
  } write_t;
  write_t write_queue[$];
  write_t b_queue[$];
  logic mem_rd_valid = 1'b0;
  logic [TRK_W-1:0] mem_rd_line;
  logic mem_rd_beat;
  logic mwr_done = 1'b0;
  logic [HTID_W-1:0] mwr_done_htid;
  assign mwr.ready = 1'b1;
  assign mwr.done = mwr_done;
  assign mwr.done_htid = mwr_done_htid;
  assign mwr.done_err = 1'b0;
  assign mem_rd.valid = mem_rd_valid;
  assign mem_rd.line = mem_rd_line;
  assign mem_rd.beat = mem_rd_beat;

  // Memory writes of one line never overlap
  int writes_open[logic [LINE_W-1:0]];
  bit line_written[logic [LINE_W-1:0]];
  logic [LINE_W-1:0] write_line_of[TRACKERS];
  always @(posedge clk) begin
    if (rst_n && mwr.valid && mwr.ready) begin
      write_t write;
      write.htid = mwr.htid;
      write.line = mwr.line;
      write.delay = $urandom_range(1, 60);
      write_queue.push_back(write);
      if (writes_open.exists(mwr.line)) fail($sformatf("second memory write of line %h before the first answered", mwr.line));
      writes_open[mwr.line] = 1;
      line_written[mwr.line] = 1'b1;
      write_line_of[mwr.htid[TRK_W-1:0]] = mwr.line;
    end
    if (rst_n && mwr_done) writes_open.delete(write_line_of[mwr_done_htid[TRK_W-1:0]]);
  end

  always begin
    write_t write;
    logic [LINE_BITS-1:0] data;
    while (write_queue.size() == 0) @(posedge clk);
    write = write_queue.pop_front();
    for (int beat = 0; beat < 2; beat++) begin
      @(negedge clk);
      mem_rd_valid = 1'b1;
      mem_rd_line = TRK_W'(write.htid);
      mem_rd_beat = 1'(beat);
      @(posedge clk);
      while (!mem_rd.ready) @(posedge clk);
      @(negedge clk);
      mem_rd_valid = 1'b0;
      if (!mem_rd.rsp_valid) fail("memory read of the data buffer not answered");
      if (mem_rd.rsp_err) fail("uncorrectable data buffer error on memory write data");
      data[beat*BEAT_W+:BEAT_W] = mem_rd.rsp_data;
    end
    memory[write.line] = data;
    fork
      automatic write_t late = write;
      begin
        repeat (late.delay) @(posedge clk);
        b_queue.push_back(late);
      end
    join_none
  end

  always @(posedge clk) begin
    mwr_done <= 1'b0;
    if (b_queue.size() != 0) begin
      write_t write;
      write = b_queue.pop_front();
      mwr_done <= 1'b1;
      mwr_done_htid <= write.htid;
    end
  end

  // Outbound monitors
  typedef struct {
    logic [HTID_W-1:0] htid;
    bit grant;
    bit order;
    bit comp;
    longint order_cycle;
    longint comp_cycle;
    bit data;
    logic [BEAT_W-1:0] old_beat;
    logic beat;
    logic err;
  } answer_t;
  answer_t answers[int];
  int comp_log[$];

  function automatic int key_of(input logic [AGENT_W-1:0] agent, input logic [TXN_W-1:0] txn);
    return int'(agent) * 256 + int'(txn);
  endfunction

  bit verbose;
  initial verbose = $test$plusargs("verbose");
  always @(posedge clk) begin
    if (verbose && req.valid && req.ready) $display("%0d REQ op %0d src %0d txn %0d", cycle, req.flit.opcode, req.flit.src, req.flit.txn);
    if (verbose && look.valid) $display("%0d LOOK trk %0d", cycle, look.look.trk);
    if (verbose && act.valid) $display("%0d ACT trk %0d kind %0d snooped %0d", cycle, act.act.trk, act.act.kind, act.act.snooped);
    if (verbose && rsp_out_valid) $display("%0d RSP op %0d dst %0d txn %0d htid %0d", cycle, rsp_out_flit.opcode, rsp_out_flit.dst, rsp_out_flit.txn, rsp_out_flit.htid);
    if (verbose && datin.valid) $display("%0d DATIN htid %0d beat %0d kind %0d ready %0d claim %0d", cycle, datin.flit.htid, datin.flit.beat, datin.flit.kind, datin.ready_dbuf, amo.claim);
    if (verbose && mwr.valid) $display("%0d MWR htid %0d", cycle, mwr.htid);
    if (verbose && mwr.done) $display("%0d B htid %0d", cycle, mwr.done_htid);
    if (verbose && snpdone.valid) $display("%0d SNPDONE trk %0d", cycle, snpdone.tracker);
    if (verbose && mrd.done) $display("%0d FILL trk %0d", cycle, mrd.done_trk);
    if (verbose && fill.valid) $display("%0d FILLBEAT line %0d beat %0d ready %0d", cycle, fill.line, fill.beat, fill.ready);
    if (verbose && u_trk.end_valid) $display("%0d END trk %0d", cycle, u_trk.end_trk);
  end

  always @(posedge clk) begin
    if (rsp_out_valid) begin
      int key;
      key = key_of(rsp_out_flit.dst, rsp_out_flit.txn);
      case (rsp_out_flit.opcode)
        RSPO_DBUF_GRANT: begin
          if (answers[key].grant) fail("second data-buffer grant");
          answers[key].grant = 1'b1;
          answers[key].htid = rsp_out_flit.htid;
        end
        RSPO_ORDER_ACK: begin
          if (late_fill_lines.exists(key)) late_fill(rsp_out_flit.htid[TRK_W-1:0], late_fill_lines[key], 1);
          if (snoop_pending[rsp_out_flit.htid]) fail("ordering acknowledgment before every snoop answer");
          if (!answers[key].grant || answers[key].order) fail("ordering acknowledgment out of place");
          answers[key].order = 1'b1;
          answers[key].order_cycle = cycle;
          if (rsp_out_flit.err) fail("err set on an ordering acknowledgment");
        end
        RSPO_WRITE_COMP: begin
          if (!answers[key].order || answers[key].comp) fail("write completion out of place");
          answers[key].comp = 1'b1;
          answers[key].comp_cycle = cycle;
          answers[key].err = rsp_out_flit.err;
          comp_log.push_back(key);
          if (rsp_out_flit.err && !flagged_writes.exists(key)) fail("err set on a clean write completion");
          if (!rsp_out_flit.err && flagged_writes.exists(key)) fail("err clear on a flagged write completion");
          if (stash_waits_ack.exists(rsp_out_flit.htid) && stash_waits_ack[rsp_out_flit.htid])
            fail("write completion before the target acknowledged its stash beats");
        end
        default: fail($sformatf("unexpected response opcode %0d", rsp_out_flit.opcode));
      endcase
    end
    if (dat_out_valid && stash_beats.exists(key_of(dat_out_flit.dst, dat_out_flit.txn))) begin
      int key;
      key = key_of(dat_out_flit.dst, dat_out_flit.txn);
      stash_beat_seen(key, dat_out_flit);
    end else if (dat_out_valid) begin
      int key;
      key = key_of(dat_out_flit.dst, dat_out_flit.txn);
      if (answers[key].data) fail("second data beat for an atomic");
      if (snoop_pending[dat_out_flit.htid]) fail("atomic answered before every snoop answer");
      answers[key].data = 1'b1;
      answers[key].old_beat = dat_out_flit.data;
      answers[key].beat = dat_out_flit.beat;
      answers[key].err = dat_out_flit.err;
      if (dat_out_flit.state != ST_I) fail("atomic answer not in state I");
    end
  end

  // Error events fire only for the stray beats, late fills, data-buffer errors and wrong
  // responses that a test sends
  localparam int unsigned ERR_ACK = 2;
  localparam int unsigned ERR_WRITE_DATA = 3;
  localparam int unsigned ERR_EVENT = 4;
  localparam int unsigned ERR_STASH_FIELD = 6;
  int unsigned refused_sent;
  int unsigned refused_reported;
  int unsigned stray_sent;
  int unsigned stray_reported;
  int unsigned late_fills_sent;
  int unsigned late_fills_reported;
  int unsigned beat_errors_sent;
  int unsigned beat_errors_reported;
  int unsigned corrected_reported;
  int unsigned ack_errors_sent;
  int unsigned ack_errors_reported;
  int unsigned unmatched_sent;
  int unsigned unmatched_reported;
  int unsigned snoop_strays_sent;
  int unsigned snoop_strays_reported;
  logic [LINE_W-1:0] late_fill_lines[int];
  int unsigned buffered_lookups;
  always @(posedge clk) begin
    if (rst_n && trk_err_events[ERR_STASH_FIELD]) refused_reported++;
    if (rst_n && trk_err_events[ERR_WRITE_DATA]) stray_reported++;
    if (rst_n && trk_err_events[ERR_EVENT]) late_fills_reported++;
    if (rst_n && dbuf_err_events[1]) beat_errors_reported++;
    if (rst_n && dbuf_err_events[0]) corrected_reported++;
    if (rst_n && trk_err_events[ERR_ACK]) ack_errors_reported++;
    if (rst_n && collect_response_unmatched) unmatched_reported++;
    if (rst_n && collect_beat_unmatched) snoop_strays_reported++;
    if (rst_n && trk_err_events[ERR_ACK] && ack_errors_sent == 0) fail("unexpected response without a wrong one sent");
    if (rst_n && collect_response_unmatched && unmatched_sent == 0) fail("unmatched snoop answer without a wrong one sent");
    if (rst_n && collect_beat_unmatched && snoop_strays_sent == 0) fail("unmatched snoop beat without a wrong one sent");
    if (rst_n && (collect_beats_disowned != '0 || collect_start_conflict)) begin
      fail($sformatf("snoop collection event disowned %b conflict %b", collect_beats_disowned, collect_start_conflict));
    end
    if (rst_n && (trk_err_events[ERR_WRITE_DATA] && stray_sent == 0)) fail("write data error without a stray beat");
    if (rst_n && (trk_err_events[ERR_EVENT] && late_fills_sent == 0)) fail("event error without a late fill");
    if (rst_n && (dbuf_err_events[1] && beat_errors_sent == 0)) fail("data buffer error without a flipped word");
    if (rst_n && ((trk_err_events & ~9'((1 << ERR_ACK) | (1 << ERR_WRITE_DATA) | (1 << ERR_EVENT)
                                         | (1 << ERR_STASH_FIELD))) != '0
                  || io_err_events != '0 || amo_err_events != '0 || dbuf_err_events[2])) begin
      fail($sformatf("error event trk %b io %b amo %b dbuf %b", trk_err_events, io_err_events,
                     amo_err_events, dbuf_err_events));
    end
  end

  // Writes without a stash field never offer a stash or count an outcome
  // The stash tests at the end set stash_phase.
  bit stash_phase;
  always @(posedge clk) begin
    if (rst_n && !stash_phase && (stash.valid || stash_hits != '0)) begin
      fail($sformatf("stash offer %b or outcome %b without a stash field", stash.valid, stash_hits));
    end
  end

  // Agent tasks
  logic [TXN_W-1:0] next_txn[NUM_AGENTS];

  task automatic send_request(input req_op_e opcode, input int agent, input logic [PA_W-1:0] addr,
                              input int stream, input amo_op_e op, output int key);
    req_flit_t flit;
    flit = '0;
    flit.opcode = opcode;
    flit.src = AGENT_W'(agent);
    flit.txn = next_txn[agent];
    flit.addr = addr;
    flit.allow_retry = 1'b1;
    flit.stream = STREAM_W'(stream);
    flit.amo = op;
    flit.stash = stash_next;
    flit.stash_target = AGENT_W'(stash_target_next);
    stash_next = 1'b0;
    next_txn[agent]++;
    key = key_of(flit.src, flit.txn);
    answers[key] = '{default: '0};
    req_queue.push_back(flit);
  endtask

  // Write a line; returns after the ordering acknowledgment
  task automatic io_write(input int agent, input logic [LINE_W-1:0] line, input logic [LINE_BITS-1:0] data,
                          input logic [LINE_BYTES-1:0] be, input int stream, output int key);
    int first;
    send_request((be == '1) ? REQ_WR_FULL : REQ_WR_PARTIAL, agent, {line, 6'd0}, stream, AMO_ADD, key);
    while (!answers[key].grant) @(posedge clk);
    repeat ($urandom_range(0, 20)) @(posedge clk);
    first = $urandom_range(0, 1);
    for (int index = 0; index < 2; index++) begin
      dat_in_flit_t flit;
      int beat;
      beat = index ^ first;
      flit = '0;
      flit.src = AGENT_W'(agent);
      flit.htid = answers[key].htid;
      flit.beat = 1'(beat);
      flit.kind = DATI_WRITE;
      flit.be = be[beat*BEAT_BYTES+:BEAT_BYTES];
      flit.data = data[beat*BEAT_W+:BEAT_W];
      dat_queue.push_back(flit);
    end

    // Follow with a stray copy of the first beat that would overwrite every byte
    if (send_stray) begin
      dat_in_flit_t flit;
      flit = '0;
      flit.src = AGENT_W'(agent);
      flit.htid = answers[key].htid;
      flit.beat = 1'(first);
      flit.kind = DATI_WRITE;
      flit.be = '1;
      flit.data = random_line();
      dat_queue.push_back(flit);
      stray_sent++;
    end
    while (!answers[key].order) @(posedge clk);
  endtask

  task automatic wait_comp(input int key);
    while (!answers[key].comp) @(posedge clk);
  endtask

  // Run one atomic and return the old doubleword
  task automatic atomic(input int agent, input logic [PA_W-1:0] addr, input amo_op_e op,
                        input logic [63:0] operand, input logic [63:0] swap, output logic [63:0] old_value);
    int key;
    dat_in_flit_t flit;
    logic [4:0] offset;
    send_request(REQ_ATOMIC, agent, addr, 0, op, key);
    while (!answers[key].grant) @(posedge clk);
    repeat ($urandom_range(0, 20)) @(posedge clk);
    offset = addr[4:0];
    flit = '0;
    flit.src = AGENT_W'(agent);
    flit.htid = answers[key].htid;
    flit.beat = addr[5];
    flit.kind = DATI_WRITE;
    flit.data = $urandom();
    flit.data[offset*8+:64] = operand;
    flit.be[offset+:8] = 8'hff;
    if (op == AMO_CAS) begin
      flit.data[(offset+8)*8+:64] = swap;
      flit.be[(offset+8)+:8] = 8'hff;
    end
    dat_queue.push_back(flit);

    // Follow with a stray operand beat that carries another operand
    if (send_stray) begin
      flit.data = ~flit.data;
      dat_queue.push_back(flit);
      stray_sent++;
    end
    while (!answers[key].data) @(posedge clk);
    if (answers[key].beat != addr[5]) fail("atomic answer on the wrong beat");
    if (answers[key].err) fail("atomic answer flagged");
    old_value = answers[key].old_beat[offset*8+:64];
    for (int index = 0; index < BEAT_BYTES; index++) begin
      if ((index < offset || index >= offset + 8) && answers[key].old_beat[index*8+:8] != 8'h00) begin
        fail("atomic answer has a nonzero byte outside the doubleword");
        break;
      end
    end
  endtask

  bit send_stray;
  bit stash_next;
  int stash_target_next;

  // Wait until every tracker is free
  task automatic wait_idle();
    int count;
    count = 0;
    while (count < 40) begin
      @(posedge clk);
      count = (&u_trk.free && req_queue.size() == 0 && dat_queue.size() == 0) ? count + 1 : 0;
    end
  endtask

  function automatic logic [LINE_BITS-1:0] merge(input logic [LINE_BITS-1:0] base, input logic [LINE_BITS-1:0] data,
                                                 input logic [LINE_BYTES-1:0] be);
    logic [LINE_BITS-1:0] result;
    for (int index = 0; index < LINE_BYTES; index++) begin
      result[index*8+:8] = be[index] ? data[index*8+:8] : base[index*8+:8];
    end
    return result;
  endfunction

  function automatic logic [LINE_BITS-1:0] random_line();
    logic [LINE_BITS-1:0] value;
    for (int index = 0; index < LINE_BITS / 32; index++) value[index*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [63:0] reference(input amo_op_e op, input logic [63:0] old_value,
                                            input logic [63:0] operand, input logic [63:0] swap);
    case (op)
      AMO_ADD: return old_value + operand;
      AMO_SMIN: return ($signed(old_value) < $signed(operand)) ? old_value : operand;
      AMO_SMAX: return ($signed(old_value) > $signed(operand)) ? old_value : operand;
      AMO_UMIN: return (old_value < operand) ? old_value : operand;
      AMO_UMAX: return (old_value > operand) ? old_value : operand;
      AMO_SWAP: return operand;
      default: return (old_value == operand) ? swap : old_value;
    endcase
  endfunction

  // Tests

  // Partial writes into fresh data buffer slots report no corrected error
  // The buffer RAM starts with random content, in which about a quarter of the codewords hold a
  // single-bit error. Each of 32 streams sends three writes in turn, so that up to 96 slots are
  // in use at once. Two rounds of partial writes and a round of full writes follow one another.
  task automatic test_fresh_slots();
    localparam int unsigned STREAMS = 32;
    localparam int unsigned DEPTH = 3;
    logic [LINE_BITS-1:0] data[STREAMS*DEPTH];
    logic [LINE_BITS-1:0] expected[STREAMS*DEPTH];
    logic [LINE_BYTES-1:0] be[STREAMS*DEPTH];
    logic [LINE_W-1:0] line[STREAMS*DEPTH];
    $display("test: partial writes into fresh data buffer slots");
    for (int round = 0; round < 3; round++) begin
      int unsigned corrected_before;
      corrected_before = corrected_reported;
      for (int index = 0; index < STREAMS * DEPTH; index++) begin
        line[index] = LINE_W'(32'hd000 + round * 256 + index);
        data[index] = random_line();
        be[index] = {$urandom(), $urandom()};
        if (round == 2) be[index] = '1;
        if (round < 2) begin
          be[index][0] = 1'b0;
          be[index][1] = 1'b1;
          be[index][BEAT_BYTES] = 1'b1;
          be[index][BEAT_BYTES+1] = 1'b0;
        end
        expected[index] = merge(memory_of(line[index]), data[index], be[index]);
      end
      for (int stream = 0; stream < STREAMS; stream++) begin
        fork
          automatic int number = stream;
          begin
            int key;
            for (int depth = 0; depth < DEPTH; depth++) begin
              int index;
              index = number * DEPTH + depth;
              io_write(16 + index % 4, line[index], data[index], be[index], number, key);
            end
          end
        join_none
      end
      wait fork;
      wait_idle();
      for (int index = 0; index < STREAMS * DEPTH; index++) begin
        if (memory[line[index]] != expected[index]) fail($sformatf("fresh slot round %0d write %0d lost", round, index));
      end
      $display("round %0d: %0d corrected data buffer errors", round, corrected_reported - corrected_before);
      if (corrected_reported != corrected_before) begin
        fail($sformatf("fresh slot round %0d: %0d corrected errors reported with no bit flipped", round,
                       corrected_reported - corrected_before));
      end
    end
  endtask

  task automatic test_writes();
    int key;
    logic [LINE_BITS-1:0] data;
    logic [LINE_BITS-1:0] expected;
    logic [LINE_BYTES-1:0] be;
    logic [LINE_W-1:0] line;
    $display("test: full and partial writes");
    for (int round = 0; round < 60; round++) begin
      line = LINE_W'(32'h1000 + round);
      data = random_line();
      case (round % 4)
        0: be = '1;
        1: be = {$urandom(), $urandom()};
        2: be = {32'h0, $urandom()};
        default: be = {$urandom(), $urandom()} & {$urandom(), $urandom()};
      endcase
      if (be == '1 && round % 4 != 0) be[0] = 1'b0;
      expected = memory_of(line);
      if (round % 3 == 1) begin
        owner_line[line] = random_line();
      end else if (round % 3 == 2) begin
        sharers[line] = 1'b1;
      end
      if (owner_line.exists(line) && be != '1) expected = owner_line[line];
      expected = merge(expected, data, be);
      io_write(16 + round % 4, line, data, be, round % 32, key);
      wait_comp(key);
      wait_idle();
      if (memory[line] != expected) begin
        fail($sformatf("write round %0d line %h: memory %h expected %h", round, line, memory[line], expected));
      end
    end
  endtask

  task automatic test_stream_order();
    int keys[$];
    int key;
    int stream_keys[32][$];
    logic [LINE_BITS-1:0] data[32];
    $display("test: stream order over many lines");
    comp_log.delete();
    for (int index = 0; index < 32; index++) begin
      fork
        automatic int number = index;
        begin
          int stream;
          int write_key;
          stream = number % 3;
          data[number] = random_line();
          // The next write of a stream is sent only after the ordering acknowledgment
          while (stream_keys[stream].size() != number / 3) @(posedge clk);
          io_write(16 + number % 4, LINE_W'(32'h2000 + number), data[number], '1, stream, write_key);
          stream_keys[stream].push_back(write_key);
        end
      join_none
    end
    wait fork;
    wait_idle();
    for (int stream = 0; stream < 3; stream++) begin
      int last;
      last = -1;
      foreach (comp_log[index]) begin
        for (int position = 0; position < stream_keys[stream].size(); position++) begin
          if (stream_keys[stream][position] == comp_log[index]) begin
            if (position != last + 1) fail($sformatf("stream %0d completion %0d out of order", stream, position));
            last = position;
          end
        end
      end
      if (last != stream_keys[stream].size() - 1) fail($sformatf("stream %0d lost completions", stream));
    end
    for (int index = 0; index < 32; index++) begin
      if (memory[LINE_W'(32'h2000 + index)] != data[index]) fail($sformatf("stream write %0d lost", index));
    end
  endtask

  task automatic test_same_line();
    int keys[4];
    logic [LINE_BITS-1:0] data[4];
    logic [LINE_BITS-1:0] expected;
    logic [LINE_BYTES-1:0] be[4];
    logic [LINE_W-1:0] line;
    $display("test: writes of different streams chained on one line");
    line = LINE_W'(32'h3000);
    expected = memory_of(line);
    for (int index = 0; index < 4; index++) begin
      data[index] = random_line();
      be[index] = (index % 2 == 0) ? '1 : {$urandom(), $urandom()};
      expected = merge(expected, data[index], be[index]);
    end
    for (int index = 0; index < 4; index++) begin
      fork
        automatic int number = index;
        begin
          repeat (number) @(posedge clk);
          io_write(16 + number, line, data[number], be[number], 8 + number, keys[number]);
        end
      join_none
    end
    wait fork;
    wait_idle();
    if (memory[line] != expected) fail("chained writes of one line lost data");
  endtask

  task automatic test_atomics();
    logic [63:0] old_value;
    logic [63:0] operand;
    logic [63:0] swap;
    logic [63:0] model;
    logic [PA_W-1:0] addr;
    logic [LINE_W-1:0] line;
    amo_op_e op;
    $display("test: atomic operations");
    for (int round = 0; round < 80; round++) begin
      line = LINE_W'(32'h4000 + round % 8);
      op = amo_op_e'(round % 7);
      addr = {line, 6'd0};
      addr[5:3] = (op == AMO_CAS) ? 3'($urandom_range(0, 3) * 2) : 3'($urandom_range(0, 7));
      if (round % 5 == 1) owner_line[line] = random_line();
      if (round % 5 == 2) sharers[line] = 1'b1;
      if (owner_line.exists(line)) memory[line] = owner_line[line];
      model = memory_of(line)[addr[5:0]*8+:64];
      operand = {$urandom(), $urandom()};
      if (round % 3 == 0) operand[63] = !operand[63];
      swap = {$urandom(), $urandom()};
      if (op == AMO_CAS && round % 2 == 0) operand = model;
      atomic(16 + round % 4, addr, op, operand, swap, old_value);
      if (old_value != model) fail($sformatf("atomic op %0d old %h expected %h", op, old_value, model));
      wait_idle();
      if (memory[line][addr[5:0]*8+:64] != reference(op, model, operand, swap)) begin
        fail($sformatf("atomic op %0d wrote %h expected %h", op, memory[line][addr[5:0]*8+:64],
                       reference(op, model, operand, swap)));
      end
    end
  endtask

  task automatic test_counter();
    logic [PA_W-1:0] addr;
    logic [63:0] start;
    logic [63:0] final_value;
    $display("test: twenty agents increment one counter by compare-and-swap");
    addr = {LINE_W'(32'h5000), 6'h10};
    start = memory_of(LINE_W'(32'h5000))[16*8+:64];
    for (int worker = 0; worker < NUM_AGENTS; worker++) begin
      fork
        automatic int agent = worker;
        begin
          logic [63:0] seen;
          logic [63:0] value;
          seen = start;
          forever begin
            atomic(agent, addr, AMO_CAS, seen, seen + 1, value);
            if (value == seen) break;
            seen = value;
          end
        end
      join_none
    end
    wait fork;
    wait_idle();
    final_value = memory[LINE_W'(32'h5000)][16*8+:64];
    if (final_value != start + NUM_AGENTS) fail($sformatf("counter %0d, expected %0d", final_value, start + NUM_AGENTS));
  endtask

  // Atomics and partial writes chained on one line, each seeing the one before
  task automatic test_mixed_chain();
    localparam int unsigned OPS = 12;
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] expected;
    logic [LINE_BITS-1:0] data[OPS];
    logic [LINE_BYTES-1:0] be[OPS];
    logic [63:0] operand[OPS];
    logic [63:0] old_expected[OPS];
    logic [63:0] old_seen[OPS];
    bit is_write[OPS];
    $display("test: atomics and partial writes chained on one line");
    for (int round = 0; round < 4; round++) begin
      line = LINE_W'(32'h7000 + round);
      expected = memory_of(line);

      // Fold the operations in admission order
      for (int index = 0; index < OPS; index++) begin
        is_write[index] = $urandom_range(0, 2) == 0;
        data[index] = random_line();
        be[index] = {$urandom(), $urandom()};
        if (be[index] == '1) be[index][1] = 1'b0;
        operand[index] = {$urandom(), $urandom()};
        if (is_write[index]) begin
          expected = merge(expected, data[index], be[index]);
        end else begin
          old_expected[index] = expected[63:0];
          expected[63:0] = expected[63:0] + operand[index];
        end
      end
      for (int index = 0; index < OPS; index++) begin
        fork
          automatic int number = index;
          begin
            int key;
            if (is_write[number]) begin
              io_write(16 + number % 4, line, data[number], be[number], 12 + number, key);
              wait_comp(key);
            end else begin
              atomic(number, {line, 6'd0}, AMO_ADD, operand[number], 64'd0, old_seen[number]);
            end
          end
        join_none
      end
      wait fork;
      wait_idle();
      for (int index = 0; index < OPS; index++) begin
        if (!is_write[index] && old_seen[index] != old_expected[index]) begin
          fail($sformatf("chain round %0d atomic %0d old %h expected %h", round, index, old_seen[index],
                         old_expected[index]));
        end
      end
      if (memory[line] != expected) fail($sformatf("chain round %0d: memory lacks the last value", round));
    end
  endtask

  // Stray beats after an atomic operand or a partial write are dropped and reported
  task automatic test_stray_beats();
    logic [63:0] old_value;
    logic [63:0] operand;
    logic [63:0] model;
    logic [PA_W-1:0] addr;
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] data;
    logic [LINE_BITS-1:0] expected;
    logic [LINE_BYTES-1:0] be;
    int key;
    $display("test: stray write beats leave the line alone");
    send_stray = 1'b1;
    for (int round = 0; round < 16; round++) begin
      line = LINE_W'(32'h6000 + round);
      if (round % 2 == 0) begin
        addr = {line, 6'd0};
        addr[5:3] = 3'($urandom_range(0, 7));
        model = memory_of(line)[addr[5:0]*8+:64];
        operand = {$urandom(), $urandom()};
        atomic(16 + round % 4, addr, AMO_ADD, operand, 64'd0, old_value);
        if (old_value != model) fail($sformatf("stray round %0d old %h expected %h", round, old_value, model));
        wait_idle();
        if (memory[line][addr[5:0]*8+:64] != model + operand) begin
          fail($sformatf("stray round %0d atomic wrote %h expected %h", round, memory[line][addr[5:0]*8+:64],
                         model + operand));
        end
      end else begin
        data = random_line();
        be = {$urandom(), $urandom()};
        expected = merge(memory_of(line), data, be);
        io_write(16 + round % 4, line, data, be, round % 32, key);
        wait_comp(key);
        wait_idle();
        if (memory[line] != expected) fail($sformatf("stray round %0d changed the written line", round));
      end
    end
    send_stray = 1'b0;
    if (stray_reported != stray_sent) begin
      fail($sformatf("%0d stray beats sent, %0d reported", stray_sent, stray_reported));
    end
  endtask

  // Stash plans by line, set by a test before it writes the line
  typedef struct {
    bit legal;
    bit go;
    bit take;
    bit cancel;
    bit fill_err;
    int target;
    bit late_fill;
    int fill_delay;
    bit beat_err;
    int wrong_op;
    int stray_op;
    int stray_src;
    int second;
    bit second_take;
  } stash_plan_t;
  stash_plan_t plan[logic [LINE_W-1:0]];

  // Stash model of the snoop unit and the target CAs
  typedef struct {
    logic [TRK_W-1:0] trk;
    logic [CA_W-1:0] target;
    logic [LINE_W-1:0] line;
  } offer_t;
  typedef struct {
    logic [LINE_W-1:0] line;
    logic [TRK_W-1:0] trk;
    int beats;
    logic [LINE_BITS-1:0] data;
  } stash_beats_t;
  offer_t offers[$];
  rsp_in_flit_t rspin_queue[$];
  stash_beats_t stash_beats[int];
  logic [LINE_BITS-1:0] stash_data[logic [LINE_W-1:0]];
  bit stash_waits_ack[logic [HTID_W-1:0]];
  int flagged_writes[int];
  int unsigned stash_counts[NUM_STASH_EVENTS];
  int unsigned offers_seen;
  int unsigned install_lookups;
  logic [TXN_W-1:0] stash_txn = 8'd200;
  logic rspin_valid = 1'b0;
  rsp_in_flit_t rspin_head;
  assign rspin.valid = rspin_valid;
  assign rspin.flit = rspin_head;

  // Send inbound responses one a cycle
  always @(posedge clk) begin
    rspin_valid <= rspin_queue.size() != 0;
    rspin_head  <= rspin_queue.size() != 0 ? rspin_queue.pop_front() : '0;
  end

  // Take offers at a random pace
  always @(posedge clk) begin
    stash_ready <= $urandom_range(0, 2) != 0;
    if (rst_n && stash.valid && stash.ready) begin
      offer_t offer;
      offer.trk = stash.tracker;
      offer.target = stash.target;
      offer.line = stash.line;
      offers.push_back(offer);
      offers_seen++;
    end
    for (int kind = 0; kind < NUM_STASH_EVENTS; kind++) stash_counts[kind] += int'(stash_hits[kind]);
  end

  // Answer each offer after a random delay
  always begin
    offer_t offer;
    rsp_in_flit_t flit;
    while (offers.size() == 0) @(posedge clk);
    offer = offers.pop_front();
    if (!plan.exists(offer.line) || !plan[offer.line].go) fail($sformatf("offer of line %h without a stash", offer.line));
    if (32'(offer.target) != plan[offer.line].target) fail("offer to the wrong target");
    if (plan[offer.line].fill_err) fail("offer of a flagged line");

    // Send a fill that comes too late, here or after the take
    if (plan[offer.line].late_fill && plan[offer.line].fill_delay == 0) begin
      late_fill(offer.trk, offer.line, 1);
      repeat (12) @(posedge clk);
    end

    // Break two bits of the first beat's lowest codeword
    if (plan[offer.line].beat_err) begin
      u_dbuf.g_bank[0].u_ram.g_flops.memory[offer.trk][1:0] ^= 2'b11;
      beat_errors_sent++;
    end
    repeat ($urandom_range(1, 30)) @(posedge clk);

    // Send a response with the write's htid from another agent, which leaves the write waiting
    if (plan[offer.line].stray_op != 0) begin
      int unsigned declined_before;
      int unsigned taken_before;
      declined_before = stash_counts[STASH_DECLINED];
      taken_before = stash_counts[STASH_TAKEN];
      flit = '0;
      flit.opcode = rsp_in_op_e'(plan[offer.line].stray_op);
      flit.src = AGENT_W'(plan[offer.line].stray_src);
      flit.htid = HTID_W'(offer.trk);
      flit.txn = 8'd198;
      rspin_queue.push_back(flit);
      if (flit.opcode == RSPI_SNP_DATA) wrong_snoop_beats(flit.src, offer.trk);
      repeat (30) @(posedge clk);
      if (line_written.exists(offer.line)) fail("write went on after a response from an agent other than its target");
      if (stash_counts[STASH_DECLINED] != declined_before || stash_counts[STASH_TAKEN] != taken_before) begin
        fail("stash counted after a response from an agent other than its target");
      end
    end
    flit = '0;
    flit.src = AGENT_W'(offer.target);
    flit.htid = HTID_W'(offer.trk);

    // Answer with a response that is neither a take nor a decline
    if (plan[offer.line].wrong_op != 0) begin
      flit.opcode = rsp_in_op_e'(plan[offer.line].wrong_op);
      flit.dirty = 1'b1;
      rspin_queue.push_back(flit);
      if (flit.opcode == RSPI_SNP_DATA) wrong_snoop_beats(flit.src, offer.trk);
    end else if (plan[offer.line].take) begin
      stash_beats_t entry;
      flit.opcode = RSPI_STASH_TAKE;
      flit.txn = stash_txn;
      entry.line = offer.line;
      entry.trk = offer.trk;
      entry.beats = 0;
      entry.data = '0;
      stash_beats[key_of(flit.src, flit.txn)] = entry;
      stash_waits_ack[HTID_W'(offer.trk)] = 1'b1;
      stash_txn = (stash_txn == 8'd250) ? 8'd200 : stash_txn + 8'd1;
    end else begin
      flit.opcode = RSPI_STASH_DECLINE;
    end
    if (plan[offer.line].wrong_op == 0) rspin_queue.push_back(flit);
    if (plan[offer.line].late_fill && plan[offer.line].fill_delay > 0) begin
      late_fill(offer.trk, offer.line, plan[offer.line].fill_delay);
    end

    // Answer a second time, with the first answer or once the memory write starts
    if (plan[offer.line].second == 1) begin
      second_answer(offer.target, offer.trk, plan[offer.line].second_take);
    end else if (plan[offer.line].second == 3) begin
      fork
        automatic offer_t late = offer;
        begin
          while (!(mwr.valid && mwr.ready && mwr.line == late.line)) @(posedge clk);
          second_answer(late.target, late.trk, plan[late.line].second_take);
        end
      join_none
    end
  end

  // Send a stash answer that comes after the stash is settled
  task automatic second_answer(input logic [CA_W-1:0] target, input logic [TRK_W-1:0] trk, input bit take);
    rsp_in_flit_t flit;
    flit = '0;
    flit.opcode = take ? RSPI_STASH_TAKE : RSPI_STASH_DECLINE;
    flit.src = AGENT_W'(target);
    flit.htid = HTID_W'(trk);
    flit.txn = 8'd199;
    rspin_queue.push_back(flit);
  endtask

  // Send two snoop beats with the write's htid that would overwrite every byte of its line
  task automatic wrong_snoop_beats(input logic [AGENT_W-1:0] agent, input logic [TRK_W-1:0] trk);
    for (int beat = 0; beat < 2; beat++) begin
      dat_in_flit_t beat_flit;
      beat_flit = '0;
      beat_flit.src = agent;
      beat_flit.htid = HTID_W'(trk);
      beat_flit.beat = 1'(beat);
      beat_flit.kind = DATI_SNOOP;
      beat_flit.dirty = 1'b1;
      beat_flit.be = '1;
      beat_flit.data = {BEAT_W / 32{32'hdead_beef}};
      dat_queue.push_back(beat_flit);
    end
  endtask

  // Queue a flagged memory fill for a tracker whose line is final
  task automatic late_fill(input logic [TRK_W-1:0] trk, input logic [LINE_W-1:0] line, input int delay);
    job_t job;
    job.trk = trk;
    job.line = line;
    job.owner = 1'b0;
    job.delay = delay;
    fill_jobs.push_back(job);
    late_fills_sent++;
  endtask

  // Collect stash beats and acknowledge both
  task automatic stash_beat_seen(input int key, input dat_out_flit_t flit);
    stash_beats_t entry;
    entry = stash_beats[key];
    if (flit.htid != HTID_W'(entry.trk)) fail("stash beat with the wrong htid");
    if (flit.state != (plan[entry.line].cancel ? ST_I : ST_M)) fail("stash beat in the wrong state");
    if (flit.err != (plan[entry.line].beat_err && flit.beat == 1'b0)) begin
      fail($sformatf("stash beat %0d with err %0d", flit.beat, flit.err));
    end
    entry.data[flit.beat*BEAT_W+:BEAT_W] = flit.data;
    entry.beats++;
    stash_beats[key] = entry;
    if (entry.beats == 1 && plan[entry.line].second == 2) begin
      second_answer(flit.dst[CA_W-1:0], entry.trk, plan[entry.line].second_take);
    end
    if (entry.beats == 2) begin
      rsp_in_flit_t ack;
      stash_beats.delete(key);
      if (!plan[entry.line].cancel) begin
        stash_data[entry.line] = entry.data;
        owner_line[entry.line] = entry.data;
      end
      ack = '0;
      ack.opcode = RSPI_COMP_ACK;
      ack.src = flit.dst;
      ack.htid = flit.htid;
      fork
        automatic rsp_in_flit_t late = ack;
        begin
          repeat ($urandom_range(1, 20)) @(posedge clk);
          stash_waits_ack[late.htid] = 1'b0;
          rspin_queue.push_back(late);
        end
      join_none
    end
  endtask

  // Stashing writes: take, decline, drop at lookup, cancel, a flagged line and a refused field
  task automatic test_stash();
    int key;
    int want[NUM_STASH_EVENTS];
    logic [LINE_BITS-1:0] data;
    logic [LINE_BITS-1:0] expected;
    logic [LINE_BITS-1:0] old_line;
    logic [LINE_BYTES-1:0] be;
    logic [LINE_W-1:0] line;
    stash_plan_t entry;
    $display("test: stashing writes");
    stash_phase = 1'b1;
    for (int kind = 0; kind < NUM_STASH_EVENTS; kind++) want[kind] = int'(stash_counts[kind]);
    for (int round = 0; round < 48; round++) begin
      int scenario;
      scenario = round % 6;
      line = LINE_W'(32'h8000 + round);
      data = random_line();
      be = (round % 4 < 2) ? '1 : {$urandom(), $urandom()};
      if (be == '1 && round % 4 >= 2) be[3] = 1'b0;
      if (scenario == 4) be[0] = 1'b0;
      entry = '{default: 0};
      entry.legal = scenario != 5;
      entry.go = scenario inside {0, 1, 3, 4};
      entry.take = scenario inside {0, 3};
      entry.cancel = scenario == 3;
      entry.fill_err = scenario == 4;
      entry.target = (scenario == 5) ? 16 + round % 16 : round % 16;
      plan[line] = entry;
      old_line = memory_of(line);
      if (round % 10 == 7) begin
        owner_line[line] = random_line();
      end else if (round % 10 == 8) begin
        sharers[line] = 1'b1;
      end
      if (scenario == 4) owner_line.delete(line);
      expected = old_line;
      if (owner_line.exists(line) && be != '1) expected = owner_line[line];
      expected = merge(expected, data, be);
      stash_next = 1'b1;
      stash_target_next = entry.target;
      if (scenario == 5) refused_sent++;
      key = key_of(AGENT_W'(16 + round % 4), next_txn[16 + round % 4]);
      if (scenario == 4) flagged_writes[key] = 1;
      io_write(16 + round % 4, line, data, be, round % 32, key);
      wait_comp(key);
      wait_idle();
      case (scenario)
        0: want[STASH_TAKEN]++;
        1: want[STASH_DECLINED]++;
        3: want[STASH_CANCELLED]++;
        default: want[STASH_DROPPED]++;
      endcase
      if (scenario == 0) begin
        if (memory[line] != old_line) fail($sformatf("stash round %0d: taken stash wrote memory", round));
        if (!stash_data.exists(line) || stash_data[line] != expected)
          fail($sformatf("stash round %0d: target got the wrong line", round));
        owner_line.delete(line);
        memory[line] = expected;
      end else if (scenario != 4 && memory[line] != expected) begin
        fail($sformatf("stash round %0d: memory %h expected %h", round, memory[line], expected));
      end
      for (int kind = 0; kind < NUM_STASH_EVENTS; kind++) begin
        if (int'(stash_counts[kind]) != want[kind])
          fail($sformatf("stash round %0d: count %0d is %0d, expected %0d", round, kind, stash_counts[kind], want[kind]));
      end
    end
    if (refused_reported != refused_sent) fail($sformatf("%0d refused stash fields, %0d reported", refused_sent, refused_reported));
  endtask

  // Stashing writes whose ordering acknowledgments wait for response credits
  // The lines are final long before the acknowledgments can be sent, and no offer may go first.
  task automatic test_stash_credit();
    localparam int unsigned WRITES = 12;
    logic [LINE_BITS-1:0] data[WRITES];
    $display("test: stashing writes with response credits returned slowly");
    rsp_credit_gap = 40;
    for (int index = 0; index < WRITES; index++) begin
      fork
        automatic int number = index;
        begin
          int key;
          logic [LINE_W-1:0] line;
          line = LINE_W'(32'ha000 + number);
          data[number] = random_line();
          if (number % 3 == 0) begin
            stash_plan_t entry;
            entry = '{default: 0};
            entry.legal = 1'b1;
            entry.go = 1'b1;
            entry.take = number % 6 == 0;
            entry.target = number % 16;
            plan[line] = entry;
          end
          repeat (number) @(posedge clk);
          stash_next = number % 3 == 0;
          stash_target_next = number % 16;
          io_write(16 + number % 4, line, data[number], '1, 24 + number % 4, key);
          wait_comp(key);
        end
      join_none
    end
    wait fork;
    rsp_credit_gap = 0;
    wait_idle();
    for (int index = 0; index < WRITES; index++) begin
      logic [LINE_W-1:0] line;
      line = LINE_W'(32'ha000 + index);
      if (index % 6 == 0) begin
        if (!stash_data.exists(line) || stash_data[line] != data[index]) fail($sformatf("credit write %0d: target got the wrong line", index));
        owner_line.delete(line);
      end else if (memory[line] != data[index]) begin
        fail($sformatf("credit write %0d lost", index));
      end
    end
  endtask

  // A partial stashing write with an atomic chained behind it sees the write's data
  task automatic test_stash_chain();
    $display("test: atomics behind stashing partial writes");
    for (int round = 0; round < 8; round++) begin
      logic [LINE_W-1:0] line;
      logic [LINE_BITS-1:0] data;
      logic [LINE_BITS-1:0] expected;
      logic [LINE_BYTES-1:0] be;
      logic [63:0] operand;
      logic [63:0] old_value;
      stash_plan_t entry;
      int key;
      line = LINE_W'(32'h9000 + round);
      data = random_line();
      be = {$urandom(), $urandom()};
      be[0] = 1'b1;
      be[1] = 1'b0;
      entry = '{default: 0};
      entry.legal = 1'b1;
      entry.go = 1'b1;
      entry.take = round % 2 == 0;
      entry.cancel = round % 4 == 2;
      entry.target = 3;
      plan[line] = entry;
      expected = merge(memory_of(line), data, be);
      operand = {$urandom(), $urandom()};
      fork
        begin
          stash_next = 1'b1;
          stash_target_next = entry.target;
          io_write(16, line, data, be, 20, key);
          wait_comp(key);
        end
        begin
          repeat (2) @(posedge clk);
          atomic(5, {line, 6'd0}, AMO_ADD, operand, 64'd0, old_value);
        end
      join
      wait_idle();
      if (old_value != expected[63:0]) fail($sformatf("chain round %0d: atomic old %h expected %h", round, old_value, expected[63:0]));
      expected[63:0] = expected[63:0] + operand;
      if (memory[line] != expected) fail($sformatf("chain round %0d: memory lacks the atomic's value", round));
      owner_line.delete(line);
    end
  endtask

  // Taken stashes of lines that their owners supplied, with a late fill or an uncorrectable beat
  // A late fill comes at the offer or up to 11 cycles after the take answer, while the install
  // lookup and the stash beats run. Four unstashed partial writes get a late fill after their
  // ordering acknowledgment. Every late fill is one event outside a window (code 13), and the
  // target's line or memory must hold the owner's bytes merged with the write, never memory's.
  task automatic test_stash_errors();
    int want_taken;
    $display("test: late fills of final lines and data-buffer errors of taken stashes");
    want_taken = int'(stash_counts[STASH_TAKEN]);
    for (int round = 0; round < 20; round++) begin
      logic [LINE_W-1:0] line;
      logic [LINE_BITS-1:0] data;
      logic [LINE_BITS-1:0] expected;
      logic [LINE_BITS-1:0] old_line;
      logic [LINE_BYTES-1:0] be;
      stash_plan_t entry;
      int key;
      int events_before;
      line = LINE_W'(32'hb000 + round);
      data = random_line();
      be = {$urandom(), $urandom()};
      be[0] = 1'b0;
      entry = '{default: 0};
      entry.legal = round < 16;
      entry.go = round < 16;
      entry.take = round < 16;
      entry.target = round % 16;
      entry.late_fill = round < 12 || round >= 16;
      entry.fill_delay = round;
      entry.beat_err = round >= 12 && round < 16;
      plan[line] = entry;
      old_line = memory_of(line);
      owner_line[line] = random_line();
      expected = merge(owner_line[line], data, be);
      stash_next = entry.go;
      stash_target_next = entry.target;
      key = key_of(AGENT_W'(16 + round % 4), next_txn[16 + round % 4]);
      if (entry.beat_err) flagged_writes[key] = 1;
      if (!entry.go) late_fill_lines[key] = line;
      events_before = int'(late_fills_reported);
      io_write(16 + round % 4, line, data, be, round % 32, key);
      wait_comp(key);
      wait_idle();
      if (entry.take) want_taken++;

      // Check the outcome
      if (entry.late_fill && int'(late_fills_reported) != events_before + 1) begin
        fail($sformatf("stash error round %0d: %0d events outside a window, expected 1", round,
                       int'(late_fills_reported) - events_before));
      end
      if (entry.take && memory[line] != old_line) fail($sformatf("stash error round %0d: taken stash wrote memory", round));
      if (entry.take && !stash_data.exists(line)) begin
        fail($sformatf("stash error round %0d: target got no line", round));
      end else if (entry.beat_err && stash_data[line][BEAT_W+:BEAT_W] != expected[BEAT_W+:BEAT_W]) begin
        fail($sformatf("stash error round %0d: target got the wrong line", round));
      end else if (entry.take && !entry.beat_err && stash_data[line] != expected) begin
        fail($sformatf("stash error round %0d: late fill after %0d cycles changed the line, target got %h expected %h",
                       round, entry.fill_delay, stash_data[line], expected));
      end
      if (!entry.take && memory[line] != expected) begin
        fail($sformatf("stash error round %0d: late fill changed the line, memory %h expected %h", round,
                       memory[line], expected));
      end
      if (int'(stash_counts[STASH_TAKEN]) != want_taken) fail($sformatf("stash error round %0d: taken count", round));
      owner_line.delete(line);
      memory[line] = expected;
    end
    if (late_fills_reported != late_fills_sent) begin
      fail($sformatf("%0d late fills sent, %0d reported", late_fills_sent, late_fills_reported));
    end
    if (beat_errors_reported != beat_errors_sent) begin
      fail($sformatf("%0d stash beat errors sent, %0d reported", beat_errors_sent, beat_errors_reported));
    end
  endtask

  // Wait for a write completion, and end the run if it never comes
  task automatic wait_comp_within(input int key, input int limit, input string what);
    int count;
    count = 0;
    while (!answers[key].comp && count < limit) begin
      @(posedge clk);
      count++;
    end
    if (!answers[key].comp) begin
      fail($sformatf("%s: no write completion within %0d cycles", what, limit));
      $display("FAIL shn_ioamo unit test: %0d errors", errors);
      $finish;
    end
  endtask

  // Responses of a stash offer's target other than one take or decline
  // A round sends a wrong response instead of the answer, a response with the write's htid from
  // another agent ahead of the answer, a second answer (with the first, at the first stash beat
  // or at the memory write) or an answer after the write has ended. A write without a stash then
  // writes the line again.
  typedef struct {
    int wrong_op;
    int stray_op;
    int stray_src;
    bit take;
    int second;
    bit second_take;
    bit after_end;
  } answer_case_t;

  task automatic test_stash_answers();
    answer_case_t cases[$];
    answer_case_t one;
    $display("test: wrong, stray and late stash answers");
    for (int op = 1; op <= 4; op++) begin
      for (int copy = 0; copy < 3; copy++) begin
        one = '{default: 0};
        one.wrong_op = op;
        if (copy == 2) begin
          one.second = 1;
          one.second_take = op % 2 == 0;
        end
        cases.push_back(one);
      end
    end
    for (int op = 1; op <= 6; op++) begin
      for (int take = 0; take < 2; take++) begin
        one = '{default: 0};
        one.stray_op = op;
        one.stray_src = (op == 4 && take == 1) ? 17 : 15;
        one.take = take;
        cases.push_back(one);
      end
    end
    for (int take = 0; take < 2; take++) begin
      for (int second = 1; second <= 3; second++) begin
        if ((second == 2 && !take) || (second == 3 && take)) continue;
        for (int second_take = 0; second_take < 2; second_take++) begin
          one = '{default: 0};
          one.take = take;
          one.second = second;
          one.second_take = second_take;
          cases.push_back(one);
        end
      end
      one = '{default: 0};
      one.take = take;
      one.after_end = 1'b1;
      cases.push_back(one);
    end

    foreach (cases[round]) begin
      logic [LINE_W-1:0] line;
      logic [LINE_BITS-1:0] data;
      logic [LINE_BITS-1:0] expected;
      logic [LINE_BITS-1:0] old_line;
      logic [LINE_BYTES-1:0] be;
      stash_plan_t entry;
      int want[NUM_STASH_EVENTS];
      int key;
      int agent;
      int acks_before;
      int unmatched_before;
      int beats_before;
      int acks_expected;
      int unmatched_expected;
      int beats_expected;
      bit declined;
      string what;
      one = cases[round];
      what = $sformatf("answer round %0d (wrong %0d stray %0d from %0d take %0d second %0d/%0d end %0d)", round,
                       one.wrong_op, one.stray_op, one.stray_src, one.take, one.second, one.second_take,
                       one.after_end);
      line = LINE_W'(32'hc000 + round);
      data = random_line();
      be = (round % 3 != 0) ? {$urandom(), $urandom()} : '1;
      if (be == '1 && round % 3 != 0) be[2] = 1'b0;
      agent = 16 + round % 4;
      entry = '{default: 0};
      entry.legal = 1'b1;
      entry.go = 1'b1;
      entry.take = one.take;
      entry.target = round % 3;
      entry.wrong_op = one.wrong_op;
      entry.stray_op = one.stray_op;
      entry.stray_src = one.stray_src;
      entry.second = one.second;
      entry.second_take = one.second_take;
      plan[line] = entry;
      old_line = memory_of(line);
      if (round % 4 == 3) owner_line[line] = random_line();
      expected = (owner_line.exists(line) && be != '1) ? owner_line[line] : old_line;
      expected = merge(expected, data, be);
      line_written.delete(line);

      // Work out the events and the outcome
      declined = one.wrong_op != 0 || !one.take;
      acks_expected = int'(one.wrong_op == int'(RSPI_COMP_ACK))
                      + int'(one.stray_op inside {RSPI_COMP_ACK, RSPI_STASH_TAKE, RSPI_STASH_DECLINE})
                      + int'(one.second != 0) + int'(one.after_end);
      unmatched_expected = int'(one.wrong_op inside {RSPI_SNP_ACK, RSPI_SNP_FWD, RSPI_SNP_DATA})
                           + int'(one.stray_op inside {RSPI_SNP_ACK, RSPI_SNP_FWD, RSPI_SNP_DATA});
      beats_expected = 2 * (int'(one.wrong_op == int'(RSPI_SNP_DATA)) + int'(one.stray_op == int'(RSPI_SNP_DATA)));
      for (int kind = 0; kind < NUM_STASH_EVENTS; kind++) want[kind] = int'(stash_counts[kind]);
      if (declined) want[STASH_DECLINED]++;
      else want[STASH_TAKEN]++;
      acks_before = int'(ack_errors_reported);
      unmatched_before = int'(unmatched_reported);
      beats_before = int'(snoop_strays_reported);
      ack_errors_sent += acks_expected;
      unmatched_sent += unmatched_expected;
      snoop_strays_sent += beats_expected;

      // Write the line with its stash
      stash_next = 1'b1;
      stash_target_next = entry.target;
      io_write(agent, line, data, be, round % 32, key);
      wait_comp_within(key, 3000, what);
      wait_idle();
      if (one.after_end) begin
        second_answer(CA_W'(entry.target), answers[key].htid[TRK_W-1:0], !one.take);
        wait_idle();
      end

      // Check the log events, the counts and the line
      if (int'(ack_errors_reported) - acks_before != acks_expected) begin
        fail($sformatf("%s: %0d unexpected responses reported, expected %0d", what,
                       int'(ack_errors_reported) - acks_before, acks_expected));
      end
      if (int'(unmatched_reported) - unmatched_before != unmatched_expected) begin
        fail($sformatf("%s: %0d unmatched snoop answers reported, expected %0d", what,
                       int'(unmatched_reported) - unmatched_before, unmatched_expected));
      end
      if (int'(snoop_strays_reported) - beats_before != beats_expected) begin
        fail($sformatf("%s: %0d unmatched snoop beats reported, expected %0d", what,
                       int'(snoop_strays_reported) - beats_before, beats_expected));
      end
      for (int kind = 0; kind < NUM_STASH_EVENTS; kind++) begin
        if (int'(stash_counts[kind]) != want[kind])
          fail($sformatf("%s: count %0d is %0d, expected %0d", what, kind, stash_counts[kind], want[kind]));
      end
      if (answers[key].err) fail($sformatf("%s: write completion flagged", what));
      if (declined) begin
        if (!line_written.exists(line) || memory[line] != expected) fail($sformatf("%s: memory lacks the write", what));
      end else begin
        if (line_written.exists(line)) fail($sformatf("%s: taken stash wrote memory", what));
        if (!stash_data.exists(line) || stash_data[line] != expected) fail($sformatf("%s: target got the wrong line", what));
        memory[line] = expected;
      end

      // Write the line again without a stash
      data = random_line();
      io_write(agent, line, data, '1, round % 32, key);
      wait_comp_within(key, 3000, {what, ", next write"});
      wait_idle();
      if (memory[line] != data) fail($sformatf("%s: next write of the line lost", what));
      owner_line.delete(line);
    end
  endtask

  // Watchdog
  initial begin
    repeat (($test$plusargs("short")) ? 3000 : 400000) @(posedge clk);
    $display("FAIL shn_ioamo unit test: watchdog expired");
    $finish;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int agent = 0; agent < NUM_AGENTS; agent++) next_txn[agent] = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    test_fresh_slots();
    test_writes();
    test_stream_order();
    test_same_line();
    test_atomics();
    test_counter();
    test_mixed_chain();
    test_stray_beats();
    test_stash();
    test_stash_chain();
    test_stash_credit();
    test_stash_errors();
    test_stash_answers();
    $display("%0d stash offers, %0d install lookups, counts taken %0d declined %0d dropped %0d cancelled %0d",
             offers_seen, install_lookups, stash_counts[STASH_TAKEN], stash_counts[STASH_DECLINED],
             stash_counts[STASH_DROPPED], stash_counts[STASH_CANCELLED]);
    if (offers_seen == 0 || install_lookups == 0) fail("no stash was offered or installed");
    $display("%0d lookups took their line from the data buffer", buffered_lookups);
    if (buffered_lookups == 0) fail("no successor was woken early");
    if (corrected_reported != 0) fail($sformatf("%0d corrected data buffer errors with no bit flipped", corrected_reported));
    $display("%0d cycles", cycle);
    if (errors == 0) $display("PASS shn_ioamo unit test");
    else $display("FAIL shn_ioamo unit test: %0d errors", errors);
    $finish;
  end

endmodule
