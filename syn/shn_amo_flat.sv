// Atomic unit with flat ports for layout

module shn_amo_flat
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned WORDS    = BEAT_W / DBUF_WORD_W
) (
    input logic clk,
    input logic rst_n,

    // Inbound data beats
    input logic         datin_valid,
    input dat_in_flit_t datin_flit,
    input logic         datin_ready_dbuf,
    input logic         datin_ready_wbb,
    input logic         datin_stray,

    // Tracker side
    input  logic                        amo_admit,
    input  logic                        amo_admit_atomic,
    input  logic    [        TRK_W-1:0] amo_admit_trk,
    input  amo_op_e                     amo_admit_op,
    input  logic    [LINE_OFFSET_W-1:0] amo_admit_offset,
    input  logic                        amo_exec,
    input  logic    [        TRK_W-1:0] amo_exec_trk,
    output logic                        amo_exec_ready,
    output logic                        amo_done,
    output logic    [        TRK_W-1:0] amo_done_trk,
    output logic                        amo_done_err,
    input  logic                        amo_old_read,
    input  logic    [        TRK_W-1:0] amo_old_read_trk,
    output logic    [       BEAT_W-1:0] amo_old_data,
    output logic                        amo_old_beat,

    // Data buffer side
    output logic              amo_claim,
    output logic              amo_rd_valid,
    input  logic              amo_rd_ready,
    output logic [ TRK_W-1:0] amo_rd_line,
    output logic              amo_rd_beat,
    input  logic              amo_rd_rsp_valid,
    input  logic [BEAT_W-1:0] amo_rd_rsp_data,
    input  logic [ WORDS-1:0] amo_rd_rsp_double,
    output logic              amo_wr_valid,
    input  logic              amo_wr_ready,
    output logic [ TRK_W-1:0] amo_wr_line,
    output logic              amo_wr_beat,
    output logic [BEAT_W-1:0] amo_wr_data,
    output logic [ WORDS-1:0] amo_wr_poison,

    output logic err_events
);

  shn_datin_if datin_bus ();
  shn_amo_if amo_bus ();

  // Connect the interfaces
  assign datin_bus.valid       = datin_valid;
  assign datin_bus.flit        = datin_flit;
  assign datin_bus.ready_dbuf  = datin_ready_dbuf;
  assign datin_bus.ready_wbb   = datin_ready_wbb;
  assign datin_bus.stray       = datin_stray;

  assign amo_bus.admit         = amo_admit;
  assign amo_bus.admit_atomic  = amo_admit_atomic;
  assign amo_bus.admit_trk     = amo_admit_trk;
  assign amo_bus.admit_op      = amo_admit_op;
  assign amo_bus.admit_offset  = amo_admit_offset;
  assign amo_bus.exec          = amo_exec;
  assign amo_bus.exec_trk      = amo_exec_trk;
  assign amo_exec_ready        = amo_bus.exec_ready;
  assign amo_done              = amo_bus.done;
  assign amo_done_trk          = amo_bus.done_trk;
  assign amo_done_err          = amo_bus.done_err;
  assign amo_bus.old_read      = amo_old_read;
  assign amo_bus.old_read_trk  = amo_old_read_trk;
  assign amo_old_data          = amo_bus.old_data;
  assign amo_old_beat          = amo_bus.old_beat;

  assign amo_claim             = amo_bus.claim;
  assign amo_rd_valid          = amo_bus.rd_valid;
  assign amo_bus.rd_ready      = amo_rd_ready;
  assign amo_rd_line           = amo_bus.rd_line;
  assign amo_rd_beat           = amo_bus.rd_beat;
  assign amo_bus.rd_rsp_valid  = amo_rd_rsp_valid;
  assign amo_bus.rd_rsp_data   = amo_rd_rsp_data;
  assign amo_bus.rd_rsp_double = amo_rd_rsp_double;
  assign amo_wr_valid          = amo_bus.wr_valid;
  assign amo_bus.wr_ready      = amo_wr_ready;
  assign amo_wr_line           = amo_bus.wr_line;
  assign amo_wr_beat           = amo_bus.wr_beat;
  assign amo_wr_data           = amo_bus.wr_data;
  assign amo_wr_poison         = amo_bus.wr_poison;

  shn_amo #(
      .TRACKERS(TRACKERS)
  ) u_amo (
      .clk(clk),
      .rst_n(rst_n),
      .datin(datin_bus.sink),
      .amo(amo_bus.amo),
      .err_events(err_events)
  );

endmodule
