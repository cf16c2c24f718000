// Transaction trackers

module shn_trk
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS),
    localparam int unsigned COUNT_W = $clog2(TRACKERS + 1),
    localparam int unsigned ERR_W = 9
) (
    input logic clk,
    input logic rst_n,
    // Way masks, QoS weights, aging and pool limits belong to other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pipeline input and HP4 results
    shn_req_if.trk     req,
    shn_look_if.trk    look,
    shn_busy_if.trk    busy,
    shn_act_if.trk     act,
    shn_vic_if.trk     vic,
    shn_snpdone_if.trk snpdone,

    // Memory
    shn_mrd_if.trk mrd,
    shn_mwr_if.req mwr,

    // Inbound responses and data
    shn_rspin_if.sink rspin,
    shn_datin_if.trk  datin,

    // Data buffer
    shn_dbr_if.user  dbr,
    shn_dbctl_if.trk dbctl,

    // Retry engine
    shn_rty_if.trk rty,

    // I/O write streams and atomics
    shn_io_if.trk  io,
    shn_amo_if.trk amo,

    // Stash offers
    shn_stash_if.trk stash,

    // RSP out channel
    output logic          rsp_out_valid,
    output rsp_out_flit_t rsp_out_flit,
    input  logic          rsp_out_crd_rtn,

    // DAT out channel
    output logic          dat_out_valid,
    output dat_out_flit_t dat_out_flit,
    input  logic          dat_out_crd_rtn,

    output logic [ERR_W-1:0] err_events,

    // Stash outcome events this cycle
    output logic [NUM_STASH_EVENTS-1:0][1:0] stash_hits,

    // Occupancy for the registers
    output logic [NUM_PARTS-1:0][TRK_W:0] occupancy,
    output logic [      TRK_W:0]          free_count
);

  // Event bits
  localparam int unsigned ERR_NO_RESERVATION = 0;
  localparam int unsigned ERR_BAD_REQUEST = 1;
  localparam int unsigned ERR_ACK = 2;
  localparam int unsigned ERR_WRITE_DATA = 3;
  localparam int unsigned ERR_EVENT = 4;
  localparam int unsigned ERR_ACTION = 5;
  localparam int unsigned ERR_STASH_FIELD = 6;
  localparam int unsigned ERR_RSP_RETURN = 7;
  localparam int unsigned ERR_DAT_RETURN = 8;

  // Tracker fields
  logic          [   TRACKERS-1:0][AGENT_W-1:0] trk_agent;
  logic          [   TRACKERS-1:0][  TXN_W-1:0] trk_txn;
  logic          [   TRACKERS-1:0][ PART_W-1:0] trk_part;
  req_op_e       [   TRACKERS-1:0]              trk_opcode;
  logic          [   TRACKERS-1:0][ LINE_W-1:0] trk_line;
  logic          [   TRACKERS-1:0]              trk_stash;
  logic          [   TRACKERS-1:0][   CA_W-1:0] trk_target;
  logic          [   TRACKERS-1:0][AGENT_W-1:0] trk_stash_agent;
  logic          [   TRACKERS-1:0][  TXN_W-1:0] trk_stash_txn;

  // Entry status
  logic          [   TRACKERS-1:0]              free;
  logic                                         ready_valid;
  logic          [TRK_INDEX_W-1:0]              ready_trk;
  logic          [   TRACKERS-1:0]              wake;
  logic          [   TRACKERS-1:0]              early_wake;
  logic          [   TRACKERS-1:0]              buffered;
  logic          [   TRACKERS-1:0]              passes;
  logic          [   TRACKERS-1:0]              line_err;
  logic                                         handoff_valid;
  logic          [TRK_INDEX_W-1:0]              handoff_source;
  logic          [TRK_INDEX_W-1:0]              handoff_target;
  logic                                         handoff;
  logic                                         handoff_writer;
  logic          [   TRACKERS-1:0]              copy_reading;
  logic          [   TRACKERS-1:0]              swept;
  logic          [   TRACKERS-1:0]              stash_blocked;
  logic                                         end_valid;
  logic          [TRK_INDEX_W-1:0]              end_trk;
  logic                                         release_valid;
  logic          [    AGENT_W-1:0]              release_agent;
  logic          [     PART_W-1:0]              release_part;

  // Scheduler handshakes
  logic          [   TRACKERS-1:0]              rsp_request;
  rsp_out_op_e   [   TRACKERS-1:0]              rsp_opcode;
  grant_e        [   TRACKERS-1:0]              rsp_state;
  logic          [   TRACKERS-1:0]              dat_request;
  grant_e        [   TRACKERS-1:0]              dat_state;
  logic          [   TRACKERS-1:0]              dat_err;
  logic          [   TRACKERS-1:0]              mwr_request;
  logic          [   TRACKERS-1:0]              rsp_err;
  logic          [   TRACKERS-1:0]              dat_single;
  logic                                         exec_valid;
  logic          [TRK_INDEX_W-1:0]              exec_trk;
  logic                                         old_read;
  logic          [TRK_INDEX_W-1:0]              old_read_trk;
  logic                                         rsp_taken;
  logic          [   TRACKERS-1:0]              rsp_taken_pick;
  logic                                         dat_taken;
  logic          [   TRACKERS-1:0]              dat_taken_pick;
  logic                                         dat_sent;
  logic          [TRK_INDEX_W-1:0]              dat_sent_trk;
  logic                                         mwr_taken;
  logic          [   TRACKERS-1:0]              mwr_taken_pick;
  logic                                         retry_space;
  logic                                         grant_space;

  // HP1 selection
  logic                                         old_last;
  logic                                         primed;
  logic                                         new_turn;
  logic                                         take_new;
  logic                                         take_old;
  logic                                         request_legal;
  logic                                         stash_write;
  logic                                         stash_legal;
  logic                                         stash_refused;
  logic                                         stash_kept;
  logic                                         fresh_valid;
  logic                                         fresh_admit;
  logic                                         resv_valid;
  logic                                         resv_admit;
  logic                                         admitted;
  logic                                         refused;
  logic                                         count_full;
  logic                                         retried;
  logic                                         chained;
  logic          [   TRACKERS-1:0]              free_first;
  logic          [TRK_INDEX_W-1:0]              alloc_trk;
  logic          [     LINE_W-1:0]              req_line;
  logic                                         grant_accept;
  logic          [ NUM_AGENTS-1:0][COUNT_W-1:0] reserved;
  logic          [  NUM_PARTS-1:0][COUNT_W-1:0] part_held;
  logic          [    COUNT_W-1:0]              admit_free;
  rsp_out_flit_t                                retry_flit;
  rsp_out_flit_t                                grant_flit;

  // Inbound events
  logic                                         ack_valid;
  logic                                         ack_in_range;
  logic          [TRK_INDEX_W-1:0]              ack_trk;
  logic                                         write_valid;
  logic                                         write_in_range;
  logic          [   TRACKERS-1:0]              write_window;
  logic          [   TRACKERS-1:0]              fill_window;
  logic          [   TRACKERS-1:0]              write_owner;
  logic          [   TRACKERS-1:0]              write_expected;
  logic          [TRK_INDEX_W-1:0]              write_trk;
  logic                                         mwr_done_valid;
  logic          [    NUM_VIC-1:0]              vic_live_now;
  logic          [    NUM_VIC-1:0]              vic_live;
  logic                                         ack_error;
  logic                                         event_error;
  logic                                         action_error;

  // Stash phase
  logic          [   TRACKERS-1:0]              offer_request;
  logic          [   TRACKERS-1:0]              offer_pick;
  logic                                         offer_taken;
  logic          [   TRACKERS-1:0]              install;
  logic          [   TRACKERS-1:0]              dat_stash;
  logic          [   TRACKERS-1:0]              stash_dropped;
  logic                                         ack_from_agent;
  logic                                         ack_from_target;
  logic                                         answer_valid;
  logic                                         answer_in_range;
  logic                                         answer_accept;
  logic                                         answer_take;
  logic                                         reply_valid;
  logic                                         unexpected;
  logic                                         stash_beat_err;
  logic          [TRK_INDEX_W-1:0]              stash_beat_trk;
  logic                                         rsp_rtn_dropped;
  logic                                         dat_rtn_dropped;

  assign req_line = req.flit.addr[PA_W-1:LINE_OFFSET_W];

  // Check the request fields
  always_comb begin
    case (req.flit.opcode)
      REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE, REQ_WRITE_BACK, REQ_EVICT, REQ_RD_ONCE,
      REQ_WR_FULL, REQ_WR_PARTIAL, REQ_ATOMIC: begin
        request_legal = req.flit.src < AGENT_W'(NUM_AGENTS);
      end
      default: begin
        request_legal = 1'b0;
      end
    endcase
  end

  // Check the stash fields
  // A refused stash field only drops the stash, and the request runs without it.
  always_comb begin
    stash_write   = (req.flit.opcode == REQ_WR_FULL) || (req.flit.opcode == REQ_WR_PARTIAL);
    stash_legal   = stash_write && (req.flit.stash_target < AGENT_W'(NUM_CA));
    stash_refused = admitted && req.flit.stash && !stash_legal;
    stash_kept    = req.flit.stash && stash_legal;
  end

  // Select the pipeline input
  // Woken and replayed trackers go first, but a waiting new request gets the slot after
  // every slot that older work took. No request is taken in the first cycles after reset,
  // while the owed count is formed.
  assign new_turn  = !ready_valid || old_last;
  assign req.ready = look.ready && new_turn && retry_space && primed;
  assign take_new  = req.valid && req.ready;
  assign take_old  = ready_valid && look.ready && !take_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_last <= 1'b0;
    end else begin
      old_last <= take_old;
    end
  end

  // Admit, retry or refuse the new request
  assign fresh_valid = take_new && request_legal && req.flit.allow_retry;
  assign resv_valid  = take_new && request_legal && !req.flit.allow_retry;
  assign admitted    = fresh_admit || resv_admit;
  assign refused     = fresh_valid && !fresh_admit;

  // Drop a refused request whose pending retry count is full, without an answer
  assign count_full  = rty.full[req.flit.src][req.flit.qos];
  assign retried     = refused && !count_full;

  // Count an ended tracker as its agent's for one more cycle
  // The release mux stays off the admission logic, which then starts from flops.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      release_agent <= '0;
      release_part  <= '0;
    end else begin
      release_valid <= end_valid;
      release_agent <= trk_agent[end_trk];
      release_part  <= trk_part[end_trk];
    end
  end

  shn_trk_admit #(
      .TRACKERS(TRACKERS)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .agent_part   (cfg.agent_part),
      .trk_min      (cfg.trk_min),
      .waiting      (rty.waiting),
      .fresh_valid  (fresh_valid),
      .fresh_agent  (req.flit.src),
      .fresh_qos    (req.flit.qos),
      .fresh_full   (count_full),
      .fresh_admit  (fresh_admit),
      .resv_valid   (resv_valid),
      .resv_admit   (resv_admit),
      .grant_valid  (rty.grant && grant_space),
      .grant_agent  (rty.grant_agent),
      .grant_accept (grant_accept),
      .release_valid(release_valid),
      .release_agent(release_agent),
      .release_part (release_part),
      .reserved     (reserved),
      .part_held    (part_held),
      .free_count   (admit_free),
      .primed       (primed)
  );

  // Count trackers held per partition
  shn_trk_occ #(
      .TRACKERS(TRACKERS)
  ) u_occ (
      .clk        (clk),
      .rst_n      (rst_n),
      .admit_valid(admitted),
      .admit_part (cfg.agent_part[req.flit.src]),
      .end_valid  (release_valid),
      .end_part   (release_part),
      .agent_part (cfg.agent_part),
      .reserved   (reserved),
      .part_held  (part_held),
      .free_in    (admit_free),
      .held       (occupancy),
      .free_count (free_count)
  );

  // Take the lowest free tracker
  /* verilator lint_off PINCONNECTEMPTY */
  shn_first_set #(
      .N(TRACKERS)
  ) u_free_first (
      .bits (free),
      .seen (),
      .first(free_first),
      .any  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  shn_onehot_enc #(
      .N(TRACKERS)
  ) u_free_enc (
      .onehot(free_first),
      .index (alloc_trk)
  );

  // Notify the retry engine, which also reports the drops
  assign rty.retry       = refused;
  assign rty.retry_agent = req.flit.src;
  assign rty.retry_qos   = req.flit.qos;
  assign rty.grant_ready = grant_accept;

  // Build retry and grant responses
  always_comb begin
    retry_flit        = '0;
    retry_flit.opcode = RSPO_RETRY;
    retry_flit.dst    = req.flit.src;
    retry_flit.txn    = req.flit.txn;
    retry_flit.qos    = req.flit.qos;
    grant_flit        = '0;
    grant_flit.opcode = RSPO_CREDIT_GRANT;
    grant_flit.dst    = rty.grant_agent;
    grant_flit.qos    = rty.grant_qos;
  end

  // Store the request in its tracker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk_agent  <= '0;
      trk_txn    <= '0;
      trk_part   <= '0;
      trk_opcode <= '{default: REQ_RD_SHARED};
      trk_stash  <= '0;
      trk_target <= '0;
    end else if (admitted) begin
      trk_agent[alloc_trk]  <= req.flit.src;
      trk_txn[alloc_trk]    <= req.flit.txn;
      trk_part[alloc_trk]   <= cfg.agent_part[req.flit.src];
      trk_opcode[alloc_trk] <= req.flit.opcode;
      trk_stash[alloc_trk]  <= stash_kept;
      trk_target[alloc_trk] <= req.flit.stash_target[CA_W-1:0];
    end
  end

  // Store the txn of a take answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk_stash_txn <= '0;
    end else if (answer_accept && answer_take) begin
      trk_stash_txn[ack_trk] <= rspin.flit.txn;
    end
  end

  // Widen each target to an agent ID
  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      trk_stash_agent[trk] = AGENT_W'(trk_target[trk]);
    end
  end

  // Drive the lookup
  always_comb begin
    look.valid = take_old || (admitted && !chained);
    look.look  = '0;
    if (take_old) begin
      look.look.trk[TRK_INDEX_W-1:0] = ready_trk;
      look.look.opcode = trk_opcode[ready_trk];
      look.look.line   = trk_line[ready_trk];
      look.look.agent  = trk_agent[ready_trk];
      look.look.txn    = trk_txn[ready_trk];
      look.look.part   = trk_part[ready_trk];
      look.look.swept  = swept[ready_trk];
      look.look.stash_blocked = stash_blocked[ready_trk];
      look.look.buffered = buffered[ready_trk];
      look.look.stash  = trk_stash[ready_trk];
      look.look.stash_target = trk_target[ready_trk];

      // Look up a taken stash for its target
      if (install[ready_trk]) begin
        look.look.opcode  = REQ_RD_UNIQUE;
        look.look.agent   = trk_stash_agent[ready_trk];
        look.look.stash   = 1'b0;
        look.look.install = 1'b1;
      end
    end else begin
      look.look.trk[TRK_INDEX_W-1:0] = alloc_trk;
      look.look.opcode = req.flit.opcode;
      look.look.line   = req_line;
      look.look.agent  = req.flit.src;
      look.look.txn    = req.flit.txn;
      look.look.part   = cfg.agent_part[req.flit.src];
      look.look.stash  = stash_kept;
      look.look.stash_target = req.flit.stash_target[CA_W-1:0];
    end
  end

  // Record I/O writes in their stream and atomics in the operand store
  always_comb begin
    io.admit                         = admitted
                                       && ((req.flit.opcode == REQ_WR_FULL)
                                           || (req.flit.opcode == REQ_WR_PARTIAL));
    io.admit_full = req.flit.opcode == REQ_WR_FULL;
    io.admit_trk = '0;
    io.admit_trk[TRK_INDEX_W-1:0] = alloc_trk;
    io.admit_stream = req.flit.stream;
    io.release_valid = end_valid;
    io.release_trk = '0;
    io.release_trk[TRK_INDEX_W-1:0] = end_trk;
    amo.admit = admitted;
    amo.admit_atomic = req.flit.opcode == REQ_ATOMIC;
    amo.admit_trk = '0;
    amo.admit_trk[TRK_INDEX_W-1:0] = alloc_trk;
    amo.admit_op = req.flit.amo;
    amo.admit_offset = req.flit.addr[LINE_OFFSET_W-1:0];
    amo.exec = exec_valid;
    amo.exec_trk = '0;
    amo.exec_trk[TRK_INDEX_W-1:0] = exec_trk;
    amo.old_read = old_read;
    amo.old_read_trk = '0;
    amo.old_read_trk[TRK_INDEX_W-1:0] = old_read_trk;
  end

  // Clear the data buffer byte mask of a new tracker
  assign dbctl.clear = admitted;
  always_comb begin
    dbctl.clear_line                  = '0;
    dbctl.clear_line[TRK_INDEX_W-1:0] = alloc_trk;
  end

  // Let the data buffer write memory fills only inside their tracker's window
  always_comb begin
    dbctl.fill_window               = '0;
    dbctl.fill_window[TRACKERS-1:0] = fill_window;
  end

  // Copy a final line to the successor that is woken early
  // A successor that writes the line carries the predecessor's data to memory with its own.
  assign dbctl.copy_valid = handoff_valid;
  assign handoff = handoff_valid && dbctl.copy_ready;
  assign handoff_writer = (trk_opcode[handoff_target] == REQ_ATOMIC)
                          || (trk_opcode[handoff_target] == REQ_WR_PARTIAL)
                          || (trk_opcode[handoff_target] == REQ_WR_FULL);

  // Mark the line that the copy reads until the copy is done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_reading <= '0;
    end else begin
      if (dbctl.copy_done) begin
        copy_reading <= '0;
      end
      if (handoff) begin
        copy_reading[handoff_source] <= 1'b1;
      end
    end
  end
  always_comb begin
    dbctl.copy_source                  = '0;
    dbctl.copy_source[TRK_INDEX_W-1:0] = handoff_source;
    dbctl.copy_target                  = '0;
    dbctl.copy_target[TRK_INDEX_W-1:0] = handoff_target;
  end

  // Victim entries live now, as a replayed lookup sees them
  always_comb begin
    vic_live_now = vic_live;
    if (vic.alloc) begin
      vic_live_now[vic.victim.vic] = 1'b1;
    end
    if (vic.done) begin
      vic_live_now[vic.done_vic] = 1'b0;
    end
  end

  shn_trk_cam #(
      .TRACKERS(TRACKERS),
      .VICTIMS (NUM_VIC)
  ) u_cam (
      .clk             (clk),
      .rst_n           (rst_n),
      .search_line     (req_line),
      .chained         (chained),
      .alloc           (admitted),
      .alloc_trk       (alloc_trk),
      .vic_alloc       (vic.alloc),
      .vic_alloc_index (vic.victim.vic),
      .vic_alloc_line  (vic.victim.line),
      .vic_alloc_behind(vic.victim.behind_lookup),
      .vic_done        (vic.done),
      .vic_done_index  (vic.done_vic),
      .vic_live        (vic_live),
      .end_valid       (end_valid),
      .end_trk         (end_trk),
      .wake            (wake),
      .passes          (passes),
      .handoff_valid   (handoff_valid),
      .handoff_ready   (dbctl.copy_ready),
      .handoff_source  (handoff_source),
      .handoff_target  (handoff_target),
      .early_wake      (early_wake),
      .act_valid       (act.valid),
      .act             (act.act),
      .resv_valid      (busy.resv_valid),
      .resv_line       (busy.resv_line),
      .resv_release    (busy.resv_release),
      .query_set       (busy.query_set),
      .busy            (busy.busy),
      .trk_line        (trk_line)
  );

  // Decode inbound acknowledgments and write beats
  assign ack_valid = rspin.valid && (rspin.flit.opcode == RSPI_COMP_ACK);
  assign ack_from_agent = trk_agent[ack_trk] == rspin.flit.src;
  assign ack_from_target = trk_stash_agent[ack_trk] == rspin.flit.src;
  assign ack_in_range   = (rspin.flit.htid < HTID_W'(TRACKERS)) && (ack_from_agent || ack_from_target);
  assign ack_trk = rspin.flit.htid[TRK_INDEX_W-1:0];

  // Decode stash answers, which only the target may send
  // Any other response of the target settles a waiting stash as a decline. The snoop
  // collection or the acknowledgment check reports it, so the reply adds no event of its own.
  assign answer_valid   = rspin.valid && ((rspin.flit.opcode == RSPI_STASH_TAKE)
                                          || (rspin.flit.opcode == RSPI_STASH_DECLINE));
  assign answer_in_range = (rspin.flit.htid < HTID_W'(TRACKERS)) && ack_from_target;
  assign answer_take = rspin.flit.opcode == RSPI_STASH_TAKE;
  assign reply_valid = rspin.valid && answer_in_range;

  // Flag an acknowledgment or answer that no tracker awaits
  assign unexpected = (ack_valid && !ack_in_range) || (answer_valid && !answer_in_range) || ack_error;
  assign write_valid    = datin.valid && datin.ready_dbuf && (datin.flit.kind == DATI_WRITE)
                          && (datin.flit.htid < HTID_W'(NUM_TRK));
  assign write_in_range = (datin.flit.htid < HTID_W'(TRACKERS)) && write_owner[write_trk];
  assign write_trk = datin.flit.htid[TRK_INDEX_W-1:0];

  // Compare the beat's source with every tracker's agent before selecting one
  // The stray flag feeds the data buffer's write and read arbitration and comes back as its
  // ready, so the compare runs beside the tracker index decode and not after it.
  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      write_owner[trk] = trk_agent[trk] == datin.flit.src;
    end
  end
  assign write_expected = write_owner & write_window;

  // Keep a write beat that its tracker does not expect out of the data buffer
  assign datin.stray    = datin.valid && (datin.flit.kind == DATI_WRITE)
                          && (datin.flit.htid < HTID_W'(NUM_TRK))
                          && !((datin.flit.htid < HTID_W'(TRACKERS)) && write_expected[write_trk]);
  assign mwr_done_valid = mwr.done && (mwr.done_htid < HTID_W'(NUM_TRK));

  shn_trk_seq #(
      .TRACKERS(TRACKERS)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc           (admitted),
      .alloc_trk       (alloc_trk),
      .alloc_chained   (chained),
      .alloc_opcode    (req.flit.opcode),
      .alloc_stash     (stash_kept),
      .reenter         (take_old),
      .wake            (wake),
      .early_wake      (early_wake),
      .early_wake_err  (line_err[handoff_source]),
      .copy_done       (dbctl.copy_done),
      .copy_done_trk   (dbctl.copy_done_line[TRK_INDEX_W-1:0]),
      .handoff         (handoff),
      .handoff_source  (handoff_source),
      .handoff_writer  (handoff_writer),
      .copy_reading    (copy_reading),
      .buffered        (buffered),
      .passes          (passes),
      .line_err        (line_err),
      .write_window    (write_window),
      .fill_window     (fill_window),
      .free            (free),
      .ready_valid     (ready_valid),
      .ready_trk       (ready_trk),
      .act_valid       (act.valid),
      .act             (act.act),
      .vic_done        (vic.done),
      .vic_done_index  (vic.done_vic),
      .vic_live        (vic_live_now),
      .fill            (mrd.done),
      .fill_trk        (mrd.done_trk[TRK_INDEX_W-1:0]),
      .fill_err        (mrd.done_err),
      .snoop_done      (snpdone.valid),
      .snoop_trk       (snpdone.tracker[TRK_INDEX_W-1:0]),
      .snoop_data      (snpdone.data),
      .snoop_lost      (snpdone.lost),
      .comp_ack        (ack_valid && ack_in_range),
      .comp_ack_trk    (ack_trk),
      .comp_ack_agent  (ack_from_agent),
      .comp_ack_target (ack_from_target),
      .write_beat      (write_valid && write_in_range),
      .write_trk       (write_trk),
      .write_beat_index(datin.flit.beat),
      .mwr_done        (mwr_done_valid),
      .mwr_done_trk    (mwr.done_htid[TRK_INDEX_W-1:0]),
      .mwr_err         (mwr.done_err),
      .offer_request   (offer_request),
      .offer_taken     (offer_taken),
      .offer_taken_pick(offer_pick),
      .reply           (reply_valid),
      .reply_answer    (answer_valid),
      .answer_trk      (ack_trk),
      .answer_take     (answer_take),
      .answer_accept   (answer_accept),
      .stash_beat_err  (stash_beat_err),
      .stash_beat_trk  (stash_beat_trk),
      .install         (install),
      .dat_stash       (dat_stash),
      .stash_dropped   (stash_dropped),
      .ordered         (io.ordered[TRACKERS-1:0]),
      .exec_valid      (exec_valid),
      .exec_trk        (exec_trk),
      .exec_ready      (amo.exec_ready),
      .exec_done       (amo.done),
      .exec_done_trk   (amo.done_trk[TRK_INDEX_W-1:0]),
      .exec_err        (amo.done_err),
      .rsp_taken       (rsp_taken),
      .rsp_taken_pick  (rsp_taken_pick),
      .dat_taken       (dat_taken),
      .dat_taken_pick  (dat_taken_pick),
      .dat_sent        (dat_sent),
      .dat_sent_trk    (dat_sent_trk),
      .mwr_taken       (mwr_taken),
      .mwr_taken_pick  (mwr_taken_pick),
      .rsp_request     (rsp_request),
      .rsp_opcode      (rsp_opcode),
      .rsp_state       (rsp_state),
      .rsp_err         (rsp_err),
      .dat_request     (dat_request),
      .dat_state       (dat_state),
      .dat_err         (dat_err),
      .dat_single      (dat_single),
      .mwr_request     (mwr_request),
      .swept           (swept),
      .stash_blocked   (stash_blocked),
      .end_valid       (end_valid),
      .end_trk         (end_trk),
      .ack_error       (ack_error),
      .event_error     (event_error),
      .action_error    (action_error)
  );

  shn_trk_out #(
      .TRACKERS(TRACKERS)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .retry_push     (retried),
      .retry_flit     (retry_flit),
      .retry_space    (retry_space),
      .grant_push     (grant_accept),
      .grant_flit     (grant_flit),
      .grant_space    (grant_space),
      .grant_offer    (rty.grant),
      .trk_agent      (trk_agent),
      .trk_txn        (trk_txn),
      .dat_stash      (dat_stash),
      .stash_agent    (trk_stash_agent),
      .stash_txn      (trk_stash_txn),
      .stash_beat_err (stash_beat_err),
      .stash_beat_trk (stash_beat_trk),
      .alloc          (admitted),
      .alloc_trk      (alloc_trk),
      .alloc_line     (req_line),
      .rsp_request    (rsp_request),
      .rsp_opcode     (rsp_opcode),
      .rsp_state      (rsp_state),
      .rsp_err        (rsp_err),
      .rsp_taken      (rsp_taken),
      .rsp_taken_pick (rsp_taken_pick),
      .dat_request    (dat_request),
      .dat_state      (dat_state),
      .dat_err        (dat_err),
      .dat_single     (dat_single),
      .dat_taken      (dat_taken),
      .dat_taken_pick (dat_taken_pick),
      .dat_sent       (dat_sent),
      .dat_sent_trk   (dat_sent_trk),
      .mwr_request    (mwr_request),
      .mwr_taken      (mwr_taken),
      .mwr_taken_pick (mwr_taken_pick),
      .dbr            (dbr),
      .old_read       (old_read),
      .old_read_trk   (old_read_trk),
      .old_data       (amo.old_data),
      .old_beat       (amo.old_beat),
      .mwr_valid      (mwr.valid),
      .mwr_ready      (mwr.ready),
      .mwr_htid       (mwr.htid),
      .mwr_line       (mwr.line),
      .rsp_out_valid  (rsp_out_valid),
      .rsp_out_flit   (rsp_out_flit),
      .rsp_out_crd_rtn(rsp_out_crd_rtn),
      .dat_out_valid  (dat_out_valid),
      .dat_out_flit   (dat_out_flit),
      .dat_out_crd_rtn(dat_out_crd_rtn),
      .rsp_rtn_dropped(rsp_rtn_dropped),
      .dat_rtn_dropped(dat_rtn_dropped)
  );

  // Report events
  // The data buffer takes and drops every stray write beat, so a stray beat is the write data
  // error, and the buffer's late ready stays off this path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_events <= '0;
    end else begin
      err_events[ERR_NO_RESERVATION] <= resv_valid && !resv_admit;
      err_events[ERR_BAD_REQUEST]    <= take_new && !request_legal;
      err_events[ERR_ACK]            <= unexpected;
      err_events[ERR_WRITE_DATA]     <= datin.stray;
      err_events[ERR_EVENT]          <= event_error;
      err_events[ERR_ACTION]         <= action_error;
      err_events[ERR_STASH_FIELD]    <= stash_refused;
      err_events[ERR_RSP_RETURN]     <= rsp_rtn_dropped;
      err_events[ERR_DAT_RETURN]     <= dat_rtn_dropped;
    end
  end

  // Offer stashes and count their outcomes
  shn_trk_stash #(
      .TRACKERS(TRACKERS)
  ) u_stash (
      .clk          (clk),
      .rst_n        (rst_n),
      .offer_request(offer_request),
      .offer_taken  (offer_taken),
      .offer_pick   (offer_pick),
      .dropped      (stash_dropped),
      .trk_line     (trk_line),
      .trk_target   (trk_target),
      .stash        (stash),
      .refused      (stash_refused),
      .act_valid    (act.valid),
      .act          (act.act),
      .trk_stash    (trk_stash),
      .decline      (answer_accept && !answer_take),
      .stash_hits   (stash_hits)
  );

endmodule
