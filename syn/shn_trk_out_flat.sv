// Tracker output stage with flat ports for layout

module shn_trk_out_flat
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS    = NUM_TRK,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS)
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

    // Stash beats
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
    output logic              dbr_valid,
    output logic [ TRK_W-1:0] dbr_line,
    output logic              dbr_beat,
    input  logic              dbr_ready,
    input  logic              dbr_rsp_valid,
    input  logic [BEAT_W-1:0] dbr_rsp_data,
    input  logic              dbr_rsp_err,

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

    // Credit returns beyond the initial count
    output logic rsp_rtn_dropped,
    output logic dat_rtn_dropped
);

  shn_dbr_if dbr_bus ();

  // Connect the interface
  assign dbr_valid         = dbr_bus.valid;
  assign dbr_line          = dbr_bus.line;
  assign dbr_beat          = dbr_bus.beat;
  assign dbr_bus.ready     = dbr_ready;
  assign dbr_bus.rsp_valid = dbr_rsp_valid;
  assign dbr_bus.rsp_data  = dbr_rsp_data;
  assign dbr_bus.rsp_err   = dbr_rsp_err;

  shn_trk_out #(
      .TRACKERS(TRACKERS)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .retry_push     (retry_push),
      .retry_flit     (retry_flit),
      .retry_space    (retry_space),
      .grant_push     (grant_push),
      .grant_flit     (grant_flit),
      .grant_space    (grant_space),
      .grant_offer    (grant_offer),
      .trk_agent      (trk_agent),
      .trk_txn        (trk_txn),
      .dat_stash      (dat_stash),
      .stash_agent    (stash_agent),
      .stash_txn      (stash_txn),
      .stash_beat_err (stash_beat_err),
      .stash_beat_trk (stash_beat_trk),
      .alloc          (alloc),
      .alloc_trk      (alloc_trk),
      .alloc_line     (alloc_line),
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
      .old_read       (old_read),
      .old_read_trk   (old_read_trk),
      .old_data       (old_data),
      .old_beat       (old_beat),
      .mwr_valid      (mwr_valid),
      .mwr_ready      (mwr_ready),
      .mwr_htid       (mwr_htid),
      .mwr_line       (mwr_line),
      .rsp_out_valid  (rsp_out_valid),
      .rsp_out_flit   (rsp_out_flit),
      .rsp_out_crd_rtn(rsp_out_crd_rtn),
      .dat_out_valid  (dat_out_valid),
      .dat_out_flit   (dat_out_flit),
      .dat_out_crd_rtn(dat_out_crd_rtn),
      .rsp_rtn_dropped(rsp_rtn_dropped),
      .dat_rtn_dropped(dat_rtn_dropped),
      .dbr            (dbr_bus.user)
  );

endmodule
