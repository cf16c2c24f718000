// Eviction buffer and poisoned-way sweep tests

localparam int unsigned SWEEP_SET = 1530;
localparam int unsigned SWEEP_EVICT_DELAY = 150;
localparam int unsigned SWEEP_ANSWER_DELAY = 100;
localparam int unsigned SWEEP_WAIT_LIMIT = 4000;
localparam logic [63:0] SWEEP_VALUE = 64'h5eed_0000_e71c_0001;

// Cycle of a CA's last victim snoop answer since the logs were cleared, or -1
function automatic longint sweep_answer_cycle(input int agent, output rsp_in_op_e opcode, output logic dirty);
  longint found;
  found  = -1;
  opcode = RSPI_SNP_ACK;
  dirty  = 1'b0;
  foreach (review_answers[index]) begin
    if (review_answers[index].flit.src == AGENT_W'(agent) && review_answers[index].flit.htid >= HTID_W'(NUM_TRK) &&
        review_answers[index].flit.opcode inside {RSPI_SNP_ACK, RSPI_SNP_DATA}) begin
      found  = longint'(review_answers[index].cycle);
      opcode = review_answers[index].flit.opcode;
      dirty  = review_answers[index].flit.dirty;
    end
  end
  return found;
endfunction

// Read of CA 0 that the sweep runs ahead of
logic                 sweep_read_done;
logic [LINE_BITS-1:0] sweep_read_data;

task automatic sweep_read(input logic [LINE_W-1:0] line);
  ca_read(0, addr_of(line, 0), sweep_read_data);
  sweep_read_done = 1'b1;
endtask

typedef enum int {
  SWEEP_HELD,
  SWEEP_ANSWERED,
  SWEEP_READ,
  SWEEP_MEMORY
} sweep_event_e;

