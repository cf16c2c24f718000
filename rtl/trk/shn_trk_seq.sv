// Tracker entry array with re-entry and end selection

module shn_trk_seq
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS)
) (
    input logic clk,
    input logic rst_n,

    // Admission and pipeline entry
    input  logic                      alloc,
    input  logic    [TRK_INDEX_W-1:0] alloc_trk,
    input  logic                      alloc_chained,
    input  req_op_e                   alloc_opcode,
    input  logic                      alloc_stash,
    input  logic                      reenter,
    input  logic    [   TRACKERS-1:0] wake,
    input  logic    [   TRACKERS-1:0] early_wake,
    input  logic                      early_wake_err,
    input  logic                      copy_done,
    input  logic    [TRK_INDEX_W-1:0] copy_done_trk,
    input  logic                      handoff,
    input  logic    [TRK_INDEX_W-1:0] handoff_source,
    input  logic                      handoff_writer,
    input  logic    [   TRACKERS-1:0] copy_reading,
    output logic    [   TRACKERS-1:0] buffered,
    output logic    [   TRACKERS-1:0] passes,
    output logic    [   TRACKERS-1:0] line_err,
    output logic    [   TRACKERS-1:0] write_window,
    output logic    [   TRACKERS-1:0] fill_window,
    output logic    [   TRACKERS-1:0] free,
    output logic                      ready_valid,
    output logic    [TRK_INDEX_W-1:0] ready_trk,

    // Action record
    input logic act_valid,
    input act_t act,

    // Victim events
    input logic               vic_done,
    input logic [  VIC_W-1:0] vic_done_index,
    input logic [NUM_VIC-1:0] vic_live,

    // Completion events
    input logic                   fill,
    input logic [TRK_INDEX_W-1:0] fill_trk,
    input logic                   fill_err,
    input logic                   snoop_done,
    input logic [TRK_INDEX_W-1:0] snoop_trk,
    input logic                   snoop_data,
    input logic                   snoop_lost,
    input logic                   comp_ack,
    input logic [TRK_INDEX_W-1:0] comp_ack_trk,
    input logic                   comp_ack_agent,
    input logic                   comp_ack_target,
    input logic                   write_beat,
    input logic [TRK_INDEX_W-1:0] write_trk,
    input logic                   write_beat_index,
    input logic                   mwr_done,
    input logic [TRK_INDEX_W-1:0] mwr_done_trk,
    input logic                   mwr_err,

    // Stash offer, answer and beats
    output logic [   TRACKERS-1:0] offer_request,
    input  logic                   offer_taken,
    input  logic [   TRACKERS-1:0] offer_taken_pick,
    input  logic                   reply,
    input  logic                   reply_answer,
    input  logic [TRK_INDEX_W-1:0] answer_trk,
    input  logic                   answer_take,
    output logic                   answer_accept,
    input  logic                   stash_beat_err,
    input  logic [TRK_INDEX_W-1:0] stash_beat_trk,
    output logic [   TRACKERS-1:0] install,
    output logic [   TRACKERS-1:0] dat_stash,
    output logic [   TRACKERS-1:0] stash_dropped,

    // Stream order and atomic execution
    input  logic [   TRACKERS-1:0] ordered,
    output logic                   exec_valid,
    output logic [TRK_INDEX_W-1:0] exec_trk,
    input  logic                   exec_ready,
    input  logic                   exec_done,
    input  logic [TRK_INDEX_W-1:0] exec_done_trk,
    input  logic                   exec_err,

    // Scheduler feedback
    input logic                   rsp_taken,
    input logic [   TRACKERS-1:0] rsp_taken_pick,
    input logic                   dat_taken,
    input logic [   TRACKERS-1:0] dat_taken_pick,
    input logic                   dat_sent,
    input logic [TRK_INDEX_W-1:0] dat_sent_trk,
    input logic                   mwr_taken,
    input logic [   TRACKERS-1:0] mwr_taken_pick,

    // Requests to the schedulers
    output logic        [TRACKERS-1:0] rsp_request,
    output rsp_out_op_e [TRACKERS-1:0] rsp_opcode,
    output grant_e      [TRACKERS-1:0] rsp_state,
    output logic        [TRACKERS-1:0] rsp_err,
    output logic        [TRACKERS-1:0] dat_request,
    output grant_e      [TRACKERS-1:0] dat_state,
    output logic        [TRACKERS-1:0] dat_err,
    output logic        [TRACKERS-1:0] dat_single,
    output logic        [TRACKERS-1:0] mwr_request,
    output logic        [TRACKERS-1:0] swept,
    output logic        [TRACKERS-1:0] stash_blocked,

    // Tracker end
    output logic                   end_valid,
    output logic [TRK_INDEX_W-1:0] end_trk,

    // Errors
    output logic ack_error,
    output logic event_error,
    output logic action_error
);

  localparam int unsigned RECENT = 4;

  logic [   TRACKERS-1:0] ready;
  logic [   TRACKERS-1:0] done;
  logic [   TRACKERS-1:0] ready_pick;
  logic [   TRACKERS-1:0] end_request;
  logic [   TRACKERS-1:0] end_pick;
  logic                   end_pick_valid;
  logic [   TRACKERS-1:0] end_onehot;
  logic [TRK_INDEX_W-1:0] end_pick_trk;
  logic [   TRACKERS-1:0] ack_open;
  logic [   TRACKERS-1:0] fill_open;
  logic [   TRACKERS-1:0] snoop_open;
  logic [   TRACKERS-1:0] mwr_open;
  logic [   TRACKERS-1:0] exec_open;
  logic [   TRACKERS-1:0] copy_open;
  logic [   TRACKERS-1:0] pipe;
  logic [   TRACKERS-1:0] answer_open;
  logic [   TRACKERS-1:0] stash_ack_open;
  logic [   TRACKERS-1:0] exec_request;
  logic [   TRACKERS-1:0] exec_pick;
  logic [     RECENT-2:0] end_history;
  logic [     RECENT-2:0] vic_history;
  logic                   end_recent;
  logic                   vic_recent;
  logic                   alloc_early;
  logic                   alloc_merge;
  logic                   alloc_single;
  logic                   replay_vic_live;
  logic                   beat_taken;
  logic [TRK_INDEX_W-1:0] beat_taken_trk;
  logic                   beat_taken_index;

  // Pick the next tracker to re-enter HP1
  shn_rr_arb #(
      .N(TRACKERS)
  ) u_ready_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ready),
      .advance    (reenter),
      .grant      (ready_pick),
      .grant_valid(ready_valid)
  );

  shn_onehot_enc #(
      .N(TRACKERS)
  ) u_ready_enc (
      .onehot(ready_pick),
      .index (ready_trk)
  );

  // End one finished tracker per cycle
  // The pick is registered, so the tracker ends a cycle after it is picked. Until then it still
  // reports done and is kept out of the next pick.
  assign end_request = done & ~end_onehot;

  shn_rr_arb #(
      .N(TRACKERS)
  ) u_end_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (end_request),
      .advance    (1'b1),
      .grant      (end_pick),
      .grant_valid(end_pick_valid)
  );

  shn_onehot_enc #(
      .N(TRACKERS)
  ) u_end_enc (
      .onehot(end_pick),
      .index (end_pick_trk)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_onehot <= '0;
      end_valid  <= 1'b0;
      end_trk    <= '0;
    end else begin
      end_onehot <= end_pick;
      end_valid  <= end_pick_valid;
      end_trk    <= end_pick_trk;
    end
  end

  // Pick the next atomic to execute
  shn_rr_arb #(
      .N(TRACKERS)
  ) u_exec_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (exec_request),
      .advance    (exec_valid && exec_ready),
      .grant      (exec_pick),
      .grant_valid(exec_valid)
  );

  shn_onehot_enc #(
      .N(TRACKERS)
  ) u_exec_enc (
      .onehot(exec_pick),
      .index (exec_trk)
  );

  // Remember ends and victim releases that a replayed lookup may have missed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_history <= '0;
      vic_history <= '0;
    end else begin
      end_history <= {end_history[RECENT-3:0], end_valid};
      vic_history <= {vic_history[RECENT-3:0], vic_done};
    end
  end
  assign end_recent = end_valid || (|end_history);
  assign vic_recent = vic_done || (|vic_history);

  // Register accepted write beats on their way to the entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_taken       <= 1'b0;
      beat_taken_trk   <= '0;
      beat_taken_index <= 1'b0;
    end else begin
      beat_taken       <= write_beat && write_window[write_trk];
      beat_taken_trk   <= write_trk;
      beat_taken_index <= write_beat_index;
    end
  end

  // Decode the new request and the replay's victim once for every entry
  assign alloc_early = (alloc_opcode == REQ_WR_FULL) || (alloc_opcode == REQ_WR_PARTIAL)
                       || (alloc_opcode == REQ_ATOMIC);
  assign alloc_merge = (alloc_opcode == REQ_WR_PARTIAL) || (alloc_opcode == REQ_ATOMIC);
  assign alloc_single = alloc_opcode == REQ_ATOMIC;
  assign replay_vic_live = vic_live[act.replay_vic];

  // Instantiate the entries
  for (genvar trk = 0; trk < TRACKERS; trk++) begin : g_entry
    shn_trk_entry u_entry (
        .clk             (clk),
        .rst_n           (rst_n),
        .alloc           (alloc && (alloc_trk == TRK_INDEX_W'(trk))),
        .alloc_chained   (alloc_chained),
        .alloc_early     (alloc_early),
        .alloc_merge     (alloc_merge),
        .alloc_single    (alloc_single),
        .alloc_stash     (alloc_stash),
        .reenter         (reenter && ready_pick[trk]),
        .wake            (wake[trk]),
        .early_wake      (early_wake[trk]),
        .early_wake_err  (early_wake_err),
        .copy_done       (copy_done && (copy_done_trk == TRK_INDEX_W'(trk))),
        .handed_on       (handoff && (handoff_source == TRK_INDEX_W'(trk))),
        .handed_writer   (handoff_writer),
        .copy_reading    (copy_reading[trk]),
        .buffered        (buffered[trk]),
        .passes          (passes[trk]),
        .line_err        (line_err[trk]),
        .write_open      (write_window[trk]),
        .fill_write_open (fill_window[trk]),
        .act_valid       (act_valid && (act.trk[TRK_INDEX_W-1:0] == TRK_INDEX_W'(trk))),
        .act             (act),
        .any_end         (end_valid),
        .end_recent      (end_recent),
        .vic_done        (vic_done),
        .vic_done_index  (vic_done_index),
        .vic_recent      (vic_recent),
        .replay_vic_live (replay_vic_live),
        .fill            (fill && (fill_trk == TRK_INDEX_W'(trk))),
        .fill_err        (fill_err),
        .snoop_done      (snoop_done && (snoop_trk == TRK_INDEX_W'(trk))),
        .snoop_data      (snoop_data),
        .snoop_lost      (snoop_lost),
        .comp_ack        (comp_ack && comp_ack_agent && (comp_ack_trk == TRK_INDEX_W'(trk))),
        .write_index     (write_beat_index),
        .write_beat      (beat_taken && (beat_taken_trk == TRK_INDEX_W'(trk))),
        .write_beat_index(beat_taken_index),
        .mwr_done        (mwr_done && (mwr_done_trk == TRK_INDEX_W'(trk))),
        .mwr_err         (mwr_err),
        .offer_taken     (offer_taken && offer_taken_pick[trk]),
        .reply           (reply && (answer_trk == TRK_INDEX_W'(trk))),
        .answer_take     (answer_take),
        .stash_ack       (comp_ack && comp_ack_target && (comp_ack_trk == TRK_INDEX_W'(trk))),
        .stash_beat_err  (stash_beat_err && (stash_beat_trk == TRK_INDEX_W'(trk))),
        .offer_request   (offer_request[trk]),
        .answer_open     (answer_open[trk]),
        .stash_ack_open  (stash_ack_open[trk]),
        .install         (install[trk]),
        .dat_stash       (dat_stash[trk]),
        .dropped         (stash_dropped[trk]),
        .ordered         (ordered[trk]),
        .exec_taken      (exec_ready && exec_pick[trk]),
        .exec_done       (exec_done && (exec_done_trk == TRK_INDEX_W'(trk))),
        .exec_err        (exec_err),
        .rsp_taken       (rsp_taken && rsp_taken_pick[trk]),
        .dat_taken       (dat_taken && dat_taken_pick[trk]),
        .dat_sent        (dat_sent && (dat_sent_trk == TRK_INDEX_W'(trk))),
        .mwr_taken       (mwr_taken && mwr_taken_pick[trk]),
        .ended           (end_onehot[trk]),
        .free            (free[trk]),
        .ready           (ready[trk]),
        .done            (done[trk]),
        .swept           (swept[trk]),
        .stash_blocked   (stash_blocked[trk]),
        .rsp_request     (rsp_request[trk]),
        .rsp_opcode      (rsp_opcode[trk]),
        .rsp_state       (rsp_state[trk]),
        .rsp_err         (rsp_err[trk]),
        .dat_request     (dat_request[trk]),
        .dat_state       (dat_state[trk]),
        .dat_err         (dat_err[trk]),
        .dat_single      (dat_single[trk]),
        .mwr_request     (mwr_request[trk]),
        .exec_request    (exec_request[trk]),
        .ack_open        (ack_open[trk]),
        .fill_open       (fill_open[trk]),
        .snoop_open      (snoop_open[trk]),
        .mwr_open        (mwr_open[trk]),
        .exec_open       (exec_open[trk]),
        .copy_open       (copy_open[trk]),
        .pipe            (pipe[trk])
    );
  end

  // Flag events outside the addressed entry's window
  // An acknowledgment counts for the window that its source opens, and a stash answer for an
  // open offer. Every reply of the target ends an open offer, and only a take or decline
  // outside one is flagged here.
  assign answer_accept = reply && answer_open[answer_trk];
  assign ack_error = (comp_ack && !((comp_ack_agent && ack_open[comp_ack_trk])
                                    || (comp_ack_target && stash_ack_open[comp_ack_trk])))
                     || (reply && reply_answer && !answer_open[answer_trk]);
  assign event_error  = (fill && !fill_open[fill_trk]) || (snoop_done && !snoop_open[snoop_trk])
                        || (mwr_done && !mwr_open[mwr_done_trk])
                        || (exec_done && !exec_open[exec_done_trk])
                        || (copy_done && !copy_open[copy_done_trk]);
  assign action_error = act_valid && !pipe[act.trk[TRK_INDEX_W-1:0]];

endmodule
