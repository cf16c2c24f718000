// Retry engine with flat ports for layout

module shn_rty_flat
  import shn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Retry notification and credit grant
    input  logic                               retry,
    input  logic [   AGENT_W-1:0]              retry_agent,
    input  logic                               retry_qos,
    output logic                               grant,
    output logic [   AGENT_W-1:0]              grant_agent,
    output logic                               grant_qos,
    input  logic                               grant_ready,
    output logic [NUM_AGENTS-1:0][NUM_QOS-1:0] waiting,
    output logic [NUM_AGENTS-1:0][NUM_QOS-1:0] full,

    output logic err_events
);

  shn_rty_if rty_bus ();

  // Connect the interface
  assign rty_bus.retry       = retry;
  assign rty_bus.retry_agent = retry_agent;
  assign rty_bus.retry_qos   = retry_qos;
  assign rty_bus.grant_ready = grant_ready;
  assign grant               = rty_bus.grant;
  assign grant_agent         = rty_bus.grant_agent;
  assign grant_qos           = rty_bus.grant_qos;
  assign waiting             = rty_bus.waiting;
  assign full                = rty_bus.full;

  shn_rty u_rty (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .rty(rty_bus.rty),
      .err_events(err_events)
  );

endmodule
