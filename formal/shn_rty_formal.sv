// Retry engine proof harness

module shn_rty_formal
  import shn_pkg::*;
#(
    parameter int unsigned AGENTS = 3
) (
    input logic               clk,
    input logic               rst_n,
    input cfg_t               cfg,
    input logic               retry,
    input logic [AGENT_W-1:0] retry_agent,
    input logic               retry_qos,
    input logic               grant_ready,

    // Full pending counts, which the checker compares with the counts
    output logic [NUM_AGENTS-1:0][NUM_QOS-1:0] full
);

  logic err_events;
  logic started = 1'b0;

  shn_rty_if rty ();

  assign rty.retry       = retry;
  assign rty.retry_agent = retry_agent;
  assign rty.retry_qos   = retry_qos;
  assign rty.grant_ready = grant_ready;
  assign full            = rty.full;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  shn_rty #(
      .AGENTS(AGENTS)
  ) u_rty (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .rty       (rty),
      .err_events(err_events)
  );

endmodule
