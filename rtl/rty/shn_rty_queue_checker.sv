// Retry queue checker

module shn_rty_queue_checker
  import shn_pkg::*;
#(
    parameter  int unsigned AGENTS    = NUM_AGENTS,
    parameter  int unsigned PENDING_W = 8,
    parameter  int unsigned QUEUES    = 2 * NUM_QOS,
    localparam int unsigned COUNT_W   = $clog2(AGENTS + 1),
    localparam int unsigned POINTER_W = $clog2(AGENTS)
) (
    input logic clk,
    input logic rst_n,
    input logic grant,
    input logic [AGENT_W-1:0] grant_agent,
    input logic grant_qos,
    input logic [AGENTS-1:0][NUM_QOS-1:0][PENDING_W-1:0] pending,
    input logic [AGENTS-1:0][NUM_QOS-1:0] queued,
    input logic [AGENT_W-1:0] queue_entries[QUEUES][AGENTS],
    input logic [QUEUES-1:0][POINTER_W-1:0] queue_read_pointer,
    input logic [QUEUES-1:0][COUNT_W-1:0] queue_count
);

  logic [AGENTS-1:0][NUM_QOS-1:0][1:0] copies;
  logic                                stray;
  logic                                exact;

  // Count a copy, stopping at two
  function automatic logic [1:0] add_copy(input logic [1:0] count);
    return (count == 2'd2) ? 2'd2 : count + 1'b1;
  endfunction

  // Count each agent's places in the queues of a class and in the offer
  always_comb begin
    int unsigned position;
    int unsigned class_index;
    logic [AGENT_W-1:0] agent;
    copies = '0;
    stray  = 1'b0;
    for (int unsigned queue = 0; queue < QUEUES; queue++) begin
      class_index = (queue >= NUM_QOS) ? queue - NUM_QOS : queue;
      for (int unsigned slot = 0; slot < AGENTS; slot++) begin
        position = 32'(queue_read_pointer[queue]) + slot;
        if (position >= AGENTS) begin
          position = position - AGENTS;
        end
        agent = queue_entries[queue][position];
        if (slot < 32'(queue_count[queue])) begin
          if (32'(agent) >= AGENTS) begin
            stray = 1'b1;
          end else begin
            copies[agent][class_index] = add_copy(copies[agent][class_index]);
          end
        end
      end
    end
    if (grant) begin
      if (32'(grant_agent) >= AGENTS) begin
        stray = 1'b1;
      end else begin
        copies[grant_agent][grant_qos] = add_copy(copies[grant_agent][grant_qos]);
      end
    end
  end

  // Expect one place for every agent and class with retries pending
  always_comb begin
    exact = !stray;
    for (int unsigned agent = 0; agent < AGENTS; agent++) begin
      for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
        if (copies[agent][qos] != {1'b0, queued[agent][qos]}
            || queued[agent][qos] != (pending[agent][qos] != '0)) begin
          exact = 1'b0;
        end
      end
    end
  end

  // Keep every waiting agent exactly once in its class
  a_no_agent_lost :
  assert property (@(posedge clk) disable iff (!rst_n) exact)
  else $error("shn_rty lost, duplicated or invented a retried agent");

endmodule

bind shn_rty shn_rty_queue_checker #(
    .AGENTS   (AGENTS),
    .PENDING_W(PENDING_W),
    .QUEUES   (QUEUES)
) u_shn_rty_queue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grant(rty.grant),
    .grant_agent(rty.grant_agent),
    .grant_qos(rty.grant_qos),
    .pending(pending),
    .queued(queued),
    .queue_entries(
    '{
        g_queue[0].u_fifo.entries,
        g_queue[1].u_fifo.entries,
        g_queue[2].u_fifo.entries,
        g_queue[3].u_fifo.entries
    }
    ),
    .queue_read_pointer({
      g_queue[3].u_fifo.read_pointer,
      g_queue[2].u_fifo.read_pointer,
      g_queue[1].u_fifo.read_pointer,
      g_queue[0].u_fifo.read_pointer
    }),
    .queue_count({
      g_queue[3].u_fifo.count,
      g_queue[2].u_fifo.count,
      g_queue[1].u_fifo.count,
      g_queue[0].u_fifo.count
    })
);
