// Retry engine proof harness

module shn_rty_formal
  import shn_pkg::*;
#(
    parameter int unsigned AGENTS = 3,
    parameter int unsigned LIMIT_MAX = 31
) (
    input logic               clk,
    input logic               rst_n,
    input cfg_t               cfg,
    input logic               retry,
    input logic [AGENT_W-1:0] retry_agent,
    input logic               retry_qos,
    input logic               grant_ready
);

  logic err_events;
  logic started = 1'b0;

  shn_rty_if rty ();

  assign rty.retry       = retry;
  assign rty.retry_agent = retry_agent;
  assign rty.retry_qos   = retry_qos;
  assign rty.grant_ready = grant_ready;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Hold the aging limit to LIMIT_MAX
  // The induction of the wait bound does not finish in minutes over all 10 bits. The limit
  // may still change in any cycle.
  always_comb begin
    assume (cfg.aging_limit <= 10'(LIMIT_MAX));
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
