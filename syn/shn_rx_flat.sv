// Ingress with flat ports for layout

module shn_rx_flat
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS = NUM_TRK,
    parameter  int unsigned VICTIMS  = NUM_VIC,
    localparam int unsigned ERR_W    = 6
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // REQ channel
    input logic                  req_valid,
    input logic [REQ_FLIT_W-1:0] req_flit,

    // CRD channel
    output logic               crd_valid,
    output logic [AGENT_W-1:0] crd_agent,

    // RSP in channel
    input  logic                     rsp_in_valid,
    input  logic [RSP_IN_FLIT_W-1:0] rsp_in_flit,
    output logic                     rsp_in_crd_rtn,

    // DAT in channel
    input  logic                     dat_in_valid,
    input  logic [DAT_IN_FLIT_W-1:0] dat_in_flit,
    output logic                     dat_in_crd_rtn,

    // Request to the pipeline input
    output logic      req_out_valid,
    output req_flit_t req_out_flit,
    input  logic      req_out_ready,

    // Inbound response broadcast
    output logic         rspin_valid,
    output rsp_in_flit_t rspin_flit,

    // Inbound data beat broadcast
    output logic         datin_valid,
    output dat_in_flit_t datin_flit,
    input  logic         datin_ready_dbuf,
    input  logic         datin_ready_wbb,

    output logic [ERR_W-1:0] err_events
);

  shn_req_if req_bus ();
  shn_rspin_if rspin_bus ();
  shn_datin_if datin_bus ();

  // Connect the interfaces
  assign req_out_valid        = req_bus.valid;
  assign req_out_flit         = req_bus.flit;
  assign req_bus.ready        = req_out_ready;
  assign rspin_valid          = rspin_bus.valid;
  assign rspin_flit           = rspin_bus.flit;
  assign datin_valid          = datin_bus.valid;
  assign datin_flit           = datin_bus.flit;
  assign datin_bus.ready_dbuf = datin_ready_dbuf;
  assign datin_bus.ready_wbb  = datin_ready_wbb;

  shn_rx #(
      .TRACKERS(TRACKERS),
      .VICTIMS (VICTIMS)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .req_valid(req_valid),
      .req_flit(req_flit),
      .crd_valid(crd_valid),
      .crd_agent(crd_agent),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_flit(rsp_in_flit),
      .rsp_in_crd_rtn(rsp_in_crd_rtn),
      .dat_in_valid(dat_in_valid),
      .dat_in_flit(dat_in_flit),
      .dat_in_crd_rtn(dat_in_crd_rtn),
      .req(req_bus.rx),
      .rspin(rspin_bus.rx),
      .datin(datin_bus.rx),
      .err_events(err_events)
  );

endmodule
