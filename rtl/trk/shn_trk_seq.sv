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
    input logic                   write_beat,
    input logic [TRK_INDEX_W-1:0] write_trk,
    input logic                   write_beat_index,
    input logic                   mwr_done,
    input logic [TRK_INDEX_W-1:0] mwr_done_trk,
    input logic                   mwr_err,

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
    input logic [TRK_INDEX_W-1:0] rsp_taken_trk,
    input logic                   dat_taken,
    input logic [TRK_INDEX_W-1:0] dat_taken_trk,
    input logic                   dat_sent,
    input logic [TRK_INDEX_W-1:0] dat_sent_trk,
    input logic                   mwr_taken,
    input logic [TRK_INDEX_W-1:0] mwr_taken_trk,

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

    // Tracker end
    output logic                   end_valid,
    output logic [TRK_INDEX_W-1:0] end_trk,

    // Errors
    output logic ack_error,
    output logic write_error,
    output logic event_error,
    output logic action_error
);

  localparam int unsigned RECENT = 4;

  logic [TRACKERS-1:0] ready;
  logic [TRACKERS-1:0] done;
  logic [TRACKERS-1:0] ready_pick;
  logic [TRACKERS-1:0] end_request;
  logic [TRACKERS-1:0] end_pick;
  logic                end_pick_valid;
  logic [TRACKERS-1:0] end_onehot;
  logic [TRACKERS-1:0] entry_ack_error;
  logic [TRACKERS-1:0] entry_write_error;
  logic [TRACKERS-1:0] entry_event_error;
  logic [TRACKERS-1:0] entry_action_error;
  logic [TRACKERS-1:0] exec_request;
  logic [TRACKERS-1:0] exec_pick;
  logic [  RECENT-2:0] end_history;
  logic [  RECENT-2:0] vic_history;
  logic                end_recent;
  logic                vic_recent;

  // Encode a one-hot tracker vector
  // Each index bit is one OR reduction, so it maps as a balanced tree rather than a chain.
  function automatic logic [TRK_INDEX_W-1:0] encode(input logic [TRACKERS-1:0] onehot);
    logic [TRK_INDEX_W-1:0] index;
    logic [   TRACKERS-1:0] column;
    for (int unsigned position = 0; position < TRK_INDEX_W; position++) begin
      for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
        column[trk] = onehot[trk] && trk[position];
      end
      index[position] = |column;
    end
    return index;
  endfunction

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
  assign ready_trk   = encode(ready_pick);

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_onehot <= '0;
      end_valid  <= 1'b0;
      end_trk    <= '0;
    end else begin
      end_onehot <= end_pick;
      end_valid  <= end_pick_valid;
      end_trk    <= encode(end_pick);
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
  assign exec_trk = encode(exec_pick);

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

  // Instantiate the entries
  for (genvar trk = 0; trk < TRACKERS; trk++) begin : g_entry
    shn_trk_entry u_entry (
        .clk             (clk),
        .rst_n           (rst_n),
        .alloc           (alloc && (alloc_trk == TRK_INDEX_W'(trk))),
        .alloc_chained   (alloc_chained),
        .alloc_opcode    (alloc_opcode),
        .reenter         (reenter && (ready_trk == TRK_INDEX_W'(trk))),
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
        .act_valid       (act_valid && (act.trk[TRK_INDEX_W-1:0] == TRK_INDEX_W'(trk))),
        .act             (act),
        .any_end         (end_valid),
        .end_recent      (end_recent),
        .vic_done        (vic_done),
        .vic_done_index  (vic_done_index),
        .vic_recent      (vic_recent),
        .vic_live        (vic_live),
        .fill            (fill && (fill_trk == TRK_INDEX_W'(trk))),
        .fill_err        (fill_err),
        .snoop_done      (snoop_done && (snoop_trk == TRK_INDEX_W'(trk))),
        .snoop_data      (snoop_data),
        .snoop_lost      (snoop_lost),
        .comp_ack        (comp_ack && (comp_ack_trk == TRK_INDEX_W'(trk))),
        .write_beat      (write_beat && (write_trk == TRK_INDEX_W'(trk))),
        .write_beat_index(write_beat_index),
        .mwr_done        (mwr_done && (mwr_done_trk == TRK_INDEX_W'(trk))),
        .mwr_err         (mwr_err),
        .ordered         (ordered[trk]),
        .exec_taken      (exec_valid && exec_ready && (exec_trk == TRK_INDEX_W'(trk))),
        .exec_done       (exec_done && (exec_done_trk == TRK_INDEX_W'(trk))),
        .exec_err        (exec_err),
        .rsp_taken       (rsp_taken && (rsp_taken_trk == TRK_INDEX_W'(trk))),
        .dat_taken       (dat_taken && (dat_taken_trk == TRK_INDEX_W'(trk))),
        .dat_sent        (dat_sent && (dat_sent_trk == TRK_INDEX_W'(trk))),
        .mwr_taken       (mwr_taken && (mwr_taken_trk == TRK_INDEX_W'(trk))),
        .ended           (end_onehot[trk]),
        .free            (free[trk]),
        .ready           (ready[trk]),
        .done            (done[trk]),
        .swept           (swept[trk]),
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
        .ack_error       (entry_ack_error[trk]),
        .write_error     (entry_write_error[trk]),
        .event_error     (entry_event_error[trk]),
        .action_error    (entry_action_error[trk])
    );
  end

  // Collect errors
  assign ack_error    = |entry_ack_error;
  assign write_error  = |entry_write_error;
  assign event_error  = |entry_event_error;
  assign action_error = |entry_action_error;

endmodule
