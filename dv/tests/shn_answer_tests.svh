// Wrong answers to a stash offer

// Agents and lines
localparam int ANSWER_WRITER = NUM_CA;
localparam int ANSWER_TARGET = 3;
localparam int ANSWER_STRAY = 5;
localparam int ANSWER_READER = 12;
localparam int unsigned ANSWER_SET = 1990;
localparam int unsigned ANSWER_STREAM = 20;

// Waits and delays, in cycles
// A write still open after ANSWER_WAIT cycles counts as hung, so that the later cases still run.
localparam int unsigned ANSWER_WAIT = 3000;
localparam int unsigned ANSWER_SETTLE = 60;
localparam int unsigned ANSWER_BEAT_SOON = 0;
localparam int unsigned ANSWER_BEAT_LATE = 150;
localparam int unsigned ANSWER_TAKE_SOON = 2;
localparam int unsigned ANSWER_TAKE_LATE = 400;
localparam int unsigned ANSWER_REAL_DELAY = 60;
localparam logic [TXN_W-1:0] ANSWER_STRAY_TXN = TXN_W'(7);

// Wrong answers of the CA model
localparam int STASH_FAULT_NONE = shn_ca_pkg::STASH_FAULT_NONE;
localparam int STASH_FAULT_SNP_ACK = shn_ca_pkg::STASH_FAULT_SNP_ACK;
localparam int STASH_FAULT_SNP_DATA = shn_ca_pkg::STASH_FAULT_SNP_DATA;
localparam int STASH_FAULT_COMP_ACK = shn_ca_pkg::STASH_FAULT_COMP_ACK;
localparam int STASH_FAULT_TAKE_TWICE = shn_ca_pkg::STASH_FAULT_TAKE_TWICE;
localparam int STASH_FAULT_LATE_TAKE = shn_ca_pkg::STASH_FAULT_LATE_TAKE;

localparam int ANSWER_CODE_13_OR_14 = -1;

// DAT_IN beats at the home, recorded only while this test runs
typedef struct packed {
  longint unsigned cycle;
  dat_in_flit_t    flit;
} answer_beat_t;

answer_beat_t answer_beats[$];
logic answer_log_on;

initial answer_log_on = 1'b0;

