// Retry notification and credit grant

interface shn_rty_if;
  import shn_pkg::*;

  logic               retry;
  logic [AGENT_W-1:0] retry_agent;
  logic               retry_qos;
  logic               grant;
  logic [AGENT_W-1:0] grant_agent;
  logic               grant_qos;
  logic               grant_ready;

  // Agents with retries pending per class, and those whose pending count is full
  logic [NUM_AGENTS-1:0][NUM_QOS-1:0] waiting;
  logic [NUM_AGENTS-1:0][NUM_QOS-1:0] full;

  modport trk(output retry, output retry_agent, output retry_qos,
              input grant, input grant_agent, input grant_qos, output grant_ready,
              input waiting, input full);
  modport rty(input retry, input retry_agent, input retry_qos,
              output grant, output grant_agent, output grant_qos, input grant_ready,
              output waiting, output full);
endinterface
