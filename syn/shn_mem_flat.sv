// Memory side with flat ports for layout

module shn_mem_flat
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS  = NUM_TRK,
    parameter  int unsigned VICTIMS   = NUM_VIC,
    parameter  int unsigned READ_IDS  = AXI_READ_IDS,
    parameter  int unsigned WRITE_IDS = AXI_WRITE_IDS,
    localparam int unsigned EVENTS    = 5
) (
    input logic clk,
    input logic rst_n,

    // Speculative read, cancellation and fill completion
    input  logic              mrd_issue,
    input  logic [ TRK_W-1:0] mrd_issue_trk,
    input  logic [LINE_W-1:0] mrd_issue_line,
    input  logic              mrd_cancel,
    input  logic [ TRK_W-1:0] mrd_cancel_trk,
    output logic              mrd_done,
    output logic [ TRK_W-1:0] mrd_done_trk,
    output logic              mrd_done_err,

    // Data buffer fill
    output logic              fill_valid,
    input  logic              fill_ready,
    output logic [ TRK_W-1:0] fill_line,
    output logic              fill_beat,
    output logic [BEAT_W-1:0] fill_data,

    // Tracker memory writes
    input  logic              trk_wr_valid,
    output logic              trk_wr_ready,
    input  logic [HTID_W-1:0] trk_wr_htid,
    input  logic [LINE_W-1:0] trk_wr_line,
    output logic              trk_wr_done,
    output logic [HTID_W-1:0] trk_wr_done_htid,
    output logic              trk_wr_done_err,

    // Victim memory writes
    input  logic              vic_wr_valid,
    output logic              vic_wr_ready,
    input  logic [HTID_W-1:0] vic_wr_htid,
    input  logic [LINE_W-1:0] vic_wr_line,
    output logic              vic_wr_done,
    output logic [HTID_W-1:0] vic_wr_done_htid,
    output logic              vic_wr_done_err,

    // Data buffer read for memory writes
    output logic              mem_rd_valid,
    input  logic              mem_rd_ready,
    output logic [ TRK_W-1:0] mem_rd_line,
    output logic              mem_rd_beat,
    input  logic              mem_rd_rsp_valid,
    input  logic [BEAT_W-1:0] mem_rd_rsp_data,
    input  logic              mem_rd_rsp_err,

    // Inbound data beats for the write-back buffer
    input  logic         datin_valid,
    input  dat_in_flit_t datin_flit,
    input  logic         datin_ready_dbuf,
    output logic         datin_ready_wbb,
    input  logic         datin_discard,
    input  logic         datin_hold,

    // AXI4 master
    output logic                  axi_awvalid,
    input  logic                  axi_awready,
    output logic [  AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [           7:0] axi_awlen,
    output logic [           2:0] axi_awsize,
    output logic [           1:0] axi_awburst,
    output logic [           3:0] axi_awcache,
    output logic [           2:0] axi_awprot,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    input  logic                  axi_bvalid,
    output logic                  axi_bready,
    input  logic [  AXI_ID_W-1:0] axi_bid,
    input  logic [           1:0] axi_bresp,
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [           7:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,

    output logic [EVENTS-1:0] err_events,
    output logic [LINE_W-1:0] err_read_line,
    output logic [LINE_W-1:0] err_write_line
);

  shn_mrd_if mrd_bus ();
  shn_dbw_if fill_bus ();
  shn_mwr_if trk_write_bus ();
  shn_mwr_if vic_write_bus ();
  shn_dbr_if mem_read_bus ();
  shn_datin_if datin_bus ();

  // Connect the memory read interface
  assign mrd_bus.issue          = mrd_issue;
  assign mrd_bus.issue_trk      = mrd_issue_trk;
  assign mrd_bus.issue_line     = mrd_issue_line;
  assign mrd_bus.cancel         = mrd_cancel;
  assign mrd_bus.cancel_trk     = mrd_cancel_trk;
  assign mrd_done               = mrd_bus.done;
  assign mrd_done_trk           = mrd_bus.done_trk;
  assign mrd_done_err           = mrd_bus.done_err;

  // Connect the fill interface
  assign fill_valid             = fill_bus.valid;
  assign fill_bus.ready         = fill_ready;
  assign fill_line              = fill_bus.line;
  assign fill_beat              = fill_bus.beat;
  assign fill_data              = fill_bus.data;

  // Connect the write interfaces
  assign trk_write_bus.valid    = trk_wr_valid;
  assign trk_write_bus.htid     = trk_wr_htid;
  assign trk_write_bus.line     = trk_wr_line;
  assign trk_wr_ready           = trk_write_bus.ready;
  assign trk_wr_done            = trk_write_bus.done;
  assign trk_wr_done_htid       = trk_write_bus.done_htid;
  assign trk_wr_done_err        = trk_write_bus.done_err;
  assign vic_write_bus.valid    = vic_wr_valid;
  assign vic_write_bus.htid     = vic_wr_htid;
  assign vic_write_bus.line     = vic_wr_line;
  assign vic_wr_ready           = vic_write_bus.ready;
  assign vic_wr_done            = vic_write_bus.done;
  assign vic_wr_done_htid       = vic_write_bus.done_htid;
  assign vic_wr_done_err        = vic_write_bus.done_err;

  // Connect the data buffer read interface
  assign mem_rd_valid           = mem_read_bus.valid;
  assign mem_read_bus.ready     = mem_rd_ready;
  assign mem_rd_line            = mem_read_bus.line;
  assign mem_rd_beat            = mem_read_bus.beat;
  assign mem_read_bus.rsp_valid = mem_rd_rsp_valid;
  assign mem_read_bus.rsp_data  = mem_rd_rsp_data;
  assign mem_read_bus.rsp_err   = mem_rd_rsp_err;

  // Connect the inbound data interface
  assign datin_bus.valid        = datin_valid;
  assign datin_bus.flit         = datin_flit;
  assign datin_bus.ready_dbuf   = datin_ready_dbuf;
  assign datin_ready_wbb        = datin_bus.ready_wbb;
  assign datin_bus.discard      = datin_discard;
  assign datin_bus.hold         = datin_hold;

  shn_mem #(
      .TRACKERS (TRACKERS),
      .VICTIMS  (VICTIMS),
      .READ_IDS (READ_IDS),
      .WRITE_IDS(WRITE_IDS)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .mrd(mrd_bus.mem),
      .fill(fill_bus.src),
      .trk_wr(trk_write_bus.mem),
      .vic_wr(vic_write_bus.mem),
      .mem_rd(mem_read_bus.user),
      .datin(datin_bus.wbb),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .err_events(err_events),
      .err_read_line(err_read_line),
      .err_write_line(err_write_line)
  );

endmodule