always @(posedge clk) begin
  if (rst_n && answer_log_on && dat_in_valid) answer_beats.push_back('{cycle: cycle, flit: dat_in_flit});
end

// First DAT_IN beat of an agent for a tracker, or -1
function automatic longint answer_first_beat(input int src, input int htid);
  foreach (answer_beats[index]) begin
    if (answer_beats[index].flit.src == AGENT_W'(src) && int'(answer_beats[index].flit.htid) == htid) begin
      return longint'(answer_beats[index].cycle);
    end
  end
  return -1;
endfunction

function automatic int answer_beat_count(input int src, input int htid);
  int count;
  count = 0;
  foreach (answer_beats[index]) begin
    if (answer_beats[index].flit.src == AGENT_W'(src) && int'(answer_beats[index].flit.htid) == htid) count++;
  end
  return count;
endfunction

// Tracker of the SNP_STASH of a line, or -1
function automatic int answer_offer_htid(input logic [LINE_W-1:0] line);
  foreach (stash_snoops[index]) begin
    if (stash_snoops[index].flit.opcode == SNP_STASH && stash_snoops[index].flit.line == line) begin
      return int'(stash_snoops[index].flit.htid);
    end
  end
  return -1;
endfunction

// First response of an agent for a tracker with one opcode, from a cycle on
function automatic longint answer_response_at(input int src, input int htid, input rsp_in_op_e op,
                                              input longint from);
  rsp_in_flit_t flit;
  return stash_answer_cycle(src, htid, op, op, from, flit);
endfunction

// Count every response of an agent for a tracker with one opcode
function automatic int answer_response_count(input int src, input int htid, input rsp_in_op_e op);
  int count;
  count = 0;
  foreach (stash_answers[index]) begin
    if (stash_answers[index].flit.src == AGENT_W'(src) && int'(stash_answers[index].flit.htid) == htid &&
        stash_answers[index].flit.opcode == op) begin
      count++;
    end
  end
  return count;
endfunction

// Set or clear the target's wrong answer
function automatic void answer_fault(input int fault, input int unsigned delay);
  ca_stash_fault[ANSWER_TARGET] = fault;
  ca_stash_fault_delay[ANSWER_TARGET] = delay;
endfunction

// Clear the logs, the error log and counts, and note the stash counts and the faults the model will see
task automatic answer_begin(input int unsigned faults);
  stash_clear_logs();
  answer_beats.delete();
  reg_write(REG_ERR_CTRL, ERR_CTRL_CLEAR_LOG | ERR_CTRL_CLEAR_COUNTS);
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  stash_snapshot_counts();
  u_ref.announced_agent_faults = faults;
endtask

// Post a stashing full write and wait a bounded time for RSPO_WRITE_COMP at the IO agent
task automatic answer_write(input string what, input logic [LINE_W-1:0] line, input logic [63:0] value,
                            input int stream, output logic completed);
  int unsigned tag;
  logic ok;
  logic [LINE_BITS-1:0] data;
  completed = 1'b0;
  tag = requests.post(ANSWER_WRITER, CMD_IO_WRITE_FULL, addr_of(line, 0), value, '1, 8'(stream),
                      {1'b1, 5'(ANSWER_TARGET)});
  for (int unsigned waited = 0; waited < ANSWER_WAIT; waited++) begin
    @(posedge clk);
    if (requests.done(tag)) begin
      requests.take(tag, ok, data);
      if (!ok) test_error($sformatf("%s: write of line %h aborted", what, line));
      completed = ok;
      return;
    end
  end
  test_error($sformatf("%s: no RSPO_WRITE_COMP for the stashing write of line %h within %0d cycles, the write hangs",
                       what, line, ANSWER_WAIT));
endtask

// Check the first-error log and the seven error counts since they were cleared
// A code of ANSWER_CODE_13_OR_14 accepts either, for events that reach the home in one cycle.
task automatic answer_expect_log(input string what, input int code, input int agent, input logic overflow,
                                 input int unsigned events);
  logic [APB_DATA_W-1:0] info;
  logic [APB_DATA_W-1:0] low;
  logic [APB_DATA_W-1:0] high;
  logic [APB_DATA_W-1:0] value;
  string code_text;
  logic code_ok;
  repeat (STASH_COUNT_SETTLE) @(posedge clk);
  reg_read(REG_ERR_LOG_INFO, info);
  reg_read(REG_ERR_LOG_LINE_LO, low);
  reg_read(REG_ERR_LOG_LINE_HI, high);
  if (code == ANSWER_CODE_13_OR_14) begin
    code_text = "13 or 14";
    code_ok = info[3:0] inside {4'(ERR_CODE_BAD_RESPONSE), 4'(ERR_CODE_BAD_DATA)};
  end else begin
    code_text = $sformatf("%0d", code);
    code_ok = info[3:0] == 4'(code);
  end
  $display("INFO %s: ERR_LOG_INFO %h (code %0d, agent %0d, source %0d, overflow %0d), LINE_HI %h LINE_LO %h", what,
           info, info[3:0], info[8:4], info[26:24], info[ERR_LOG_OVERFLOW_BIT], high, low);
  if (!info[ERR_LOG_VALID_BIT]) begin
    test_error($sformatf("%s: error log not valid (%h), expected code %s from agent %0d", what, info, code_text,
                         agent));
  end else begin
    if (!code_ok) begin
      test_error($sformatf("%s: error log code %0d, expected %s", what, info[3:0], code_text));
    end
    if (info[8:4] != 5'(agent)) test_error($sformatf("%s: error log agent %0d, expected %0d", what, info[8:4], agent));
    if (info[ERR_LOG_STASH_BIT]) test_error($sformatf("%s: error log has STASH set", what));
    if (info[ERR_LOG_OVERFLOW_BIT] != overflow) begin
      test_error($sformatf("%s: error log OVERFLOW %0d, expected %0d", what, info[ERR_LOG_OVERFLOW_BIT], overflow));
    end
    if (low != '0 || high != '0) test_error($sformatf("%s: error log line %h_%h, expected zero", what, high, low));
  end
  for (int class_index = 0; class_index < ERR_CLASSES; class_index++) begin
    reg_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * class_index), value);
    if (value != (class_index == ERR_CLASS_PROTOCOL ? events : 0)) begin
      test_error($sformatf("%s: ERR_COUNT%0d reads %0d, expected %0d", what, class_index, value,
                           class_index == ERR_CLASS_PROTOCOL ? events : 0));
    end
  end
