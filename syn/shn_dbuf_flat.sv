// Data buffer with flat ports for layout

module shn_dbuf_flat
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned WORDS    = BEAT_W / DBUF_WORD_W,
    localparam int unsigned EVENTS   = 3
) (
    input logic clk,
    input logic rst_n,

    // Inbound data beats
    input  logic         datin_valid,
    input  dat_in_flit_t datin_flit,
    output logic         datin_ready_dbuf,
    input  logic         datin_ready_wbb,
    input  logic         datin_stray,
    input  logic         datin_discard,

    // Memory fill
    input  logic              fill_valid,
    output logic              fill_ready,
    input  logic [ TRK_W-1:0] fill_line,
    input  logic              fill_beat,
    input  logic [BEAT_W-1:0] fill_data,

    // Byte-mask clear, fill windows and line copy
    input  logic               dbctl_clear,
    input  logic [  TRK_W-1:0] dbctl_clear_line,
    input  logic [NUM_TRK-1:0] dbctl_fill_window,
    input  logic               dbctl_copy_valid,
    output logic               dbctl_copy_ready,
    input  logic [  TRK_W-1:0] dbctl_copy_source,
    input  logic [  TRK_W-1:0] dbctl_copy_target,
    output logic               dbctl_copy_done,
    output logic [  TRK_W-1:0] dbctl_copy_done_line,

    // DAT_OUT read port
    input  logic              out_rd_valid,
    output logic              out_rd_ready,
    input  logic [ TRK_W-1:0] out_rd_line,
    input  logic              out_rd_beat,
    output logic              out_rd_rsp_valid,
    output logic [BEAT_W-1:0] out_rd_rsp_data,
    output logic              out_rd_rsp_err,

    // Memory write read port
    input  logic              mem_rd_valid,
    output logic              mem_rd_ready,
    input  logic [ TRK_W-1:0] mem_rd_line,
    input  logic              mem_rd_beat,
    output logic              mem_rd_rsp_valid,
    output logic [BEAT_W-1:0] mem_rd_rsp_data,
    output logic              mem_rd_rsp_err,

    // Atomic word access
    input  logic              amo_claim,
    input  logic              amo_rd_valid,
    output logic              amo_rd_ready,
    input  logic [ TRK_W-1:0] amo_rd_line,
    input  logic              amo_rd_beat,
    output logic              amo_rd_rsp_valid,
    output logic [BEAT_W-1:0] amo_rd_rsp_data,
    output logic [ WORDS-1:0] amo_rd_rsp_double,
    input  logic              amo_wr_valid,
    output logic              amo_wr_ready,
    input  logic [ TRK_W-1:0] amo_wr_line,
    input  logic              amo_wr_beat,
    input  logic [BEAT_W-1:0] amo_wr_data,
    input  logic [ WORDS-1:0] amo_wr_poison,

    output logic [EVENTS-1:0] err_events
);

  shn_datin_if datin_bus ();
  shn_dbw_if fill_bus ();
  shn_dbctl_if dbctl_bus ();
  shn_dbr_if out_read_bus ();
  shn_dbr_if mem_read_bus ();
  shn_amo_if amo_bus ();

  // Connect the write side
  assign datin_bus.valid       = datin_valid;
  assign datin_bus.flit        = datin_flit;
  assign datin_ready_dbuf      = datin_bus.ready_dbuf;
  assign datin_bus.ready_wbb   = datin_ready_wbb;
  assign datin_bus.stray       = datin_stray;
  assign datin_bus.discard     = datin_discard;
  assign fill_bus.valid        = fill_valid;
  assign fill_ready            = fill_bus.ready;
  assign fill_bus.line         = fill_line;
  assign fill_bus.beat         = fill_beat;
  assign fill_bus.data         = fill_data;

  // Connect the control side
  assign dbctl_bus.clear       = dbctl_clear;
  assign dbctl_bus.clear_line  = dbctl_clear_line;
  assign dbctl_bus.fill_window = dbctl_fill_window;
  assign dbctl_bus.copy_valid  = dbctl_copy_valid;
  assign dbctl_copy_ready      = dbctl_bus.copy_ready;
  assign dbctl_bus.copy_source = dbctl_copy_source;
  assign dbctl_bus.copy_target = dbctl_copy_target;
  assign dbctl_copy_done       = dbctl_bus.copy_done;
  assign dbctl_copy_done_line  = dbctl_bus.copy_done_line;

  // Connect the read ports
  assign out_read_bus.valid    = out_rd_valid;
  assign out_rd_ready          = out_read_bus.ready;
  assign out_read_bus.line     = out_rd_line;
  assign out_read_bus.beat     = out_rd_beat;
  assign out_rd_rsp_valid      = out_read_bus.rsp_valid;
  assign out_rd_rsp_data       = out_read_bus.rsp_data;
  assign out_rd_rsp_err        = out_read_bus.rsp_err;
  assign mem_read_bus.valid    = mem_rd_valid;
  assign mem_rd_ready          = mem_read_bus.ready;
  assign mem_read_bus.line     = mem_rd_line;
  assign mem_read_bus.beat     = mem_rd_beat;
  assign mem_rd_rsp_valid      = mem_read_bus.rsp_valid;
  assign mem_rd_rsp_data       = mem_read_bus.rsp_data;
  assign mem_rd_rsp_err        = mem_read_bus.rsp_err;

  // Connect the atomic port
  assign amo_bus.claim         = amo_claim;
  assign amo_bus.rd_valid      = amo_rd_valid;
  assign amo_rd_ready          = amo_bus.rd_ready;
  assign amo_bus.rd_line       = amo_rd_line;
  assign amo_bus.rd_beat       = amo_rd_beat;
  assign amo_rd_rsp_valid      = amo_bus.rd_rsp_valid;
  assign amo_rd_rsp_data       = amo_bus.rd_rsp_data;
  assign amo_rd_rsp_double     = amo_bus.rd_rsp_double;
  assign amo_bus.wr_valid      = amo_wr_valid;
  assign amo_wr_ready          = amo_bus.wr_ready;
  assign amo_bus.wr_line       = amo_wr_line;
  assign amo_bus.wr_beat       = amo_wr_beat;
  assign amo_bus.wr_data       = amo_wr_data;
  assign amo_bus.wr_poison     = amo_wr_poison;

  // Size the buffer to one line per tracker
  shn_dbuf #(
      .LINES(TRACKERS)
  ) u_dbuf (
      .clk(clk),
      .rst_n(rst_n),
      .datin(datin_bus.dbuf),
      .fill(fill_bus.dbuf),
      .dbctl(dbctl_bus.dbuf),
      .out_rd(out_read_bus.dbuf),
      .mem_rd(mem_read_bus.dbuf),
      .amo(amo_bus.dbuf),
      .err_events(err_events)
  );

endmodule
