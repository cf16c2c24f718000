// Snoop engine with flat ports for layout

module shn_snp_flat
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS = NUM_TRK,
    parameter  int unsigned VICTIMS  = NUM_VIC,
    localparam int unsigned ERR_W    = 6
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Snoop job from HP4
    input logic       snpjob_valid,
    input snoop_job_t snpjob_job,

    // Victim entries
    output logic    [NUM_PARTS-1:0] vic_avail,
    output logic    [    VIC_W-1:0] vic_next_vic,
    input  logic                    vic_alloc,
    input  victim_t                 vic_victim,
    output logic                    vic_done,
    output logic    [    VIC_W-1:0] vic_done_vic,

    // Snoop completion of a tracker
    output logic             snpdone_valid,
    output logic [TRK_W-1:0] snpdone_tracker,
    output logic             snpdone_data,
    output logic             snpdone_dirty,
    output logic             snpdone_lost,

    // Inbound responses
    input logic         rspin_valid,
    input rsp_in_flit_t rspin_flit,

    // Inbound data beats
    input  logic         datin_valid,
    input  dat_in_flit_t datin_flit,
    input  logic         datin_ready_dbuf,
    input  logic         datin_ready_wbb,
    input  logic         datin_stray,
    output logic         datin_discard,
    output logic         datin_hold,

    // Stash offers
    input  logic              stash_valid,
    output logic              stash_ready,
    input  logic [ TRK_W-1:0] stash_tracker,
    input  logic [  CA_W-1:0] stash_target,
    input  logic [LINE_W-1:0] stash_line,

    // Victim memory writes
    output logic              mwr_valid,
    output logic [HTID_W-1:0] mwr_htid,
    output logic [LINE_W-1:0] mwr_line,
    input  logic              mwr_ready,
    input  logic              mwr_done,
    input  logic [HTID_W-1:0] mwr_done_htid,
    input  logic              mwr_done_err,

    // SNP channel
    output logic      snp_valid,
    output snp_flit_t snp_flit,
    input  logic      snp_crd_rtn,

    output logic [ERR_W-1:0] err_events
);

  shn_snpjob_if snpjob_bus ();
  shn_vic_if vic_bus ();
  shn_snpdone_if snpdone_bus ();
  shn_rspin_if rspin_bus ();
  shn_datin_if datin_bus ();
  shn_mwr_if mwr_bus ();
  shn_stash_if stash_bus ();

  // Connect the filter side
  assign snpjob_bus.valid     = snpjob_valid;
  assign snpjob_bus.job       = snpjob_job;
  assign vic_avail            = vic_bus.avail;
  assign vic_next_vic         = vic_bus.next_vic;
  assign vic_bus.alloc        = vic_alloc;
  assign vic_bus.victim       = vic_victim;
  assign vic_done             = vic_bus.done;
  assign vic_done_vic         = vic_bus.done_vic;

  // Connect the tracker side
  assign snpdone_valid        = snpdone_bus.valid;
  assign snpdone_tracker      = snpdone_bus.tracker;
  assign snpdone_data         = snpdone_bus.data;
  assign snpdone_dirty        = snpdone_bus.dirty;
  assign snpdone_lost         = snpdone_bus.lost;

  // Connect the inbound channels
  assign rspin_bus.valid      = rspin_valid;
  assign rspin_bus.flit       = rspin_flit;
  assign datin_bus.valid      = datin_valid;
  assign datin_bus.flit       = datin_flit;
  assign datin_bus.ready_dbuf = datin_ready_dbuf;
  assign datin_bus.ready_wbb  = datin_ready_wbb;
  assign datin_bus.stray      = datin_stray;
  assign datin_discard        = datin_bus.discard;
  assign datin_hold           = datin_bus.hold;

  // Connect the stash offers
  assign stash_bus.valid      = stash_valid;
  assign stash_ready          = stash_bus.ready;
  assign stash_bus.tracker    = stash_tracker;
  assign stash_bus.target     = stash_target;
  assign stash_bus.line       = stash_line;

  // Connect the memory writes
  assign mwr_valid            = mwr_bus.valid;
  assign mwr_htid             = mwr_bus.htid;
  assign mwr_line             = mwr_bus.line;
  assign mwr_bus.ready        = mwr_ready;
  assign mwr_bus.done         = mwr_done;
  assign mwr_bus.done_htid    = mwr_done_htid;
  assign mwr_bus.done_err     = mwr_done_err;

  shn_snp #(
      .TRACKERS(TRACKERS),
      .VICTIMS (VICTIMS)
  ) u_snp (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .snpjob(snpjob_bus.snp),
      .vic(vic_bus.snp),
      .snpdone(snpdone_bus.snp),
      .rspin(rspin_bus.sink),
      .datin(datin_bus.snp),
      .stash(stash_bus.snp),
      .mwr(mwr_bus.req),
      .snp_valid(snp_valid),
      .snp_flit(snp_flit),
      .snp_crd_rtn(snp_crd_rtn),
      .err_events(err_events)
  );

endmodule