// Wait for a step of the case, with a cycle bound
task automatic sweep_wait(input sweep_event_e step, input logic [LINE_W-1:0] line, input string what,
                          output logic reached);
  int unsigned waited;
  rsp_in_op_e opcode;
  logic dirty;
  waited  = 0;
  reached = 1'b0;
  while (!reached && waited < SWEEP_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
    case (step)
      SWEEP_HELD: reached = g_ca[1].u_agent.held_responses.size() != 0;
      SWEEP_ANSWERED: reached = sweep_answer_cycle(1, opcode, dirty) >= 0;
      SWEEP_READ: reached = sweep_read_done;
      default: reached = u_mem.read_line(line) == shn_sb_pkg::sb_expected(line);
    endcase
  end
  if (reached) $display("INFO %s: reached after %0d cycles", what, waited);
  else test_error($sformatf("%s: not reached within %0d cycles", what, SWEEP_WAIT_LIMIT));
endtask

// CA 1 evicts a line it held in E, and its eviction buffer forwards the line to CA 2 before the
// Evict is looked up. The Evict's completion is then held, so the buffer still answers snoops while
// CA 2 upgrades and writes. With write_back set CA 2 writes the line back before the sweep. A miss of
// CA 0 in the poisoned set then sweeps the line, and CA 1's answer reaches the home last.
task automatic evict_buffer_sweep_case(input string what, input logic write_back);
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] lost_first;
  logic [LINE_W-1:0] lost_second;
  logic [LINE_W-1:0] kept;
  logic [APB_DATA_W-1:0] value;
  logic reached;
  logic dirty;
  rsp_in_op_e opcode;
  longint first_answer;
  longint second_answer;
  int first_way;
  int second_way;
  fork_helper_enter("evict_buffer_sweep_case");
  review_settle();
  u_ref.ref_allow_sweep_victims(1'b1);
  line = line_in_set(SWEEP_SET, 0);
  kept = line_in_set(SWEEP_SET, 3);

  // Lose the line's own way, or two other ways when the line leaves the filter first
  lost_first = write_back ? line_in_set(SWEEP_SET, 1) : line;
  lost_second = line_in_set(SWEEP_SET, 2);

  // Fill three ways of the set and take the line in E at CA 1
  ca_read(5, addr_of(line_in_set(SWEEP_SET, 1), 0), data);
  ca_read(6, addr_of(line_in_set(SWEEP_SET, 2), 0), data);
  ca_write(3, addr_of(kept, 0), 64'h5eed_0000_0000_0003);
  ca_read(1, addr_of(line, 0), data);
  expect_state(1, line, 3'd2);
  clear_err_logs();

  // Hold CA 1's Evict in the fabric and read the line from CA 2 meanwhile
  $display("INFO %s: CA 1 evicts line %h, CA 2 reads it from the eviction buffer", what, line);
  g_ca[1].u_agent.hold_responses = 1'b1;
  u_fabric.req_last[1] = u_fabric.cycle + SWEEP_EVICT_DELAY;
  fork
    automatic logic [LINE_W-1:0] evicted = line;
    ca_evict(1, addr_of(evicted, 0));
  join_none
  repeat (10) @(posedge clk);
  ca_read(2, addr_of(line, 0), data);
  expect_snoops(SNP_FWD_SHARED, 1, line, 1);
  expect_state(2, line, 3'd1);

  // Wait until the home has ended the Evict and its completion is held at CA 1
  sweep_wait(SWEEP_HELD, line, $sformatf("%s: CA 1 holds the completion of its Evict", what), reached);
  if (!reached) begin
    fork_helper_leave("evict_buffer_sweep_case");
    return;
  end

  // Upgrade and write at CA 2 while CA 1's buffer still holds the line in O
  ca_write(2, addr_of(line, 1), SWEEP_VALUE);
  expect_state(2, line, 3'd3);
  expect_snoops(SNP_INV, 1, line, 0);
  if (write_back) begin
    ca_evict(2, addr_of(line, 0));
    sweep_wait(SWEEP_MEMORY, line, $sformatf("%s: the write-back of CA 2 is in memory", what), reached);
  end

  // Lose two tag words of the set and let a read of an intact way poison them
  first_way = sf_way_of(lost_first);
  second_way = sf_way_of(lost_second);
  if (first_way < 0 || second_way < 0) begin
    test_error($sformatf("%s: a line to poison is not in the filter RAM", what));
    fork_helper_leave("evict_buffer_sweep_case");
    return;
  end
  sf_flip_word(SWEEP_SET, first_way, 1'b1, '{0, 3});
  sf_flip_word(SWEEP_SET, second_way, 1'b1, '{1, 6});
  ca_read(4, addr_of(kept, 0), data);
  reg_read(REG_POISON_COUNT, value);
  if (value[15:0] != 2) test_error($sformatf("%s: POISON_COUNT reads %0d after two lost tag words", what, value[15:0]));

  // Delay CA 1's sweep answer behind every other answer and miss at CA 0
  $display("INFO %s: CA 0 reads line %h from the poisoned set", what, line);
  clear_err_logs();
  clear_error_state();
  u_fabric.rsp_in_last[1] = u_fabric.cycle + SWEEP_ANSWER_DELAY;
  u_fabric.dat_in_last[1] = u_fabric.cycle + SWEEP_ANSWER_DELAY;
  sweep_read_done = 1'b0;
  fork
    automatic logic [LINE_W-1:0] swept = line;
    sweep_read(swept);
  join_none

  // Release the Evict's completion once CA 1 has answered the sweep
  sweep_wait(SWEEP_ANSWERED, line, $sformatf("%s: the sweep answer of CA 1 is at the home", what), reached);
  g_ca[1].u_agent.hold_responses = 1'b0;
  sweep_wait(SWEEP_READ, line, $sformatf("%s: the read of CA 0 has ended", what), reached);
  if (!reached) begin
    reg_read(REG_ERR_LOG_INFO, value);
    $display("INFO %s: error log code %0d from agent %0d with the read of CA 0 waiting", what, value[3:0],
             value[8:4]);
    fork_helper_leave("evict_buffer_sweep_case");
    return;
  end
  repeat (300) @(posedge clk);

  // Check that the case was reproduced: a sweep, and CA 1 answering with data after everyone else
  expect_broadcast_victim(line, what);
  first_answer = -1;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    longint seen;
    logic seen_dirty;
    rsp_in_op_e seen_opcode;
    seen = sweep_answer_cycle(agent, seen_opcode, seen_dirty);
    if (agent != 1 && seen > first_answer) first_answer = seen;
  end
  second_answer = sweep_answer_cycle(1, opcode, dirty);
  $display("INFO %s: CA 1 answered the sweep with %s dirty %0d at cycle %0d, the others by cycle %0d", what,
           opcode.name(), dirty, second_answer, first_answer);
  if (opcode != RSPI_SNP_DATA) test_error($sformatf("%s: CA 1 answered the sweep without data", what));
  if (second_answer <= first_answer) test_error($sformatf("%s: CA 1's sweep answer was not the last", what));

  // Check memory and every later read against the latest write
  if (sweep_read_data != shn_sb_pkg::sb_expected(line)) test_error($sformatf("%s: CA 0 read stale data", what));
  if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line)) test_error($sformatf("%s: memory holds stale data", what));
  for (int agent = 1; agent < 4; agent++) begin
    ca_read(agent, addr_of(line, 0), data);
    if (data[1*64+:64] != SWEEP_VALUE) test_error($sformatf("%s: CA %0d read %h after the sweep", what, agent, data[1*64+:64]));
  end

  // Drop every line and check that the home ends idle
  drop_list.push_back(line);
  drop_list.push_back(kept);
  drop_list.push_back(line_in_set(SWEEP_SET, 1));
  drop_list.push_back(line_in_set(SWEEP_SET, 2));
  drop_lines();
  if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line)) test_error($sformatf("%s: memory holds stale data after the drop", what));
  review_finish(20000);
  fork_helper_leave("evict_buffer_sweep_case");
endtask

task automatic run_sweep_test(input string name);
  case (name)
    "evict_buffer_sweep": begin
      watchdog_cycles = 60000;
      fork
        evict_buffer_sweep_case(name, 1'b0);
      join
    end
    "evict_buffer_sweep_written_back": begin
      watchdog_cycles = 60000;
      fork
        evict_buffer_sweep_case(name, 1'b1);
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
