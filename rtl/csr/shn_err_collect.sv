// Error events of the units with what they concern

module shn_err_collect
  import shn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Unit event bits
    input logic [5:0] rx_events,
    input logic [8:0] trk_events,
    input logic [0:0] rty_events,
    input logic [3:0] sf_events,
    input logic [0:0] fmp_events,
    input logic [5:0] snp_events,
    input logic [2:0] dbuf_events,
    input logic [3:0] mem_events,

    // Fields that name the agent or line, one cycle ahead of their events
    input logic [AGENT_W-1:0] port_request_agent,
    input logic [ LINE_W-1:0] port_request_line,
    input logic [AGENT_W-1:0] port_response_agent,
    input logic [AGENT_W-1:0] port_beat_agent,
    input logic [AGENT_W-1:0] request_agent,
    input logic [ LINE_W-1:0] request_line,
    input logic [AGENT_W-1:0] response_agent,
    input logic [AGENT_W-1:0] beat_agent,
    input logic [AGENT_W-1:0] retry_agent,

    // Filter location and memory burst lines, valid with their events
    input err_event_t              sf_context,
    input logic       [LINE_W-1:0] memory_read_line,
    input logic       [LINE_W-1:0] memory_write_line,

    output err_event_t [NUM_ERR_SOURCES-1:0] errors,
    output err_hits_t  [NUM_ERR_SOURCES-1:0] hits
);

  err_event_t port_request_context;
  err_event_t port_response_context;
  err_event_t port_beat_context;
  err_event_t request_context;
  err_event_t response_context;
  err_event_t beat_context;
  err_event_t retry_context;
  err_event_t stash_context;

  // Name an agent and a line
  function automatic err_event_t named(input logic [AGENT_W-1:0] agent,
                                       input logic [LINE_W-1:0] line);
    err_event_t details;
    details       = '0;
    details.agent = agent;
    details.line  = line;
    return details;
  endfunction

  // Delay the naming fields to their events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_request_context  <= '0;
      port_response_context <= '0;
      port_beat_context     <= '0;
      request_context       <= '0;
      response_context      <= '0;
      beat_context          <= '0;
      retry_context         <= '0;
    end else begin
      port_request_context  <= named(port_request_agent, port_request_line);
      port_response_context <= named(port_response_agent, '0);
      port_beat_context     <= named(port_beat_agent, '0);
      request_context       <= named(request_agent, request_line);
      response_context      <= named(response_agent, '0);
      beat_context          <= named(beat_agent, '0);
      retry_context         <= named(retry_agent, request_line);
    end
  end

  // Mark a refused stash field, which names its request
  always_comb begin
    stash_context       = request_context;
    stash_context.stash = 1'b1;
  end

  // Ingress
  shn_err_pick #(
      .EVENTS(6),
      .CODES ({4'd14, 4'd10, 4'd13, 4'd11, 4'd11, 4'd10})
  ) u_rx (
      .events(rx_events),
      .details({
        beat_context,
        port_beat_context,
        port_response_context,
        port_request_context,
        port_request_context,
        port_request_context
      }),
      .event_out(errors[0]),
      .hits(hits[0])
  );

  // Trackers, with the byte-enable errors of I/O writes and atomics
  shn_err_pick #(
      .EVENTS(9),
      .CODES ({4'd10, 4'd10, 4'd11, 4'd11, 4'd13, 4'd14, 4'd13, 4'd11, 4'd12})
  ) u_trk (
      .events(trk_events),
      .details({
        err_event_t'('0),
        err_event_t'('0),
        stash_context,
        err_event_t'('0),
        err_event_t'('0),
        beat_context,
        response_context,
        request_context,
        request_context
      }),
      .event_out(errors[1]),
      .hits(hits[1])
  );

  // Retry engine
  shn_err_pick #(
      .EVENTS(1),
      .CODES (4'd11)
  ) u_rty (
      .events   (rty_events),
      .details  (retry_context),
      .event_out(errors[2]),
      .hits     (hits[2])
  );

  // Filter rows
  shn_err_pick #(
      .EVENTS(4),
      .CODES ({4'd4, 4'd3, 4'd2, 4'd1})
  ) u_sf (
      .events   (sf_events),
      .details  ({4{sf_context}}),
      .event_out(errors[3]),
      .hits     (hits[3])
  );

  // Pool vectors
  shn_err_pick #(
      .EVENTS(1),
      .CODES (4'd5)
  ) u_fmp (
      .events   (fmp_events),
      .details  (err_event_t'('0)),
      .event_out(errors[4]),
      .hits     (hits[4])
  );

  // Snoops and victims
  // Beats that an acknowledgment disowns are named by the answering agent.
  shn_err_pick #(
      .EVENTS(6),
      .CODES ({4'd14, 4'd14, 4'd10, 4'd13, 4'd14, 4'd13})
  ) u_snp (
      .events(snp_events),
      .details({
        response_context,
        response_context,
        err_event_t'('0),
        err_event_t'('0),
        beat_context,
        response_context
      }),
      .event_out(errors[5]),
      .hits(hits[5])
  );

  // Data buffer
  shn_err_pick #(
      .EVENTS(3),
      .CODES ({4'd6, 4'd6, 4'd15})
  ) u_dbuf (
      .events   (dbuf_events),
      .details  ('0),
      .event_out(errors[6]),
      .hits     (hits[6])
  );

  // Memory master
  shn_err_pick #(
      .EVENTS(4),
      .CODES ({4'd9, 4'd9, 4'd8, 4'd7})
  ) u_mem (
      .events(mem_events),
      .details({
        err_event_t'('0),
        err_event_t'('0),
        named('0, memory_write_line),
        named('0, memory_read_line)
      }),
      .event_out(errors[7]),
      .hits(hits[7])
  );

endmodule
