// I/O write stream order with flat ports for layout

module shn_io_flat
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    parameter int unsigned STREAMS  = NUM_STREAMS
) (
    input logic clk,
    input logic rst_n,

    // I/O write stream order
    input  logic                io_admit,
    input  logic                io_admit_full,
    input  logic [   TRK_W-1:0] io_admit_trk,
    input  logic [STREAM_W-1:0] io_admit_stream,
    input  logic                io_release_valid,
    input  logic [   TRK_W-1:0] io_release_trk,
    output logic [ NUM_TRK-1:0] io_ordered,

    // Inbound data beats
    input logic         datin_valid,
    input dat_in_flit_t datin_flit,
    input logic         datin_ready_dbuf,
    input logic         datin_ready_wbb,
    input logic         datin_stray,

    output logic err_events
);

  shn_io_if io_bus ();
  shn_datin_if datin_bus ();

  // Connect the interfaces
  assign io_bus.admit         = io_admit;
  assign io_bus.admit_full    = io_admit_full;
  assign io_bus.admit_trk     = io_admit_trk;
  assign io_bus.admit_stream  = io_admit_stream;
  assign io_bus.release_valid = io_release_valid;
  assign io_bus.release_trk   = io_release_trk;
  assign io_ordered           = io_bus.ordered;
  assign datin_bus.valid      = datin_valid;
  assign datin_bus.flit       = datin_flit;
  assign datin_bus.ready_dbuf = datin_ready_dbuf;
  assign datin_bus.ready_wbb  = datin_ready_wbb;
  assign datin_bus.stray      = datin_stray;

  shn_io #(
      .TRACKERS(TRACKERS),
      .STREAMS (STREAMS)
  ) u_io (
      .clk(clk),
      .rst_n(rst_n),
      .io(io_bus.io),
      .datin(datin_bus.sink),
      .err_events(err_events)
  );

endmodule
