// Outbound response, data and memory write scheduling

module shn_trk_out
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS),
    localparam int unsigned RSP_CREDIT_W = $clog2(RSP_OUT_CREDITS + 1),
    localparam int unsigned DAT_CREDIT_W = $clog2(DAT_OUT_CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Retry and credit-grant responses
    input  logic          retry_push,
    input  rsp_out_flit_t retry_flit,
    output logic          retry_space,
    input  logic          grant_push,
    input  rsp_out_flit_t grant_flit,
    output logic          grant_space,
    input  logic          grant_offer,

    // Tracker fields
    input logic [TRACKERS-1:0][AGENT_W-1:0] trk_agent,
    input logic [TRACKERS-1:0][  TXN_W-1:0] trk_txn,

    // Stash beats go to the target with the txn of its take answer
    input  logic [   TRACKERS-1:0]              dat_stash,
    input  logic [   TRACKERS-1:0][AGENT_W-1:0] stash_agent,
    input  logic [   TRACKERS-1:0][  TXN_W-1:0] stash_txn,
    output logic                                stash_beat_err,
    output logic [TRK_INDEX_W-1:0]              stash_beat_trk,

    // Line of a new tracker
    input logic                   alloc,
    input logic [TRK_INDEX_W-1:0] alloc_trk,
    input logic [     LINE_W-1:0] alloc_line,

    // Tracker responses
    input  logic        [TRACKERS-1:0] rsp_request,
    input  rsp_out_op_e [TRACKERS-1:0] rsp_opcode,
    input  grant_e      [TRACKERS-1:0] rsp_state,
    input  logic        [TRACKERS-1:0] rsp_err,
    output logic                       rsp_taken,
    output logic        [TRACKERS-1:0] rsp_taken_pick,

    // Tracker read data
    input  logic   [   TRACKERS-1:0] dat_request,
    input  grant_e [   TRACKERS-1:0] dat_state,
    input  logic   [   TRACKERS-1:0] dat_err,
    input  logic   [   TRACKERS-1:0] dat_single,
    output logic                     dat_taken,
    output logic   [   TRACKERS-1:0] dat_taken_pick,
    output logic                     dat_sent,
    output logic   [TRK_INDEX_W-1:0] dat_sent_trk,

    // Tracker memory writes
    input  logic [TRACKERS-1:0] mwr_request,
    output logic                mwr_taken,
    output logic [TRACKERS-1:0] mwr_taken_pick,

    // Data buffer read port
    shn_dbr_if.user dbr,

    // Atomic old value, one cycle after the read
    output logic                   old_read,
    output logic [TRK_INDEX_W-1:0] old_read_trk,
    input  logic [     BEAT_W-1:0] old_data,
    input  logic                   old_beat,

    // Memory write request
    output logic              mwr_valid,
    input  logic              mwr_ready,
    output logic [HTID_W-1:0] mwr_htid,
    output logic [LINE_W-1:0] mwr_line,

    // RSP out channel
    output logic          rsp_out_valid,
    output rsp_out_flit_t rsp_out_flit,
    input  logic          rsp_out_crd_rtn,

    // DAT out channel
    output logic          dat_out_valid,
    output dat_out_flit_t dat_out_flit,
    input  logic          dat_out_crd_rtn,

    // Credit returns beyond the initial count, dropped
    output logic rsp_rtn_dropped,
    output logic dat_rtn_dropped
);

  localparam int unsigned SOURCE_QUEUE = 0;
  localparam int unsigned SOURCE_TRACKER = 1;
  localparam int unsigned SOURCES = 2;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned REQUEST_WAIT_LIMIT = QUEUE_DEPTH - 2;
  localparam int unsigned GRANT_WAIT_LIMIT = QUEUE_DEPTH - 4;

  logic          [ RSP_CREDIT_W-1:0] rsp_credits;
  logic          [ DAT_CREDIT_W-1:0] dat_credits;

  // RSP out
  rsp_out_flit_t [  QUEUE_DEPTH-1:0] queue;
  logic          [      QUEUE_W-1:0] queue_head;
  logic          [      QUEUE_W-1:0] queue_tail;
  logic          [QUEUE_COUNT_W-1:0] queue_count;
  logic                              queue_pop;
  logic                              room_refused;
  logic          [      SOURCES-1:0] source_request;
  logic          [      SOURCES-1:0] source_grant;
  logic                              source_any;
  logic          [     TRACKERS-1:0] rsp_pick;
  logic                              rsp_pick_valid;
  logic          [  TRK_INDEX_W-1:0] rsp_trk;
  logic                              rsp_credit_ok;
  logic                              rsp_send;
  rsp_out_flit_t                     tracker_flit;
  rsp_out_flit_t                     rsp_next;

  // Queue retry and grant responses in order
  // Both may arrive in one cycle, and a grant must never pass the retry that it answers,
  // so they share one queue with two write ports. When every fresh request is retried, each
  // admission costs a retry and a grant on RSP_OUT. Grant offers stop at four waiting flits and
  // new requests at six, so a run of grants leaves room for the retries of new requests. New
  // requests also stop at four in the cycle after an offer refused for room, so that a stream of
  // retries cannot starve grants.
  assign grant_space = queue_count <= QUEUE_COUNT_W'(GRANT_WAIT_LIMIT);
  assign retry_space = (queue_count <= QUEUE_COUNT_W'(REQUEST_WAIT_LIMIT))
                       && !(room_refused && !grant_space);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_refused <= 1'b0;
    end else begin
      room_refused <= grant_offer && !grant_space;
    end
  end

  assign queue_pop = rsp_send && source_grant[SOURCE_QUEUE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue       <= '0;
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (retry_push) begin
        queue[queue_tail] <= retry_flit;
      end
      if (grant_push) begin
        queue[queue_tail+QUEUE_W'(retry_push)] <= grant_flit;
      end
      queue_tail <= queue_tail + QUEUE_W'(retry_push) + QUEUE_W'(grant_push);
      queue_head <= queue_head + QUEUE_W'(queue_pop);
      queue_count <= queue_count + QUEUE_COUNT_W'(retry_push) + QUEUE_COUNT_W'(grant_push)
                     - QUEUE_COUNT_W'(queue_pop);
    end
  end

  // Pick a tracker response
  shn_rr_arb #(
      .N(TRACKERS)
  ) u_rsp_trk_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rsp_request),
      .advance    (rsp_send && source_grant[SOURCE_TRACKER]),
      .grant      (rsp_pick),
      .grant_valid(rsp_pick_valid)
  );

  shn_onehot_enc #(
      .N(TRACKERS)
  ) u_rsp_enc (
      .onehot(rsp_pick),
      .index (rsp_trk)
  );

  // Alternate between the queue and the trackers
  assign source_request = {rsp_pick_valid, queue_count != '0};
  shn_rr_arb #(
      .N(SOURCES)
  ) u_rsp_source_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (source_request),
      .advance    (rsp_send),
      .grant      (source_grant),
      .grant_valid(source_any)
  );

  assign rsp_credit_ok  = rsp_credits != '0;
  assign rsp_send       = source_any && rsp_credit_ok;
  assign rsp_taken      = rsp_send && source_grant[SOURCE_TRACKER];
  assign rsp_taken_pick = rsp_pick;

  // Build the tracker flit
  always_comb begin
    tracker_flit        = '0;
    tracker_flit.opcode = rsp_opcode[rsp_trk];
    tracker_flit.dst    = trk_agent[rsp_trk];
    tracker_flit.txn    = trk_txn[rsp_trk];
    tracker_flit.htid   = HTID_W'(rsp_trk);
    tracker_flit.state  = (rsp_opcode[rsp_trk] == RSPO_COMP) ? rsp_state[rsp_trk] : ST_I;
    tracker_flit.err    = rsp_err[rsp_trk];
  end

  assign rsp_next = source_grant[SOURCE_QUEUE] ? queue[queue_head] : tracker_flit;

  // Drop a credit return beyond the initial count
  assign rsp_rtn_dropped = rsp_out_crd_rtn && rsp_credits == RSP_CREDIT_W'(RSP_OUT_CREDITS);

  // Register the port and count credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_out_valid <= 1'b0;
      rsp_out_flit  <= '0;
      rsp_credits   <= RSP_CREDIT_W'(RSP_OUT_CREDITS);
    end else begin
      rsp_out_valid <= rsp_send;
      if (rsp_send) begin
        rsp_out_flit <= rsp_next;
      end
      rsp_credits <= rsp_credits - RSP_CREDIT_W'(rsp_send) + RSP_CREDIT_W'(rsp_out_crd_rtn);
      if (rsp_rtn_dropped) begin
        rsp_credits <= rsp_credits - RSP_CREDIT_W'(rsp_send);
      end
    end
  end

  // DAT out

  logic                            job_valid;
  logic          [TRK_INDEX_W-1:0] job_trk;
  logic                            job_beat;
  logic                            job_single;
  logic                            job_last;
  logic                            next_valid;
  logic          [TRK_INDEX_W-1:0] next_trk;
  logic                            next_single;
  logic                            read_single;
  logic          [   TRACKERS-1:0] dat_pick;
  logic                            dat_pick_valid;
  logic          [TRK_INDEX_W-1:0] dat_pick_trk;
  logic                            dat_pick_single;
  logic                            dat_issue;
  logic                            read_valid;
  logic                            read_stash;
  dat_out_flit_t                   read_flit;

  shn_rr_arb #(
      .N(TRACKERS)
  ) u_dat_trk_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (dat_request),
      .advance    (dat_taken),
      .grant      (dat_pick),
      .grant_valid(dat_pick_valid)
  );

  shn_onehot_enc #(
      .N(TRACKERS)
  ) u_dat_enc (
      .onehot(dat_pick),
      .index (dat_pick_trk)
  );

  assign dat_pick_single = |(dat_pick & dat_single);

  // Read a beat while a credit is held
  assign dbr.valid       = job_valid && (dat_credits != '0);
  assign dbr.line        = job_trk;
  assign dbr.beat        = job_beat;
  assign dat_issue       = dbr.valid && dbr.ready;

  // Take a line whenever the next slot is empty
  // The arbiter advances on registered state alone, so the buffer's late ready never reaches
  // its mask. An idle job takes the line at once, so an idle port adds no cycle. A busy job
  // leaves it in the next slot, and the job takes the slot's line as its last beat issues, so
  // the late ready only selects between two registered values.
  // An atomic answer is one beat, whose data and beat number come from the operand store.
  assign job_last        = job_beat || job_single;
  assign dat_taken       = dat_pick_valid && !next_valid;
  assign dat_taken_pick  = dat_pick;
  assign dat_sent        = dat_issue && job_last;
  assign dat_sent_trk    = job_trk;
  assign old_read        = dat_issue && job_single;
  assign old_read_trk    = job_trk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid   <= 1'b0;
      job_trk     <= '0;
      job_beat    <= 1'b0;
      job_single  <= 1'b0;
      next_valid  <= 1'b0;
      next_trk    <= '0;
      next_single <= 1'b0;
      dat_credits <= DAT_CREDIT_W'(DAT_OUT_CREDITS);
    end else begin
      if (!job_valid && next_valid) begin
        job_valid  <= 1'b1;
        job_trk    <= next_trk;
        job_beat   <= 1'b0;
        job_single <= next_single;
        next_valid <= 1'b0;
      end else if (!job_valid && dat_taken) begin
        job_valid  <= 1'b1;
        job_trk    <= dat_pick_trk;
        job_beat   <= 1'b0;
        job_single <= dat_pick_single;
      end else if (dat_issue && job_last) begin
        job_valid  <= next_valid;
        job_trk    <= next_trk;
        job_beat   <= 1'b0;
        job_single <= next_single;
        next_valid <= 1'b0;
      end else if (dat_issue) begin
        job_beat <= 1'b1;
      end
      if (dat_taken && job_valid) begin
        next_valid  <= 1'b1;
        next_trk    <= dat_pick_trk;
        next_single <= dat_pick_single;
      end
      dat_credits <= dat_credits - DAT_CREDIT_W'(dat_issue) + DAT_CREDIT_W'(dat_out_crd_rtn);
      if (dat_rtn_dropped) begin
        dat_credits <= dat_credits - DAT_CREDIT_W'(dat_issue);
      end
    end
  end

  // Drop a credit return beyond the initial count
  assign dat_rtn_dropped = dat_out_crd_rtn && dat_credits == DAT_CREDIT_W'(DAT_OUT_CREDITS);

  // Carry the flit fields beside the buffer read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid  <= 1'b0;
      read_flit   <= '0;
      read_single <= 1'b0;
      read_stash  <= 1'b0;
    end else begin
      read_valid  <= dat_issue;
      read_single <= dat_issue && job_single;
      read_stash  <= dat_issue && dat_stash[job_trk];
      if (dat_issue) begin
        read_flit       <= '0;
        read_flit.dst   <= dat_stash[job_trk] ? stash_agent[job_trk] : trk_agent[job_trk];
        read_flit.txn   <= dat_stash[job_trk] ? stash_txn[job_trk] : trk_txn[job_trk];
        read_flit.htid  <= HTID_W'(job_trk);
        read_flit.beat  <= job_beat;
        read_flit.state <= dat_state[job_trk];
        read_flit.err   <= dat_err[job_trk];
      end
    end
  end

  // Register the port with the buffer data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_out_valid <= 1'b0;
      dat_out_flit  <= '0;
    end else begin
      dat_out_valid <= read_valid;
      if (read_valid && read_single) begin
        dat_out_flit      <= read_flit;
        dat_out_flit.beat <= old_beat;
        dat_out_flit.data <= old_data;
      end else if (read_valid) begin
        dat_out_flit      <= read_flit;
        dat_out_flit.err  <= read_flit.err || dbr.rsp_err;
        dat_out_flit.data <= dbr.rsp_data;
      end
    end
  end

  // Report a stash beat read with an uncorrectable error to its tracker
  assign stash_beat_err = read_valid && read_stash && dbr.rsp_err;
  assign stash_beat_trk = read_flit.htid[TRK_INDEX_W-1:0];

  // Memory writes

  logic [   TRACKERS-1:0] mwr_pick;
  logic                   mwr_pick_valid;
  logic                   mwr_load;
  logic [TRK_INDEX_W-1:0] mwr_trk;

  shn_rr_arb #(
      .N(TRACKERS)
  ) u_mwr_trk_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (mwr_request),
      .advance    (mwr_load),
      .grant      (mwr_pick),
      .grant_valid(mwr_pick_valid)
  );

  assign mwr_load       = mwr_pick_valid && (!mwr_valid || mwr_ready);
  assign mwr_taken      = mwr_load;
  assign mwr_taken_pick = mwr_pick;

  shn_onehot_enc #(
      .N(TRACKERS)
  ) u_mwr_enc (
      .onehot(mwr_pick),
      .index (mwr_trk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mwr_valid <= 1'b0;
      mwr_htid  <= '0;
    end else if (mwr_load) begin
      mwr_valid <= 1'b1;
      mwr_htid  <= HTID_W'(mwr_trk);
    end else if (mwr_ready) begin
      mwr_valid <= 1'b0;
    end
  end

  // Read the line of the picked tracker from a copy written at admission
  // A tracker's line never changes while it is held, and the read register keeps it until the
  // next pick, so the copy replaces a 128-way line select.
  shn_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(TRACKERS)
  ) u_line_ram (
      .clk    (clk),
      .rd_en  (mwr_load),
      .rd_addr(mwr_trk),
      .rd_data(mwr_line),
      .wr_en  (alloc),
      .wr_addr(alloc_trk),
      .wr_data(alloc_line)
  );

endmodule