endtask

// Check that the reference model flagged exactly the agent-rule faults of the case
task automatic answer_expect_faults(input string what, input int unsigned faults);
  if (u_ref.announced_agent_faults != 0) begin
    test_error($sformatf("%s: the reference model flagged %0d of the %0d agent-rule faults sent", what,
                         faults - u_ref.announced_agent_faults, faults));
  end
  u_ref.announced_agent_faults = 0;
endtask

// Port checks of a write whose target answered its offer with another response
// The stash must end as a decline: one memory write after the wrong answer, no stash beats, and
// RSPO_WRITE_COMP after the AXI write response.
task automatic answer_check_settled(input string what, input logic [LINE_W-1:0] line, input rsp_in_op_e wrong,
                                    input logic [LINE_BITS-1:0] expected);
  int htid;
  longint admitted;
  longint order_at;
  longint offer_at;
  longint wrong_at;
  longint comp_at;
  longint first_write;
  longint write_end;
  rsp_in_flit_t answer;
  htid = stash_write_htid(ANSWER_WRITER, line, admitted);
  if (htid < 0) begin
    test_error($sformatf("%s: write of line %h was not admitted", what, line));
    return;
  end
  order_at = stash_response_cycle(RSPO_ORDER_ACK, ANSWER_WRITER, htid, admitted);
  comp_at = stash_response_cycle(RSPO_WRITE_COMP, ANSWER_WRITER, htid, admitted);
  offer_at = stash_offer_cycle(line, admitted);
  if (offer_at < 0 || stash_offer_count(line, admitted, cycle) != 1) begin
    test_error($sformatf("%s: %0d SNP_STASH of line %h, expected one", what, stash_offer_count(line, admitted, cycle),
                         line));
    return;
  end
  if (order_at < 0 || offer_at < order_at) begin
    test_error($sformatf("%s: SNP_STASH at %0d, RSPO_ORDER_ACK at %0d", what, offer_at, order_at));
  end
  if (stash_snoop_count(SNP_STASH, ANSWER_TARGET, line, admitted, cycle) != 1) begin
    test_error($sformatf("%s: SNP_STASH of line %h not sent to ca%0d", what, line, ANSWER_TARGET));
  end
  wrong_at = answer_response_at(ANSWER_TARGET, htid, wrong, offer_at);
  if (wrong_at < 0) begin
    test_error($sformatf("%s: no %s from ca%0d at the home", what, wrong.name(), ANSWER_TARGET));
    return;
  end
  if (stash_answer_cycle(ANSWER_TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, offer_at, answer) >= 0) begin
    test_error($sformatf("%s: ca%0d also answered %s, so the case does not stand alone", what, ANSWER_TARGET,
                         answer.opcode.name()));
  end

  // Decline: no stash beat, memory written once after the wrong answer and before the completion
  if (stash_beat_count(ANSWER_TARGET, htid, admitted, cycle) != 0) begin
    test_error($sformatf("%s: %0d DAT_OUT beats to ca%0d after its %s", what,
                         stash_beat_count(ANSWER_TARGET, htid, admitted, cycle), ANSWER_TARGET, wrong.name()));
  end
  if (comp_at < 0) begin
    test_error($sformatf("%s: no RSPO_WRITE_COMP for htid %0d on the port", what, htid));
    return;
  end
  if (stash_response_err(RSPO_WRITE_COMP, ANSWER_WRITER, htid, admitted)) begin
    test_error($sformatf("%s: RSPO_WRITE_COMP has err set", what));
  end
  if (stash_memory_count(stash_writes, line, admitted, wrong_at) != 0) begin
    test_error($sformatf("%s: line %h written to memory before the %s", what, line, wrong.name()));
  end
  if (stash_memory_count(stash_writes, line, wrong_at, comp_at) != 1) begin
    test_error($sformatf("%s: line %h written to memory %0d times before the completion, expected once", what, line,
                         stash_memory_count(stash_writes, line, wrong_at, comp_at)));
  end
  first_write = stash_memory_cycle(stash_writes, line, wrong_at);
  write_end = first_write < 0 ? -1 : stash_memory_cycle(stash_write_ends, line, first_write);
  if (write_end < 0 || write_end >= comp_at) begin
    test_error($sformatf("%s: RSPO_WRITE_COMP at %0d, AXI write response at %0d", what, comp_at, write_end));
  end
  if (u_mem.read_line(line) != expected) begin
    test_error($sformatf("%s: memory of line %h reads %h, expected %h", what, line, u_mem.read_line(line), expected));
  end
  $display("INFO %s: line %h htid %0d, order ack %0d, offer %0d, %s %0d, memory write %0d to %0d, completion %0d",
           what, line, htid, order_at, offer_at, wrong.name(), wrong_at, first_write, write_end, comp_at);
