// Salween-HN home node

module shn_top
  import shn_pkg::*;
#(
  parameter int unsigned SETS = SF_SETS,
  parameter int unsigned POOL_VECTORS = FMP_VECTORS,
  parameter int unsigned TRACKERS = NUM_TRK,
  parameter int unsigned VICTIMS = NUM_VIC,
  parameter int unsigned READ_IDS = AXI_READ_IDS,
  parameter int unsigned WRITE_IDS = AXI_WRITE_IDS,
  parameter int unsigned STREAMS = NUM_STREAMS
) (
  input  logic                      clk,
  input  logic                      rst_n,

  // REQ channel
  input  logic                      req_valid,
  input  logic [REQ_FLIT_W-1:0]     req_flit,

  // CRD channel, request credit return
  output logic                      crd_valid,
  output logic [AGENT_W-1:0]        crd_agent,

  // RSP in channel
  input  logic                      rsp_in_valid,
  input  logic [RSP_IN_FLIT_W-1:0]  rsp_in_flit,
  output logic                      rsp_in_crd_rtn,

  // DAT in channel
  input  logic                      dat_in_valid,
  input  logic [DAT_IN_FLIT_W-1:0]  dat_in_flit,
  output logic                      dat_in_crd_rtn,

  // SNP channel
  output logic                      snp_valid,
  output logic [SNP_FLIT_W-1:0]     snp_flit,
  input  logic                      snp_crd_rtn,

  // RSP out channel
  output logic                      rsp_out_valid,
  output logic [RSP_OUT_FLIT_W-1:0] rsp_out_flit,
  input  logic                      rsp_out_crd_rtn,

  // DAT out channel
  output logic                      dat_out_valid,
  output logic [DAT_OUT_FLIT_W-1:0] dat_out_flit,
  input  logic                      dat_out_crd_rtn,

  // AXI4 write address
  output logic                      axi_awvalid,
  input  logic                      axi_awready,
  output logic [AXI_ID_W-1:0]       axi_awid,
  output logic [AXI_ADDR_W-1:0]     axi_awaddr,
  output logic [7:0]                axi_awlen,
  output logic [2:0]                axi_awsize,
  output logic [1:0]                axi_awburst,
  output logic [3:0]                axi_awcache,
  output logic [2:0]                axi_awprot,

  // AXI4 write data
  output logic                      axi_wvalid,
  input  logic                      axi_wready,
  output logic [AXI_DATA_W-1:0]     axi_wdata,
  output logic [AXI_STRB_W-1:0]     axi_wstrb,
  output logic                      axi_wlast,

  // AXI4 write response
  input  logic                      axi_bvalid,
  output logic                      axi_bready,
  input  logic [AXI_ID_W-1:0]       axi_bid,
  input  logic [1:0]                axi_bresp,

  // AXI4 read address
  output logic                      axi_arvalid,
  input  logic                      axi_arready,
  output logic [AXI_ID_W-1:0]       axi_arid,
  output logic [AXI_ADDR_W-1:0]     axi_araddr,
  output logic [7:0]                axi_arlen,
  output logic [2:0]                axi_arsize,
  output logic [1:0]                axi_arburst,
  output logic [3:0]                axi_arcache,
  output logic [2:0]                axi_arprot,

  // AXI4 read data
  input  logic                      axi_rvalid,
  output logic                      axi_rready,
  input  logic [AXI_ID_W-1:0]       axi_rid,
  input  logic [AXI_DATA_W-1:0]     axi_rdata,
  input  logic [1:0]                axi_rresp,
  input  logic                      axi_rlast,

  // APB4 slave
  input  logic                      apb_psel,
  input  logic                      apb_penable,
  input  logic                      apb_pwrite,
  input  logic [APB_ADDR_W-1:0]     apb_paddr,
  input  logic [APB_DATA_W-1:0]     apb_pwdata,
  input  logic [3:0]                apb_pstrb,
  input  logic [2:0]                apb_pprot,
  output logic                      apb_pready,
  output logic [APB_DATA_W-1:0]     apb_prdata,
  output logic                      apb_pslverr,

  // Interrupt
  output logic                      irq
);

  // Refuse unsupported sizes
  // The admission counts take a 6-bit step, so they need a count of at least 6 bits. Tracker
  // htids end at 127, victim htids at 143, and the set, vector, ID and stream fields have the
  // widths of the package sizes. Set and stream numbers are taken from their low bits.
  if ((TRACKERS < 32) || (TRACKERS > NUM_TRK)) begin : g_trackers_unsupported
    $error("shn_top: TRACKERS is outside 32 to 128");
  end

  if (VICTIMS > NUM_VIC) begin : g_victims_unsupported
    $error("shn_top: VICTIMS is above 16");
  end

  if ((SETS < 16) || (SETS > SF_SETS) || ((SETS & (SETS - 1)) != 0)) begin : g_sets_unsupported
    $error("shn_top: SETS is not a power of two from 16 to 2048");
  end

  if ((POOL_VECTORS < 4) || (POOL_VECTORS > FMP_VECTORS)) begin : g_pool_unsupported
    $error("shn_top: POOL_VECTORS is outside 4 to 1024");
  end

  if ((READ_IDS < 2) || (READ_IDS > AXI_READ_IDS)) begin : g_read_ids_unsupported
    $error("shn_top: READ_IDS is outside 2 to 64");
  end

  if ((WRITE_IDS < 2) || (WRITE_IDS > AXI_WRITE_IDS)) begin : g_write_ids_unsupported
    $error("shn_top: WRITE_IDS is outside 2 to 64");
  end

  if ((STREAMS < 2) || (STREAMS > NUM_STREAMS) || ((STREAMS & (STREAMS - 1)) != 0))
  begin : g_streams_unsupported
    $error("shn_top: STREAMS is not a power of two from 2 to 32");
  end

  // Unit connections
  shn_req_if     req_bus ();
  shn_rspin_if   rspin_bus ();
  shn_datin_if   datin_bus ();
  shn_look_if    look_bus ();
  shn_busy_if    busy_bus ();
  shn_act_if     act_bus ();
  shn_snpjob_if  snpjob_bus ();
  shn_vic_if     vic_bus ();
  shn_snpdone_if snpdone_bus ();
  shn_mrd_if     mrd_bus ();
  shn_mwr_if     trk_write_bus ();
  shn_mwr_if     vic_write_bus ();
  shn_dbw_if     fill_bus ();
  shn_dbr_if     out_read_bus ();
  shn_dbr_if     mem_read_bus ();
  shn_dbctl_if   dbctl_bus ();
  shn_fmp_if     fmp_bus ();
  shn_rty_if     rty_bus ();
  shn_amo_if     amo_bus ();
  shn_io_if      io_bus ();
  shn_stash_if   stash_bus ();

  cfg_t    cfg;
  maint_t  maint;
  status_t status;

  // Unit status and occupancy
  sf_status_t                                sf_status;
  logic       [          TRK_W:0]            trk_free;
  logic       [NUM_PARTS-1:0][      TRK_W:0] trk_held;
  logic       [NUM_PARTS-1:0][FMP_INDEX_W:0] pool_held;
  logic       [NUM_STASH_EVENTS-1:0][1:0]    stash_hits;

  err_event_t [NUM_ERR_SOURCES-1:0] errors;
  err_hits_t  [NUM_ERR_SOURCES-1:0] error_hits;
  err_event_t                       sf_err_context;
  logic [LINE_W-1:0]                mem_err_read_line;
  logic [LINE_W-1:0]                mem_err_write_line;

  // Only the agent and address fields of the inbound flits name an error
  /* verilator lint_off UNUSEDSIGNAL */
  req_flit_t                        req_flit_struct;
  rsp_in_flit_t                     rsp_in_flit_struct;
  dat_in_flit_t                     dat_in_flit_struct;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [5:0] rx_err_events;
  logic [8:0] trk_err_events;
  logic [0:0] rty_err_events;
  logic [5:0] snp_err_events;
  logic [2:0] dbuf_err_events;

  // Events that repeat another unit's report are left out of the error log
  /* verilator lint_off UNUSEDSIGNAL */
  logic [5:0] sf_err_events;
  logic [1:0] fmp_err_events;
  logic [4:0] mem_err_events;
  logic [0:0] io_err_events;
  logic [0:0] amo_err_events;
  /* verilator lint_on UNUSEDSIGNAL */

  logic mem_arvalid;
  logic mem_rready;
  logic mem_awvalid;
  logic mem_wvalid;
  logic mem_bready;
  logic rx_crd_valid;
  logic rx_rsp_in_crd_rtn;
  logic rx_dat_in_crd_rtn;
  logic snp_out_valid;
  logic trk_rsp_out_valid;
  logic trk_dat_out_valid;

  rsp_out_flit_t rsp_out_flit_struct;
  dat_out_flit_t dat_out_flit_struct;
  snp_flit_t     snp_flit_struct;

  // Silence the valid outputs and AXI readies while rst_n is low
  // The units clear their registers on the first reset edge, one cycle after rst_n falls. R and B
  // are taken from the first cycle after reset.
  assign crd_valid = rx_crd_valid && rst_n;
  assign rsp_in_crd_rtn = rx_rsp_in_crd_rtn && rst_n;
  assign dat_in_crd_rtn = rx_dat_in_crd_rtn && rst_n;
  assign snp_valid = snp_out_valid && rst_n;
  assign rsp_out_valid = trk_rsp_out_valid && rst_n;
  assign dat_out_valid = trk_dat_out_valid && rst_n;
  assign axi_arvalid = mem_arvalid && rst_n;
  assign axi_rready = mem_rready && rst_n;
  assign axi_awvalid = mem_awvalid && rst_n;
  assign axi_wvalid = mem_wvalid && rst_n;
  assign axi_bready = mem_bready && rst_n;

  assign rsp_out_flit = rsp_out_flit_struct;
  assign dat_out_flit = dat_out_flit_struct;
  assign snp_flit = snp_flit_struct;
  assign req_flit_struct = req_flit_t'(req_flit);
  assign rsp_in_flit_struct = rsp_in_flit_t'(rsp_in_flit);
  assign dat_in_flit_struct = dat_in_flit_t'(dat_in_flit);

  // Ingress
  shn_rx #(
    .TRACKERS(TRACKERS),
    .VICTIMS (VICTIMS)
  ) u_rx (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (cfg),
    .req_valid     (req_valid),
    .req_flit      (req_flit),
    .crd_valid     (rx_crd_valid),
    .crd_agent     (crd_agent),
    .rsp_in_valid  (rsp_in_valid),
    .rsp_in_flit   (rsp_in_flit),
    .rsp_in_crd_rtn(rx_rsp_in_crd_rtn),
    .dat_in_valid  (dat_in_valid),
    .dat_in_flit   (dat_in_flit),
    .dat_in_crd_rtn(rx_dat_in_crd_rtn),
    .req           (req_bus),
    .rspin         (rspin_bus),
    .datin         (datin_bus),
    .err_events    (rx_err_events)
  );

  // Trackers
  shn_trk #(
    .TRACKERS(TRACKERS)
  ) u_trk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (cfg),
    .req            (req_bus),
    .look           (look_bus),
    .busy           (busy_bus),
    .act            (act_bus),
    .vic            (vic_bus),
    .snpdone        (snpdone_bus),
    .mrd            (mrd_bus),
    .mwr            (trk_write_bus),
    .rspin          (rspin_bus),
    .datin          (datin_bus),
    .dbr            (out_read_bus),
    .dbctl          (dbctl_bus),
    .rty            (rty_bus),
    .io             (io_bus),
    .amo            (amo_bus),
    .stash          (stash_bus),
    .rsp_out_valid  (trk_rsp_out_valid),
    .rsp_out_flit   (rsp_out_flit_struct),
    .rsp_out_crd_rtn(rsp_out_crd_rtn),
    .dat_out_valid  (trk_dat_out_valid),
    .dat_out_flit   (dat_out_flit_struct),
    .dat_out_crd_rtn(dat_out_crd_rtn),
    .err_events     (trk_err_events),
    .stash_hits     (stash_hits),
    .occupancy      (trk_held),
    .free_count     (trk_free)
  );

  // Retry and credit grant
  shn_rty u_rty (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .rty       (rty_bus),
    .err_events(rty_err_events)
  );

  // Home pipeline and filter
  shn_sf #(
    .SETS(SETS)
  ) u_sf (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .look      (look_bus),
    .busy      (busy_bus),
    .act       (act_bus),
    .snpjob    (snpjob_bus),
    .vic       (vic_bus),
    .mrd       (mrd_bus),
    .fmp        (fmp_bus),
    .err_events (sf_err_events),
    .err_context(sf_err_context),
    .maint      (maint),
    .status     (sf_status)
  );

  // Full-map pool
  shn_fmp #(
    .VECTORS(POOL_VECTORS)
  ) u_fmp (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .fmp       (fmp_bus),
    .err_events(fmp_err_events),
    .held      (pool_held)
  );

  // Snoops and victims
  shn_snp #(
    .TRACKERS(TRACKERS),
    .VICTIMS (VICTIMS)
  ) u_snp (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .snpjob     (snpjob_bus),
    .vic        (vic_bus),
    .snpdone    (snpdone_bus),
    .rspin      (rspin_bus),
    .datin      (datin_bus),
    .stash      (stash_bus),
    .mwr        (vic_write_bus),
    .snp_valid  (snp_out_valid),
    .snp_flit   (snp_flit_struct),
    .snp_crd_rtn(snp_crd_rtn),
    .err_events (snp_err_events)
  );

  // Data buffer
  shn_dbuf #(
    .LINES(TRACKERS)
  ) u_dbuf (
    .clk       (clk),
    .rst_n     (rst_n),
    .datin     (datin_bus),
    .fill      (fill_bus),
    .dbctl     (dbctl_bus),
    .out_rd    (out_read_bus),
    .mem_rd    (mem_read_bus),
    .amo       (amo_bus),
    .err_events(dbuf_err_events)
  );

  // I/O write streams
  shn_io #(
    .TRACKERS(TRACKERS),
    .STREAMS (STREAMS)
  ) u_io (
    .clk       (clk),
    .rst_n     (rst_n),
    .io        (io_bus),
    .datin     (datin_bus),
    .err_events(io_err_events)
  );

  // Atomics
  shn_amo #(
    .TRACKERS(TRACKERS)
  ) u_amo (
    .clk       (clk),
    .rst_n     (rst_n),
    .datin     (datin_bus),
    .amo       (amo_bus),
    .err_events(amo_err_events)
  );

  // Memory master
  shn_mem #(
    .TRACKERS (TRACKERS),
    .VICTIMS  (VICTIMS),
    .READ_IDS (READ_IDS),
    .WRITE_IDS(WRITE_IDS)
  ) u_mem (
    .clk        (clk),
    .rst_n      (rst_n),
    .mrd        (mrd_bus),
    .fill       (fill_bus),
    .trk_wr     (trk_write_bus),
    .vic_wr     (vic_write_bus),
    .mem_rd     (mem_read_bus),
    .datin      (datin_bus),
    .axi_awvalid(mem_awvalid),
    .axi_awready(axi_awready),
    .axi_awid   (axi_awid),
    .axi_awaddr (axi_awaddr),
    .axi_awlen  (axi_awlen),
    .axi_awsize (axi_awsize),
    .axi_awburst(axi_awburst),
    .axi_awcache(axi_awcache),
    .axi_awprot (axi_awprot),
    .axi_wvalid (mem_wvalid),
    .axi_wready (axi_wready),
    .axi_wdata  (axi_wdata),
    .axi_wstrb  (axi_wstrb),
    .axi_wlast  (axi_wlast),
    .axi_bvalid (axi_bvalid),
    .axi_bready (mem_bready),
    .axi_bid    (axi_bid),
    .axi_bresp  (axi_bresp),
    .axi_arvalid(mem_arvalid),
    .axi_arready(axi_arready),
    .axi_arid   (axi_arid),
    .axi_araddr (axi_araddr),
    .axi_arlen  (axi_arlen),
    .axi_arsize (axi_arsize),
    .axi_arburst(axi_arburst),
    .axi_arcache(axi_arcache),
    .axi_arprot (axi_arprot),
    .axi_rvalid (axi_rvalid),
    .axi_rready (mem_rready),
    .axi_rid    (axi_rid),
    .axi_rdata  (axi_rdata),
    .axi_rresp  (axi_rresp),
    .axi_rlast  (axi_rlast),
    .err_events (mem_err_events),
    .err_read_line(mem_err_read_line),
    .err_write_line(mem_err_write_line)
  );

  // Collect the error events
  // The error victim that follows a lost state word is not counted twice, the pool has no code
  // for a corrected vector, and a data buffer error on W data is reported by the data buffer.
  shn_err_collect u_errors (
    .clk                (clk),
    .rst_n              (rst_n),
    .rx_events          (rx_err_events),
    .trk_events         (trk_err_events | {5'b00000, io_err_events[0] || amo_err_events[0], 3'b000}),
    .rty_events         (rty_err_events),
    .sf_events          (sf_err_events[3:0]),
    .fmp_events         (fmp_err_events[1]),
    .snp_events         (snp_err_events),
    .dbuf_events        (dbuf_err_events),
    .mem_events         ({mem_err_events[4:3], mem_err_events[1:0]}),
    .port_request_agent (req_flit_struct.src),
    .port_request_line  (req_flit_struct.addr[PA_W-1:LINE_OFFSET_W]),
    .port_response_agent(rsp_in_flit_struct.src),
    .port_beat_agent    (dat_in_flit_struct.src),
    .request_agent      (req_bus.flit.src),
    .request_line       (req_bus.flit.addr[PA_W-1:LINE_OFFSET_W]),
    .response_agent     (rspin_bus.flit.src),
    .beat_agent         (datin_bus.flit.src),
    .retry_agent        (rty_bus.retry_agent),
    .sf_context         (sf_err_context),
    .memory_read_line   (mem_err_read_line),
    .memory_write_line  (mem_err_write_line),
    .errors             (errors),
    .hits               (error_hits)
  );

  // Gather status and occupancy
  shn_status #(
    .VICTIMS(VICTIMS)
  ) u_status (
    .clk      (clk),
    .rst_n    (rst_n),
    .vic_alloc(vic_bus.alloc),
    .vic_done (vic_bus.done),
    .trk_free (trk_free),
    .trk_held (trk_held),
    .pool_held(pool_held),
    .sf       (sf_status),
    .status   (status)
  );

  // Registers
  shn_csr #(
    .TRACKERS    (TRACKERS),
    .POOL_VECTORS(POOL_VECTORS)
  ) u_csr (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pstrb  (apb_pstrb),
    .apb_pprot  (apb_pprot),
    .apb_pready (apb_pready),
    .apb_prdata (apb_prdata),
    .apb_pslverr(apb_pslverr),
    .irq        (irq),
    .cfg        (cfg),
    .maint      (maint),
    .status     (status),
    .err        (errors),
    .err_hits   (error_hits),
    .stash_hits (stash_hits)
  );

endmodule
