// Memory master

module shn_mem
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    parameter int unsigned VICTIMS = NUM_VIC,
    parameter int unsigned READ_IDS = AXI_READ_IDS,
    parameter int unsigned WRITE_IDS = AXI_WRITE_IDS,
    localparam int unsigned EVENTS = 5,
    localparam int unsigned SLOT_W = (VICTIMS > 1) ? $clog2(VICTIMS) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
           shn_mrd_if.mem                    mrd,
           shn_dbw_if.src                    fill,
           shn_mwr_if.mem                    trk_wr,
           shn_mwr_if.mem                    vic_wr,
           shn_dbr_if.user                   mem_rd,
           shn_datin_if.wbb                  datin,
    output logic                             axi_awvalid,
    input  logic                             axi_awready,
    output logic            [  AXI_ID_W-1:0] axi_awid,
    output logic            [AXI_ADDR_W-1:0] axi_awaddr,
    output logic            [           7:0] axi_awlen,
    output logic            [           2:0] axi_awsize,
    output logic            [           1:0] axi_awburst,
    output logic            [           3:0] axi_awcache,
    output logic            [           2:0] axi_awprot,
    output logic                             axi_wvalid,
    input  logic                             axi_wready,
    output logic            [AXI_DATA_W-1:0] axi_wdata,
    output logic            [AXI_STRB_W-1:0] axi_wstrb,
    output logic                             axi_wlast,
    input  logic                             axi_bvalid,
    output logic                             axi_bready,
    input  logic            [  AXI_ID_W-1:0] axi_bid,
    input  logic            [           1:0] axi_bresp,
    output logic                             axi_arvalid,
    input  logic                             axi_arready,
    output logic            [  AXI_ID_W-1:0] axi_arid,
    output logic            [AXI_ADDR_W-1:0] axi_araddr,
    output logic            [           7:0] axi_arlen,
    output logic            [           2:0] axi_arsize,
    output logic            [           1:0] axi_arburst,
    output logic            [           3:0] axi_arcache,
    output logic            [           2:0] axi_arprot,
    input  logic                             axi_rvalid,
    output logic                             axi_rready,
    input  logic            [  AXI_ID_W-1:0] axi_rid,
    input  logic            [AXI_DATA_W-1:0] axi_rdata,
    input  logic            [           1:0] axi_rresp,
    input  logic                             axi_rlast,
    output logic            [    EVENTS-1:0] err_events,
    output logic            [    LINE_W-1:0] err_read_line,
    output logic            [    LINE_W-1:0] err_write_line
);

  // Event bits
  localparam int unsigned EVENT_READ_ERROR = 0;
  localparam int unsigned EVENT_WRITE_ERROR = 1;
  localparam int unsigned EVENT_DATA_ERROR = 2;
  localparam int unsigned EVENT_UNEXPECTED_READ_ID = 3;
  localparam int unsigned EVENT_UNEXPECTED_WRITE_ID = 4;

  logic              read_error;
  logic              read_unexpected;
  logic              write_error;
  logic              data_error;
  logic              write_unexpected;
  logic              wbb_rd_en;
  logic [SLOT_W-1:0] wbb_rd_slot;
  logic              wbb_rd_beat;
  logic [BEAT_W-1:0] wbb_rd_data;

  shn_mem_rd #(
      .TRACKERS(TRACKERS),
      .READ_IDS(READ_IDS)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .mrd(mrd),
      .fill(fill),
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
      .read_error(read_error),
      .error_line(err_read_line),
      .unexpected_id(read_unexpected)
  );

  shn_mem_wr #(
      .VICTIMS  (VICTIMS),
      .WRITE_IDS(WRITE_IDS)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .trk_wr(trk_wr),
      .vic_wr(vic_wr),
      .mem_rd(mem_rd),
      .wbb_rd_en(wbb_rd_en),
      .wbb_rd_slot(wbb_rd_slot),
      .wbb_rd_beat(wbb_rd_beat),
      .wbb_rd_data(wbb_rd_data),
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
      .write_error(write_error),
      .error_line(err_write_line),
      .data_error(data_error),
      .unexpected_id(write_unexpected)
  );

  shn_wbb #(
      .VICTIMS(VICTIMS)
  ) u_wbb (
      .clk(clk),
      .rst_n(rst_n),
      .datin(datin),
      .rd_en(wbb_rd_en),
      .rd_slot(wbb_rd_slot),
      .rd_beat(wbb_rd_beat),
      .rd_data(wbb_rd_data)
  );

  // Collect error events
  always_comb begin
    err_events                            = '0;
    err_events[EVENT_READ_ERROR]          = read_error;
    err_events[EVENT_WRITE_ERROR]         = write_error;
    err_events[EVENT_DATA_ERROR]          = data_error;
    err_events[EVENT_UNEXPECTED_READ_ID]  = read_unexpected;
    err_events[EVENT_UNEXPECTED_WRITE_ID] = write_unexpected;
  end

endmodule
