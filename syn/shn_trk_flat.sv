// Tracker with flat ports for layout

module shn_trk_flat
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned ERR_W    = 7
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Pipeline input
    input  logic      req_valid,
    input  req_flit_t req_flit,
    output logic      req_ready,
    output logic      look_valid,
    output look_t     look_look,
    input  logic      look_ready,

    // Busy ways and set reservation
    input  logic [  SET_W-1:0] busy_query_set,
    output logic [SF_WAYS-1:0] busy_busy,
    input  logic               busy_resv_valid,
    input  logic [ LINE_W-1:0] busy_resv_line,
    input  logic               busy_resv_release,

    // HP4 results and snoop completion
    input logic                act_valid,
    input act_t                act_act,
    input logic                vic_alloc,
    input victim_t             vic_victim,
    input logic                vic_done,
    input logic    [VIC_W-1:0] vic_done_vic,
    input logic                snpdone_valid,
    input logic    [TRK_W-1:0] snpdone_tracker,
    input logic                snpdone_data,
    input logic                snpdone_dirty,
    input logic                snpdone_lost,

    // Memory
    input  logic              mrd_done,
    input  logic [ TRK_W-1:0] mrd_done_trk,
    input  logic              mrd_done_err,
    output logic              mwr_valid,
    output logic [HTID_W-1:0] mwr_htid,
    output logic [LINE_W-1:0] mwr_line,
    input  logic              mwr_ready,
    input  logic              mwr_done,
    input  logic [HTID_W-1:0] mwr_done_htid,
    input  logic              mwr_done_err,

    // Inbound responses and data
    input  logic         rspin_valid,
    input  rsp_in_flit_t rspin_flit,
    input  logic         datin_valid,
    input  dat_in_flit_t datin_flit,
    input  logic         datin_ready_dbuf,
    input  logic         datin_ready_wbb,
    output logic         datin_stray,

    // Data buffer
    output logic               dbr_valid,
    output logic [  TRK_W-1:0] dbr_line,
    output logic               dbr_beat,
    input  logic               dbr_ready,
    input  logic               dbr_rsp_valid,
    input  logic [ BEAT_W-1:0] dbr_rsp_data,
    input  logic               dbr_rsp_err,
    output logic               dbctl_clear,
    output logic [  TRK_W-1:0] dbctl_clear_line,
    output logic [NUM_TRK-1:0] dbctl_fill_window,
    output logic               dbctl_copy_valid,
    input  logic               dbctl_copy_ready,
    output logic [  TRK_W-1:0] dbctl_copy_source,
    output logic [  TRK_W-1:0] dbctl_copy_target,
    input  logic               dbctl_copy_done,
    input  logic [  TRK_W-1:0] dbctl_copy_done_line,

    // Retry engine
    output logic                               rty_retry,
    output logic [   AGENT_W-1:0]              rty_retry_agent,
    output logic                               rty_retry_qos,
    input  logic                               rty_grant,
    input  logic [   AGENT_W-1:0]              rty_grant_agent,
    input  logic                               rty_grant_qos,
    output logic                               rty_grant_ready,
    input  logic [NUM_AGENTS-1:0][NUM_QOS-1:0] rty_waiting,
    input  logic [NUM_AGENTS-1:0][NUM_QOS-1:0] rty_full,

    // I/O write streams
    output logic                io_admit,
    output logic                io_admit_full,
    output logic [   TRK_W-1:0] io_admit_trk,
    output logic [STREAM_W-1:0] io_admit_stream,
    output logic                io_release_valid,
    output logic [   TRK_W-1:0] io_release_trk,
    input  logic [ NUM_TRK-1:0] io_ordered,

    // Atomics
    output logic                        amo_admit,
    output logic                        amo_admit_atomic,
    output logic    [        TRK_W-1:0] amo_admit_trk,
    output amo_op_e                     amo_admit_op,
    output logic    [LINE_OFFSET_W-1:0] amo_admit_offset,
    output logic                        amo_exec,
    output logic    [        TRK_W-1:0] amo_exec_trk,
    input  logic                        amo_exec_ready,
    input  logic                        amo_done,
    input  logic    [        TRK_W-1:0] amo_done_trk,
    input  logic                        amo_done_err,
    output logic                        amo_old_read,
    output logic    [        TRK_W-1:0] amo_old_read_trk,
    input  logic    [       BEAT_W-1:0] amo_old_data,
    input  logic                        amo_old_beat,

    // Stash offers
    output logic              stash_valid,
    input  logic              stash_ready,
    output logic [ TRK_W-1:0] stash_tracker,
    output logic [  CA_W-1:0] stash_target,
    output logic [LINE_W-1:0] stash_line,

    // RSP out channel
    output logic          rsp_out_valid,
    output rsp_out_flit_t rsp_out_flit,
    input  logic          rsp_out_crd_rtn,

    // DAT out channel
    output logic          dat_out_valid,
    output dat_out_flit_t dat_out_flit,
    input  logic          dat_out_crd_rtn,

    output logic [ERR_W-1:0] err_events,

    // Stash outcome events
    output logic [NUM_STASH_EVENTS-1:0][1:0] stash_hits,

    // Occupancy for the registers
    output logic [NUM_PARTS-1:0][TRK_W:0] occupancy,
    output logic [      TRK_W:0]          free_count
);

  shn_req_if req_bus ();
  shn_look_if look_bus ();
  shn_busy_if busy_bus ();
  shn_act_if act_bus ();
  shn_vic_if vic_bus ();
  shn_snpdone_if snpdone_bus ();
  shn_mrd_if mrd_bus ();
  shn_mwr_if mwr_bus ();
  shn_rspin_if rspin_bus ();
  shn_datin_if datin_bus ();
  shn_dbr_if dbr_bus ();
  shn_dbctl_if dbctl_bus ();
  shn_rty_if rty_bus ();
  shn_io_if io_bus ();
  shn_amo_if amo_bus ();
  shn_stash_if stash_bus ();

  // Connect the pipeline input
  assign req_bus.valid            = req_valid;
  assign req_bus.flit             = req_flit;
  assign req_ready                = req_bus.ready;
  assign look_valid               = look_bus.valid;
  assign look_look                = look_bus.look;
  assign look_bus.ready           = look_ready;
  assign busy_bus.query_set       = busy_query_set;
  assign busy_busy                = busy_bus.busy;
  assign busy_bus.resv_valid      = busy_resv_valid;
  assign busy_bus.resv_line       = busy_resv_line;
  assign busy_bus.resv_release    = busy_resv_release;

  // Connect the HP4 results and snoop completion
  assign act_bus.valid            = act_valid;
  assign act_bus.act              = act_act;
  assign vic_bus.alloc            = vic_alloc;
  assign vic_bus.victim           = vic_victim;
  assign vic_bus.done             = vic_done;
  assign vic_bus.done_vic         = vic_done_vic;
  assign snpdone_bus.valid        = snpdone_valid;
  assign snpdone_bus.tracker      = snpdone_tracker;
  assign snpdone_bus.data         = snpdone_data;
  assign snpdone_bus.dirty        = snpdone_dirty;
  assign snpdone_bus.lost         = snpdone_lost;

  // Connect the memory side
  assign mrd_bus.done             = mrd_done;
  assign mrd_bus.done_trk         = mrd_done_trk;
  assign mrd_bus.done_err         = mrd_done_err;
  assign mwr_valid                = mwr_bus.valid;
  assign mwr_htid                 = mwr_bus.htid;
  assign mwr_line                 = mwr_bus.line;
  assign mwr_bus.ready            = mwr_ready;
  assign mwr_bus.done             = mwr_done;
  assign mwr_bus.done_htid        = mwr_done_htid;
  assign mwr_bus.done_err         = mwr_done_err;

  // Connect the inbound channels
  assign rspin_bus.valid          = rspin_valid;
  assign rspin_bus.flit           = rspin_flit;
  assign datin_bus.valid          = datin_valid;
  assign datin_bus.flit           = datin_flit;
  assign datin_bus.ready_dbuf     = datin_ready_dbuf;
  assign datin_bus.ready_wbb      = datin_ready_wbb;
  assign datin_stray              = datin_bus.stray;

  // Connect the data buffer
  assign dbr_valid                = dbr_bus.valid;
  assign dbr_line                 = dbr_bus.line;
  assign dbr_beat                 = dbr_bus.beat;
  assign dbr_bus.ready            = dbr_ready;
  assign dbr_bus.rsp_valid        = dbr_rsp_valid;
  assign dbr_bus.rsp_data         = dbr_rsp_data;
  assign dbr_bus.rsp_err          = dbr_rsp_err;
  assign dbctl_clear              = dbctl_bus.clear;
  assign dbctl_clear_line         = dbctl_bus.clear_line;
  assign dbctl_fill_window        = dbctl_bus.fill_window;
  assign dbctl_copy_valid         = dbctl_bus.copy_valid;
  assign dbctl_bus.copy_ready     = dbctl_copy_ready;
  assign dbctl_copy_source        = dbctl_bus.copy_source;
  assign dbctl_copy_target        = dbctl_bus.copy_target;
  assign dbctl_bus.copy_done      = dbctl_copy_done;
  assign dbctl_bus.copy_done_line = dbctl_copy_done_line;

  // Connect the retry engine
  assign rty_retry                = rty_bus.retry;
  assign rty_retry_agent          = rty_bus.retry_agent;
  assign rty_retry_qos            = rty_bus.retry_qos;
  assign rty_bus.grant            = rty_grant;
  assign rty_bus.grant_agent      = rty_grant_agent;
  assign rty_bus.grant_qos        = rty_grant_qos;
  assign rty_grant_ready          = rty_bus.grant_ready;
  assign rty_bus.waiting          = rty_waiting;
  assign rty_bus.full             = rty_full;

  // Connect the I/O streams
  assign io_admit                 = io_bus.admit;
  assign io_admit_full            = io_bus.admit_full;
  assign io_admit_trk             = io_bus.admit_trk;
  assign io_admit_stream          = io_bus.admit_stream;
  assign io_release_valid         = io_bus.release_valid;
  assign io_release_trk           = io_bus.release_trk;
  assign io_bus.ordered           = io_ordered;

  // Connect the atomics
  assign amo_admit                = amo_bus.admit;
  assign amo_admit_atomic         = amo_bus.admit_atomic;
  assign amo_admit_trk            = amo_bus.admit_trk;
  assign amo_admit_op             = amo_bus.admit_op;
  assign amo_admit_offset         = amo_bus.admit_offset;
  assign amo_exec                 = amo_bus.exec;
  assign amo_exec_trk             = amo_bus.exec_trk;
  assign amo_bus.exec_ready       = amo_exec_ready;
  assign amo_bus.done             = amo_done;
  assign amo_bus.done_trk         = amo_done_trk;
  assign amo_bus.done_err         = amo_done_err;
  assign amo_old_read             = amo_bus.old_read;
  assign amo_old_read_trk         = amo_bus.old_read_trk;
  assign amo_bus.old_data         = amo_old_data;
  assign amo_bus.old_beat         = amo_old_beat;

  // Connect the stash offers
  assign stash_valid              = stash_bus.valid;
  assign stash_bus.ready          = stash_ready;
  assign stash_tracker            = stash_bus.tracker;
  assign stash_target             = stash_bus.target;
  assign stash_line               = stash_bus.line;

  shn_trk #(
      .TRACKERS(TRACKERS)
  ) u_trk (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .req(req_bus.trk),
      .look(look_bus.trk),
      .busy(busy_bus.trk),
      .act(act_bus.trk),
      .vic(vic_bus.trk),
      .snpdone(snpdone_bus.trk),
      .mrd(mrd_bus.trk),
      .mwr(mwr_bus.req),
      .rspin(rspin_bus.sink),
      .datin(datin_bus.trk),
      .dbr(dbr_bus.user),
      .dbctl(dbctl_bus.trk),
      .rty(rty_bus.trk),
      .io(io_bus.trk),
      .amo(amo_bus.trk),
      .stash(stash_bus.trk),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit(rsp_out_flit),
      .rsp_out_crd_rtn(rsp_out_crd_rtn),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit(dat_out_flit),
      .dat_out_crd_rtn(dat_out_crd_rtn),
      .err_events(err_events),
      .stash_hits(stash_hits),
      .occupancy(occupancy),
      .free_count(free_count)
  );

endmodule
