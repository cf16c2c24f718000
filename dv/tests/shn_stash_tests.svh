// Cache stashing tests

// Stash registers
localparam int unsigned STASH_COUNTS = 4;
localparam int unsigned STASH_CLEAR_BIT = 31;
localparam int unsigned ERR_LOG_STASH_BIT = 27;
localparam int unsigned ERR_SOURCE_TRACKER = 1;

// The counts follow an outcome within four cycles; reads wait a little longer
localparam int unsigned STASH_COUNT_SETTLE = 8;

// Waits and delays, in cycles
localparam int unsigned STASH_WAIT_LIMIT = 4000;
localparam int unsigned STASH_SLOW_FILL = 700;
localparam int unsigned STASH_SLOW_ANSWER = 300;

// Sets of each test, clear of the sets other tests use
localparam int unsigned STASH_S1_SET = 1900;
localparam int unsigned STASH_S2_SET = 1910;
localparam int unsigned STASH_S3_SET = 1920;
localparam int unsigned STASH_S4_SET = 1930;
localparam int unsigned STASH_S5_SET = 1940;
localparam int unsigned STASH_S6_SET = 1870;
localparam int unsigned STASH_S7_SET = 1880;
localparam int unsigned STASH_S8_SET = 1890;
localparam int unsigned STASH_OUTCOME_SET = 1950;
localparam int unsigned STASH_CASE_SET = 1970;
localparam int unsigned STASH_MANY_SET = 1600;

// Byte masks of one doubleword
localparam logic [63:0] STASH_WORD0_MASK = 64'h0000_0000_0000_00ff;
localparam logic [63:0] STASH_WORD2_MASK = 64'h0000_0000_00ff_0000;
localparam logic [63:0] STASH_WORD3_MASK = 64'h0000_0000_ff00_0000;

typedef enum int {
  OUTCOME_TAKE,
  OUTCOME_DECLINE,
  OUTCOME_DROP,
  OUTCOME_CANCEL
} stash_expect_e;

// ---------------------------------------------------------------------------
// Port records

typedef struct packed {
  longint unsigned cycle;
  req_flit_t       flit;
} stash_request_t;

typedef struct packed {
  longint unsigned cycle;
  snp_flit_t       flit;
} stash_snoop_t;

typedef struct packed {
  longint unsigned cycle;
  rsp_in_flit_t    flit;
} stash_answer_t;

typedef struct packed {
  longint unsigned cycle;
  rsp_out_flit_t   flit;
} stash_response_t;

typedef struct packed {
  longint unsigned cycle;
  dat_out_flit_t   flit;
} stash_beat_t;

typedef struct packed {
  longint unsigned   cycle;
  logic [LINE_W-1:0] line;
} stash_memory_t;

stash_request_t  stash_requests [$];
stash_snoop_t    stash_snoops   [$];
stash_answer_t   stash_answers  [$];
stash_response_t stash_responses[$];
stash_beat_t     stash_beats    [$];
stash_memory_t   stash_reads    [$];
stash_memory_t   stash_writes   [$];
stash_memory_t   stash_write_ends[$];
logic [LINE_W-1:0] stash_write_line_of_id[AXI_WRITE_IDS];
logic            stash_log_on;

initial stash_log_on = 1'b1;

