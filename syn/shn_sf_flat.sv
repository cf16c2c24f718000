// Snoop filter with flat ports for layout

module shn_sf_flat
  import shn_pkg::*;
  import shn_sf_pkg::*;
#(
    parameter int unsigned SETS = SF_SETS
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Lookup into HP1
    input  logic  look_valid,
    input  look_t look_look,
    output logic  look_ready,

    // Busy-way query and set reservation
    output logic [  SET_W-1:0] busy_query_set,
    input  logic [SF_WAYS-1:0] busy_busy,
    output logic               busy_resv_valid,
    output logic [ LINE_W-1:0] busy_resv_line,
    output logic               busy_resv_release,

    // HP4 results
    output logic       act_valid,
    output act_t       act_act,
    output logic       snpjob_valid,
    output snoop_job_t snpjob_job,

    // Victim entries
    input  logic    [NUM_PARTS-1:0] vic_avail,
    input  logic    [    VIC_W-1:0] vic_next_vic,
    output logic                    vic_alloc,
    output victim_t                 vic_victim,
    input  logic                    vic_done,
    input  logic    [    VIC_W-1:0] vic_done_vic,

    // Speculative memory read
    output logic              mrd_issue,
    output logic [ TRK_W-1:0] mrd_issue_trk,
    output logic [LINE_W-1:0] mrd_issue_line,
    output logic              mrd_cancel,
    output logic [ TRK_W-1:0] mrd_cancel_trk,

    // Full-map pool
    input  logic                   fmp_ready,
    output logic                   fmp_read,
    output logic [FMP_INDEX_W-1:0] fmp_read_index,
    input  logic [     NUM_CA-1:0] fmp_read_vector,
    input  logic                   fmp_read_err,
    output logic                   fmp_write,
    output logic [FMP_INDEX_W-1:0] fmp_write_index,
    output logic [     NUM_CA-1:0] fmp_write_vector,
    output logic                   fmp_alloc,
    output logic [     PART_W-1:0] fmp_alloc_part,
    input  logic                   fmp_alloc_ok,
    input  logic [FMP_INDEX_W-1:0] fmp_alloc_index,
    output logic                   fmp_release_valid,
    output logic [FMP_INDEX_W-1:0] fmp_release_index,
    output logic [     PART_W-1:0] fmp_release_part,

    output logic       [SF_EVENT_W-1:0] err_events,
    output err_event_t                  err_context,

    // Maintenance commands and status
    input  maint_t     maint,
    output sf_status_t status
);

  shn_look_if look_bus ();
  shn_busy_if busy_bus ();
  shn_act_if act_bus ();
  shn_snpjob_if snpjob_bus ();
  shn_vic_if vic_bus ();
  shn_mrd_if mrd_bus ();
  shn_fmp_if fmp_bus ();

  // Connect the tracker side
  assign look_bus.valid      = look_valid;
  assign look_bus.look       = look_look;
  assign look_ready          = look_bus.ready;
  assign busy_query_set      = busy_bus.query_set;
  assign busy_bus.busy       = busy_busy;
  assign busy_resv_valid     = busy_bus.resv_valid;
  assign busy_resv_line      = busy_bus.resv_line;
  assign busy_resv_release   = busy_bus.resv_release;
  assign act_valid           = act_bus.valid;
  assign act_act             = act_bus.act;

  // Connect the snoop side
  assign snpjob_valid        = snpjob_bus.valid;
  assign snpjob_job          = snpjob_bus.job;
  assign vic_bus.avail       = vic_avail;
  assign vic_bus.next_vic    = vic_next_vic;
  assign vic_alloc           = vic_bus.alloc;
  assign vic_victim          = vic_bus.victim;
  assign vic_bus.done        = vic_done;
  assign vic_bus.done_vic    = vic_done_vic;

  // Connect the memory read side
  assign mrd_issue           = mrd_bus.issue;
  assign mrd_issue_trk       = mrd_bus.issue_trk;
  assign mrd_issue_line      = mrd_bus.issue_line;
  assign mrd_cancel          = mrd_bus.cancel;
  assign mrd_cancel_trk      = mrd_bus.cancel_trk;

  // Connect the pool side
  assign fmp_bus.ready       = fmp_ready;
  assign fmp_read            = fmp_bus.read;
  assign fmp_read_index      = fmp_bus.read_index;
  assign fmp_bus.read_vector = fmp_read_vector;
  assign fmp_bus.read_err    = fmp_read_err;
  assign fmp_write           = fmp_bus.write;
  assign fmp_write_index     = fmp_bus.write_index;
  assign fmp_write_vector    = fmp_bus.write_vector;
  assign fmp_alloc           = fmp_bus.alloc;
  assign fmp_alloc_part      = fmp_bus.alloc_part;
  assign fmp_bus.alloc_ok    = fmp_alloc_ok;
  assign fmp_bus.alloc_index = fmp_alloc_index;
  assign fmp_release_valid   = fmp_bus.release_valid;
  assign fmp_release_index   = fmp_bus.release_index;
  assign fmp_release_part    = fmp_bus.release_part;

  shn_sf #(
      .SETS(SETS)
  ) u_sf (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .look(look_bus.sf),
      .busy(busy_bus.sf),
      .act(act_bus.sf),
      .snpjob(snpjob_bus.sf),
      .vic(vic_bus.sf),
      .mrd(mrd_bus.sf),
      .fmp(fmp_bus.sf),
      .err_events(err_events),
      .err_context(err_context),
      .maint(maint),
      .status(status)
  );

endmodule