endtask

// Beats to the target and to the stray CA after the case settled, and the target's state
task automatic answer_check_beats(input string what, input logic [LINE_W-1:0] line, input stash_expect_e outcome,
                                  input logic [LINE_BITS-1:0] expected);
  int htid;
  longint admitted;
  htid = stash_write_htid(ANSWER_WRITER, line, admitted);
  if (htid < 0) return;
  if (stash_beat_count(ANSWER_TARGET, htid, admitted, cycle) != (outcome == OUTCOME_TAKE ? 2 : 0)) begin
    test_error($sformatf("%s: %0d DAT_OUT beats to ca%0d for a %s", what, stash_beat_count(ANSWER_TARGET, htid,
                                                                                           admitted, cycle),
                         ANSWER_TARGET, outcome.name()));
  end
  if (stash_beat_count(ANSWER_STRAY, htid, admitted, cycle) != 0) begin
    test_error($sformatf("%s: DAT_OUT beats to ca%0d, which is not the target", what, ANSWER_STRAY));
  end
  if (outcome == OUTCOME_TAKE) stash_expect_line(what, ANSWER_TARGET, line, 3'd3, expected);
  else expect_state(ANSWER_TARGET, line, 3'd0);
endtask

// Another CA reads the line as the outcome left it
task automatic answer_check_read(input string what, input logic [LINE_W-1:0] line,
                                 input logic [LINE_BITS-1:0] expected);
  logic [LINE_BITS-1:0] data;
  ca_read(ANSWER_READER, addr_of(line, 0), data);
  if (data != expected) begin
    test_error($sformatf("%s: ca%0d read line %h as %h, expected %h", what, ANSWER_READER, line, data, expected));
  end
  drop_list.push_back(line);
endtask

// One write whose target sends a response other than a take or decline: RSPI_SNP_ACK, RSPI_SNP_DATA
// with its snoop beats, or RSPI_COMP_ACK
task automatic answer_wrong_case(input string what, input int unsigned index, input int fault,
                                 input rsp_in_op_e wrong, input int unsigned beat_delay);
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] expected;
  logic [63:0] value;
  logic completed;
  int unsigned faults;
  int unsigned events;
  int code;
  int htid;
  longint response_at;
  longint beat_at;
  line = line_in_set(ANSWER_SET + index, 0);
  value = 64'h5a00_0000_0000_0000 | (64'(index) << 16);
  expected = stash_io_line(value);
  faults = fault == STASH_FAULT_SNP_DATA ? 3 : 1;
  events = faults;
  $display("INFO %s: ca%0d answers the offer of line %h with %s", what, ANSWER_TARGET, line, wrong.name());
  answer_begin(faults);
  answer_fault(fault, beat_delay);
  if (fault == STASH_FAULT_SNP_DATA && beat_delay >= ANSWER_BEAT_LATE) begin
    fork
      answer_write(what, line, value, ANSWER_STREAM + index, completed);
      begin
        // Check code 13 of the response, then clear the log ahead of the beats
        for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
          htid = answer_offer_htid(line);
          if (htid >= 0 && answer_response_at(ANSWER_TARGET, htid, RSPI_SNP_DATA, 0) >= 0) break;
          @(posedge clk);
        end
        response_at = htid < 0 ? -1 : answer_response_at(ANSWER_TARGET, htid, RSPI_SNP_DATA, 0);
        if (response_at < 0) begin
          test_error($sformatf("%s: no RSPI_SNP_DATA from ca%0d at the home", what, ANSWER_TARGET));
        end else begin
          answer_expect_log({what, ", response"}, ERR_CODE_BAD_RESPONSE, ANSWER_TARGET, 1'b0, 1);
          if (answer_first_beat(ANSWER_TARGET, htid) >= 0) begin
            test_error($sformatf("%s: a snoop beat reached the home before the log was cleared", what));
          end
          reg_write(REG_ERR_CTRL, ERR_CTRL_CLEAR_LOG);
        end
      end
    join
  end else begin
    answer_write(what, line, value, ANSWER_STREAM + index, completed);
  end
  repeat (ANSWER_SETTLE) @(posedge clk);
  answer_fault(STASH_FAULT_NONE, 0);

  // Wait for the snoop beats, which may come after the completion
  htid = answer_offer_htid(line);
  if (fault == STASH_FAULT_SNP_DATA) begin
    for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT && answer_beat_count(ANSWER_TARGET, htid) < 2; waited++) begin
      @(posedge clk);
    end
    if (answer_beat_count(ANSWER_TARGET, htid) != 2) begin
      test_error($sformatf("%s: %0d snoop beats of ca%0d at the home, expected 2", what,
                           answer_beat_count(ANSWER_TARGET, htid), ANSWER_TARGET));
    end
    repeat (ANSWER_SETTLE) @(posedge clk);
  end

  // The first event after the clear is logged, and later ones set OVERFLOW
  code = ERR_CODE_BAD_RESPONSE;
  if (fault == STASH_FAULT_SNP_DATA) begin
    response_at = answer_response_at(ANSWER_TARGET, htid, RSPI_SNP_DATA, 0);
    beat_at = answer_first_beat(ANSWER_TARGET, htid);
    if (beat_delay >= ANSWER_BEAT_LATE) code = ERR_CODE_BAD_DATA;
    else if (beat_at >= 0 && beat_at < response_at) code = ERR_CODE_BAD_DATA;
    else if (beat_at == response_at) code = ANSWER_CODE_13_OR_14;
    $display("INFO %s: RSPI_SNP_DATA at the home in cycle %0d, first snoop beat in cycle %0d", what, response_at,
             beat_at);
  end
  answer_expect_log(what, code, ANSWER_TARGET, fault == STASH_FAULT_SNP_DATA, events);
  answer_expect_faults(what, faults);
  answer_check_settled(what, line, wrong, expected);
  stash_expect_counts(what, 0, 1, 0, 0);
  if (!completed) begin
    $display("INFO %s: the read of line %h by ca%0d is left out, because the write holds the line", what, line,
             ANSWER_READER);
    return;
  end
  answer_check_beats(what, line, OUTCOME_DECLINE, expected);
  answer_check_read(what, line, expected);
