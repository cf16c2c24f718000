// Testbench command and result bookkeeping

package shn_tb_pkg;
  import shn_pkg::*;

  localparam int unsigned LINE_BITS = LINE_BYTES * 8;

  // Command as sent to an agent
  typedef struct packed {
    logic [3:0]      op;
    logic [PA_W-1:0] addr;
    logic [63:0]     data;
    logic [63:0]     aux;
    logic [7:0]      param;
    logic [5:0]      stash;
    logic [31:0]     tag;
  } request_t;

  typedef struct packed {
    logic                 ok;
    logic [LINE_BITS-1:0] data;
  } reply_t;

  // Commands waiting for their agents and results waiting for their callers. The testbench keeps
  // one object, so that the code of every call is generated once instead of at each call site.
  class shn_request_table;
    request_t    waiting[NUM_AGENTS][$];
    reply_t      replies[int unsigned];
    int unsigned next_tag;

    function new();
      next_tag = 1;
    endfunction

    // Queue a command and return its tag
    function int unsigned post(input int agent, input logic [3:0] op, input logic [PA_W-1:0] addr,
                               input logic [63:0] data, input logic [63:0] aux,
                               input logic [7:0] param, input logic [5:0] stash = '0);
      int unsigned tag;
      tag = next_tag++;
      waiting[agent].push_back('{op: op, addr: addr, data: data, aux: aux, param: param, stash: stash,
                                 tag: tag});
      return tag;
    endfunction

    function bit pending(input int agent);
      return waiting[agent].size() != 0;
    endfunction

    function request_t next(input int agent);
      return waiting[agent].pop_front();
    endfunction

    function bit any_pending();
      for (int agent = 0; agent < NUM_AGENTS; agent++) begin
        if (waiting[agent].size() != 0) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void finish(input int unsigned tag, input logic ok, input logic [LINE_BITS-1:0] data);
      replies[tag] = '{ok: ok, data: data};
    endfunction

    function bit done(input int unsigned tag);
      return replies.exists(tag);
    endfunction

    // Hand the result to its caller and forget it
    function void take(input int unsigned tag, output logic ok, output logic [LINE_BITS-1:0] data);
      ok   = replies[tag].ok;
      data = replies[tag].data;
      replies.delete(tag);
    endfunction
  endclass

endpackage