// Record the home's ports
always @(posedge clk) begin
  if (rst_n && stash_log_on) begin
    if (req_valid) stash_requests.push_back('{cycle: cycle, flit: req_flit});
    if (snp_valid) stash_snoops.push_back('{cycle: cycle, flit: snp_flit});
    if (rsp_in_valid) stash_answers.push_back('{cycle: cycle, flit: rsp_in_flit});
    if (rsp_out_valid) stash_responses.push_back('{cycle: cycle, flit: rsp_out_flit});
    if (dat_out_valid) stash_beats.push_back('{cycle: cycle, flit: dat_out_flit});
    if (axi_arvalid && axi_arready) begin
      stash_reads.push_back('{cycle: cycle, line: axi_araddr[PA_W-1:LINE_OFFSET_W]});
    end
    if (axi_awvalid && axi_awready) begin
      stash_write_line_of_id[axi_awid] = axi_awaddr[PA_W-1:LINE_OFFSET_W];
      stash_writes.push_back('{cycle: cycle, line: axi_awaddr[PA_W-1:LINE_OFFSET_W]});
    end
    if (axi_bvalid && axi_bready) begin
      stash_write_ends.push_back('{cycle: cycle, line: stash_write_line_of_id[axi_bid]});
    end
  end
end

function automatic void stash_clear_logs();
  stash_requests.delete();
  stash_snoops.delete();
  stash_answers.delete();
  stash_responses.delete();
  stash_beats.delete();
  stash_reads.delete();
  stash_writes.delete();
  stash_write_ends.delete();
endfunction

// ---------------------------------------------------------------------------
// Record queries; every cycle bound is inclusive and -1 means not found

// Tracker and admission cycle of an agent's latest write of a line
function automatic int stash_write_htid(input int io, input logic [LINE_W-1:0] line, output longint admitted);
  int found;
  found = -1;
  admitted = -1;
  for (int index = stash_requests.size() - 1; index >= 0; index--) begin
    if (stash_requests[index].flit.src == AGENT_W'(io) &&
        stash_requests[index].flit.opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL} &&
        stash_requests[index].flit.addr[PA_W-1:LINE_OFFSET_W] == line) begin
      found = index;
      break;
    end
  end
  if (found < 0) return -1;

  // The grant is sent at admission
  foreach (stash_responses[index]) begin
    if (stash_responses[index].cycle > stash_requests[found].cycle &&
        stash_responses[index].flit.opcode == RSPO_DBUF_GRANT && stash_responses[index].flit.dst == AGENT_W'(io) &&
        stash_responses[index].flit.txn == stash_requests[found].flit.txn) begin
      admitted = longint'(stash_responses[index].cycle);
      return int'(stash_responses[index].flit.htid);
    end
  end
  return -1;
endfunction

// First response of one kind to an agent for a tracker, from a cycle on
function automatic longint stash_response_cycle(input rsp_out_op_e op, input int dst, input int htid,
                                                input longint from);
  foreach (stash_responses[index]) begin
    if (longint'(stash_responses[index].cycle) >= from && stash_responses[index].flit.opcode == op &&
        stash_responses[index].flit.dst == AGENT_W'(dst) && int'(stash_responses[index].flit.htid) == htid) begin
      return longint'(stash_responses[index].cycle);
    end
  end
  return -1;
endfunction

function automatic logic stash_response_err(input rsp_out_op_e op, input int dst, input int htid, input longint from);
  foreach (stash_responses[index]) begin
    if (longint'(stash_responses[index].cycle) >= from && stash_responses[index].flit.opcode == op &&
        stash_responses[index].flit.dst == AGENT_W'(dst) && int'(stash_responses[index].flit.htid) == htid) begin
      return stash_responses[index].flit.err;
    end
  end
  return 1'b0;
endfunction

// SNP_STASH offers of a line in a window
function automatic int stash_offer_count(input logic [LINE_W-1:0] line, input longint from, input longint through);
  int count;
  count = 0;
  foreach (stash_snoops[index]) begin
    if (stash_snoops[index].flit.opcode == SNP_STASH && stash_snoops[index].flit.line == line &&
        longint'(stash_snoops[index].cycle) >= from && longint'(stash_snoops[index].cycle) <= through) begin
      count++;
    end
  end
  return count;
endfunction

function automatic longint stash_offer_cycle(input logic [LINE_W-1:0] line, input longint from);
  foreach (stash_snoops[index]) begin
    if (stash_snoops[index].flit.opcode == SNP_STASH && stash_snoops[index].flit.line == line &&
        longint'(stash_snoops[index].cycle) >= from) begin
      return longint'(stash_snoops[index].cycle);
    end
  end
  return -1;
endfunction

// Snoops of one kind to one CA for a line in a window
function automatic int stash_snoop_count(input snp_op_e op, input int dst, input logic [LINE_W-1:0] line,
                                         input longint from, input longint through);
  int count;
  count = 0;
  foreach (stash_snoops[index]) begin
    if (stash_snoops[index].flit.opcode == op && stash_snoops[index].flit.dst == AGENT_W'(dst) &&
        stash_snoops[index].flit.line == line && longint'(stash_snoops[index].cycle) >= from &&
        longint'(stash_snoops[index].cycle) <= through) begin
      count++;
    end
  end
  return count;
endfunction

function automatic longint stash_snoop_cycle(input snp_op_e op, input int dst, input logic [LINE_W-1:0] line,
                                             input longint from);
  foreach (stash_snoops[index]) begin
    if (stash_snoops[index].flit.opcode == op && stash_snoops[index].flit.dst == AGENT_W'(dst) &&
        stash_snoops[index].flit.line == line && longint'(stash_snoops[index].cycle) >= from) begin
      return longint'(stash_snoops[index].cycle);
    end
  end
  return -1;
endfunction

// Victim snoops (htid 128 to 143) of a line in a window
function automatic int stash_victim_count(input logic [LINE_W-1:0] line, input longint from, input longint through);
  int count;
  count = 0;
  foreach (stash_snoops[index]) begin
    if (stash_snoops[index].flit.htid >= HTID_W'(NUM_TRK) && stash_snoops[index].flit.line == line &&
        longint'(stash_snoops[index].cycle) >= from && longint'(stash_snoops[index].cycle) <= through) begin
      count++;
    end
  end
  return count;
endfunction

// First answer of an agent for a tracker with one of two opcodes, from a cycle on
function automatic longint stash_answer_cycle(input int src, input int htid, input rsp_in_op_e op,
                                              input rsp_in_op_e other, input longint from, output rsp_in_flit_t flit);
  flit = '0;
  foreach (stash_answers[index]) begin
    if (longint'(stash_answers[index].cycle) >= from && stash_answers[index].flit.src == AGENT_W'(src) &&
        int'(stash_answers[index].flit.htid) == htid &&
        (stash_answers[index].flit.opcode == op || stash_answers[index].flit.opcode == other)) begin
      flit = stash_answers[index].flit;
      return longint'(stash_answers[index].cycle);
    end
  end
  return -1;
endfunction

// DAT_OUT beats to an agent for a tracker in a window
function automatic int stash_beat_count(input int dst, input int htid, input longint from, input longint through);
  int count;
  count = 0;
  foreach (stash_beats[index]) begin
    if (stash_beats[index].flit.dst == AGENT_W'(dst) && int'(stash_beats[index].flit.htid) == htid &&
        longint'(stash_beats[index].cycle) >= from && longint'(stash_beats[index].cycle) <= through) begin
      count++;
    end
  end
  return count;
endfunction

// DAT_OUT beats to an agent with one txn in a window
function automatic int stash_txn_beat_count(input int dst, input logic [TXN_W-1:0] txn, input longint from,
                                            input longint through);
  int count;
  count = 0;
  foreach (stash_beats[index]) begin
    if (stash_beats[index].flit.dst == AGENT_W'(dst) && stash_beats[index].flit.txn == txn &&
        longint'(stash_beats[index].cycle) >= from && longint'(stash_beats[index].cycle) <= through) begin
      count++;
    end
  end
  return count;
endfunction

function automatic longint stash_first_beat_cycle(input int dst, input longint from);
  foreach (stash_beats[index]) begin
    if (stash_beats[index].flit.dst == AGENT_W'(dst) && longint'(stash_beats[index].cycle) >= from) begin
      return longint'(stash_beats[index].cycle);
    end
  end
  return -1;
endfunction

// AXI reads, writes and write responses of a line in a window
function automatic int stash_memory_count(input stash_memory_t records[$], input logic [LINE_W-1:0] line,
                                          input longint from, input longint through);
  int count;
  count = 0;
  foreach (records[index]) begin
    if (records[index].line == line && longint'(records[index].cycle) >= from &&
        longint'(records[index].cycle) <= through) begin
      count++;
    end
  end
  return count;
endfunction

function automatic longint stash_memory_cycle(input stash_memory_t records[$], input logic [LINE_W-1:0] line,
                                              input longint from);
  foreach (records[index]) begin
    if (records[index].line == line && longint'(records[index].cycle) >= from) begin
      return longint'(records[index].cycle);
    end
  end
  return -1;
endfunction

// REQ flit of an agent for a line with one opcode, from a cycle on
function automatic longint stash_request_cycle(input int src, input req_op_e op, input logic [LINE_W-1:0] line,
                                               input longint from);
  foreach (stash_requests[index]) begin
    if (stash_requests[index].flit.src == AGENT_W'(src) && stash_requests[index].flit.opcode == op &&
        stash_requests[index].flit.addr[PA_W-1:LINE_OFFSET_W] == line &&
        longint'(stash_requests[index].cycle) >= from) begin
      return longint'(stash_requests[index].cycle);
    end
  end
  return -1;
endfunction

// ---------------------------------------------------------------------------
// Registers

logic [APB_DATA_W-1:0] stash_counts_before[STASH_COUNTS];
logic [3:0] stash_enable_shadow;

initial stash_enable_shadow = '0;

function automatic string stash_count_name(input int unsigned index);
  case (index)
    0: return "STASH_TAKEN";
    1: return "STASH_DECLINED";
    2: return "STASH_DROPPED";
    default: return "STASH_CANCELLED";
  endcase
endfunction

task automatic stash_enable(input logic [3:0] parts);
  stash_enable_shadow = parts;
  reg_write(REG_STASH_CTRL, APB_DATA_W'(parts));
endtask

task automatic stash_snapshot_counts();
  repeat (STASH_COUNT_SETTLE) @(posedge clk);
  for (int index = 0; index < STASH_COUNTS; index++) begin
    reg_read(REG_STASH_TAKEN + APB_ADDR_W'(4 * index), stash_counts_before[index]);
  end
endtask

// Check the growth of the four counts since the snapshot
task automatic stash_expect_counts(input string what, input int unsigned taken, input int unsigned declined,
                                   input int unsigned dropped, input int unsigned cancelled);
  int unsigned expected[STASH_COUNTS];
  logic [APB_DATA_W-1:0] value;
  expected = '{taken, declined, dropped, cancelled};
  repeat (STASH_COUNT_SETTLE) @(posedge clk);
  for (int index = 0; index < STASH_COUNTS; index++) begin
    reg_read(REG_STASH_TAKEN + APB_ADDR_W'(4 * index), value);
    if (value - stash_counts_before[index] != expected[index]) begin
      test_error($sformatf("%s: %s grew by %0d, expected %0d", what, stash_count_name(index),
                           value - stash_counts_before[index], expected[index]));
    end
  end
  $display("INFO %s: stash counts grew by %0d taken, %0d declined, %0d dropped, %0d cancelled", what, taken, declined,
           dropped, cancelled);
endtask

// ---------------------------------------------------------------------------
// Stimulus helpers

// Line written by the I/O model: word n is the command data plus n
function automatic logic [LINE_BITS-1:0] stash_io_line(input logic [63:0] value);
  logic [LINE_BITS-1:0] data;
  for (int word = 0; word < 8; word++) data[word*64+:64] = value + 64'(word);
  return data;
endfunction

// Line expected after an I/O write over the line as it stands
function automatic logic [LINE_BITS-1:0] stash_after_write(input logic [LINE_W-1:0] line, input logic [63:0] value,
                                                           input logic [63:0] mask);
  return shn_sb_pkg::merge_bytes(shn_sb_pkg::sb_expected(line), mask, stash_io_line(value));
endfunction

// Data of a line in a CA's cache, read by a hit that the scoreboard also checks
task automatic stash_expect_line(input string what, input int agent, input logic [LINE_W-1:0] line,
                                 input logic [2:0] state, input logic [LINE_BITS-1:0] expected);
  logic [LINE_BITS-1:0] data;
  logic [2:0] seen;
  seen = ca_state(agent, line);
  if (seen != state) begin
    test_error($sformatf("%s: ca%0d holds line %h in %s, expected %s", what, agent, line, state_text(seen),
                         state_text(state)));
    return;
  end
  if (state == 3'd0) return;
  ca_read(agent, addr_of(line, 0), data);
  if (data != expected) test_error($sformatf("%s: ca%0d line %h reads %h, expected %h", what, agent, line, data,
                                             expected));
endtask

// Hold one memory read of a line for longer than the model's latency
task automatic stash_slow_read(input logic [LINE_W-1:0] line, input int unsigned extra);
  for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
    @(negedge clk);
    foreach (u_mem.reads[index]) begin
      if (u_mem.reads[index].addr[PA_W-1:LINE_OFFSET_W] == line) begin
        u_mem.reads[index].due = u_mem.cycle + extra;
        $display("INFO memory read of line %h held through cycle %0d", line, u_mem.reads[index].due);
        return;
      end
    end
  end
  test_error($sformatf("no memory read of line %h to slow down", line));
endtask

// Wait through an agent has received a number of responses of one kind since the logs were cleared
task automatic stash_wait_responses(input rsp_out_op_e op, input int dst, input int count);
  for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
    int seen;
    seen = 0;
    foreach (stash_responses[index]) begin
      if (stash_responses[index].flit.opcode == op && stash_responses[index].flit.dst == AGENT_W'(dst)) seen++;
    end
    if (seen >= count) return;
    @(posedge clk);
  end
  test_error($sformatf("agent %0d did not get %0d %s within %0d cycles", dst, count, op.name(), STASH_WAIT_LIMIT));
endtask

// Wait for a SNP_STASH of a line on the port
task automatic stash_wait_offer(input logic [LINE_W-1:0] line, output longint at);
  at = -1;
  for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
    at = stash_offer_cycle(line, 0);
    if (at >= 0) return;
    @(posedge clk);
  end
  test_error($sformatf("no SNP_STASH of line %h within %0d cycles", line, STASH_WAIT_LIMIT));
endtask

// Wait for the admission of an agent's write of a line
task automatic stash_wait_admitted(input int io, input logic [LINE_W-1:0] line, output int htid);
  longint admitted;
  htid = -1;
  for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
    htid = stash_write_htid(io, line, admitted);
    if (htid >= 0) return;
    @(posedge clk);
  end
  test_error($sformatf("write of line %h by agent %0d not admitted within %0d cycles", line, io, STASH_WAIT_LIMIT));
endtask

// Send an agent's next REQ flit of a line with its stash fields changed on its way through the fabric
// A flit waits in the fabric for at least one cycle, so the change is made between clock edges.
task automatic stash_mark_request(input int agent, input req_op_e op, input logic [LINE_W-1:0] line,
                                  input logic stash, input int target);
  for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
    @(negedge clk);
    foreach (u_fabric.req_queue[agent][index]) begin
      if (u_fabric.req_queue[agent][index].flit.opcode == op &&
          u_fabric.req_queue[agent][index].flit.addr[PA_W-1:LINE_OFFSET_W] == line &&
          u_fabric.req_queue[agent][index].flit.allow_retry) begin
        u_fabric.req_queue[agent][index].flit.stash = stash;
        u_fabric.req_queue[agent][index].flit.stash_target = AGENT_W'(target);
        $display("INFO %s of agent %0d for line %h sent with stash %0d, target %0d", op.name(), agent, line, stash,
                 target);
        return;
      end
    end
  end
  test_error($sformatf("no %s of agent %0d for line %h to mark", op.name(), agent, line));
endtask

// Check the code and set of the logged filter error; the line of a lost tag word is not known here
task automatic stash_expect_filter_log(input string what, input int unsigned code, input int unsigned set);
  logic [APB_DATA_W-1:0] info;
  reg_read(REG_ERR_LOG_INFO, info);
  $display("INFO %s: ERR_LOG_INFO %h", what, info);
  if (!info[ERR_LOG_VALID_BIT] || info[3:0] != 4'(code) || info[23:13] != 11'(set) || info[ERR_LOG_STASH_BIT]) begin
    test_error($sformatf("%s: error log %h, expected code %0d in set %0d without STASH", what, info, code, set));
  end
endtask

// ---------------------------------------------------------------------------
// Stash agents

// Choose how a CA answers SNP_STASH
task automatic stash_policy(input int ca, input int policy);
  ca_stash_mode[ca] = policy;
endtask

// One I/O write naming a stash target
task automatic stash_io_write(input int io, input logic [LINE_W-1:0] line, input logic [63:0] value,
                              input logic [63:0] mask, input int stream, input logic partial, input int target);
  io_write_stash(io, addr_of(line, 0), value, mask, stream, partial, target);
endtask

// A full stashing write of agent 17 armed for the first cycle after reset
// The I/O model arms only a read once for that cycle, so the armed request is turned into a write
// in the model before reset ends. The model keeps the write data of every command.
task automatic stash_io_write_after_reset(input logic [LINE_W-1:0] line, input logic [63:0] value, input int stream,
                                          input int target, output logic ok);
  logic [LINE_BITS-1:0] data;
  fork
    requests_run_stash(NUM_CA + 1, CMD_IO_READ_AFTER_RESET, addr_of(line, 0), value, '1, 8'(stream), target, ok,
                       data);
    begin
      int slot;
      while (!g_io[1].u_agent.armed_valid) @(negedge clk);
      slot = int'(g_io[1].u_agent.armed_flit.txn);
      g_io[1].u_agent.armed_flit.opcode = REQ_WR_FULL;
      g_io[1].u_agent.armed_flit.stream = STREAM_W'(stream);
      g_io[1].u_agent.slot_request[slot].opcode = REQ_WR_FULL;
      g_io[1].u_agent.slot_request[slot].stream = STREAM_W'(stream);
      $display("INFO write of line %h armed for the first cycle after reset with txn %0d", line, slot);
    end
  join
endtask

// ---------------------------------------------------------------------------
// Outcome of one stashing write, from its port messages

task automatic stash_check_outcome(input string what, input int io, input logic [LINE_W-1:0] line,
                                   input int target, input stash_expect_e outcome,
                                   input logic [LINE_BITS-1:0] expected, input logic [LINE_BITS-1:0] memory_before,
                                   input logic expect_err);
  int htid;
  longint admitted;
  longint order_at;
  longint comp_at;
  longint offer_at;
  longint answer_at;
  longint ack_at;
  longint end_at;
  int beats;
  int writes;
  int later_writes;
  rsp_in_flit_t answer;
  rsp_in_flit_t ack;
  logic [1:0] halves;
  htid = stash_write_htid(io, line, admitted);
  if (htid < 0) begin
    test_error($sformatf("%s: write of line %h by agent %0d was not admitted", what, line, io));
    return;
  end
  order_at = stash_response_cycle(RSPO_ORDER_ACK, io, htid, admitted);
  comp_at  = stash_response_cycle(RSPO_WRITE_COMP, io, htid, admitted);
  if (order_at < 0 || comp_at < 0) begin
    test_error($sformatf("%s: write of line %h has order ack at %0d and completion at %0d", what, line, order_at,
                         comp_at));
    return;
  end
  if (stash_response_err(RSPO_WRITE_COMP, io, htid, admitted) != expect_err) begin
    test_error($sformatf("%s: RSPO_WRITE_COMP err is %0d, expected %0d", what, !expect_err, expect_err));
  end

  // One offer after the order ack for a stash that is not dropped, none for a drop
  offer_at = -1;
  foreach (stash_snoops[index]) begin
    if (stash_snoops[index].flit.opcode == SNP_STASH && stash_snoops[index].flit.line == line &&
        longint'(stash_snoops[index].cycle) >= admitted && longint'(stash_snoops[index].cycle) <= comp_at) begin
      if (offer_at < 0) offer_at = longint'(stash_snoops[index].cycle);
      if (stash_snoops[index].flit.dst != AGENT_W'(target) || int'(stash_snoops[index].flit.htid) != htid ||
          stash_snoops[index].flit.fwd_agent != '0 || stash_snoops[index].flit.fwd_txn != '0) begin
        test_error($sformatf("%s: SNP_STASH of line %h to ca%0d htid %0d fwd %0d/%0d, expected ca%0d htid %0d", what,
                             line, stash_snoops[index].flit.dst, stash_snoops[index].flit.htid,
                             stash_snoops[index].flit.fwd_agent, stash_snoops[index].flit.fwd_txn, target, htid));
      end
    end
  end
  if (outcome == OUTCOME_DROP) begin
    if (offer_at >= 0) test_error($sformatf("%s: dropped stash of line %h was offered at %0d", what, line, offer_at));
  end else if (offer_at < 0) begin
    test_error($sformatf("%s: no SNP_STASH of line %h to ca%0d", what, line, target));
    return;
  end else begin
    if (stash_offer_count(line, admitted, comp_at) != 1) begin
      test_error($sformatf("%s: %0d SNP_STASH of line %h, expected one", what, stash_offer_count(line, admitted, comp_at),
                           line));
    end
    if (offer_at < order_at) begin
      test_error($sformatf("%s: SNP_STASH at %0d ahead of RSPO_ORDER_ACK at %0d", what, offer_at, order_at));
    end
  end

  // The target's answer
  answer_at = -1;
  if (outcome != OUTCOME_DROP) begin
    answer_at = stash_answer_cycle(target, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, offer_at, answer);
    if (answer_at < 0 || answer_at > comp_at) begin
      test_error($sformatf("%s: no stash answer from ca%0d before the completion", what, target));
      return;
    end
    if ((outcome == OUTCOME_DECLINE) != (answer.opcode == RSPI_STASH_DECLINE)) begin
      test_error($sformatf("%s: ca%0d answered %s, so the outcome cannot be %s", what, target, answer.opcode.name(),
                           outcome.name()));
      return;
    end
  end

  // Beats to the target: two for a take or cancel, with the take's txn, none otherwise
  beats = stash_beat_count(target, htid, admitted, comp_at);
  if (outcome inside {OUTCOME_TAKE, OUTCOME_CANCEL}) begin
    halves = '0;
    foreach (stash_beats[index]) begin
      if (stash_beats[index].flit.dst == AGENT_W'(target) && int'(stash_beats[index].flit.htid) == htid &&
          longint'(stash_beats[index].cycle) >= admitted && longint'(stash_beats[index].cycle) <= comp_at) begin
        dat_out_flit_t flit;
        flit = stash_beats[index].flit;
        if (longint'(stash_beats[index].cycle) <= answer_at) begin
          test_error($sformatf("%s: stash beat at %0d before the take answer at %0d", what, stash_beats[index].cycle,
                               answer_at));
        end
        if (flit.txn != answer.txn) begin
          test_error($sformatf("%s: stash beat txn %0d, the take answer named %0d", what, flit.txn, answer.txn));
        end
        if (flit.state != (outcome == OUTCOME_TAKE ? ST_M : ST_I)) begin
          test_error($sformatf("%s: stash beat with state %0d for a %s", what, flit.state, outcome.name()));
        end
        if (flit.err != expect_err && outcome == OUTCOME_TAKE) begin
          test_error($sformatf("%s: stash beat err %0d, expected %0d", what, flit.err, expect_err));
        end
        if (halves[flit.beat]) test_error($sformatf("%s: stash beat %0d sent twice", what, flit.beat));
        halves[flit.beat] = 1'b1;
        if (outcome == OUTCOME_TAKE && !expect_err &&
            flit.data != (flit.beat ? expected[LINE_BITS-1:BEAT_W] : expected[BEAT_W-1:0])) begin
          test_error($sformatf("%s: stash beat %0d data %h, expected %h", what, flit.beat, flit.data,
                               flit.beat ? expected[LINE_BITS-1:BEAT_W] : expected[BEAT_W-1:0]));
        end
      end
    end
    if (beats != 2 || halves != 2'b11) begin
      test_error($sformatf("%s: %0d stash beats to ca%0d (halves %b), expected both halves once", what, beats, target,
                           halves));
    end

    // The target acknowledges before the completion
    ack_at = stash_answer_cycle(target, htid, RSPI_COMP_ACK, RSPI_COMP_ACK, answer_at + 1, ack);
    if (ack_at < 0 || ack_at > comp_at) begin
      test_error($sformatf("%s: completion at %0d without ca%0d's acknowledgment (at %0d)", what, comp_at, target,
                           ack_at));
    end
  end else if (beats != 0) begin
    test_error($sformatf("%s: %0d DAT_OUT beats to ca%0d for a %s", what, beats, target, outcome.name()));
  end

  // Memory: untouched by a take, written once before the completion otherwise
  // A take's window opens at the order ack, because an older write-back of the line may write memory after
  // the write's admission
  writes = stash_memory_count(stash_writes, line, outcome == OUTCOME_TAKE ? order_at : admitted, comp_at);
  // Memory content is compared only while no later request has written the line
  later_writes = stash_memory_count(stash_writes, line, admitted, cycle);
  if (outcome == OUTCOME_TAKE) begin
    if (writes != 0) test_error($sformatf("%s: taken line %h written to memory %0d times", what, line, writes));
    if (later_writes == 0 && u_mem.read_line(line) != memory_before) begin
      test_error($sformatf("%s: memory of taken line %h changed", what, line));
    end
  end else begin
    // A successor's memory write follows this write's response, so only writes up to that response count
    end_at = stash_memory_cycle(stash_write_ends, line, stash_memory_cycle(stash_writes, line, admitted));
    writes = stash_memory_count(stash_writes, line, admitted, end_at < 0 ? comp_at : end_at);
    if (writes != 1) test_error($sformatf("%s: line %h written to memory %0d times, expected once", what, line, writes));
    if (end_at < 0 || end_at >= comp_at) begin
      test_error($sformatf("%s: completion at %0d before the memory write's response at %0d", what, comp_at, end_at));
    end
    if (outcome == OUTCOME_DECLINE && stash_memory_cycle(stash_writes, line, admitted) < answer_at) begin
      test_error($sformatf("%s: memory written before the decline", what));
    end
    if (!expect_err && later_writes == 1 && u_mem.read_line(line) != expected) begin
      test_error($sformatf("%s: memory of line %h reads %h, expected %h", what, line, u_mem.read_line(line), expected));
    end
  end
  $display("INFO %s: line %h htid %0d %s, admitted %0d, order ack %0d, offer %0d, answer %0d, completion %0d", what,
           line, htid, outcome.name(), admitted, order_at, offer_at, answer_at, comp_at);
endtask

// ---------------------------------------------------------------------------
// Review cases

// One stream: a partial write of line A whose fill is slow, then full writes of lines B to E of the
// same set, all stashed to ca3, whose partition may allocate four ways. B to E take the four ways and
// wait for A in stream order, so A's install finds every way busy and must be cancelled.
task automatic test_stash_review_s1();
  localparam int TARGET = 3;
  localparam int WRITER = NUM_CA;
  localparam int STREAM = 3;
  logic [LINE_W-1:0] lines[5];
  logic [LINE_BITS-1:0] expected[5];
  logic [LINE_BITS-1:0] memory_before[5];
  longint comp_at[5];
  longint admitted;
  longint last_take_beat;
  longint first_offer;
  int htid;
  review_settle();

  // Partition 1 holds the target and the writer and may allocate ways 0 to 3
  set_partition(TARGET, 1);
  set_partition(WRITER, 1);
  reg_write(REG_WAY_MASK0 + 12'h4, 32'h0000_000F);
  stash_enable(4'b0010);
  stash_policy(TARGET, STASH_FORCE_TAKE);
  stash_snapshot_counts();
  for (int index = 0; index < 5; index++) begin
    lines[index] = line_in_set(STASH_S1_SET, index);
    memory_before[index] = u_mem.read_line(lines[index]);
    expected[index] = stash_after_write(lines[index], 64'h5100_0000 + 64'(index << 8),
                                        index == 0 ? STASH_WORD0_MASK : '1);
  end
  stash_clear_logs();

  // Send the five writes in stream order, each after the order ack of the one before
  fork
    stash_slow_read(lines[0], STASH_SLOW_FILL);
    begin
      for (int index = 0; index < 5; index++) begin
        fork
          automatic int number = index;
          stash_io_write(WRITER, lines[number], 64'h5100_0000 + 64'(number << 8),
                         number == 0 ? STASH_WORD0_MASK : '1, STREAM, number == 0, TARGET);
        join_none
        stash_wait_responses(RSPO_ORDER_ACK, WRITER, index + 1);
      end
      wait fork;
    end
  join
  $display("INFO stash_review_s1: five writes completed at cycle %0d", cycle);

  // The case holds only if B to E were installed before A was offered
  first_offer = stash_offer_cycle(lines[0], 0);
  last_take_beat = 0;
  for (int index = 1; index < 5; index++) begin
    htid = stash_write_htid(WRITER, lines[index], admitted);
    foreach (stash_beats[beat]) begin
      if (stash_beats[beat].flit.dst == AGENT_W'(TARGET) && int'(stash_beats[beat].flit.htid) == htid &&
          longint'(stash_beats[beat].cycle) > last_take_beat) begin
        last_take_beat = longint'(stash_beats[beat].cycle);
      end
    end
  end
  if (first_offer >= 0 && last_take_beat >= first_offer) begin
    test_error($sformatf("setup: line A was offered at %0d, before the last install beat of B to E at %0d",
                         first_offer, last_take_beat));
  end

  // A is cancelled, B to E are taken
  stash_check_outcome("stash_review_s1 A", WRITER, lines[0], TARGET, OUTCOME_CANCEL, expected[0], memory_before[0],
                      1'b0);
  for (int index = 1; index < 5; index++) begin
    stash_check_outcome($sformatf("stash_review_s1 %s", index == 1 ? "B" : index == 2 ? "C" : index == 3 ? "D" : "E"),
                        WRITER, lines[index], TARGET, OUTCOME_TAKE, expected[index], memory_before[index], 1'b0);
  end

  // Completions in stream order
  for (int index = 0; index < 5; index++) begin
    htid = stash_write_htid(WRITER, lines[index], admitted);
    comp_at[index] = stash_response_cycle(RSPO_WRITE_COMP, WRITER, htid, admitted);
    if (index > 0 && comp_at[index] <= comp_at[index-1]) begin
      test_error($sformatf("RSPO_WRITE_COMP of write %0d at %0d, not after write %0d's at %0d", index + 1,
                           comp_at[index], index, comp_at[index-1]));
    end
  end
  stash_expect_counts("stash_review_s1", 4, 0, 0, 1);

  // The target holds B to E in M and not A
  stash_expect_line("stash_review_s1", TARGET, lines[0], 3'd0, '0);
  for (int index = 1; index < 5; index++) stash_expect_line("stash_review_s1", TARGET, lines[index], 3'd3,
                                                            expected[index]);
  for (int index = 0; index < 5; index++) drop_list.push_back(lines[index]);
  drop_lines();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_review_s1");
endtask

// A partial stashing write with a read or an atomic chained behind it. After a take the successor
// finds the target as owner, once the write has ended. After a decline it is woken early, from the
// data buffer, while the write's memory write still waits for its response.
task automatic stash_s2_round(input string what, input logic take, input logic atomic, input logic [LINE_W-1:0] line);
  localparam int TARGET = 3;
  localparam int WRITER = NUM_CA;
  localparam int READER = 5;
  localparam int ATOMIC_AGENT = NUM_CA + 1;
  localparam logic [63:0] OPERAND = 64'd5;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  logic [LINE_BITS-1:0] data;
  logic [63:0] old_value;
  logic successor_done;
  logic released_early;
  int htid;
  int successor;
  longint admitted;
  longint comp_at;
  longint answer_at;
  longint ack_at;
  longint snoop_at;
  longint data_at;
  longint end_at;
  rsp_in_flit_t answer;
  stash_policy(TARGET, take ? STASH_FORCE_TAKE : STASH_FORCE_DECLINE);
  memory_before = u_mem.read_line(line);
  expected = stash_after_write(line, 64'h5200_0000 | 64'(set_of(line)), STASH_WORD2_MASK);
  successor = atomic ? ATOMIC_AGENT : READER;
  successor_done = 1'b0;
  released_early = 1'b0;
  stash_snapshot_counts();
  stash_clear_logs();

  // Hold every write response, so that a successor woken early is seen to be
  if (!take) u_mem.hold_write_response = 1'b1;
  fork
    stash_io_write(WRITER, line, 64'h5200_0000 | 64'(set_of(line)), STASH_WORD2_MASK, 4, 1'b1, TARGET);
    begin
      stash_wait_admitted(WRITER, line, htid);
      if (atomic) io_atomic(ATOMIC_AGENT, addr_of(line, 2), AMO_ADD, OPERAND, '0, old_value);
      else ca_read(READER, addr_of(line, 0), data);
      successor_done = 1'b1;
    end
    if (!take) begin
      for (int unsigned waited = 0; waited < 1500 && !successor_done; waited++) @(posedge clk);
      released_early = successor_done;
      u_mem.hold_write_response = 1'b0;
    end
  join
  repeat (100) @(posedge clk);
  htid = stash_write_htid(WRITER, line, admitted);
  comp_at = stash_response_cycle(RSPO_WRITE_COMP, WRITER, htid, admitted);
  answer_at = stash_answer_cycle(TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, admitted, answer);
  stash_check_outcome(what, WRITER, line, TARGET, take ? OUTCOME_TAKE : OUTCOME_DECLINE, expected, memory_before, 1'b0);

  // The successor's answer
  if (atomic) begin
    if (old_value != expected[2*64+:64]) begin
      test_error($sformatf("%s: atomic old value %h, expected the stashed line's %h", what, old_value,
                           expected[2*64+:64]));
    end
  end else if (data != expected) begin
    test_error($sformatf("%s: read returned %h, expected %h", what, data, expected));
  end
  data_at = stash_first_beat_cycle(successor, admitted);
  if (take) begin
    // Served by the target as owner, after the write's end
    ack_at = stash_answer_cycle(TARGET, htid, RSPI_COMP_ACK, RSPI_COMP_ACK, admitted, answer);
    snoop_at = stash_snoop_cycle(atomic ? SNP_INV_HOME : SNP_FWD_SHARED, TARGET, line, admitted);
    if (snoop_at < 0) begin
      test_error($sformatf("%s: the successor sent no %s to the target", what, atomic ? "SNP_INV_HOME" :
                           "SNP_FWD_SHARED"));
    end else if (snoop_at <= comp_at || snoop_at <= ack_at) begin
      test_error($sformatf("%s: successor's snoop at %0d, not after the stash acknowledgment at %0d and the write's end at %0d",
                           what, snoop_at, ack_at, comp_at));
    end
    if (!atomic && data_at >= 0) begin
      test_error($sformatf("%s: the home sent the reader its own data at %0d instead of a forward", what, data_at));
    end
    if (atomic) expect_state(TARGET, line, 3'd0);
    else begin
      expect_state(TARGET, line, 3'd4);
      expect_state(READER, line, 3'd1);
    end
  end else begin
    // Woken at the decline, from the data buffer, ahead of the memory write's response
    if (!released_early) begin
      test_error($sformatf("%s: the successor waited for the write's memory response", what));
    end
    if (data_at < 0 || data_at <= answer_at) begin
      test_error($sformatf("%s: successor's data at %0d, not after the decline at %0d", what, data_at, answer_at));
    end
    if (stash_memory_count(stash_reads, line, answer_at, comp_at + 1000) != 0) begin
      test_error($sformatf("%s: the successor read memory instead of the write's line", what));
    end
    end_at = stash_memory_cycle(stash_write_ends, line, admitted);
    if (end_at >= 0 && data_at >= end_at) begin
      test_error($sformatf("%s: successor's data at %0d after the write's response at %0d", what, data_at, end_at));
    end
    if (!atomic) expect_state(READER, line, 3'd2);
    expect_state(TARGET, line, 3'd0);
  end
  stash_expect_counts(what, take ? 1 : 0, take ? 0 : 1, 0, 0);

  // An atomic's result reaches memory in the end
  if (atomic) begin
    expected[2*64+:64] = expected[2*64+:64] + OPERAND;
    repeat (300) @(posedge clk);
    if (u_mem.read_line(line) != expected) begin
      test_error($sformatf("%s: memory %h after the atomic, expected %h", what, u_mem.read_line(line), expected));
    end
  end
  drop_list.push_back(line);
  drop_lines();
endtask

task automatic test_stash_review_s2();
  review_settle();
  stash_enable(4'b0001);
  stash_s2_round("stash_review_s2 take, read", 1'b1, 1'b0, line_in_set(STASH_S2_SET, 0));
  stash_s2_round("stash_review_s2 take, atomic", 1'b1, 1'b1, line_in_set(STASH_S2_SET + 1, 0));
  stash_s2_round("stash_review_s2 decline, read", 1'b0, 1'b0, line_in_set(STASH_S2_SET + 2, 0));
  stash_s2_round("stash_review_s2 decline, atomic", 1'b0, 1'b1, line_in_set(STASH_S2_SET + 3, 0));
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_review_s2");
endtask

// Cycles that the write's order ack is held at the home after the slow answer, for want of an RSP_OUT
// credit
localparam int unsigned STASH_S3_RSP_HOLD = 200;

logic stash_rsp_hold;

initial stash_rsp_hold = 1'b0;

// Push every waiting RSP_OUT credit return past the next edge while the hold is on
always @(negedge clk) begin
  if (stash_rsp_hold) begin
    foreach (u_fabric.rsp_out_return_queue[index]) u_fabric.rsp_out_return_queue[index] = u_fabric.cycle + 10;
  end
end

// Keep every RSP_OUT credit of the home but one, with full writes of other lines of a set
task automatic stash_hold_rsp_credits(input string what, input int unsigned set);
  for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT && u_fabric.rsp_out_used != 0; waited++) @(posedge clk);
  if (u_fabric.rsp_out_used != 0) begin
    test_error($sformatf("setup: %s: %0d RSP_OUT credits in use before the hold", what, u_fabric.rsp_out_used));
  end
  stash_rsp_hold = 1'b1;
  for (int index = 0; index < int'(RSP_OUT_CREDITS) && u_fabric.rsp_out_used < RSP_OUT_CREDITS - 1; index++) begin
    io_write(NUM_CA + 1, addr_of(line_in_set(set, index), 0), 64'h5320_0000 + 64'(index), '1, 6, 1'b0);
  end
  if (u_fabric.rsp_out_used != RSP_OUT_CREDITS - 1) begin
    test_error($sformatf("setup: %s: %0d RSP_OUT credits held, expected %0d", what, u_fabric.rsp_out_used,
                         RSP_OUT_CREDITS - 1));
  end
  $display("INFO %s: %0d RSP_OUT credits held at cycle %0d", what, u_fabric.rsp_out_used, cycle);
endtask

// A sharer slow to answer its invalidation and a target that held the line itself. The offer waits
// for every invalidation answer, so the target's copy is gone before its stash beats. The write's
// grant takes the home's last RSP_OUT credit, so its order ack also waits until well after the slow
// answer, and the offer must wait for the order ack as well.
task automatic stash_s3_round(input string what, input logic partial, input logic [LINE_W-1:0] line);
  localparam int TARGET = 3;
  localparam int SLOW = 5;
  localparam int OWNER = 7;
  localparam int WRITER = NUM_CA;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  longint admitted;
  longint offer_at;
  longint last_answer;
  longint slow_at;
  longint inv_at;
  rsp_in_flit_t answer;
  int htid;
  int holders[3];
  holders = '{OWNER, SLOW, TARGET};

  // The owner holds the line in O, the slow CA and the target in S
  ca_write(OWNER, addr_of(line, 1), 64'h5300_0000 | 64'(set_of(line)));
  ca_read(SLOW, addr_of(line, 0), data);
  ca_read(TARGET, addr_of(line, 0), data);
  expect_state(OWNER, line, 3'd4);
  expect_state(SLOW, line, 3'd1);
  expect_state(TARGET, line, 3'd1);
  memory_before = u_mem.read_line(line);
  expected = stash_after_write(line, 64'h5310_0000 | 64'(set_of(line)), partial ? STASH_WORD3_MASK : '1);
  stash_hold_rsp_credits(what, set_of(line) + 4);
  stash_snapshot_counts();
  stash_clear_logs();

  // The slow CA's answers wait in the fabric
  u_fabric.rsp_in_last[SLOW] = u_fabric.cycle + STASH_SLOW_ANSWER;
  fork
    stash_io_write(WRITER, line, 64'h5310_0000 | 64'(set_of(line)), partial ? STASH_WORD3_MASK : '1, 5, partial,
                   TARGET);

    // Give the RSP_OUT credits back a while after the slow answer
    begin
      stash_wait_admitted(WRITER, line, htid);
      slow_at = -1;
      for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT && slow_at < 0; waited++) begin
        slow_at = stash_answer_cycle(SLOW, htid, RSPI_SNP_ACK, RSPI_SNP_DATA, admitted, answer);
        @(posedge clk);
      end
      repeat (STASH_S3_RSP_HOLD) @(posedge clk);
      if (stash_response_cycle(RSPO_ORDER_ACK, WRITER, htid, admitted) >= 0) begin
        test_error($sformatf("setup: %s: RSPO_ORDER_ACK sent while the home had no RSP_OUT credit", what));
      end
      if (stash_offer_count(line, admitted, cycle) != 0) begin
        test_error($sformatf("%s: SNP_STASH at %0d while the order ack waited for an RSP_OUT credit", what,
                             stash_offer_cycle(line, admitted)));
      end
      @(negedge clk);
      stash_rsp_hold = 1'b0;
      foreach (u_fabric.rsp_out_return_queue[index]) u_fabric.rsp_out_return_queue[index] = u_fabric.cycle;
      $display("INFO %s: slow answer at %0d, RSP_OUT credits given back at %0d", what, slow_at, cycle);
    end
  join
  stash_rsp_hold = 1'b0;
  htid = stash_write_htid(WRITER, line, admitted);
  offer_at = stash_offer_cycle(line, admitted);

  // Every holder answered its invalidation before the offer
  last_answer = -1;
  foreach (holders[index]) begin
    longint at;
    inv_at = stash_snoop_cycle(partial && holders[index] == OWNER ? SNP_INV_HOME : SNP_INV, holders[index], line,
                               admitted);
    at = stash_answer_cycle(holders[index], htid, RSPI_SNP_ACK, RSPI_SNP_DATA, admitted, answer);
    if (inv_at < 0 || at < 0) begin
      test_error($sformatf("%s: ca%0d invalidated at %0d, answered at %0d", what, holders[index], inv_at, at));
    end
    if (at > last_answer) last_answer = at;
    if (holders[index] == SLOW) slow_at = at;
    if (holders[index] == SLOW && at >= 0 && at < inv_at + STASH_SLOW_ANSWER / 2) begin
      test_error($sformatf("setup: the slow CA answered at %0d, too soon after its snoop at %0d", at, inv_at));
    end
  end
  if (offer_at >= 0 && offer_at <= last_answer) begin
    test_error($sformatf("%s: SNP_STASH at %0d before the last invalidation answer at %0d", what, offer_at,
                         last_answer));
  end
  $display("INFO %s: slow answer at %0d, last answer at %0d, offer at %0d", what, slow_at, last_answer, offer_at);
  stash_check_outcome(what, WRITER, line, TARGET, OUTCOME_TAKE, expected, memory_before, 1'b0);
  stash_expect_counts(what, 1, 0, 0, 0);

  // Only the target holds the line, in M with the written data
  expect_state(OWNER, line, 3'd0);
  expect_state(SLOW, line, 3'd0);
  stash_expect_line(what, TARGET, line, 3'd3, expected);
  drop_list.push_back(line);
  drop_lines();
endtask

task automatic test_stash_review_s3();
  review_settle();
  stash_enable(4'b0001);
  stash_policy(3, STASH_FORCE_TAKE);
  stash_s3_round("stash_review_s3 full write", 1'b0, line_in_set(STASH_S3_SET, 0));
  stash_s3_round("stash_review_s3 partial write", 1'b1, line_in_set(STASH_S3_SET + 1, 0));
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_review_s3");
endtask

// The target has reads of other lines outstanding, whose txn values equal the writers' txn. The stash
// beats carry the txn of the target's take answer and fill no read.
task automatic test_stash_review_s4();
  localparam int TARGET = 3;
  localparam int READS = 3;
  logic [LINE_W-1:0] read_lines[READS];
  logic [LINE_BITS-1:0] read_data[READS];
  logic [LINE_W-1:0] lines[2];
  logic [LINE_W-1:0] slow_line;
  logic [LINE_BITS-1:0] expected[2];
  logic [LINE_BITS-1:0] memory_before[2];
  logic [TXN_W-1:0] writer_txn[2];
  logic [TXN_W-1:0] read_txn[READS];
  longint read_at[READS];
  longint admitted;
  longint comp_at;
  rsp_in_flit_t answer;
  int htid;
  review_settle();

  // Give the target room for both stashes beside its reads, so it never evicts a read line to take one
  ca_entry_limit[TARGET] = CA_ENTRIES;
  stash_enable(4'b0001);
  stash_policy(TARGET, STASH_FORCE_TAKE);
  stash_snapshot_counts();
  slow_line = line_in_set(STASH_S4_SET + 9, 0);
  for (int index = 0; index < READS; index++) read_lines[index] = line_in_set(STASH_S4_SET + 1 + index, 0);
  for (int index = 0; index < 2; index++) begin
    lines[index] = line_in_set(STASH_S4_SET + 5 + index, 0);
    memory_before[index] = u_mem.read_line(lines[index]);
    expected[index] = stash_io_line(64'h5400_0000 + 64'(index << 8));
  end
  stash_clear_logs();
  fork
    // The target's reads wait long for memory
    // Each read is a branch of this fork, so the join waits for it. A read forked with join_none from a
    // branch is not a child of the test, and the test then checked it before its slow fill had returned.
    stash_slow_read(read_lines[0], STASH_SLOW_FILL);
    stash_slow_read(read_lines[1], STASH_SLOW_FILL);
    stash_slow_read(read_lines[2], STASH_SLOW_FILL);
    ca_read(TARGET, addr_of(read_lines[0], 0), read_data[0]);
    ca_read(TARGET, addr_of(read_lines[1], 0), read_data[1]);
    ca_read(TARGET, addr_of(read_lines[2], 0), read_data[2]);

    // The second writer has a slow read once open, so its write takes the next txn
    begin
      logic [LINE_BITS-1:0] data;
      fork
        stash_slow_read(slow_line, STASH_SLOW_FILL);
      join_none
      io_read(NUM_CA + 1, addr_of(slow_line, 0), data);
    end
    begin
      for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
        int seen;
        seen = 0;
        foreach (read_lines[index]) if (stash_request_cycle(TARGET, REQ_RD_SHARED, read_lines[index], 0) >= 0) seen++;
        if (seen == READS && stash_request_cycle(NUM_CA + 1, REQ_RD_ONCE, slow_line, 0) >= 0) break;
        @(posedge clk);
      end
      fork
        stash_io_write(NUM_CA, lines[0], 64'h5400_0000, '1, 6, 1'b0, TARGET);
        stash_io_write(NUM_CA + 1, lines[1], 64'h5400_0100, '1, 7, 1'b0, TARGET);
      join
    end
  join
  wait fork;

  // The reads' txn values include the writers'
  foreach (read_lines[index]) begin
    read_at[index] = stash_request_cycle(TARGET, REQ_RD_SHARED, read_lines[index], 0);
    foreach (stash_requests[request]) begin
      if (longint'(stash_requests[request].cycle) == read_at[index] &&
          stash_requests[request].flit.src == AGENT_W'(TARGET)) begin
        read_txn[index] = stash_requests[request].flit.txn;
      end
    end
  end
  for (int index = 0; index < 2; index++) begin
    logic shared;
    longint request_at;
    request_at = stash_request_cycle(NUM_CA + index, REQ_WR_FULL, lines[index], 0);
    foreach (stash_requests[request]) begin
      if (longint'(stash_requests[request].cycle) == request_at &&
          stash_requests[request].flit.src == AGENT_W'(NUM_CA + index)) begin
        writer_txn[index] = stash_requests[request].flit.txn;
      end
    end
    shared = 1'b0;
    foreach (read_txn[read]) if (read_txn[read] == writer_txn[index]) shared = 1'b1;
    if (!shared) begin
      test_error($sformatf("setup: writer %0d's txn %0d is not the txn of an outstanding read of the target",
                           NUM_CA + index, writer_txn[index]));
    end
    stash_check_outcome($sformatf("stash_review_s4 writer %0d", NUM_CA + index), NUM_CA + index, lines[index],
                        TARGET, OUTCOME_TAKE, expected[index], memory_before[index], 1'b0);
    htid = stash_write_htid(NUM_CA + index, lines[index], admitted);
    if (stash_answer_cycle(TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, admitted, answer) >= 0 &&
        answer.txn == writer_txn[index]) begin
      test_error($sformatf("setup: the target's take txn %0d equals the writer's", answer.txn));
    end
  end

  // Each read got its own two beats and nothing more
  foreach (read_lines[index]) begin
    if (stash_txn_beat_count(TARGET, read_txn[index], 0, cycle) != 2) begin
      test_error($sformatf("read txn %0d of the target got %0d DAT_OUT beats, expected 2", read_txn[index],
                           stash_txn_beat_count(TARGET, read_txn[index], 0, cycle)));
    end
    expect_state(TARGET, read_lines[index], 3'd2);
  end

  // The case holds only if each stash's beats came while a read with its writer's txn was open
  for (int index = 0; index < 2; index++) begin
    longint last_stash_beat;
    longint first_read_beat;
    htid = stash_write_htid(NUM_CA + index, lines[index], admitted);
    last_stash_beat = -1;
    first_read_beat = -1;
    foreach (stash_beats[beat]) begin
      if (stash_beats[beat].flit.dst != AGENT_W'(TARGET)) continue;
      if (int'(stash_beats[beat].flit.htid) == htid) last_stash_beat = longint'(stash_beats[beat].cycle);
      if (stash_beats[beat].flit.txn == writer_txn[index] && int'(stash_beats[beat].flit.htid) != htid &&
          first_read_beat < 0) begin
        first_read_beat = longint'(stash_beats[beat].cycle);
      end
    end
    if (last_stash_beat < 0 || first_read_beat < 0 || last_stash_beat >= first_read_beat) begin
      test_error($sformatf("setup: stash of writer %0d beats at %0d, the read with txn %0d got its first beat at %0d",
                           NUM_CA + index, last_stash_beat, writer_txn[index], first_read_beat));
    end
  end
  stash_expect_counts("stash_review_s4", 2, 0, 0, 0);
  for (int index = 0; index < 2; index++) stash_expect_line("stash_review_s4", TARGET, lines[index], 3'd3,
                                                            expected[index]);
  foreach (read_lines[index]) drop_list.push_back(read_lines[index]);
  foreach (lines[index]) drop_list.push_back(lines[index]);
  drop_lines();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_review_s4");
endtask

// A stash field where the port rules forbid one: logged as code 11 with STASH, counted as dropped,
// and the request runs as if it named no target
task automatic stash_s5_case(input string what, input int agent, input req_op_e op, input int target,
                             input logic [LINE_W-1:0] line, input logic stash, input logic logged);
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  logic [APB_DATA_W-1:0] info;
  clear_error_state();
  snapshot_err_counts();
  stash_snapshot_counts();
  stash_clear_logs();
  expected = stash_io_line(64'h5500_0000 | 64'(set_of(line)));
  if (op == REQ_RD_SHARED || !stash) begin
    // A CA request, or a target named without the stash bit, is changed on its way
    fork
      stash_mark_request(agent, op, line, stash, target);
      if (op == REQ_RD_SHARED) ca_read(agent, addr_of(line, 0), data);
      else io_write(agent, addr_of(line, 0), 64'h5500_0000 | 64'(set_of(line)), '1, 8, 1'b0);
    join
  end else begin
    logic ok;
    case (op)
      REQ_RD_ONCE: requests_run_stash(agent, CMD_IO_READ, addr_of(line, 0), '0, '0, '0, target, ok, data);
      REQ_ATOMIC: requests_run_stash(agent, CMD_ATOMIC, addr_of(line, 1), 64'h55, '0, 8'(AMO_SWAP), target, ok, data);
      default: begin
        requests_run_stash(agent, CMD_IO_WRITE_FULL, addr_of(line, 0), 64'h5500_0000 | 64'(set_of(line)), '1, 8'd8,
                           target, ok, data);
      end
    endcase
    if (!ok) test_error($sformatf("%s: the request did not complete", what));
  end
  repeat (100) @(posedge clk);

  // The request ran as without a stash
  if (stash_offer_count(line, 0, cycle) != 0) test_error($sformatf("%s: line %h was offered", what, line));
  if (op == REQ_WR_FULL && u_mem.read_line(line) != expected) begin
    test_error($sformatf("%s: memory of line %h reads %h, expected %h", what, line, u_mem.read_line(line), expected));
  end
  if (logged) begin
    expect_error_log(what, ERR_CODE_BAD_REQUEST, agent, -1, -1, 1'b1, line);
    reg_read(REG_ERR_LOG_INFO, info);
    if (!info[ERR_LOG_STASH_BIT]) test_error($sformatf("%s: ERR_LOG_INFO.STASH is clear (%h)", what, info));
    if (info[ERR_LOG_SOURCE_LSB+:3] != 3'(ERR_SOURCE_TRACKER)) begin
      test_error($sformatf("%s: error source %0d, expected %0d", what, info[ERR_LOG_SOURCE_LSB+:3],
                           ERR_SOURCE_TRACKER));
    end
    expect_count_growth(ERR_CLASS_PROTOCOL, 1, 1, what);
    expect_irq(what, IRQ_PROTOCOL_BIT, 1'b1);
    stash_expect_counts(what, 0, 0, 1, 0);
  end else begin
    reg_read(REG_ERR_LOG_INFO, info);
    if (info[ERR_LOG_VALID_BIT]) test_error($sformatf("%s: an error was logged (%h)", what, info));
    expect_count_growth(ERR_CLASS_PROTOCOL, 0, 0, what);
    stash_expect_counts(what, 0, 0, 0, 0);
  end
  drop_list.push_back(line);
  drop_lines();
endtask

// A read once with a stash field that is retried first: nothing is logged at the retry, and the
// resend is logged and counted once. Partition 3 is owed every spare tracker, so the writer's second
// request is retried while its first, a slow read once, holds its own tracker.
task automatic stash_s5_retried_case(input string what, input int agent, input int target,
                                     input logic [LINE_W-1:0] hold_line, input logic [LINE_W-1:0] line);
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] info;
  logic [APB_DATA_W-1:0] counts[STASH_COUNTS];
  logic ok;
  longint retry_at;
  int sends;
  int resends;
  clear_error_state();
  snapshot_err_counts();
  stash_snapshot_counts();
  stash_clear_logs();
  reg_write(REG_TRK_MIN0 + 12'hC, TRK_MIN_TOTAL_LIMIT);
  fork
    // The agent's first tracker
    stash_slow_read(hold_line, STASH_SLOW_FILL);
    io_read(agent, addr_of(hold_line, 0), data);

    // The refused request once the first has been admitted
    begin
      while (stash_request_cycle(agent, REQ_RD_ONCE, hold_line, 0) < 0) @(posedge clk);
      repeat (20) @(posedge clk);
      requests_run_stash(agent, CMD_IO_READ, addr_of(line, 0), '0, '0, '0, target, ok, data);
      if (!ok) test_error($sformatf("%s: the request did not complete", what));
    end

    // Nothing is logged while the request waits to be resent, then the minimum is lowered
    begin
      retry_at = -1;
      for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT && retry_at < 0; waited++) begin
        foreach (stash_responses[index]) begin
          if (stash_responses[index].flit.opcode == RSPO_RETRY && stash_responses[index].flit.dst == AGENT_W'(agent)) begin
            retry_at = longint'(stash_responses[index].cycle);
          end
        end
        @(posedge clk);
      end
      if (retry_at < 0) test_error($sformatf("setup: %s: the request was not retried", what));
      repeat (50) @(posedge clk);
      reg_read(REG_ERR_LOG_INFO, info);
      if (info[ERR_LOG_VALID_BIT]) test_error($sformatf("%s: an error was logged at the retry (%h)", what, info));
      expect_count_growth(ERR_CLASS_PROTOCOL, 0, 0, {what, " at the retry"});
      for (int index = 0; index < STASH_COUNTS; index++) begin
        reg_read(REG_STASH_TAKEN + APB_ADDR_W'(4 * index), counts[index]);
        if (counts[index] != stash_counts_before[index]) begin
          test_error($sformatf("%s: %s changed at the retry", what, stash_count_name(index)));
        end
      end
      reg_write(REG_TRK_MIN0 + 12'hC, 32'h0);
    end
  join
  repeat (100) @(posedge clk);

  // The request was sent once fresh and once resent, both with the stash field
  sends = 0;
  resends = 0;
  foreach (stash_requests[index]) begin
    if (stash_requests[index].flit.src == AGENT_W'(agent) && stash_requests[index].flit.opcode == REQ_RD_ONCE &&
        stash_requests[index].flit.addr[PA_W-1:LINE_OFFSET_W] == line && stash_requests[index].flit.stash &&
        stash_requests[index].flit.stash_target == AGENT_W'(target)) begin
      if (stash_requests[index].flit.allow_retry) sends++;
      else resends++;
    end
  end
  if (sends != 1 || resends != 1) begin
    test_error($sformatf("setup: %s: %0d fresh sends and %0d resends with the stash field, expected one each", what,
                         sends, resends));
  end

  // Logged and counted once, at the resend
  expect_error_log(what, ERR_CODE_BAD_REQUEST, agent, -1, -1, 1'b1, line);
  reg_read(REG_ERR_LOG_INFO, info);
  if (!info[ERR_LOG_STASH_BIT]) test_error($sformatf("%s: ERR_LOG_INFO.STASH is clear (%h)", what, info));
  if (info[ERR_LOG_SOURCE_LSB+:3] != 3'(ERR_SOURCE_TRACKER)) begin
    test_error($sformatf("%s: error source %0d, expected %0d", what, info[ERR_LOG_SOURCE_LSB+:3], ERR_SOURCE_TRACKER));
  end
  expect_count_growth(ERR_CLASS_PROTOCOL, 1, 1, what);
  expect_irq(what, IRQ_PROTOCOL_BIT, 1'b1);
  stash_expect_counts(what, 0, 0, 1, 0);
  if (stash_offer_count(line, 0, cycle) != 0) test_error($sformatf("%s: line %h was offered", what, line));
endtask

task automatic test_stash_review_s5();
  review_settle();
  stash_enable(4'b0001);
  stash_policy(3, STASH_FORCE_TAKE);
  stash_s5_case("stash_review_s5 read once", NUM_CA, REQ_RD_ONCE, 3, line_in_set(STASH_S5_SET, 0), 1'b1, 1'b1);
  stash_s5_case("stash_review_s5 write to an I/O agent", NUM_CA + 1, REQ_WR_FULL, NUM_CA + 2,
                line_in_set(STASH_S5_SET + 1, 0), 1'b1, 1'b1);
  stash_s5_case("stash_review_s5 write to agent 31", NUM_CA + 2, REQ_WR_FULL, 31, line_in_set(STASH_S5_SET + 2, 0),
                1'b1, 1'b1);
  stash_s5_case("stash_review_s5 read shared", 6, REQ_RD_SHARED, 3, line_in_set(STASH_S5_SET + 3, 0), 1'b1, 1'b1);
  stash_s5_case("stash_review_s5 atomic", NUM_CA + 3, REQ_ATOMIC, 3, line_in_set(STASH_S5_SET + 4, 0), 1'b1, 1'b1);
  stash_s5_case("stash_review_s5 target without stash", NUM_CA, REQ_WR_FULL, 3, line_in_set(STASH_S5_SET + 5, 0),
                1'b0, 1'b0);
  stash_s5_retried_case("stash_review_s5 read once retried first", NUM_CA, 3, line_in_set(STASH_S5_SET + 6, 0),
                        line_in_set(STASH_S5_SET + 7, 0));
  clear_error_state();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_review_s5");
endtask

// An owner and a sharer of a line, and a partial write of the line without a stash or with its stash
// dropped at the lookup. The owner answers its SNP_INV_HOME at once and the sharer late, and the
// owner's read unique waits behind the write. The line is final only once the sharer has answered,
// so neither the write's order ack nor the early wake of the read comes before that answer.
task automatic stash_s6_round(input string what, input logic stash, input logic [LINE_W-1:0] line);
  localparam int OWNER = 0;
  localparam int SHARER = 1;
  localparam int TARGET = 3;
  localparam int WRITER = NUM_CA;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  logic [63:0] value;
  longint admitted;
  longint owner_answer_at;
  longint sharer_answer_at;
  longint read_at;
  longint read_beat_at;
  longint order_at;
  logic [TXN_W-1:0] read_txn;
  rsp_in_flit_t answer;
  int htid;

  // The owner holds the line in O and the sharer in S
  ca_write(OWNER, addr_of(line, 1), 64'h5600_0000 | 64'(set_of(line)));
  ca_read(SHARER, addr_of(line, 0), data);
  expect_state(OWNER, line, 3'd4);
  expect_state(SHARER, line, 3'd1);
  value = 64'h5610_0000 | 64'(set_of(line));
  expected = stash_after_write(line, value, STASH_WORD3_MASK);
  expected[2*64+:64] = value + 64'h100;
  stash_snapshot_counts();
  stash_clear_logs();

  // Send the write with the sharer slow, then the owner's read unique once the owner has answered
  ca_snoop_answer_delay[SHARER] = STASH_SLOW_ANSWER;
  fork
    if (stash) stash_io_write(WRITER, line, value, STASH_WORD3_MASK, 10, 1'b1, TARGET);
    else io_write(WRITER, addr_of(line, 0), value, STASH_WORD3_MASK, 10, 1'b1);
    begin
      stash_wait_admitted(WRITER, line, htid);
      for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
        if (stash_answer_cycle(OWNER, htid, RSPI_SNP_DATA, RSPI_SNP_ACK, 0, answer) >= 0) break;
        @(posedge clk);
      end
      ca_write(OWNER, addr_of(line, 2), value + 64'h100);
    end
  join
  ca_snoop_answer_delay[SHARER] = 0;
  repeat (50) @(posedge clk);

  // Find the write's snoop answers and the read's first beat
  htid = stash_write_htid(WRITER, line, admitted);
  owner_answer_at = stash_answer_cycle(OWNER, htid, RSPI_SNP_DATA, RSPI_SNP_ACK, admitted, answer);
  sharer_answer_at = stash_answer_cycle(SHARER, htid, RSPI_SNP_ACK, RSPI_SNP_DATA, admitted, answer);
  order_at = stash_response_cycle(RSPO_ORDER_ACK, WRITER, htid, admitted);
  read_at = stash_request_cycle(OWNER, REQ_RD_UNIQUE, line, admitted);
  read_txn = '0;
  foreach (stash_requests[index]) begin
    if (longint'(stash_requests[index].cycle) == read_at && stash_requests[index].flit.src == AGENT_W'(OWNER)) begin
      read_txn = stash_requests[index].flit.txn;
    end
  end
  read_beat_at = -1;
  foreach (stash_beats[index]) begin
    if (read_beat_at < 0 && read_at >= 0 && longint'(stash_beats[index].cycle) > read_at &&
        stash_beats[index].flit.dst == AGENT_W'(OWNER) && stash_beats[index].flit.txn == read_txn) begin
      read_beat_at = longint'(stash_beats[index].cycle);
    end
  end
  $display("INFO %s: write htid %0d admitted %0d, owner answer %0d, sharer answer %0d, order ack %0d, read at %0d, read beat %0d",
           what, htid, admitted, owner_answer_at, sharer_answer_at, order_at, read_at, read_beat_at);

  // The case holds only if the read waited behind the write while the sharer's answer was out
  if (stash_snoop_count(SNP_INV_HOME, OWNER, line, admitted, cycle) != 1 ||
      stash_snoop_count(SNP_INV, SHARER, line, admitted, cycle) != 1) begin
    test_error($sformatf("setup: %s: the write did not send SNP_INV_HOME to ca%0d and SNP_INV to ca%0d", what, OWNER,
                         SHARER));
  end
  if (owner_answer_at < 0 || sharer_answer_at < 0 || read_at < 0 || read_at >= sharer_answer_at ||
      owner_answer_at >= sharer_answer_at) begin
    test_error($sformatf("setup: %s: owner answer %0d and read %0d not both ahead of the sharer's answer %0d", what,
                         owner_answer_at, read_at, sharer_answer_at));
  end

  // Neither the order ack nor the read's data before the sharer's answer
  if (order_at < 0 || order_at <= sharer_answer_at) begin
    test_error($sformatf("%s: RSPO_ORDER_ACK at %0d, not after the sharer's answer at %0d", what, order_at,
                         sharer_answer_at));
  end
  if (read_beat_at < 0 || read_beat_at <= sharer_answer_at) begin
    test_error($sformatf("%s: the owner's read unique got data at %0d, not after the sharer's answer at %0d", what,
                         read_beat_at, sharer_answer_at));
  end
  if (stash_offer_count(line, admitted, cycle) != 0) test_error($sformatf("%s: line %h was offered", what, line));

  // The owner ends with the line in M, with the write's bytes and its own
  expect_state(SHARER, line, 3'd0);
  stash_expect_line(what, OWNER, line, 3'd3, expected);
  stash_expect_counts(what, 0, 0, stash ? 1 : 0, 0);
  drop_list.push_back(line);
  drop_lines();
endtask

task automatic test_stash_review_s6();
  review_settle();
  stash_enable(4'b0000);
  stash_s6_round("stash_review_s6 no stash", 1'b0, line_in_set(STASH_S6_SET, 0));
  stash_s6_round("stash_review_s6 stash dropped", 1'b1, line_in_set(STASH_S6_SET + 1, 0));
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_review_s6");
endtask

// A partial stashing write W1 of line A is taken by the target and its install is cancelled, because
// the only way of the partition's mask is busy. W1's state I beats are held in the fabric. W2, a full
// stashing write of A in the same stream to the same target, may then be offered. An offer that
// reaches the target while it still waits for W1's beats must be declined, and an offer after W1 has
// ended finds the way still busy and is cancelled.
localparam int unsigned STASH_S7_BEAT_DELAY = 300;

// Find the port record of an agent's stashing write of a line, or -1
function automatic int stash_record_of(input int io, input logic [LINE_W-1:0] line);
  foreach (stash_records[index]) begin
    if (stash_records[index].io_agent == io && stash_records[index].line == line) return index;
  end
  return -1;
endfunction

task automatic test_stash_review_s7();
  localparam int TARGET = 3;
  localparam int BUSY_READER = 9;
  localparam int FIRST = NUM_CA;
  localparam int SECOND = NUM_CA + 1;
  localparam int STREAM = 11;
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] busy_line;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] second_line;
  logic [63:0] first_value;
  logic [63:0] second_value;
  longint offer_at;
  longint first_write;
  longint first_end;
  longint second_write;
  int first;
  int second;
  bit transient_offer;
  review_settle();

  // Partition 1 holds the target, the busy reader and both writers, and may allocate way 0 only
  set_partition(TARGET, 1);
  set_partition(BUSY_READER, 1);
  set_partition(FIRST, 1);
  set_partition(SECOND, 1);
  reg_write(REG_WAY_MASK0 + 12'h4, 32'h0000_0001);
  stash_enable(4'b0010);
  stash_policy(TARGET, STASH_FORCE_TAKE);
  line = line_in_set(STASH_S7_SET, 0);
  busy_line = line_in_set(STASH_S7_SET, 1);
  first_value = 64'h5700_0000;
  second_value = 64'h5700_0100;
  second_line = stash_io_line(second_value);
  stash_snapshot_counts();
  stash_clear_logs();
  fork
    // A slow read of another line of the set keeps way 0 busy
    stash_slow_read(busy_line, STASH_SLOW_FILL);
    ca_read(BUSY_READER, addr_of(busy_line, 0), data);
    begin
      repeat (60) @(posedge clk);
      fork
        stash_io_write(FIRST, line, first_value, STASH_WORD3_MASK, STREAM, 1'b1, TARGET);

        // Hold every DAT_OUT beat to the target from W1's offer on
        begin
          stash_wait_offer(line, offer_at);
          u_fabric.dat_out_last[TARGET] = u_fabric.cycle + STASH_S7_BEAT_DELAY;
          $display("INFO stash_review_s7: DAT_OUT to ca%0d held through fabric cycle %0d", TARGET,
                   u_fabric.dat_out_last[TARGET]);
        end

        // Send W2 from another agent once W1 has its order ack
        begin
          stash_wait_responses(RSPO_ORDER_ACK, FIRST, 1);
          stash_io_write(SECOND, line, second_value, '1, STREAM, 1'b0, TARGET);
        end
      join
    end
  join
  repeat (100) @(posedge clk);

  // Port records of both writes
  first = stash_record_of(FIRST, line);
  second = stash_record_of(SECOND, line);
  if (first < 0 || second < 0) begin
    test_error($sformatf("stash_review_s7: port records of W1 %0d and W2 %0d", first, second));
    return;
  end
  $display("INFO stash_review_s7: W1 htid %0d %s, offer %0d, answer %0d, beats %0d/%0d, ack %0d, completion %0d",
           stash_records[first].htid, stash_records[first].outcome.name(), stash_records[first].offer_cycle,
           stash_records[first].answer_cycle, stash_records[first].beat_cycle[0], stash_records[first].beat_cycle[1],
           stash_records[first].comp_ack_cycle, stash_records[first].write_comp_cycle);
  $display("INFO stash_review_s7: W2 htid %0d %s, admitted %0d, offer %0d, answer %0d, completion %0d",
           stash_records[second].htid, stash_records[second].outcome.name(), stash_records[second].grant_cycle,
           stash_records[second].offer_cycle, stash_records[second].answer_cycle,
           stash_records[second].write_comp_cycle);

  // W1 is taken and its install cancelled, because the only way of the mask is busy
  if (stash_records[first].stash_txn < 0 || stash_records[first].outcome != STASH_SEEN_CANCELLED) begin
    test_error($sformatf("stash_review_s7: W1 ended %s with take txn %0d, expected a take and a cancel",
                         stash_records[first].outcome.name(), stash_records[first].stash_txn));
  end

  // The case holds only if W2 was admitted behind W1 and offered while the target waited for W1's beats
  if (stash_records[second].grant_cycle == 0 || stash_records[second].grant_cycle >= stash_records[first].offer_cycle) begin
    test_error($sformatf("setup: W2 admitted at %0d, not ahead of W1's offer at %0d", stash_records[second].grant_cycle,
                         stash_records[first].offer_cycle));
  end
  // A home may hold W2's offer until W1 has ended, and then the target is past its transient state.
  // An offer that reaches the target while it waits for W1's beats must be declined.
  transient_offer = stash_records[second].offer_cycle != 0
                    && stash_records[second].offer_cycle < stash_records[first].comp_ack_cycle;
  if (stash_records[second].offer_cycle == 0) begin
    test_error("stash_review_s7: W2 was never offered");
  end else if (transient_offer) begin
    if (stash_records[second].outcome != STASH_SEEN_DECLINED) begin
      test_error($sformatf("stash_review_s7: W2 ended %s, expected a decline from the target in its transient state",
                           stash_records[second].outcome.name()));
    end
  end else begin
    $display("INFO stash_review_s7: W2 offered at %0d, after W1's acknowledgment at %0d, so not in the transient state",
             stash_records[second].offer_cycle, stash_records[first].comp_ack_cycle);
    if (stash_records[second].offer_cycle <= stash_records[first].write_comp_cycle) begin
      test_error($sformatf("stash_review_s7: W2 offered at %0d, after the target's acknowledgment but before W1 ended at %0d",
                           stash_records[second].offer_cycle, stash_records[first].write_comp_cycle));
    end
    if (stash_records[second].outcome != STASH_SEEN_CANCELLED) begin
      test_error($sformatf("stash_review_s7: W2 ended %s, expected a cancel, because the only way is still busy",
                           stash_records[second].outcome.name()));
    end
  end

  // W2 is written to memory after W1's memory write has its response
  first_write = stash_memory_cycle(stash_writes, line, 0);
  first_end = stash_memory_cycle(stash_write_ends, line, 0);
  second_write = stash_memory_cycle(stash_writes, line, first_write + 1);
  if (stash_memory_count(stash_writes, line, 0, cycle) != 2 || first_end < 0 || second_write <= first_end) begin
    test_error($sformatf("stash_review_s7: %0d memory writes of line %h, first at %0d answered at %0d, second at %0d",
                         stash_memory_count(stash_writes, line, 0, cycle), line, first_write, first_end, second_write));
  end
  if (u_mem.read_line(line) != second_line) begin
    test_error($sformatf("stash_review_s7: memory of line %h reads %h, expected W2's %h", line, u_mem.read_line(line),
                         second_line));
  end

  // Completions in stream order, W1's after the target's acknowledgment
  if (stash_records[first].write_comp_cycle == 0 || stash_records[second].write_comp_cycle == 0 ||
      stash_records[second].write_comp_cycle <= stash_records[first].write_comp_cycle) begin
    test_error($sformatf("stash_review_s7: completions of W1 at %0d and W2 at %0d, expected W1 first",
                         stash_records[first].write_comp_cycle, stash_records[second].write_comp_cycle));
  end
  if (stash_records[first].write_comp_cycle <= stash_records[first].comp_ack_cycle) begin
    test_error($sformatf("stash_review_s7: W1 completed at %0d, not after the target's acknowledgment at %0d",
                         stash_records[first].write_comp_cycle, stash_records[first].comp_ack_cycle));
  end

  // The target is left without the line, and a later read finds W2's data
  if (ca_line_state(TARGET, line) != 3'd0) begin
    test_error($sformatf("stash_review_s7: ca%0d holds line %h in state %0d, expected I", TARGET, line,
                         ca_line_state(TARGET, line)));
  end
  stash_expect_counts("stash_review_s7", 0, transient_offer ? 1 : 0, 0, transient_offer ? 1 : 2);
  ca_read(12, addr_of(line, 0), data);
  if (data != second_line) test_error($sformatf("stash_review_s7: line %h read %h, expected %h", line, data, second_line));
  reg_write(REG_WAY_MASK0 + 12'h4, 32'h0000_FFFF);
  drop_list.push_back(line);
  drop_list.push_back(busy_line);
  drop_lines();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_review_s7");
endtask

// The target moves from partition 0 (ways 0 to 7) to partition 1 (ways 8 to 15) after a stashing
// write's lookup and before its install. The install uses the partition that the write's tracker
// recorded, so it evicts a line of ways 0 to 7 and never one of partition 1.
localparam int unsigned STASH_S8_HELD = 16;

task automatic test_stash_review_s8();
  localparam int TARGET = 3;
  localparam int WRITER = NUM_CA;
  localparam int unsigned SET = STASH_S8_SET;
  int holders[4];
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] held[STASH_S8_HELD];
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  longint offer_at;
  longint moved_at;
  longint admitted;
  longint answer_at;
  rsp_in_flit_t answer;
  int htid;
  int way;
  int victims_own;
  int victims_other;
  review_settle();

  // CAs 0 and 1 fill ways 0 to 7 for partition 0, CAs 8 and 9 fill ways 8 to 15 for partition 1
  holders = '{0, 1, 8, 9};
  set_partition(8, 1);
  set_partition(9, 1);
  reg_write(REG_WAY_MASK0, 32'h0000_00FF);
  reg_write(REG_WAY_MASK0 + 12'h4, 32'h0000_FF00);
  line = line_in_set(SET, 0);
  for (int index = 0; index < STASH_S8_HELD; index++) begin
    held[index] = line_in_set(SET, 1 + index);
    ca_read(holders[index / 4], addr_of(held[index], 0), data);
  end
  for (int index = 0; index < STASH_S8_HELD; index++) begin
    way = sf_way_of(held[index]);
    if (way < 0 || (index < 8) != (way < 8)) begin
      test_error($sformatf("setup: line %0d of ca%0d sits in way %0d", index, holders[index / 4], way));
    end
  end

  // Move the target once the offer shows that the lookup is done, while its take answer is held back
  stash_enable(4'b0011);
  stash_policy(TARGET, STASH_FORCE_TAKE);
  ca_stash_answer_delay[TARGET] = STASH_SLOW_ANSWER;
  memory_before = u_mem.read_line(line);
  expected = stash_io_line(64'h5800_0000);
  stash_snapshot_counts();
  stash_clear_logs();
  fork
    stash_io_write(WRITER, line, 64'h5800_0000, '1, 12, 1'b0, TARGET);
    begin
      stash_wait_offer(line, offer_at);
      set_partition(TARGET, 1);
      moved_at = longint'(cycle);
    end
  join
  ca_stash_answer_delay[TARGET] = 0;
  repeat (200) @(posedge clk);
  htid = stash_write_htid(WRITER, line, admitted);
  answer_at = stash_answer_cycle(TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, admitted, answer);
  $display("INFO stash_review_s8: admitted %0d, offer %0d, target moved by %0d, answer %0d", admitted, offer_at,
           moved_at, answer_at);

  // The case holds only if the move landed between the write's lookup and the take answer
  if (offer_at < 0 || answer_at < 0 || moved_at >= answer_at) begin
    test_error($sformatf("setup: target moved by %0d, offer at %0d, answer at %0d", moved_at, offer_at, answer_at));
  end
  stash_check_outcome("stash_review_s8", WRITER, line, TARGET, OUTCOME_TAKE, expected, memory_before, 1'b0);

  // One victim, from partition 0's ways, and the stashed line in those ways
  victims_own = 0;
  victims_other = 0;
  for (int index = 0; index < STASH_S8_HELD; index++) begin
    if (index < 8) victims_own += stash_victim_count(held[index], admitted, cycle) != 0;
    else victims_other += stash_victim_count(held[index], admitted, cycle) != 0;
  end
  way = sf_way_of(line);
  $display("INFO stash_review_s8: victims in ways 0 to 7 %0d, in ways 8 to 15 %0d, stashed line in way %0d",
           victims_own, victims_other, way);
  if (victims_own != 1 || victims_other != 0) begin
    test_error($sformatf("stash_review_s8: %0d victims of partition 0 and %0d of partition 1, expected one of partition 0",
                         victims_own, victims_other));
  end
  if (way < 0 || way >= 8) test_error($sformatf("stash_review_s8: the stashed line sits in way %0d, expected 0 to 7", way));
  stash_expect_counts("stash_review_s8", 1, 0, 0, 0);
  stash_expect_line("stash_review_s8", TARGET, line, 3'd3, expected);
  drop_list.push_back(line);
  foreach (held[index]) drop_list.push_back(held[index]);
  drop_lines();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_review_s8");
endtask

// ---------------------------------------------------------------------------
// Outcomes and their causes

// Send one stashing write and check its outcome
task automatic stash_write_case(input string what, input int writer, input logic [LINE_W-1:0] line,
                                input int target, input logic partial, input logic [63:0] value,
                                input stash_expect_e outcome);
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  memory_before = u_mem.read_line(line);
  expected = stash_after_write(line, value, partial ? STASH_WORD3_MASK : '1);
  stash_io_write(writer, line, value, partial ? STASH_WORD3_MASK : '1, 9, partial, target);
  repeat (50) @(posedge clk);
  stash_check_outcome(what, writer, line, target, outcome, expected, memory_before, 1'b0);
  if (outcome == OUTCOME_TAKE) stash_expect_line(what, target, line, 3'd3, expected);
  else expect_state(target, line, 3'd0);
endtask

// Flip two data bits of one way's tag word, which loses it for the next lookup of the row
task automatic stash_lose_tag(input int unsigned set, input int unsigned way);
  sf_flip_word(set, way, 1'b1, '{4, 9});
endtask

// Hold a target's next answers in the fabric, then lose a tag word of the set once the write is offered
task automatic stash_error_at_install(input int target, input logic [LINE_W-1:0] line, input int unsigned ways[$]);
  longint offer_at;
  u_fabric.rsp_in_last[target] = u_fabric.cycle + 200;
  stash_wait_offer(line, offer_at);
  repeat (4) @(posedge clk);
  foreach (ways[index]) stash_lose_tag(set_of(line), ways[index]);
endtask

task automatic test_stash_outcomes();
  localparam int WRITER = NUM_CA;
  localparam int WRITER_OFF = NUM_CA + 1;
  localparam int TARGET = 3;
  localparam int DECLINER = 4;
  localparam int TARGET_OFF = 8;
  localparam int OTHER_PART = 6;
  localparam int OWNER = 10;
  localparam int BUSY_READER = 9;
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  int unsigned io_before;
  int htid;
  review_settle();

  // Partition 1 may stash; partition 0 may not; ca6 sits in partition 2
  set_partition(WRITER, 1);
  set_partition(TARGET, 1);
  set_partition(DECLINER, 1);
  set_partition(BUSY_READER, 1);
  set_partition(OTHER_PART, 2);
  stash_enable(4'b0010);
  stash_policy(TARGET, STASH_FORCE_TAKE);
  stash_policy(DECLINER, STASH_FORCE_DECLINE);
  stash_policy(TARGET_OFF, STASH_FORCE_TAKE);
  stash_policy(OTHER_PART, STASH_FORCE_TAKE);
  u_ref.ref_allow_sweep_victims(1'b1);

  // Take and decline
  stash_snapshot_counts();
  stash_clear_logs();
  stash_write_case("stash_outcomes take", WRITER, line_in_set(STASH_OUTCOME_SET, 0), TARGET, 1'b0, 64'h5600_0000,
                   OUTCOME_TAKE);
  stash_expect_counts("stash_outcomes take", 1, 0, 0, 0);
  stash_snapshot_counts();
  stash_clear_logs();
  stash_write_case("stash_outcomes decline", WRITER, line_in_set(STASH_OUTCOME_SET + 1, 0), DECLINER, 1'b1,
                   64'h5600_0100, OUTCOME_DECLINE);
  stash_expect_counts("stash_outcomes decline", 0, 1, 0, 0);

  // Drop: the writer's partition has stashing off
  stash_snapshot_counts();
  stash_clear_logs();
  stash_write_case("stash_outcomes drop, partition disabled", WRITER_OFF, line_in_set(STASH_OUTCOME_SET + 2, 0),
                   TARGET_OFF, 1'b0, 64'h5600_0200, OUTCOME_DROP);
  stash_expect_counts("stash_outcomes drop, partition disabled", 0, 0, 1, 0);

  // Drop: the target is in another partition
  stash_snapshot_counts();
  stash_clear_logs();
  stash_write_case("stash_outcomes drop, other partition", WRITER, line_in_set(STASH_OUTCOME_SET + 3, 0), OTHER_PART,
                   1'b0, 64'h5600_0300, OUTCOME_DROP);
  stash_expect_counts("stash_outcomes drop, other partition", 0, 0, 1, 0);

  // Drop: the write's lookup finds a lost tag word in its row
  stash_snapshot_counts();
  stash_clear_logs();
  clear_error_state();
  stash_lose_tag(STASH_OUTCOME_SET + 4, 7);
  stash_write_case("stash_outcomes drop, filter error", WRITER, line_in_set(STASH_OUTCOME_SET + 4, 0), TARGET, 1'b0,
                   64'h5600_0400, OUTCOME_DROP);
  stash_expect_counts("stash_outcomes drop, filter error", 0, 0, 1, 0);
  stash_expect_filter_log("stash_outcomes drop, filter error", ERR_CODE_TAG_REBUILT, STASH_OUTCOME_SET + 4);

  // Cancel: the only way of the partition's mask is busy with a slow read
  reg_write(REG_WAY_MASK0 + 12'h4, 32'h0000_0001);
  stash_snapshot_counts();
  stash_clear_logs();
  line = line_in_set(STASH_OUTCOME_SET + 6, 0);
  fork
    stash_slow_read(line_in_set(STASH_OUTCOME_SET + 6, 1), STASH_SLOW_FILL);
    ca_read(BUSY_READER, addr_of(line_in_set(STASH_OUTCOME_SET + 6, 1), 0), data);
    begin
      repeat (60) @(posedge clk);
      stash_write_case("stash_outcomes cancel, no way", WRITER, line, TARGET, 1'b0, 64'h5600_0600, OUTCOME_CANCEL);
    end
  join
  stash_expect_counts("stash_outcomes cancel, no way", 0, 0, 0, 1);
  reg_write(REG_WAY_MASK0 + 12'h4, 32'h0000_FFFF);

  // Cancel: the install lookup finds a lost tag word
  stash_snapshot_counts();
  stash_clear_logs();
  clear_error_state();
  line = line_in_set(STASH_OUTCOME_SET + 7, 0);
  fork
    stash_error_at_install(TARGET, line, '{7});
    stash_write_case("stash_outcomes cancel, filter error", WRITER, line, TARGET, 1'b0, 64'h5600_0700, OUTCOME_CANCEL);
  join
  stash_expect_counts("stash_outcomes cancel, filter error", 0, 0, 0, 1);
  stash_expect_filter_log("stash_outcomes cancel, filter error", ERR_CODE_TAG_REBUILT, STASH_OUTCOME_SET + 7);
  clear_error_state();

  // ERR_CTRL.CLEAR_COUNTS keeps the stash counts, STASH_CTRL.CLEAR_COUNTS clears them and reads 0
  begin
    logic [APB_DATA_W-1:0] value;
    stash_snapshot_counts();
    reg_write(REG_ERR_CTRL, ERR_CTRL_CLEAR_COUNTS);
    stash_expect_counts("stash_outcomes error count clear", 0, 0, 0, 0);
    reg_write(REG_STASH_CTRL, (APB_DATA_W'(1) << STASH_CLEAR_BIT) | APB_DATA_W'(stash_enable_shadow));
    repeat (STASH_COUNT_SETTLE) @(posedge clk);
    reg_read(REG_STASH_CTRL, value);
    if (value != APB_DATA_W'(stash_enable_shadow)) begin
      test_error($sformatf("stash_outcomes: STASH_CTRL reads %h after a count clear, expected %h", value,
                           stash_enable_shadow));
    end
    for (int index = 0; index < STASH_COUNTS; index++) begin
      reg_read(REG_STASH_TAKEN + APB_ADDR_W'(4 * index), value);
      if (value != 0) test_error($sformatf("stash_outcomes: %s reads %0d after STASH_CTRL.CLEAR_COUNTS",
                                           stash_count_name(index), value));
    end
  end

  // Drop: the owner's line is lost, so the merged line is flagged (last, because a design assertion may
  // stop the run here)
  line = line_in_set(STASH_OUTCOME_SET + 5, 0);
  owner_ack_setup(OWNER, line, 64'h5600_0500);
  stash_snapshot_counts();
  stash_clear_logs();
  io_before = io_errors(WRITER);
  u_ref.ref_expect_buffer_error(line);
  memory_before = u_mem.read_line(line);
  fork
    stash_io_write(WRITER, line, 64'h5600_0510, STASH_WORD3_MASK, 9, 1'b1, TARGET);
    turn_owner_snoop(OWNER, line, htid);
  join
  repeat (50) @(posedge clk);
  stash_check_outcome("stash_outcomes drop, flagged line", WRITER, line, TARGET, OUTCOME_DROP, '0, memory_before,
                      1'b1);
  excuse_io_fault(WRITER, io_before, "stash_outcomes flagged line");
  stash_expect_counts("stash_outcomes drop, flagged line", 0, 0, 1, 0);
  expect_state(TARGET, line, 3'd0);
  shn_sb_pkg::sb_set_line(line, u_mem.read_line(line));
  clear_error_state();

  // Later requests find the lines as the outcomes left them
  for (int index = 0; index < 8; index++) begin
    ca_read(12, addr_of(line_in_set(STASH_OUTCOME_SET + index, 0), 0), data);
    drop_list.push_back(line_in_set(STASH_OUTCOME_SET + index, 0));
  end
  drop_list.push_back(line_in_set(STASH_OUTCOME_SET + 6, 1));
  drop_lines();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_outcomes");
endtask

// A partial stashing write over a line that another CA holds dirty: the target takes the owner's
// bytes merged with the writer's, and memory keeps its old line through the target writes it back
task automatic test_stash_dirty_partial();
  localparam int TARGET = 3;
  localparam int OWNER = 7;
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  review_settle();
  stash_enable(4'b0001);
  for (int round = 0; round < 2; round++) begin
    string what;
    what = round == 0 ? "stash_dirty_partial take" : "stash_dirty_partial decline";
    line = line_in_set(STASH_CASE_SET + round, 0);
    stash_policy(TARGET, round == 0 ? STASH_FORCE_TAKE : STASH_FORCE_DECLINE);
    ca_write(OWNER, addr_of(line, 1), 64'h5700_0000 | 64'(round));
    expect_state(OWNER, line, 3'd3);
    memory_before = u_mem.read_line(line);
    expected = stash_after_write(line, 64'h5710_0000 | 64'(round), STASH_WORD3_MASK);
    if (expected[1*64+:64] != (64'h5700_0000 | 64'(round))) test_error("setup: the owner's store is not expected");
    stash_snapshot_counts();
    stash_clear_logs();
    stash_io_write(NUM_CA, line, 64'h5710_0000 | 64'(round), STASH_WORD3_MASK, 10, 1'b1, TARGET);
    repeat (50) @(posedge clk);
    if (stash_snoop_count(SNP_INV_HOME, OWNER, line, 0, cycle) != 1) begin
      test_error($sformatf("%s: the owner got no SNP_INV_HOME", what));
    end
    stash_check_outcome(what, NUM_CA, line, TARGET, round == 0 ? OUTCOME_TAKE : OUTCOME_DECLINE, expected,
                        memory_before, 1'b0);
    stash_expect_counts(what, round == 0 ? 1 : 0, round == 0 ? 0 : 1, 0, 0);
    expect_state(OWNER, line, 3'd0);
    if (round == 0) begin
      stash_expect_line(what, TARGET, line, 3'd3, expected);

      // The target's write-back brings the merged line to memory
      ca_evict(TARGET, addr_of(line, 0));
      repeat (100) @(posedge clk);
      if (u_mem.read_line(line) != expected) begin
        test_error($sformatf("%s: memory %h after the target's write-back, expected %h", what, u_mem.read_line(line),
                             expected));
      end
    end else begin
      expect_state(TARGET, line, 3'd0);
    end
    drop_list.push_back(line);
    drop_lines();
  end
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_dirty_partial");
endtask

// The target's own write-back of the line races the stashing write. A write-back admitted first is
// served first and the stash may be taken; one sent after the write's admission makes the target
// decline, and it is then answered stale.
task automatic test_stash_target_wb();
  localparam int TARGET = 3;
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] dirty;
  logic [LINE_BITS-1:0] memory_before;
  longint wb_at;
  longint wb_end;
  longint admitted;
  longint offer_at;
  int htid;
  review_settle();
  stash_enable(4'b0001);
  stash_policy(TARGET, STASH_FORCE_TAKE);

  // Write-back admitted first
  line = line_in_set(STASH_CASE_SET + 2, 0);
  ca_write(TARGET, addr_of(line, 2), 64'h5800_0001);
  dirty = shn_sb_pkg::sb_expected(line);
  expected = stash_io_line(64'h5810_0000);
  stash_snapshot_counts();
  stash_clear_logs();
  fork
    ca_evict(TARGET, addr_of(line, 0));
    begin
      stash_wait_responses(RSPO_DBUF_GRANT, TARGET, 1);
      memory_before = dirty;
      stash_io_write(NUM_CA, line, 64'h5810_0000, '1, 11, 1'b0, TARGET);
    end
  join
  repeat (50) @(posedge clk);
  wb_end = stash_memory_cycle(stash_write_ends, line, 0);
  offer_at = stash_offer_cycle(line, 0);
  if (wb_end < 0 || offer_at < 0 || offer_at <= wb_end) begin
    test_error($sformatf("stash_target_wb earlier: offer at %0d, not after the write-back's response at %0d",
                         offer_at, wb_end));
  end
  if (stash_snoop_count(SNP_INV, TARGET, line, 0, cycle) != 0) begin
    test_error("stash_target_wb earlier: the target was invalidated after its write-back");
  end
  stash_check_outcome("stash_target_wb earlier", NUM_CA, line, TARGET, OUTCOME_TAKE, expected, dirty, 1'b0);
  stash_expect_counts("stash_target_wb earlier", 1, 0, 0, 0);
  stash_expect_line("stash_target_wb earlier", TARGET, line, 3'd3, expected);
  drop_list.push_back(line);
  drop_lines();

  // Write-back sent after the write's admission: the target's snoops are slow to reach it
  line = line_in_set(STASH_CASE_SET + 3, 0);
  ca_write(TARGET, addr_of(line, 2), 64'h5800_0002);
  memory_before = u_mem.read_line(line);
  expected = stash_io_line(64'h5820_0000);
  stash_snapshot_counts();
  stash_clear_logs();
  stale_completions = 0;
  u_fabric.snp_last[TARGET] = u_fabric.cycle + 100;
  fork
    stash_io_write(NUM_CA, line, 64'h5820_0000, '1, 11, 1'b0, TARGET);
    begin
      stash_wait_admitted(NUM_CA, line, htid);
      ca_evict(TARGET, addr_of(line, 0));
    end
  join
  repeat (100) @(posedge clk);
  htid = stash_write_htid(NUM_CA, line, admitted);
  wb_at = stash_request_cycle(TARGET, REQ_WRITE_BACK, line, 0);
  offer_at = stash_offer_cycle(line, admitted);
  if (wb_at < 0 || wb_at <= admitted || (offer_at >= 0 && wb_at >= offer_at)) begin
    test_error($sformatf("setup: write-back at %0d, not between the write's admission at %0d and its offer at %0d",
                         wb_at, admitted, offer_at));
  end
  stash_check_outcome("stash_target_wb later", NUM_CA, line, TARGET, OUTCOME_DECLINE, expected, memory_before, 1'b0);
  begin
    int stale;
    stale = 0;
    foreach (stash_responses[index]) begin
      if (stash_responses[index].flit.opcode == RSPO_COMP_STALE && stash_responses[index].flit.dst == AGENT_W'(TARGET))
        stale++;
    end
    if (stale != 1) test_error($sformatf("stash_target_wb later: %0d stale completions to the target, expected 1",
                                         stale));
  end
  stash_expect_counts("stash_target_wb later", 0, 1, 0, 0);
  expect_state(TARGET, line, 3'd0);
  drop_list.push_back(line);
  drop_lines();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_target_wb");
endtask

// An install that must evict a valid way of the target's partition. The victim is chosen by the
// replacement rule among that partition's ways only, and is back-invalidated like any other.
task automatic test_stash_victim();
  localparam int TARGET = 3;
  localparam int HOLDER = 9;
  localparam int OUTSIDER = 0;
  localparam int unsigned SET = STASH_CASE_SET + 4;
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] kept[3];
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  longint admitted;
  longint answer_at;
  longint victim_at;
  rsp_in_flit_t answer;
  int htid;
  review_settle();
  set_partition(TARGET, 1);
  set_partition(HOLDER, 1);
  set_partition(NUM_CA, 1);
  reg_write(REG_WAY_MASK0 + 12'h4, 32'h0000_0003);
  stash_enable(4'b0010);
  stash_policy(TARGET, STASH_FORCE_TAKE);

  // Ways 0 and 1 hold dirty lines of partition 1, way 2 a clean line of partition 0
  line = line_in_set(SET, 0);
  for (int index = 0; index < 3; index++) kept[index] = line_in_set(SET, 1 + index);
  ca_write(HOLDER, addr_of(kept[0], 0), 64'h5900_0000);
  ca_write(HOLDER, addr_of(kept[1], 0), 64'h5900_0001);
  ca_read(OUTSIDER, addr_of(kept[2], 0), data);
  for (int index = 0; index < 3; index++) begin
    if (sf_way_of(kept[index]) != index) begin
      test_error($sformatf("setup: line %0d sits in way %0d, expected %0d", index, sf_way_of(kept[index]), index));
    end
  end

  // Way 1 was touched last among the candidates, so the walk reaches way 0
  memory_before = u_mem.read_line(line);
  expected = stash_io_line(64'h5910_0000);
  stash_snapshot_counts();
  stash_clear_logs();
  stash_write_case("stash_victim", NUM_CA, line, TARGET, 1'b0, 64'h5910_0000, OUTCOME_TAKE);
  repeat (200) @(posedge clk);
  htid = stash_write_htid(NUM_CA, line, admitted);
  answer_at = stash_answer_cycle(TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, admitted, answer);
  victim_at = -1;
  foreach (stash_snoops[index]) begin
    if (stash_snoops[index].flit.htid >= HTID_W'(NUM_TRK) && victim_at < 0) victim_at = longint'(stash_snoops[index].cycle);
  end
  if (stash_victim_count(kept[0], 0, cycle) != 1 || stash_snoop_count(SNP_INV_HOME, HOLDER, kept[0], 0, cycle) != 1) begin
    test_error($sformatf("stash_victim: way 0's line got %0d victim snoops, expected one SNP_INV_HOME to its owner",
                         stash_victim_count(kept[0], 0, cycle)));
  end
  if (victim_at >= 0 && victim_at <= answer_at) begin
    test_error($sformatf("stash_victim: victim snoop at %0d before the take answer at %0d", victim_at, answer_at));
  end
  if (stash_victim_count(kept[1], 0, cycle) != 0) test_error("stash_victim: way 1 was made a victim");
  if (stash_victim_count(kept[2], 0, cycle) != 0) test_error("stash_victim: a way of another partition was made a victim");
  if (sf_way_of(line) != 0) test_error($sformatf("stash_victim: the stashed line sits in way %0d, expected 0",
                                                 sf_way_of(line)));
  if (u_mem.read_line(kept[0]) != shn_sb_pkg::sb_expected(kept[0])) begin
    test_error("stash_victim: the victim's dirty line is not in memory");
  end
  stash_expect_counts("stash_victim", 1, 0, 0, 0);
  expect_state(HOLDER, kept[0], 3'd0);
  expect_state(HOLDER, kept[1], 3'd3);
  expect_state(OUTSIDER, kept[2], 3'd2);
  drop_list.push_back(line);
  foreach (kept[index]) drop_list.push_back(kept[index]);
  drop_lines();
  review_finish(20000);
  stash_victim_full();
  check_occupancy("stash_victim");
endtask

// An install that needs a victim while partition 1 holds every victim entry it may take waits for
// a victim to end and is then taken, not cancelled
localparam int unsigned STASH_FULL_FIRST_SET = 2000;
localparam int unsigned STASH_FULL_SETS = NUM_VIC - (NUM_PARTS - 1);
localparam int unsigned STASH_FULL_HOLD = 800;

task automatic stash_victim_full();
  localparam int TARGET = 3;
  int holders[2];
  int requesters[2];
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] held;
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] status;
  longint unsigned hold_start;
  longint admitted;
  longint answer_at;
  longint first_answer;
  longint beat_at;
  rsp_in_flit_t answer;
  int htid;
  fork_helper_enter("stash_victim_full");
  holders = '{9, 11};
  requesters = '{10, 12};
  foreach (holders[index]) set_partition(holders[index], 1);
  foreach (requesters[index]) set_partition(requesters[index], 1);
  reg_write(REG_WAY_MASK0 + 12'h4, 32'h0000_0001);

  // Way 0 of every set holds a holder's line, one set more than the partition has victim entries
  for (int index = 0; index <= STASH_FULL_SETS; index++) begin
    fork
      automatic int number = index;
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(holders[number % 2], addr_of(line_in_set(STASH_FULL_FIRST_SET + number, 0), 0), value);
      end
    join_none
  end
  wait fork;
  repeat (50) @(posedge clk);

  // Hold the holders' answers, then miss in every set but the last
  stash_clear_logs();
  hold_start = u_fabric.cycle;
  foreach (holders[index]) begin
    u_fabric.rsp_in_last[holders[index]] = hold_start + STASH_FULL_HOLD;
    u_fabric.dat_in_last[holders[index]] = hold_start + STASH_FULL_HOLD;
  end
  for (int index = 0; index < STASH_FULL_SETS; index++) begin
    fork
      automatic int number = index;
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(requesters[number % 2], addr_of(line_in_set(STASH_FULL_FIRST_SET + number, 1), 0), value);
      end
    join_none
  end
  repeat (100) @(posedge clk);
  reg_read(REG_STATUS, status);
  $display("INFO stash_victim full: VIC_FREE %0d with %0d victims held", status[20:16], STASH_FULL_SETS);
  if (status[20:16] != 5'(NUM_PARTS - 1)) begin
    test_error($sformatf("setup: VIC_FREE reads %0d, expected %0d left for the other partitions", status[20:16],
                         NUM_PARTS - 1));
  end

  // The stash of the last set must wait for a victim entry
  line = line_in_set(STASH_FULL_FIRST_SET + STASH_FULL_SETS, 1);
  held = line_in_set(STASH_FULL_FIRST_SET + STASH_FULL_SETS, 0);
  stash_snapshot_counts();
  stash_write_case("stash_victim full", NUM_CA, line, TARGET, 1'b0, 64'h5920_0000, OUTCOME_TAKE);
  wait fork;
  htid = stash_write_htid(NUM_CA, line, admitted);
  answer_at = stash_answer_cycle(TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, admitted, answer);
  first_answer = -1;
  foreach (stash_answers[index]) begin
    if ((stash_answers[index].flit.src == AGENT_W'(holders[0]) || stash_answers[index].flit.src == AGENT_W'(holders[1]))
        && first_answer < 0) first_answer = longint'(stash_answers[index].cycle);
  end
  beat_at = stash_first_beat_cycle(TARGET, answer_at);
  if (first_answer < 0 || beat_at < first_answer) begin
    test_error($sformatf("stash_victim full: stash beats at %0d before the first victim answer at %0d", beat_at,
                         first_answer));
  end
  if (stash_victim_count(held, 0, cycle) != 1) test_error("stash_victim full: the install made no victim of way 0");
  stash_expect_counts("stash_victim full", 1, 0, 0, 0);
  for (int index = 0; index <= STASH_FULL_SETS; index++) begin
    drop_list.push_back(line_in_set(STASH_FULL_FIRST_SET + index, 0));
    drop_list.push_back(line_in_set(STASH_FULL_FIRST_SET + index, 1));
  end
  drop_lines();
  reg_write(REG_WAY_MASK0 + 12'h4, 32'h0000_FFFF);
  review_finish(20000);
  fork_helper_leave("stash_victim_full");
endtask

// A partition at its pool limit while a stash is in flight: the install takes no vector and leaves
// a pointer-mode entry, which the next unique request shows by snooping the target alone
task automatic test_stash_pool_empty();
  localparam int TARGET = 3;
  localparam int unsigned SET = STASH_CASE_SET + 5;
  int readers[4];
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] pool;
  longint offer_at;
  longint admitted;
  int htid;
  readers = '{9, 10, 11, 12};
  review_settle();
  set_partition(TARGET, 1);
  foreach (readers[index]) set_partition(readers[index], 1);
  set_partition(NUM_CA, 1);
  set_pool_limit(1, 1);
  stash_enable(4'b0010);
  stash_policy(TARGET, STASH_FORCE_TAKE);
  line = line_in_set(SET, 0);
  stash_snapshot_counts();
  stash_clear_logs();

  // The first full-map entry takes the partition's only vector while the take answer is held back
  u_fabric.rsp_in_last[TARGET] = u_fabric.cycle + 900;
  fork
    stash_write_case("stash_pool_empty", NUM_CA, line, TARGET, 1'b0, 64'h5a00_0000, OUTCOME_TAKE);
    begin
      stash_wait_offer(line, offer_at);
      foreach (readers[index]) ca_read(readers[index], addr_of(line_in_set(SET + 1, 0), 0), data);
      reg_read(REG_OCC_POOL0 + 12'h10, pool);
      if (pool != 1) test_error($sformatf("setup: OCC_POOL1 reads %0d with four sharers, expected 1", pool));
      foreach (readers[index]) ca_read(readers[index], addr_of(line_in_set(SET + 2, 0), 0), data);
      htid = stash_write_htid(NUM_CA, line, admitted);
      if (stash_response_cycle(RSPO_WRITE_COMP, NUM_CA, htid, admitted) >= 0) begin
        test_error("setup: the stash ended before the pool limit was reached");
      end
    end
  join
  stash_expect_counts("stash_pool_empty", 1, 0, 0, 0);
  reg_read(REG_OCC_POOL0 + 12'h10, pool);
  if (pool != 1) test_error($sformatf("stash_pool_empty: OCC_POOL1 reads %0d after the install, expected 1", pool));

  // The next unique request snoops the target only
  stash_clear_logs();
  ca_write(readers[0], addr_of(line, 0), 64'h5a00_1000);
  for (int agent = 0; agent < NUM_CA; agent++) begin
    if (stash_snoop_count(SNP_INV, agent, line, 0, cycle) != 0) begin
      test_error($sformatf("stash_pool_empty: ca%0d invalidated, so the installed entry was not a sole owner", agent));
    end
  end
  if (stash_snoop_count(SNP_FWD_UNIQUE, TARGET, line, 0, cycle) != 1) begin
    test_error("stash_pool_empty: the unique request was not forwarded by the target");
  end
  expect_state(TARGET, line, 3'd0);
  drop_list.push_back(line);
  drop_list.push_back(line_in_set(SET + 1, 0));
  drop_list.push_back(line_in_set(SET + 2, 0));
  drop_lines();
  set_pool_limit(1, FMP_VECTORS);
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_pool_empty");
endtask

// One ordered stream mixing stashed and unstashed writes, read from its last line back to its first
// by a CA and an I/O agent. A reader that has seen a write must see every older write of the stream.
localparam int unsigned STASH_MIX_WRITES = 6;

function automatic logic stash_mix_new(input logic [LINE_BITS-1:0] data, input int index);
  logic [63:0] value;
  value = 64'h5b00_0000 + 64'(index << 8);
  return index inside {3, 4} ? data[3*64+:64] == value + 64'd3 : data[0+:64] == value;
endfunction

logic stash_mix_done;

task automatic stash_mix_reader(input int agent, input logic [LINE_W-1:0] lines[STASH_MIX_WRITES]);
  int newest;
  int passes;
  newest = -1;
  passes = 0;
  while (1) begin
    logic last_pass;
    last_pass = stash_mix_done;
    for (int index = STASH_MIX_WRITES - 1; index >= 0; index--) begin
      logic [LINE_BITS-1:0] data;
      if (agent >= NUM_CA) io_read(agent, addr_of(lines[index], 0), data);
      else begin
        if (ca_state(agent, lines[index]) != 3'd0) ca_evict(agent, addr_of(lines[index], 0));
        ca_read(agent, addr_of(lines[index], 0), data);
      end
      if (stash_mix_new(data, index)) begin
        if (index > newest) newest = index;
      end else if (index < newest) begin
        test_error($sformatf("stash_stream_mix: agent %0d saw write %0d of the stream but not write %0d", agent,
                             newest, index));
      end
    end
    passes++;
    if (last_pass) break;
  end
  if (newest != STASH_MIX_WRITES - 1) test_error($sformatf("stash_stream_mix: agent %0d never saw the last write", agent));
  $display("INFO stash_stream_mix: agent %0d read the stream %0d times", agent, passes);
endtask

task automatic test_stash_stream_mix();
  localparam int WRITER = NUM_CA;
  localparam int STREAM = 12;
  int targets[STASH_MIX_WRITES];
  logic partial[STASH_MIX_WRITES];
  logic [LINE_W-1:0] lines[STASH_MIX_WRITES];
  logic [LINE_BITS-1:0] expected[STASH_MIX_WRITES];
  logic [LINE_BITS-1:0] memory_before[STASH_MIX_WRITES];
  stash_expect_e outcomes[STASH_MIX_WRITES];
  longint comp_at[STASH_MIX_WRITES];
  longint admitted;
  int htid;

  // Stashed to ca3 and taken, unstashed, stashed to ca4 and declined
  targets = '{3, -1, 4, 3, -1, 3};
  partial = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0};
  outcomes = '{OUTCOME_TAKE, OUTCOME_DROP, OUTCOME_DECLINE, OUTCOME_TAKE, OUTCOME_DROP, OUTCOME_TAKE};
  review_settle();
  stash_enable(4'b0001);
  stash_policy(3, STASH_FORCE_TAKE);
  stash_policy(4, STASH_FORCE_DECLINE);
  stash_snapshot_counts();
  for (int index = 0; index < STASH_MIX_WRITES; index++) begin
    lines[index] = line_in_set(STASH_CASE_SET + 6 + index, 0);
    memory_before[index] = u_mem.read_line(lines[index]);
    expected[index] = stash_after_write(lines[index], 64'h5b00_0000 + 64'(index << 8),
                                        partial[index] ? STASH_WORD3_MASK : '1);
  end
  stash_clear_logs();
  stash_mix_done = 1'b0;
  fork
    begin
      for (int index = 0; index < STASH_MIX_WRITES; index++) begin
        fork
          automatic int number = index;
          begin
            if (targets[number] < 0) begin
              io_write(WRITER, addr_of(lines[number], 0), 64'h5b00_0000 + 64'(number << 8),
                       partial[number] ? STASH_WORD3_MASK : '1, STREAM, partial[number]);
            end else begin
              stash_io_write(WRITER, lines[number], 64'h5b00_0000 + 64'(number << 8),
                             partial[number] ? STASH_WORD3_MASK : '1, STREAM, partial[number], targets[number]);
            end
          end
        join_none
        stash_wait_responses(RSPO_ORDER_ACK, WRITER, index + 1);
        repeat (20) @(posedge clk);
      end
      wait fork;
      stash_mix_done = 1'b1;
    end
    stash_mix_reader(10, lines);
    stash_mix_reader(NUM_CA + 2, lines);
  join

  // Outcomes, and completions in stream order
  for (int index = 0; index < STASH_MIX_WRITES; index++) begin
    if (targets[index] >= 0) begin
      stash_check_outcome($sformatf("stash_stream_mix write %0d", index), WRITER, lines[index], targets[index],
                          outcomes[index], expected[index], memory_before[index], 1'b0);
    end else if (stash_offer_count(lines[index], 0, cycle) != 0) begin
      test_error($sformatf("stash_stream_mix: unstashed write %0d was offered", index));
    end
    htid = stash_write_htid(WRITER, lines[index], admitted);
    comp_at[index] = stash_response_cycle(RSPO_WRITE_COMP, WRITER, htid, admitted);
    if (comp_at[index] < 0 || (index > 0 && comp_at[index] <= comp_at[index-1])) begin
      test_error($sformatf("stash_stream_mix: RSPO_WRITE_COMP of write %0d at %0d, not after write %0d's at %0d",
                           index, comp_at[index], index - 1, index > 0 ? comp_at[index-1] : 0));
    end
  end
  stash_expect_counts("stash_stream_mix", 3, 1, 0, 0);
  foreach (lines[index]) drop_list.push_back(lines[index]);
  drop_lines();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_stream_mix");
endtask

// Double-bit filter errors found by the install lookup: one lost tag word of a valid way, a lost
// state word of a dirty way, and two lost tag words that poison two ways. Each install is
// cancelled, makes no sweep victim of its own line, and the line is found in memory afterwards.
task automatic stash_dbe_case(input string what, input logic [LINE_W-1:0] line, input int unsigned code,
                              input logic state_word, input int unsigned ways[$]);
  localparam int TARGET = 3;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  longint admitted;
  longint comp_at;
  longint offer_at;
  int htid;
  clear_error_state();
  snapshot_err_counts();
  stash_snapshot_counts();
  stash_clear_logs();
  fork
    begin
      u_fabric.rsp_in_last[TARGET] = u_fabric.cycle + 200;
      stash_wait_offer(line, offer_at);
      repeat (4) @(posedge clk);
      foreach (ways[index]) begin
        if (state_word) sf_flip_word(set_of(line), ways[index], 1'b0, '{2, 3});
        else stash_lose_tag(set_of(line), ways[index]);
      end
    end
    stash_write_case(what, NUM_CA, line, TARGET, 1'b0, 64'h5c00_0000 | 64'(set_of(line)), OUTCOME_CANCEL);
  join
  expected = stash_io_line(64'h5c00_0000 | 64'(set_of(line)));
  htid = stash_write_htid(NUM_CA, line, admitted);
  comp_at = stash_response_cycle(RSPO_WRITE_COMP, NUM_CA, htid, admitted);
  if (stash_victim_count(line, admitted, comp_at) != 0) test_error($sformatf("%s: the install made a victim of its line",
                                                                             what));
  stash_expect_counts(what, 0, 0, 0, 1);
  stash_expect_filter_log(what, code, set_of(line));
  expect_count_growth(ERR_CLASS_SF_DOUBLE, 1, 2, what);
  expect_irq(what, IRQ_SF_DBE_BIT, 1'b1);

  // A later read finds the written line
  ca_read(5, addr_of(line, 0), data);
  if (data != expected) test_error($sformatf("%s: read after the cancel returned %h, expected %h", what, data,
                                             expected));
  drop_list.push_back(line);
  drop_lines();
endtask

task automatic test_stash_install_dbe();
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] value;
  int unsigned waited;
  review_settle();
  stash_enable(4'b0001);
  stash_policy(3, STASH_FORCE_TAKE);
  u_ref.ref_allow_sweep_victims(1'b1);

  // A valid way's tag word, rebuilt from the XOR word
  ca_read(9, addr_of(line_in_set(STASH_CASE_SET + 12, 1), 0), data);
  stash_dbe_case("stash_install_dbe tag word", line_in_set(STASH_CASE_SET + 12, 0), ERR_CODE_TAG_REBUILT, 1'b0,
                 '{sf_way_of(line_in_set(STASH_CASE_SET + 12, 1))});

  // A dirty way's state word
  ca_write(9, addr_of(line_in_set(STASH_CASE_SET + 13, 1), 0), 64'h5c10_0000);
  stash_dbe_case("stash_install_dbe state word", line_in_set(STASH_CASE_SET + 13, 0), ERR_CODE_SF_STATE, 1'b1,
                 '{sf_way_of(line_in_set(STASH_CASE_SET + 13, 1))});
  if (u_mem.read_line(line_in_set(STASH_CASE_SET + 13, 1)) != shn_sb_pkg::sb_expected(
          line_in_set(STASH_CASE_SET + 13, 1))) begin
    test_error("stash_install_dbe state word: the dirty line with the lost state word is not in memory");
  end

  // Two tag words of idle ways, which become poisoned
  stash_dbe_case("stash_install_dbe poisoned ways", line_in_set(STASH_CASE_SET + 14, 0), ERR_CODE_SF_POISON, 1'b0,
                 '{10, 11});
  drop_list.push_back(line_in_set(STASH_CASE_SET + 12, 1));
  drop_list.push_back(line_in_set(STASH_CASE_SET + 13, 1));
  drop_lines();
  review_finish(20000);

  // Return the poisoned ways to invalid
  clear_error_state();
  reg_write(REG_POISON_CLEAR, 32'h1);
  wait_status_clear(STATUS_POISON_CLEAR_BUSY_BIT, 30000, "poison clear", waited);
  clear_error_state();
  check_occupancy("stash_install_dbe");
endtask

// Many stashes to one target from four writers at once, taken or declined at random. Each is answered
// and completed on its own txn, and the target ends with every taken line.
localparam int unsigned STASH_MANY_PER_WRITER = 6;

function automatic logic [LINE_W-1:0] stash_many_line(input int io, input int index);
  return line_in_set(STASH_MANY_SET + io * 8 + index, 0);
endfunction

function automatic logic [63:0] stash_many_value(input int io, input int index);
  return 64'h5d00_0000 + 64'(io << 12) + 64'(index << 8);
endfunction

// One writer's stream of stashing writes
// Post the writes without a fork, because Verilator shares the variables of a task that forks between
// concurrent calls of it, which sent every writer's later writes with the last writer's number.
task automatic stash_many_writer(input int io, input int target);
  int unsigned tags[STASH_MANY_PER_WRITER];
  logic ok;
  logic [LINE_BITS-1:0] data;

  // Send each write after the order ack of the one before
  for (int index = 0; index < STASH_MANY_PER_WRITER; index++) begin
    tags[index] = requests.post(NUM_CA + io, CMD_IO_WRITE_FULL, addr_of(stash_many_line(io, index), 0),
                                stash_many_value(io, index), '1, 8'(20 + io), {1'b1, 5'(target)});
    stash_wait_responses(RSPO_ORDER_ACK, NUM_CA + io, index + 1);
  end

  // Wait for every completion
  for (int index = 0; index < STASH_MANY_PER_WRITER; index++) begin
    while (!requests.done(tags[index])) @(posedge clk);
    requests.take(tags[index], ok, data);
    if (!ok) test_error($sformatf("stash_many: write %0d of agent %0d did not complete", index, NUM_CA + io));
  end
endtask

task automatic test_stash_many();
  localparam int TARGET = 3;
  logic [LINE_W-1:0] lines[NUM_IO][STASH_MANY_PER_WRITER];
  logic [LINE_BITS-1:0] expected[NUM_IO][STASH_MANY_PER_WRITER];
  logic [LINE_BITS-1:0] memory_before[NUM_IO][STASH_MANY_PER_WRITER];
  longint take_from[$];
  longint take_until[$];
  logic [TXN_W-1:0] take_txn[$];
  int unsigned taken;
  int unsigned declined;
  review_settle();
  ca_entry_limit[TARGET] = 64;
  stash_enable(4'b0001);
  stash_policy(TARGET, STASH_BY_RATE);
  stash_snapshot_counts();
  for (int io = 0; io < NUM_IO; io++) begin
    for (int index = 0; index < STASH_MANY_PER_WRITER; index++) begin
      lines[io][index] = stash_many_line(io, index);
      memory_before[io][index] = u_mem.read_line(lines[io][index]);
      expected[io][index] = stash_io_line(stash_many_value(io, index));
    end
  end
  stash_clear_logs();

  // Four streams, each write sent after the order ack of the one before
  for (int io = 0; io < NUM_IO; io++) begin
    fork
      automatic int writer = io;
      stash_many_writer(writer, TARGET);
    join_none
  end
  wait fork;

  // Each write's outcome follows its answer
  taken = 0;
  declined = 0;
  for (int io = 0; io < NUM_IO; io++) begin
    for (int index = 0; index < STASH_MANY_PER_WRITER; index++) begin
      longint admitted;
      longint answer_at;
      longint ack_at;
      rsp_in_flit_t answer;
      rsp_in_flit_t ack;
      int htid;
      htid = stash_write_htid(NUM_CA + io, lines[io][index], admitted);
      answer_at = stash_answer_cycle(TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, admitted, answer);
      if (answer_at < 0) begin
        test_error($sformatf("stash_many: write %0d of agent %0d got no stash answer", index, NUM_CA + io));
        continue;
      end
      if (answer.opcode == RSPI_STASH_TAKE) begin
        taken++;
        ack_at = stash_answer_cycle(TARGET, htid, RSPI_COMP_ACK, RSPI_COMP_ACK, answer_at + 1, ack);
        take_from.push_back(answer_at);
        take_until.push_back(ack_at);
        take_txn.push_back(answer.txn);
      end else begin
        declined++;
      end
      stash_check_outcome($sformatf("stash_many agent %0d write %0d", NUM_CA + io, index), NUM_CA + io,
                          lines[io][index], TARGET, answer.opcode == RSPI_STASH_TAKE ? OUTCOME_TAKE : OUTCOME_DECLINE,
                          expected[io][index], memory_before[io][index], 1'b0);
      if (answer.opcode == RSPI_STASH_TAKE) begin
        stash_expect_line("stash_many", TARGET, lines[io][index], 3'd3, expected[io][index]);
      end else begin
        expect_state(TARGET, lines[io][index], 3'd0);
      end
    end
  end

  // Takes open at once name different txn values
  foreach (take_txn[first]) begin
    foreach (take_txn[second]) begin
      if (first < second && take_txn[first] == take_txn[second] && take_from[first] <= take_until[second] &&
          take_from[second] <= take_until[first]) begin
        test_error($sformatf("setup: two open takes share txn %0d", take_txn[first]));
      end
    end
  end
  $display("INFO stash_many: %0d taken, %0d declined", taken, declined);
  if (taken == 0 || declined == 0) test_error($sformatf("setup: %0d taken and %0d declined, expected both kinds",
                                                        taken, declined));
  stash_expect_counts("stash_many", taken, declined, 0, 0);

  // Other agents read every line
  for (int io = 0; io < NUM_IO; io++) begin
    for (int index = 0; index < STASH_MANY_PER_WRITER; index++) begin
      logic [LINE_BITS-1:0] data;
      ca_read(4 + io, addr_of(lines[io][index], 0), data);
      if (data != expected[io][index]) test_error($sformatf("stash_many: line %h read %h after the stash",
                                                            lines[io][index], data));
      drop_list.push_back(lines[io][index]);
    end
  end
  drop_lines();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_many");
endtask

// Reset in mid-stash drops the stash without a message, and stashing is off after reset. A stashing
// write sent in the first cycle after reset goes ahead when software enables its partition during
// the initialization.
task automatic test_stash_reset();
  localparam int TARGET = 3;
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  logic [APB_DATA_W-1:0] value;
  logic ok;
  longint offer_at;
  longint released;
  review_settle();
  stash_enable(4'b0001);
  stash_policy(TARGET, STASH_FORCE_TAKE);

  // Reset while the target's take answer is on its way
  line = line_in_set(STASH_CASE_SET + 15, 0);
  stash_clear_logs();
  u_fabric.rsp_in_last[TARGET] = u_fabric.cycle + 300;
  fork
    begin
      logic [LINE_BITS-1:0] data;
      requests_run_stash(NUM_CA, CMD_IO_WRITE_FULL, addr_of(line, 0), 64'h5e00_0000, '1, 8'd13, TARGET, ok, data);
    end
  join_none
  stash_wait_offer(line, offer_at);
  repeat (20) @(posedge clk);
  strict_reset = 1'b1;
  aborts_expected = 1'b1;
  reset_home(20);
  released = longint'(cycle);
  wait fork;
  aborts_expected = 1'b0;
  foreach (stash_requests[index]) shn_sb_pkg::sb_set_line(stash_requests[index].flit.addr[PA_W-1:LINE_OFFSET_W],
                                                          u_mem.read_line(stash_requests[index].flit.addr[PA_W-1:LINE_OFFSET_W]));
  $display("INFO stash_reset: reset released at cycle %0d", released);

  // Nothing more of the dropped stash, and the registers at their reset values
  repeat (1500) @(posedge clk);
  foreach (stash_beats[index]) begin
    if (longint'(stash_beats[index].cycle) >= released) test_error("stash_reset: DAT_OUT beat after the reset");
  end
  foreach (stash_responses[index]) begin
    if (longint'(stash_responses[index].cycle) >= released) test_error("stash_reset: RSP_OUT flit after the reset");
  end
  if (stash_offer_count(line, released, cycle) != 0) test_error("stash_reset: the stash was offered again after reset");
  reg_read(REG_STASH_CTRL, value);
  if (value != 0) test_error($sformatf("stash_reset: STASH_CTRL reads %h after reset", value));
  for (int index = 0; index < STASH_COUNTS; index++) begin
    reg_read(REG_STASH_TAKEN + APB_ADDR_W'(4 * index), value);
    if (value != 0) test_error($sformatf("stash_reset: %s reads %0d after reset", stash_count_name(index), value));
  end
  stash_policy(TARGET, STASH_FORCE_TAKE);

  // A stashing write in the first cycle after reset, enabled during the initialization
  line = line_in_set(STASH_CASE_SET + 16, 0);
  memory_before = u_mem.read_line(line);
  expected = stash_io_line(64'h5e10_0000);
  stash_clear_logs();
  rst_n <= 1'b0;
  repeat (5) @(posedge clk);
  fork
    begin
      logic written;
      stash_io_write_after_reset(line, 64'h5e10_0000, 14, TARGET, written);
      if (!written) test_error("stash_reset: the write of the first cycle after reset did not complete");
    end
  join_none
  repeat (10) @(posedge clk);
  reset_ending = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  released = longint'(cycle) + 1;
  #1 reset_ending = 1'b0;
  repeat (2) @(posedge clk);
  if (stash_request_cycle(NUM_CA + 1, REQ_WR_FULL, line, 0) != released) begin
    test_error($sformatf("setup: the write reached the home at %0d, not in the first cycle after reset (%0d)",
                         stash_request_cycle(NUM_CA + 1, REQ_WR_FULL, line, 0), released));
  end
  stash_enable(4'b0001);
  stash_snapshot_counts();
  wait fork;
  stash_check_outcome("stash_reset first cycle", NUM_CA + 1, line, TARGET, OUTCOME_TAKE, expected, memory_before,
                      1'b0);
  stash_expect_counts("stash_reset first cycle", 1, 0, 0, 0);
  stash_expect_line("stash_reset first cycle", TARGET, line, 3'd3, expected);
  strict_reset = 1'b0;
  drop_list.push_back(line);
  drop_lines();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_reset");
endtask

// Cycles from a stashing write's admission to its first stash beat, with the home idle
task automatic test_perf_stash_latency();
  localparam int TARGET = 3;
  longint worst;
  longint worst_offer;
  longint worst_install;
  review_settle();
  stash_enable(4'b0001);
  stash_policy(TARGET, STASH_FORCE_TAKE);
  worst = -1;
  worst_offer = -1;
  worst_install = -1;
  for (int round = 0; round < 4; round++) begin
    logic [LINE_W-1:0] line;
    longint admitted;
    longint offer_at;
    longint answer_at;
    longint beat_at;
    rsp_in_flit_t answer;
    int htid;
    line = line_in_set(STASH_CASE_SET + 20 + round, 0);
    stash_clear_logs();
    stash_write_case("perf_stash_latency", NUM_CA, line, TARGET, 1'b0, 64'h5f00_0000 + 64'(round), OUTCOME_TAKE);
    htid = stash_write_htid(NUM_CA, line, admitted);
    offer_at = stash_offer_cycle(line, admitted);
    answer_at = stash_answer_cycle(TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, admitted, answer);
    beat_at = stash_first_beat_cycle(TARGET, admitted);
    if (htid < 0 || offer_at < 0 || answer_at < 0 || beat_at < 0) begin
      test_error("perf_stash_latency: the stash was not installed, so no figure");
      continue;
    end
    $display("INFO perf_stash_latency: round %0d admitted %0d, offer %0d, take %0d, first beat %0d", round, admitted,
             offer_at, answer_at, beat_at);
    if (beat_at - admitted > worst) worst = beat_at - admitted;
    if (offer_at - admitted > worst_offer) worst_offer = offer_at - admitted;
    if (beat_at - answer_at > worst_install) worst_install = beat_at - answer_at;
    drop_list.push_back(line);
    drop_lines();
  end
  if (worst >= 0) begin
    $display("FIGURE stash_latency_idle_cycles %0d.000 none", worst);
    $display("FIGURE stash_offer_idle_cycles %0d.000 none", worst_offer);
    $display("FIGURE stash_install_idle_cycles %0d.000 none", worst_install);
  end
  review_finish(20000);
endtask

// ---------------------------------------------------------------------------
// Cancels in the random stash runs

// Narrow partition 0's way mask, so that the lines of one set can hold every way busy
task automatic rand_stash_narrow_ways(input int unsigned ways);
  reg_write(REG_WAY_MASK0, APB_DATA_W'((32'(1) << ways) - 1));
  $display("INFO rand_sharing: partition 0 allocates ways 0 to %0d", ways - 1);
endtask

// Tell whether every codeword of a filter row is clean
function automatic logic sf_row_clean(input int unsigned set);
  sf_row_t row;
  row = sf_row_read(set);
  for (int way = 0; way < SF_WAYS; way++) begin
    if (!code_clean(row_code(row, tag_lsb(way), SF_TAG_CODE_W), SF_TAG_CODE_W) ||
        !code_clean(row_code(row, state_lsb(way), SF_STATE_CODE_W), SF_STATE_CODE_W)) begin
      return 1'b0;
    end
  end
  return code_clean(row_code(row, SF_XOR_LSB, SF_TAG_CODE_W), SF_TAG_CODE_W);
endfunction

// Lose the tag word of an unused way in the set of a taken stash, so that its install lookup can find the error
// Only ways outside partition 0's mask are damaged. They stay invalid, so the error makes no victim and no
// line that a CA holds goes unlisted. The reference model allows a drop or a cancel in the set from the damage
// until the row reads clean again.
task automatic rand_stash_filter_errors(input int unsigned ways, input int unsigned percent);
  int unsigned injected;
  injected = 0;
  if (ways >= SF_WAYS) begin
    test_error("rand_sharing: +stash_errors needs +stash_ways below 16, to leave ways that stay invalid");
    return;
  end
  while (!random_stop && random_done < random_target) begin
    logic [LINE_W-1:0] line;
    int unsigned set;
    int unsigned way;
    sf_tag_t tag;
    @(posedge clk);
    if (!rsp_in_valid || rsp_in_flit.opcode != RSPI_STASH_TAKE || !stash_open_by_htid.exists(int'(rsp_in_flit.htid)))
      continue;
    if ($urandom_range(99, 0) >= percent) continue;
    line = stash_records[stash_open_by_htid[int'(rsp_in_flit.htid)]].line;
    set  = set_of(line);
    way  = $urandom_range(SF_WAYS - 1, ways);
    tag  = way_tag(sf_row_read(set), way);
    if (tag.valid || !sf_row_clean(set)) continue;

    // Damage the row and wait until a lookup has written it clean
    u_ref.ref_filter_error_open(SET_W'(set));
    stash_lose_tag(set, way);
    injected++;
    while (!sf_row_clean(set) && !random_stop && random_done < random_target) @(posedge clk);
    if (sf_row_clean(set)) begin
      u_ref.ref_filter_error_close(SET_W'(set));
      $display("INFO rand_sharing: filter set %0d clean again at cycle %0d", set, cycle);
    end
  end
  $display("INFO rand_sharing: %0d tag words lost at stash takes", injected);
endtask

// Outcomes and causes reached by the random stash runs, as the reference model settles them
logic rand_stash_on;
logic [4:0] rand_stash_event;
int unsigned rand_stash_last[5];

initial begin
  rand_stash_on = 1'b0;
  rand_stash_event = '0;
  foreach (rand_stash_last[index]) rand_stash_last[index] = 0;
end

always @(posedge clk) begin
  int unsigned counts[5];
  counts = '{u_ref.stash_counts[STASH_TAKEN], u_ref.stash_counts[STASH_DECLINED], u_ref.stash_error_drops,
             u_ref.stash_busy_cancels, u_ref.stash_error_cancels};
  foreach (counts[index]) begin
    rand_stash_event[index] <= rand_stash_on && counts[index] > rand_stash_last[index];
    rand_stash_last[index] <= counts[index];
  end
end

// Count the outcomes from now on
task automatic rand_stash_count_outcomes();
  rand_stash_on = 1'b1;
endtask

cov_rand_stash_taken: cover property (@(posedge clk) rand_stash_event[0]);
cov_rand_stash_declined: cover property (@(posedge clk) rand_stash_event[1]);
cov_rand_stash_drop_error: cover property (@(posedge clk) rand_stash_event[2]);
cov_rand_stash_cancel_busy: cover property (@(posedge clk) rand_stash_event[3]);
cov_rand_stash_cancel_error: cover property (@(posedge clk) rand_stash_event[4]);

// Check that the run reached cancels, and by a filter error where errors were placed
// Skip the filter-error cancel check on two masked ways
// The reference model credits a cancel to busy ways while one other line of the set is in
// flight (two ways less one for a reservation), which the random traffic on a few lines a set
// nearly always has, so it counts no cancel that only a filter error explains there.
task automatic rand_stash_check_cancels(input logic errors_on, input int unsigned ways);
  $display("INFO rand_sharing: cancels allowed by busy ways %0d, by a filter error only %0d, drops by a filter error %0d",
           u_ref.stash_busy_cancels, u_ref.stash_error_cancels, u_ref.stash_error_drops);
  if (stash_seen(STASH_SEEN_CANCELLED) == 0) test_error("rand_sharing: no install was cancelled");
  if (errors_on && ways == 2) begin
    $display("INFO rand_sharing: filter-error cancel check skipped on two masked ways");
  end else if (errors_on && u_ref.stash_error_cancels == 0) begin
    test_error("rand_sharing: no cancel that only a filter error explains");
  end
endtask

// ---------------------------------------------------------------------------
// Entry points with their cycle limits

task automatic run_stash_test(input string name);
  case (name)
    "stash_review_s1": begin
      watchdog_cycles = 60000;
      fork
        test_stash_review_s1();
      join
    end
    "stash_review_s2": begin
      watchdog_cycles = 60000;
      fork
        test_stash_review_s2();
      join
    end
    "stash_review_s3": begin
      watchdog_cycles = 60000;
      fork
        test_stash_review_s3();
      join
    end
    "stash_review_s4": begin
      watchdog_cycles = 60000;
      fork
        test_stash_review_s4();
      join
    end
    "stash_review_s5": begin
      watchdog_cycles = 60000;
      fork
        test_stash_review_s5();
      join
    end
    "stash_review_s6": begin
      watchdog_cycles = 60000;
      fork
        test_stash_review_s6();
      join
    end
    "stash_review_s7": begin
      watchdog_cycles = 60000;
      fork
        test_stash_review_s7();
      join
    end
    "stash_review_s8": begin
      watchdog_cycles = 60000;
      fork
        test_stash_review_s8();
      join
    end
    "stash_outcomes": begin
      watchdog_cycles = 80000;
      fork
        test_stash_outcomes();
      join
    end
    "stash_dirty_partial": begin
      watchdog_cycles = 60000;
      fork
        test_stash_dirty_partial();
      join
    end
    "stash_target_wb": begin
      watchdog_cycles = 60000;
      fork
        test_stash_target_wb();
      join
    end
    "stash_victim": begin
      watchdog_cycles = 60000;
      fork
        test_stash_victim();
      join
    end
    "stash_pool_empty": begin
      watchdog_cycles = 60000;
      fork
        test_stash_pool_empty();
      join
    end
    "stash_stream_mix": begin
      watchdog_cycles = 80000;
      fork
        test_stash_stream_mix();
      join
    end
    "stash_install_dbe": begin
      watchdog_cycles = 100000;
      fork
        test_stash_install_dbe();
      join
    end
    "stash_many": begin
      watchdog_cycles = 80000;
      fork
        test_stash_many();
      join
    end
    "stash_reset": begin
      watchdog_cycles = 80000;
      fork
        test_stash_reset();
      join
    end
    "perf_stash_latency": begin
      watchdog_cycles = 60000;
      fork
        test_perf_stash_latency();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