endtask

// A take, then the same take again before the stash beats
task automatic answer_take_twice(input string what, input int unsigned index);
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  logic [63:0] value;
  logic completed;
  int htid;
  line = line_in_set(ANSWER_SET + index, 0);
  value = 64'h5a00_0000_0000_0000 | (64'(index) << 16);
  expected = stash_io_line(value);
  memory_before = u_mem.read_line(line);
  $display("INFO %s: ca%0d takes the offer of line %h twice", what, ANSWER_TARGET, line);
  answer_begin(1);
  answer_fault(STASH_FAULT_TAKE_TWICE, ANSWER_TAKE_SOON);
  answer_write(what, line, value, ANSWER_STREAM + index, completed);
  repeat (ANSWER_SETTLE) @(posedge clk);
  answer_fault(STASH_FAULT_NONE, 0);
  htid = answer_offer_htid(line);
  if (answer_response_count(ANSWER_TARGET, htid, RSPI_STASH_TAKE) != 2) begin
    test_error($sformatf("%s: %0d takes from ca%0d at the home, expected 2", what,
                         answer_response_count(ANSWER_TARGET, htid, RSPI_STASH_TAKE), ANSWER_TARGET));
  end
  answer_expect_log(what, ERR_CODE_BAD_RESPONSE, ANSWER_TARGET, 1'b0, 1);
  answer_expect_faults(what, 1);
  if (!completed) return;
  stash_check_outcome(what, ANSWER_WRITER, line, ANSWER_TARGET, OUTCOME_TAKE, expected, memory_before, 1'b0);
  stash_expect_counts(what, 1, 0, 0, 0);
  answer_check_beats(what, line, OUTCOME_TAKE, expected);
  answer_check_read(what, line, expected);
endtask

// A take from another CA with the write's htid, then the target's own answer
task automatic answer_stray_case(input string what, input int unsigned index, input stash_expect_e outcome);
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  logic [63:0] value;
  logic completed;
  longint offer_at;
  longint stray_at;
  longint real_at;
  rsp_in_flit_t answer;
  int htid;
  line = line_in_set(ANSWER_SET + index, 0);
  value = 64'h5a00_0000_0000_0000 | (64'(index) << 16);
  expected = stash_io_line(value);
  memory_before = u_mem.read_line(line);
  if (outcome == OUTCOME_TAKE) begin
    $display("INFO %s: ca%0d takes the offer of line %h to ca%0d, which then takes it", what, ANSWER_STRAY, line,
             ANSWER_TARGET);
  end else begin
    $display("INFO %s: ca%0d takes the offer of line %h to ca%0d, which then declines it", what, ANSWER_STRAY, line,
             ANSWER_TARGET);
  end
  answer_begin(1);
  stash_policy(ANSWER_TARGET, outcome == OUTCOME_TAKE ? STASH_FORCE_TAKE : STASH_FORCE_DECLINE);
  ca_stash_answer_delay[ANSWER_TARGET] = ANSWER_REAL_DELAY;
  fork
    answer_write(what, line, value, ANSWER_STREAM + index, completed);
    begin
      stash_wait_offer(line, offer_at);
      htid = answer_offer_htid(line);
      if (htid >= 0) g_ca[ANSWER_STRAY].u_agent.send_stray_response(RSPI_STASH_TAKE, HTID_W'(htid), ANSWER_STRAY_TXN);
    end
  join
  repeat (ANSWER_SETTLE) @(posedge clk);
  ca_stash_answer_delay[ANSWER_TARGET] = 0;
  stash_policy(ANSWER_TARGET, STASH_BY_RATE);

  // The stray take reaches the home ahead of the target's answer
  htid = answer_offer_htid(line);
  stray_at = answer_response_at(ANSWER_STRAY, htid, RSPI_STASH_TAKE, 0);
  real_at = stash_answer_cycle(ANSWER_TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, 0, answer);
  $display("INFO %s: stray take at %0d, the target's %s at %0d", what, stray_at, answer.opcode.name(), real_at);
  if (stray_at < 0 || real_at < 0 || stray_at >= real_at) begin
    test_error($sformatf("%s: stray take at %0d and the target's answer at %0d, expected the stray one first", what,
                         stray_at, real_at));
  end
  answer_expect_log(what, ERR_CODE_BAD_RESPONSE, ANSWER_STRAY, 1'b0, 1);
  answer_expect_faults(what, 1);
  if (!completed) return;
  stash_check_outcome(what, ANSWER_WRITER, line, ANSWER_TARGET, outcome, expected, memory_before, 1'b0);
  stash_expect_counts(what, outcome == OUTCOME_TAKE, outcome == OUTCOME_DECLINE, 0, 0);
  answer_check_beats(what, line, outcome, expected);
  answer_check_read(what, line, expected);
endtask

// A decline, then a take while the write runs or once it has ended
task automatic answer_late_take(input string what, input int unsigned index, input int unsigned delay,
                                input logic after_end);
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  logic [63:0] value;
  logic completed;
  longint admitted;
  longint comp_at;
  longint take_at;
  int htid;
  line = line_in_set(ANSWER_SET + index, 0);
  value = 64'h5a00_0000_0000_0000 | (64'(index) << 16);
  expected = stash_io_line(value);
  memory_before = u_mem.read_line(line);
  $display("INFO %s: ca%0d declines the offer of line %h, then takes it %0d cycles later", what, ANSWER_TARGET, line,
           delay);
  answer_begin(1);
  answer_fault(STASH_FAULT_LATE_TAKE, delay);
  answer_write(what, line, value, ANSWER_STREAM + index, completed);

  // Wait for the take
  htid = answer_offer_htid(line);
  for (int unsigned waited = 0; waited < delay + STASH_WAIT_LIMIT; waited++) begin
    if (htid >= 0 && answer_response_at(ANSWER_TARGET, htid, RSPI_STASH_TAKE, 0) >= 0) break;
    @(posedge clk);
  end
  repeat (ANSWER_SETTLE) @(posedge clk);
  answer_fault(STASH_FAULT_NONE, 0);
  take_at = htid < 0 ? -1 : answer_response_at(ANSWER_TARGET, htid, RSPI_STASH_TAKE, 0);
  comp_at = htid < 0 ? -1 : stash_response_cycle(RSPO_WRITE_COMP, ANSWER_WRITER, htid, 0);
  $display("INFO %s: take at %0d, completion at %0d", what, take_at, comp_at);
  if (take_at < 0) test_error($sformatf("%s: no late take from ca%0d at the home", what, ANSWER_TARGET));
  else if (comp_at >= 0 && (take_at > comp_at) != after_end) begin
    test_error($sformatf("%s: the take at %0d came %s the completion at %0d", what, take_at,
                         after_end ? "before" : "after", comp_at));
  end
  answer_expect_log(what, ERR_CODE_BAD_RESPONSE, ANSWER_TARGET, 1'b0, 1);
  answer_expect_faults(what, 1);
  if (!completed) return;
  stash_check_outcome(what, ANSWER_WRITER, line, ANSWER_TARGET, OUTCOME_DECLINE, expected, memory_before, 1'b0);
  stash_expect_counts(what, 0, 1, 0, 0);
  answer_check_beats(what, line, OUTCOME_DECLINE, expected);
  answer_check_read(what, line, expected);
endtask

// Wrong answers to SNP_STASH, one case a line, each with its own stream so that a hung write does
// not hold back the completions of the next cases
task automatic test_stash_wrong_answer();
  review_settle();
  answer_log_on = 1'b1;
  stash_enable(4'b0001);

  answer_wrong_case("stash_wrong_answer case 1, RSPI_SNP_ACK", 1, STASH_FAULT_SNP_ACK, RSPI_SNP_ACK, 0);
  answer_wrong_case("stash_wrong_answer case 2a, RSPI_SNP_DATA with beats at once", 2, STASH_FAULT_SNP_DATA,
                    RSPI_SNP_DATA, ANSWER_BEAT_SOON);
  answer_wrong_case("stash_wrong_answer case 2b, RSPI_SNP_DATA with beats later", 3, STASH_FAULT_SNP_DATA,
                    RSPI_SNP_DATA, ANSWER_BEAT_LATE);
  answer_wrong_case("stash_wrong_answer case 3, RSPI_COMP_ACK", 4, STASH_FAULT_COMP_ACK, RSPI_COMP_ACK, 0);
  answer_take_twice("stash_wrong_answer case 4, second take", 5);
  answer_stray_case("stash_wrong_answer case 5a, stray take then decline", 6, OUTCOME_DECLINE);
  answer_stray_case("stash_wrong_answer case 5b, stray take then take", 7, OUTCOME_TAKE);
  answer_late_take("stash_wrong_answer case 6a, take while the write runs", 8, ANSWER_TAKE_SOON, 1'b0);
  answer_late_take("stash_wrong_answer case 6b, take after the write ended", 9, ANSWER_TAKE_LATE, 1'b1);

  drop_lines();
  review_finish(ANSWER_WAIT);
  stash_check_counts();
  check_occupancy("stash_wrong_answer");
  answer_log_on = 1'b0;
endtask

task automatic run_answer_test(input string name);
  case (name)
    "stash_wrong_answer": begin
      watchdog_cycles = 100000;
      fork
        test_stash_wrong_answer();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
