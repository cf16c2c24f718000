// Testbench invariant checker

module shn_tb_checker
  import shn_pkg::*;
#(
    parameter int unsigned COPIES = 12,
    parameter int unsigned SLOTS = 8,
    parameter int unsigned LATENCY_LIMIT = 2000,
    parameter int unsigned EVICT_FIRST = COPIES
) (
    input logic clk,
    input logic rst_n,

    // Copies held by the caching agents
    input logic [NUM_CA-1:0][COPIES-1:0]             copy_valid,
    input logic [NUM_CA-1:0][COPIES-1:0][LINE_W-1:0] copy_line,
    input logic [NUM_CA-1:0][COPIES-1:0][       2:0] copy_state,

    // Outstanding requests of every agent
    input logic [NUM_AGENTS-1:0][SLOTS-1:0]       slot_busy,
    input logic [NUM_AGENTS-1:0][SLOTS-1:0][31:0] slot_sequence,

    // Request flits as the home takes them
    input logic      req_valid,
    input req_flit_t req_flit,

    // Answers as the home sends them
    input rsp_out_flit_t rsp_out_flit,

    // Home outputs that must stay low in reset
    input logic crd_valid,
    input logic rsp_in_crd_rtn,
    input logic dat_in_crd_rtn,
    input logic snp_valid,
    input logic rsp_out_valid,
    input logic dat_out_valid,
    input logic axi_arvalid,
    input logic axi_awvalid,
    input logic axi_wvalid,
    input logic axi_rready,
    input logic axi_bready,
    input logic apb_pready,
    input logic strict_reset,

    output logic [31:0] error_count,
    output logic [31:0] worst_latency
);

  // Cache states as exported by the agents
  localparam logic [2:0] CS_S = 3'd1;
  localparam logic [2:0] CS_E = 3'd2;
  localparam logic [2:0] CS_M = 3'd3;
  localparam logic [2:0] CS_O = 3'd4;

  int unsigned        errors;
  int unsigned        worst;
  int unsigned        age     [NUM_AGENTS][SLOTS];
  logic        [31:0] last_seq[NUM_AGENTS][SLOTS];
  logic               reported[NUM_AGENTS][SLOTS];
  logic               sent    [NUM_AGENTS][SLOTS];
  logic               evict_completed[NUM_CA][COPIES];
  logic        [31:0] evict_sequence[NUM_CA][COPIES];

  // Agents whose latency a test leaves unbounded, and their worst latency
  logic               latency_free[NUM_AGENTS];
  int unsigned        worst_free;

  assign error_count   = errors;
  assign worst_latency = worst;

  initial begin
    errors = 0;
    worst  = 0;
    worst_free = 0;
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      latency_free[agent] = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        age[agent][slot] = 0;
        last_seq[agent][slot] = '0;
        reported[agent][slot] = 1'b0;
        sent[agent][slot] = 1'b0;
      end
    end
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t checker: %s", $time, message);
  endfunction

  // Note evictions that the home has completed
  // An eviction buffer answers snoops until its RSPO_COMP reaches the CA, which may come after a later
  // grant to another CA, so it stops counting as a holder once the home has sent that RSPO_COMP.
  always @(posedge clk) begin
    for (int ca = 0; ca < NUM_CA; ca++) begin
      for (int copy = EVICT_FIRST; copy < COPIES; copy++) begin
        // Clear the mark when the buffer's slot starts a new eviction
        if (!rst_n || !copy_valid[ca][copy] || slot_sequence[ca][copy-EVICT_FIRST] != evict_sequence[ca][copy]) begin
          evict_completed[ca][copy] = 1'b0;
          evict_sequence[ca][copy] = slot_sequence[ca][copy-EVICT_FIRST];
        end else if (rsp_out_valid && rsp_out_flit.opcode == RSPO_COMP && int'(rsp_out_flit.dst) == ca
                     && int'(rsp_out_flit.txn) == copy - EVICT_FIRST) begin
          evict_completed[ca][copy] = 1'b1;
        end
      end
    end
  end

  // Check single writer and single owner on every line, every cycle
  always @(negedge clk) begin
    int unsigned exclusive[logic [LINE_W-1:0]];
    int unsigned owned    [logic [LINE_W-1:0]];
    int unsigned holders  [logic [LINE_W-1:0]];
    exclusive.delete();
    owned.delete();
    holders.delete();
    if (rst_n) begin
      for (int ca = 0; ca < NUM_CA; ca++) begin
        for (int copy = 0; copy < COPIES; copy++) begin
          if (copy_valid[ca][copy] && !(copy >= EVICT_FIRST && evict_completed[ca][copy])) begin
            logic [LINE_W-1:0] line;
            line = copy_line[ca][copy];
            if (!holders.exists(line)) begin
              holders[line] = 0;
              exclusive[line] = 0;
              owned[line] = 0;
            end
            holders[line]++;
            if (copy_state[ca][copy] == CS_M || copy_state[ca][copy] == CS_E) exclusive[line]++;
            if (copy_state[ca][copy] == CS_O) owned[line]++;
          end
        end
      end
      foreach (holders[line]) begin
        if (exclusive[line] > 1)
          fail($sformatf("line %h held in M or E by %0d CAs", line, exclusive[line]));
        else if (exclusive[line] == 1 && holders[line] > 1)
          fail($sformatf("line %h held in M or E with %0d other copies", line, holders[line] - 1));
        if (owned[line] > 1) fail($sformatf("line %h held in O by %0d CAs", line, owned[line]));
      end
    end
  end

  // Bound every request's latency
  // Latency counts from the first REQ flit of a transaction at the home, so the wait for a request
  // credit inside the agent is left out, as the coherent-sharing figure measures it.
  always @(posedge clk) begin
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!rst_n || !slot_busy[agent][slot] || slot_sequence[agent][slot] != last_seq[agent][slot]) begin
          age[agent][slot] = 0;
          reported[agent][slot] = 1'b0;
          sent[agent][slot] = 1'b0;
          last_seq[agent][slot] = slot_sequence[agent][slot];
        end
        if (rst_n && req_valid && int'(req_flit.src) == agent && int'(req_flit.txn) == slot
            && slot_busy[agent][slot]) begin
          sent[agent][slot] = 1'b1;
        end
        if (sent[agent][slot]) begin
          age[agent][slot]++;
          if (age[agent][slot] > worst) worst = age[agent][slot];
          if (latency_free[agent] && age[agent][slot] > worst_free) worst_free = age[agent][slot];
          if (age[agent][slot] > LATENCY_LIMIT && !reported[agent][slot] && !latency_free[agent]) begin
            reported[agent][slot] = 1'b1;
            fail(
                $sformatf(
                "agent %0d txn %0d outstanding for more than %0d cycles", agent, slot, LATENCY_LIMIT
                ));
          end
        end
      end
    end
  end

  // Home silent while in reset, the first reset cycle reported on its own
  logic home_active;
  logic reset_seen;

  assign home_active = crd_valid || rsp_in_crd_rtn || dat_in_crd_rtn || snp_valid || rsp_out_valid ||
      dat_out_valid || axi_arvalid || axi_awvalid || axi_wvalid || axi_rready || axi_bready || apb_pready;

  initial reset_seen = 1'b0;

  always @(posedge clk) reset_seen <= !rst_n;

  property silent_in_reset;
    @(posedge clk) !rst_n |-> !home_active;
  endproperty

  // The first cycle of reset counts only where the test asks; reset_mid_traffic does
  assert_silent_in_reset :
  assert property (silent_in_reset)
  else if (reset_seen || strict_reset) begin
    fail(
        reset_seen ? "home output active while rst_n is low (reset held)" :
             "home output active while rst_n is low (first cycle of reset)");
  end else begin
    $display("WARNING %0t checker: home output active in the first cycle of reset", $time);
  end

endmodule
