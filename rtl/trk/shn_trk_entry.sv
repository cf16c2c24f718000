// Tracker entry sequencer

module shn_trk_entry
  import shn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Admission and pipeline entry
    input logic alloc,
    input logic alloc_chained,
    input logic alloc_early,
    input logic alloc_merge,
    input logic alloc_single,
    input logic alloc_stash,
    input logic reenter,
    input logic wake,

    // Early wake with the predecessor's line
    input  logic early_wake,
    input  logic early_wake_err,
    input  logic copy_done,
    input  logic handed_on,
    input  logic handed_writer,
    input  logic copy_reading,
    output logic buffered,
    output logic passes,
    output logic line_err,
    output logic write_open,
    output logic fill_write_open,

    // Action record
    input logic act_valid,
    // The tracker ID and the way record are decoded outside the entry.
    /* verilator lint_off UNUSEDSIGNAL */
    input act_t act,
    /* verilator lint_on UNUSEDSIGNAL */

    // Replay release conditions
    input logic             any_end,
    input logic             end_recent,
    input logic             vic_done,
    input logic [VIC_W-1:0] vic_done_index,
    input logic             vic_recent,
    input logic             replay_vic_live,

    // Completion events
    input logic fill,
    input logic fill_err,
    input logic snoop_done,
    input logic snoop_data,
    input logic snoop_lost,
    input logic comp_ack,
    input logic write_index,
    input logic write_beat,
    input logic write_beat_index,
    input logic mwr_done,
    input logic mwr_err,

    // Stash offer, answer and beats
    input  logic offer_taken,
    input  logic reply,
    input  logic answer_take,
    input  logic stash_ack,
    input  logic stash_beat_err,
    output logic offer_request,
    output logic answer_open,
    output logic stash_ack_open,
    output logic install,
    output logic dat_stash,
    output logic dropped,

    // Stream order and atomic execution
    input logic ordered,
    input logic exec_taken,
    input logic exec_done,
    input logic exec_err,

    // Scheduler feedback
    input logic rsp_taken,
    input logic dat_taken,
    input logic dat_sent,
    input logic mwr_taken,
    input logic ended,

    // Status
    output logic        free,
    output logic        ready,
    output logic        done,
    output logic        swept,
    output logic        stash_blocked,
    output logic        rsp_request,
    output rsp_out_op_e rsp_opcode,
    output grant_e      rsp_state,
    output logic        rsp_err,
    output logic        dat_request,
    output grant_e      dat_state,
    output logic        dat_err,
    output logic        dat_single,
    output logic        mwr_request,
    output logic        exec_request,

    // Event windows, for the error checks
    output logic ack_open,
    output logic fill_open,
    output logic snoop_open,
    output logic mwr_open,
    output logic exec_open,
    output logic copy_open,
    output logic pipe
);

  typedef enum logic [3:0] {
    TS_FREE,
    TS_CHAIN,
    TS_READY,
    TS_PIPE,
    TS_WAIT_VIC,
    TS_WAIT_VIC_ANY,
    TS_WAIT_END_ANY,
    TS_ACTIVE,
    TS_DONE
  } entry_state_e;

  entry_state_e                      state;
  act_kind_e                         kind;
  grant_e                            grant;
  logic                              snooped;
  logic                              fwd_unique;
  logic         [         VIC_W-1:0] wait_vic;
  logic                              fill_done;
  logic                              fill_error_flag;
  logic                              snoop_seen;
  logic                              ack_seen;
  logic                              rsp_sent;
  logic                              dat_loaded;
  logic                              dat_done;
  logic         [BEATS_PER_LINE-1:0] beats_seen;
  logic         [BEATS_PER_LINE-1:0] beats_now;
  logic                              mwr_loaded;
  logic                              mwr_finished;
  logic                              swept_flag;
  logic                              stash_barred;
  logic                              early;
  logic                              merge_needed;
  logic                              single_beat;
  logic                              grant_sent;
  logic                              final_sent;
  logic                              snoop_data_seen;
  logic                              mwr_err_flag;
  logic                              exec_loaded;
  logic                              exec_finished;
  logic                              exec_err_flag;
  logic                              buffered_flag;
  logic                              behind;
  logic                              superseded;
  logic                              stash_req;
  logic                              stash_go;
  logic                              offer_done;
  logic                              stash_free;
  logic                              stash_taken;
  logic                              stash_acked;
  logic                              stash_err_flag;
  logic                              stash_dropped;

  logic                              active;
  logic                              need_snoop;
  logic                              need_rsp;
  logic                              rsp_gate;
  logic                              ack_window;
  logic                              write_window;
  logic                              fill_window;
  logic                              fill_window_last;
  logic                              snoop_window;
  logic                              mwr_window;
  logic                              complete;
  logic                              acked;
  logic                              early_grant_due;
  logic                              rsp_finished;
  logic                              line_ready;
  logic                              beats_complete;
  logic                              exec_window;
  logic                              copy_window;
  logic                              ack_error;
  logic                              stash_hold;
  logic                              stash_kind;

  assign active = state == TS_ACTIVE;

  // Hold the memory write and the early wake while a stash may still be taken
  assign stash_hold = stash_go && !stash_free;
  assign stash_kind = (kind == ACT_INSTALL) || (kind == ACT_CANCEL);

  // Grant I/O write data and atomic operands from admission on
  assign early_grant_due = early && !grant_sent && (state != TS_FREE);

  // Count a beat accepted in the previous cycle as seen
  // The sequencer registers accepted beats before they reach the entries, which keeps the
  // data buffer's ready off every entry's flags.
  always_comb begin
    beats_now = beats_seen;
    if (write_beat) begin
      beats_now[write_beat_index] = 1'b1;
    end
  end

  // Decide when the line is final in the data buffer
  assign line_ready = (!need_snoop || snoop_seen) && (!merge_needed || fill_done || snoop_data_seen);
  assign beats_complete = single_beat ? (|beats_now) : (&beats_now);

  // Offer the final line to a successor
  // Only atomics and partial writes hand their line on, once it is final in the buffer.
  assign passes = active && (((kind == ACT_ATOMIC) && exec_finished)
                             || ((kind == ACT_WRITE) && merge_needed && beats_complete && line_ready
                                 && !stash_hold));
  assign buffered = buffered_flag;
  assign line_err = fill_error_flag;

  // Decode what the action still needs
  assign need_snoop = snooped || (kind == ACT_READ_FWD);
  always_comb begin
    need_rsp   = 1'b0;
    rsp_gate   = 1'b1;
    rsp_opcode = RSPO_COMP;
    rsp_state  = ST_I;
    case (kind)
      ACT_WRITE_BACK: begin
        need_rsp   = 1'b1;
        rsp_opcode = RSPO_DBUF_GRANT;
      end
      ACT_STALE: begin
        need_rsp   = 1'b1;
        rsp_opcode = RSPO_COMP_STALE;
      end
      ACT_EVICT: begin
        need_rsp = 1'b1;
      end
      ACT_UPGRADE: begin
        need_rsp  = 1'b1;
        rsp_gate  = !need_snoop || snoop_seen;
        rsp_state = grant;
      end
      ACT_READ_FWD: begin
        need_rsp  = fwd_unique;
        rsp_gate  = snoop_seen;
        rsp_state = ST_M;
      end
      ACT_WRITE: begin
        need_rsp = 1'b1;
        if (!rsp_sent) begin
          rsp_opcode = RSPO_ORDER_ACK;
          rsp_gate   = !need_snoop || snoop_seen;
        end else begin
          rsp_opcode = RSPO_WRITE_COMP;
          rsp_gate   = mwr_finished && ordered;
        end
      end
      ACT_INSTALL, ACT_CANCEL: begin
        need_rsp   = 1'b1;
        rsp_opcode = RSPO_WRITE_COMP;
        rsp_gate   = stash_acked && ordered && ((kind == ACT_INSTALL) || mwr_finished);
      end
      default: begin
      end
    endcase
    if (early_grant_due) begin
      rsp_opcode = RSPO_DBUF_GRANT;
    end
  end
  assign rsp_finished = (kind == ACT_WRITE) ? final_sent : rsp_sent;

  // Open the windows for inbound events
  always_comb begin
    case (kind)
      ACT_READ_MEM: ack_window = dat_done;
      ACT_READ_FWD: ack_window = !fwd_unique || rsp_sent;
      ACT_UPGRADE:  ack_window = rsp_sent;
      default:      ack_window = 1'b0;
    endcase
  end
  assign write_window = (active && (kind == ACT_WRITE_BACK) && rsp_sent
                         && !beats_now[write_index])
                        || (early && grant_sent && (state != TS_FREE) && !beats_now[write_index]
                            && !(single_beat && (|beats_now)));
  assign write_open = write_window;
  // Close the fill window once an owner's line or a take has made the line final
  assign fill_window = !fill_done && !stash_taken
                       && ((state == TS_PIPE)
                           || (active && !snoop_data_seen && ((kind == ACT_READ_MEM) || merge_needed)));
  assign fill_write_open = fill_window;

  // Judge a fill by the window that gated its last beat
  // The memory side reports a fill a cycle after the data buffer wrote or dropped that beat, so
  // the entry keeps the window of that cycle and the tracker never disagrees with the buffer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_window_last <= 1'b0;
    end else begin
      fill_window_last <= fill_window;
    end
  end

  assign snoop_window = active && need_snoop && !snoop_seen;
  assign mwr_window = active && ((kind == ACT_WRITE_BACK) || (kind == ACT_WRITE) || (kind == ACT_ATOMIC)
                                 || (kind == ACT_CANCEL))
                      && mwr_loaded && !mwr_finished;
  assign exec_window = active && (kind == ACT_ATOMIC) && exec_loaded && !exec_finished;
  assign copy_window = buffered_flag && !fill_done && (state != TS_FREE);

  // Count an acknowledgment that arrives now as seen
  // The entry then ends a cycle sooner, and a request chained behind it on the line (the next
  // reader of a line just written) re-enters HP1 a cycle sooner.
  assign acked = ack_seen || (comp_ack && ack_open);

  // Decide completion
  always_comb begin
    case (kind)
      ACT_READ_MEM:   complete = dat_done && acked;
      ACT_READ_FWD:   complete = snoop_seen && acked && (!fwd_unique || rsp_sent);
      ACT_UPGRADE:    complete = acked;
      ACT_WRITE_BACK: complete = mwr_finished;
      ACT_STALE:      complete = rsp_sent;
      ACT_EVICT:      complete = rsp_sent;
      ACT_WRITE:      complete = final_sent;
      ACT_ATOMIC:     complete = (mwr_finished || (superseded && !mwr_loaded)) && dat_done;
      ACT_INSTALL:    complete = rsp_sent;
      ACT_CANCEL:     complete = rsp_sent;
      default:        complete = 1'b1;
    endcase
  end

  // Drive status
  assign free = state == TS_FREE;
  assign ready = state == TS_READY;
  // Hold the end of an early-woken tracker until its predecessor has ended and its copy landed,
  // and the end of a predecessor until the copy has read its line
  assign done = (state == TS_DONE) && !behind && !copy_window && !copy_reading;
  assign swept = swept_flag;
  assign stash_blocked = stash_barred;
  assign rsp_request = early_grant_due || (active && need_rsp && rsp_gate && !rsp_finished);
  assign rsp_err = !early_grant_due && (((kind == ACT_WRITE) && rsp_sent
                                          && (mwr_err_flag || fill_error_flag))
                                         || (stash_kind && (mwr_err_flag || stash_err_flag)));
  assign dat_request = active && !dat_loaded
                       && (((kind == ACT_READ_MEM) && (fill_done || snoop_data_seen)
                            && (!need_snoop || snoop_seen))
                           || ((kind == ACT_ATOMIC) && exec_finished)
                           || stash_kind);
  always_comb begin
    case (kind)
      ACT_INSTALL: dat_state = ST_M;
      ACT_CANCEL:  dat_state = ST_I;
      default:     dat_state = grant;
    endcase
  end
  assign dat_err = fill_error_flag || exec_err_flag;
  assign dat_single = single_beat;
  assign mwr_request = active && !mwr_loaded && !behind
                       && (((kind == ACT_WRITE_BACK) && (&beats_now))
                           || ((kind == ACT_WRITE) && beats_complete && line_ready && !stash_hold)
                           || ((kind == ACT_ATOMIC) && exec_finished && !superseded)
                           || (kind == ACT_CANCEL));
  assign exec_request = active && (kind == ACT_ATOMIC) && beats_complete && line_ready
                        && !exec_loaded;

  // Expose the windows
  // Events outside their window are flagged by the sequencer, which selects the addressed
  // entry's window instead of collecting a flag from every entry.
  assign ack_open = active && ack_window && !ack_seen;
  assign ack_error = comp_ack && !ack_open;
  assign fill_open = fill_window_last;
  assign snoop_open = snoop_window;
  assign mwr_open = mwr_window;
  assign exec_open = exec_window;
  assign copy_open = copy_window;
  assign pipe = state == TS_PIPE;

  // Offer the stash once the write is ordered and its line is final
  // A write woken early offers only after its predecessor has ended. A flagged line is
  // offered too, and the offer stage drops it without a snoop.
  assign offer_request = active && (kind == ACT_WRITE) && stash_go && !offer_done && rsp_sent
                         && beats_complete && line_ready && !behind;
  assign answer_open = active && (kind == ACT_WRITE) && offer_done && stash_hold;
  assign stash_ack_open = active && stash_kind && dat_done && !stash_acked;
  assign install = stash_taken;
  assign dat_stash = stash_taken;
  assign dropped = stash_dropped;

  // Advance the entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= TS_FREE;
      kind            <= ACT_REPLAY;
      grant           <= ST_I;
      snooped         <= 1'b0;
      fwd_unique      <= 1'b0;
      wait_vic        <= '0;
      fill_done       <= 1'b0;
      fill_error_flag <= 1'b0;
      snoop_seen      <= 1'b0;
      ack_seen        <= 1'b0;
      rsp_sent        <= 1'b0;
      dat_loaded      <= 1'b0;
      dat_done        <= 1'b0;
      beats_seen      <= '0;
      mwr_loaded      <= 1'b0;
      mwr_finished    <= 1'b0;
      swept_flag      <= 1'b0;
      stash_barred    <= 1'b0;
      early           <= 1'b0;
      merge_needed    <= 1'b0;
      single_beat     <= 1'b0;
      grant_sent      <= 1'b0;
      final_sent      <= 1'b0;
      snoop_data_seen <= 1'b0;
      mwr_err_flag    <= 1'b0;
      exec_loaded     <= 1'b0;
      exec_finished   <= 1'b0;
      exec_err_flag   <= 1'b0;
      buffered_flag   <= 1'b0;
      behind          <= 1'b0;
      superseded      <= 1'b0;
      stash_req       <= 1'b0;
      stash_go        <= 1'b0;
      offer_done      <= 1'b0;
      stash_free      <= 1'b0;
      stash_taken     <= 1'b0;
      stash_acked     <= 1'b0;
      stash_err_flag  <= 1'b0;
      stash_dropped   <= 1'b0;
    end else begin
      // Record inbound events inside their windows
      if (fill && fill_window_last) begin
        fill_done       <= 1'b1;
        fill_error_flag <= fill_err;
      end
      if (snoop_done && snoop_window) begin
        snoop_seen      <= 1'b1;
        snoop_data_seen <= snoop_data;
      end

      // Take a line that its owner failed to send as a failed read
      // The speculative read was cancelled at lookup, so no fill will come, and
      // the transaction ends with its error flag instead of waiting.
      if (snoop_done && snoop_window && snoop_lost && !fill_done) begin
        fill_done       <= 1'b1;
        fill_error_flag <= 1'b1;
      end
      if (comp_ack && !ack_error) begin
        ack_seen <= 1'b1;
      end
      if (write_beat) begin
        beats_seen[write_beat_index] <= 1'b1;
      end
      if (mwr_done && mwr_window) begin
        mwr_finished <= 1'b1;
        mwr_err_flag <= mwr_err;
      end
      if (exec_done && exec_window) begin
        exec_finished <= 1'b1;
        exec_err_flag <= exec_err;
      end
      if (copy_done && copy_window) begin
        fill_done <= 1'b1;
      end

      // Leave the memory write to a successor that writes the line itself
      if (handed_on) begin
        superseded <= handed_writer;
      end

      // Release the memory write and the end once the predecessor has ended
      if (wake && (state != TS_CHAIN)) begin
        behind <= 1'b0;
      end

      // Record scheduler progress
      if (rsp_taken) begin
        if (early_grant_due) begin
          grant_sent <= 1'b1;
        end else if ((kind == ACT_WRITE) && rsp_sent) begin
          final_sent <= 1'b1;
        end else begin
          rsp_sent <= 1'b1;
        end
      end
      if (exec_taken) begin
        exec_loaded <= 1'b1;
      end
      if (dat_taken) begin
        dat_loaded <= 1'b1;
      end
      if (dat_sent) begin
        dat_done <= 1'b1;
      end
      if (mwr_taken) begin
        mwr_loaded <= 1'b1;
      end

      // Follow the stash
      // A flagged line is dropped at the offer stage. A decline, or any other reply of the
      // target while the offer is open, frees the write.
      if (offer_taken) begin
        offer_done    <= 1'b1;
        stash_free    <= fill_error_flag;
        stash_dropped <= fill_error_flag;
      end
      if (reply && answer_open) begin
        stash_free  <= !answer_take;
        stash_taken <= answer_take;
      end
      if (stash_ack && stash_ack_open) begin
        stash_acked <= 1'b1;
      end
      if (stash_beat_err && stash_kind) begin
        stash_err_flag <= 1'b1;
      end

      case (state)
        TS_FREE: begin
          if (alloc) begin
            state <= alloc_chained ? TS_CHAIN : TS_PIPE;
            swept_flag <= 1'b0;
            stash_barred <= 1'b0;
            fill_done <= 1'b0;
            fill_error_flag <= 1'b0;
            beats_seen <= '0;
            grant_sent <= 1'b0;
            early <= alloc_early;
            merge_needed <= alloc_merge;
            single_beat <= alloc_single;
            buffered_flag <= 1'b0;
            behind <= 1'b0;
            superseded <= 1'b0;
            stash_req <= alloc_stash;
            stash_go <= 1'b0;
            offer_done <= 1'b0;
            stash_free <= 1'b0;
            stash_taken <= 1'b0;
            stash_dropped <= 1'b0;
          end
        end
        TS_CHAIN: begin
          if (wake) begin
            state <= TS_READY;
          end else if (early_wake) begin
            state           <= TS_READY;
            buffered_flag   <= 1'b1;
            behind          <= 1'b1;
            fill_error_flag <= early_wake_err;
          end
        end
        TS_READY: begin
          if (reenter) begin
            state <= TS_PIPE;
            if (!buffered_flag && !stash_taken) begin
              fill_done <= 1'b0;
            end
          end
        end
        TS_PIPE: begin
          if (act_valid) begin
            kind       <= act.kind;
            grant      <= act.grant;
            snooped    <= act.snooped;
            fwd_unique <= act.fwd_unique;
            snoop_seen <= 1'b0;
            ack_seen   <= 1'b0;
            rsp_sent   <= 1'b0;
            dat_loaded <= 1'b0;
            dat_done   <= 1'b0;
            if (!early) begin
              beats_seen <= '0;
            end
            mwr_loaded      <= 1'b0;
            mwr_finished    <= 1'b0;
            final_sent      <= 1'b0;
            snoop_data_seen <= 1'b0;
            mwr_err_flag    <= 1'b0;
            exec_loaded     <= 1'b0;
            exec_finished   <= 1'b0;
            exec_err_flag   <= 1'b0;
            stash_acked     <= 1'b0;
            stash_err_flag  <= 1'b0;
            if (act.kind == ACT_WRITE) begin
              stash_go <= stash_req && act.stash_go;
            end
            if (act.kind != ACT_REPLAY) begin
              state <= TS_ACTIVE;
            end else begin
              // Release at once if the awaited event fell between the lookup and its action
              case (act.replay)
                RPL_NO_VICTIM: begin
                  state <= vic_recent ? TS_READY : TS_WAIT_VIC_ANY;
                end
                RPL_ALL_BUSY: begin
                  state <= end_recent ? TS_READY : TS_WAIT_END_ANY;
                end
                default: begin
                  swept_flag <= 1'b1;
                  wait_vic   <= act.replay_vic;
                  state      <= replay_vic_live ? TS_WAIT_VIC : TS_READY;

                  // Refuse a later stash only behind an error or sweep victim
                  if (act.replay_sweep) begin
                    stash_barred <= 1'b1;
                  end
                end
              endcase
            end
          end
        end
        TS_WAIT_VIC: begin
          if (vic_done && (vic_done_index == wait_vic)) begin
            state <= TS_READY;
          end
        end
        TS_WAIT_VIC_ANY: begin
          if (vic_done) begin
            state <= TS_READY;
          end
        end
        TS_WAIT_END_ANY: begin
          if (any_end) begin
            state <= TS_READY;
          end
        end
        TS_ACTIVE: begin
          if (reply && answer_open && answer_take) begin
            // Re-enter the pipeline as the target's install lookup
            state <= TS_READY;
          end else if (complete) begin
            state <= TS_DONE;
          end
        end
        TS_DONE: begin
          if (ended) begin
            state <= TS_FREE;
          end
        end
        default: begin
          state <= TS_FREE;
        end
      endcase
    end
  end

endmodule
