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

// ---------------------------------------------------------------------------
// Poisoned way mask

localparam int unsigned POISON_MASK_SET = 1540;
localparam logic [63:0] POISON_MASK_VALUE = 64'h9015_0000_0000_0000;
localparam int unsigned POISON_MASK_BOUND = 2000;
localparam logic [63:0] POISON_MASK_BYTES = 64'h0000_0000_ff00_0000;

// DAT_OUT beats to a CA since the logs were cleared, and whether every one carries state I without err
function automatic int poison_mask_beats(input int agent, output logic all_i);
  int count;
  count = 0;
  all_i = 1'b1;
  foreach (err_data[index]) begin
    if (err_data[index].flit.dst == AGENT_W'(agent)) begin
      count++;
      if (err_data[index].flit.state != ST_I || err_data[index].flit.err) all_i = 1'b0;
    end
  end
  return count;
endfunction

function automatic int unsigned poison_mask_fills(input int agent);
  case (agent)
    4: return g_ca[4].u_agent.uncached_fills;
    5: return g_ca[5].u_agent.uncached_fills;
    default: return g_ca[6].u_agent.uncached_fills;
  endcase
endfunction

// Check one miss that must be served in I from memory, with no entry left in the filter
task automatic poison_mask_expect_uncached(input string what, input int agent, input logic [LINE_W-1:0] line,
                                           input longint started, input int unsigned fills_before);
  logic all_i;
  int beats;
  beats = poison_mask_beats(agent, all_i);
  $display("INFO %s: ca%0d line %h served with %0d beats after %0d cycles", what, agent, line, beats, cycle - started);
  if (beats != 2 || !all_i) test_error($sformatf("%s: ca%0d got %0d beats, state I without err: %0d", what, agent, beats,
                                                 all_i));
  if (poison_mask_fills(agent) != fills_before + 1) test_error($sformatf("%s: ca%0d counted no fill in I", what, agent));
  if (cycle - started > POISON_MASK_BOUND) test_error($sformatf("%s: took %0d cycles", what, cycle - started));
  expect_broadcast_victim(line, what);
  expect_only_holder(line, 0, 3'd0);
  if (sf_way_of(line) >= 0) test_error($sformatf("%s: line %h has a filter entry", what, line));
  if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line)) test_error($sformatf("%s: memory lacks line %h", what, line));
endtask

// The only way of partition 0's mask in a set is poisoned. A read of a lost dirty line, a read and a store of a
// fresh line and a stashing write to a lost dirty line each sweep their line and complete without waiting for
// software: the reads in I from memory, the store not performed, the stash dropped. No error is logged for them.
// After the poisoned-way clear a read of the set is granted E in that way again.
task automatic poison_mask_case(input string what);
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  logic [APB_DATA_W-1:0] value;
  logic [LINE_W-1:0] first;
  logic [LINE_W-1:0] second;
  logic [LINE_W-1:0] kept;
  logic [LINE_W-1:0] fresh;
  logic [LINE_W-1:0] later;
  int first_way;
  int second_way;
  int unsigned fills_before;
  int unsigned stores_before;
  int unsigned waited;
  longint started;
  logic all_i;
  fork_helper_enter("poison_mask_case");
  review_settle();
  u_ref.ref_allow_sweep_victims(1'b1);
  first = line_in_set(POISON_MASK_SET, 0);
  second = line_in_set(POISON_MASK_SET, 1);
  kept = line_in_set(POISON_MASK_SET, 2);
  fresh = line_in_set(POISON_MASK_SET, 3);
  later = line_in_set(POISON_MASK_SET, 4);

  // Take three lines of the set in M
  ca_write(0, addr_of(first, 0), POISON_MASK_VALUE | 64'h1);
  ca_write(1, addr_of(second, 0), POISON_MASK_VALUE | 64'h2);
  ca_write(2, addr_of(kept, 0), POISON_MASK_VALUE | 64'h3);
  first_way = sf_way_of(first);
  second_way = sf_way_of(second);
  if (first_way < 0 || second_way < 0) begin
    test_error($sformatf("%s: a line to poison is not in the filter RAM", what));
    fork_helper_leave("poison_mask_case");
    return;
  end

  // Narrow partition 0 to the way of the first line and poison it with the second
  reg_write(REG_WAY_MASK0, 32'(1) << first_way);
  $display("INFO %s: partition 0 masks way %0d of set %0d, ways %0d and %0d lose their tag words", what, first_way,
           POISON_MASK_SET, first_way, second_way);
  clear_error_state();
  snapshot_err_counts();
  sf_flip_word(POISON_MASK_SET, first_way, 1'b1, '{0, 3});
  sf_flip_word(POISON_MASK_SET, second_way, 1'b1, '{1, 6});
  u_ref.ref_poison_ways(SET_W'(POISON_MASK_SET), (SF_WAYS'(1) << first_way) | (SF_WAYS'(1) << second_way));
  ca_read(3, addr_of(kept, 0), data);
  if (data[63:0] != (POISON_MASK_VALUE | 64'h3)) test_error($sformatf("%s: a read of an intact way lost its data", what));
  reg_read(REG_POISON_COUNT, value);
  if (value[15:0] != 2) test_error($sformatf("%s: POISON_COUNT reads %0d after two lost tag words", what, value[15:0]));
  expect_error_log(what, ERR_CODE_SF_POISON, -1, int'(POISON_MASK_SET), -1, 1'b0, '0);
  expect_count_growth(ERR_CLASS_SF_DOUBLE, 1, 2, what);

  // Read the lost dirty line: swept, then served in I with the data of its last write
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();
  fills_before = poison_mask_fills(4);
  started = cycle;
  ca_read(4, addr_of(first, 0), data);
  if (data[63:0] != (POISON_MASK_VALUE | 64'h1)) test_error($sformatf("%s: the read of the lost line got %h", what,
                                                                    data[63:0]));
  poison_mask_expect_uncached({what, " lost line"}, 4, first, started, fills_before);

  // Read a fresh line, then store to another fresh line
  clear_err_logs();
  fills_before = poison_mask_fills(5);
  started = cycle;
  ca_read(5, addr_of(fresh, 0), data);
  if (data != shn_sb_pkg::sb_expected(fresh)) test_error($sformatf("%s: the read of a fresh line got stale data", what));
  poison_mask_expect_uncached({what, " fresh line"}, 5, fresh, started, fills_before);
  clear_err_logs();
  fills_before = poison_mask_fills(6);
  stores_before = g_ca[6].u_agent.stores_not_done;
  expected = shn_sb_pkg::sb_expected(later);
  started = cycle;
  ca_write(6, addr_of(later, 0), POISON_MASK_VALUE | 64'h6);
  poison_mask_expect_uncached({what, " store"}, 6, later, started, fills_before);
  if (g_ca[6].u_agent.stores_not_done != stores_before + 1) test_error($sformatf("%s: the store was performed", what));
  if (u_mem.read_line(later) != expected) test_error($sformatf("%s: memory changed under a store served in I", what));

  // Send a stashing partial write to the second lost line: swept, written to memory, stash dropped
  clear_err_logs();
  stash_enable(4'h1);
  stash_snapshot_counts();
  expected = stash_after_write(second, POISON_MASK_VALUE | 64'h7, POISON_MASK_BYTES);
  started = cycle;
  stash_io_write(NUM_CA, second, POISON_MASK_VALUE | 64'h7, POISON_MASK_BYTES, 3, 1'b1, 7);
  $display("INFO %s: stashing write of line %h completed after %0d cycles", what, second, cycle - started);
  if (cycle - started > POISON_MASK_BOUND) test_error($sformatf("%s: the stashing write took %0d cycles", what,
                                                                cycle - started));
  stash_expect_counts(what, 0, 0, 1, 0);
  expect_broadcast_victim(second, {what, " stashing write"});
  expect_only_holder(second, 0, 3'd0);
  if (u_mem.read_line(second) != expected) test_error($sformatf("%s: memory lacks the merged stashing write", what));
  stash_enable(4'h0);

  // Log nothing and count nothing for the served requests
  reg_read(REG_ERR_LOG_INFO, value);
  if (value[ERR_LOG_VALID_BIT]) test_error($sformatf("%s: error log %h after the served requests", what, value));
  for (int index = 0; index < ERR_CLASSES; index++) expect_count_growth(index, 0, 0, what);
  reg_read(REG_POISON_COUNT, value);
  if (value[15:0] != 2) test_error($sformatf("%s: POISON_COUNT reads %0d before the clear", what, value[15:0]));

  // Drop the copies, clear the poisoned ways and take the way again
  drop_list.push_back(kept);
  drop_lines();
  review_finish(20000);
  clear_error_state();
  reg_write(REG_POISON_CLEAR, 32'h1);
  wait_status_clear(STATUS_POISON_CLEAR_BUSY_BIT, 20000, "poison clear", waited);
  u_ref.ref_poison_cleared();
  reg_read(REG_POISON_COUNT, value);
  if (value[15:0] != 0) test_error($sformatf("%s: POISON_COUNT reads %0d after the clear", what, value[15:0]));
  clear_err_logs();
  ca_read(8, addr_of(later, 0), data);
  expect_only_holder(later, 8, 3'd2);
  if (sf_way_of(later) != first_way) test_error($sformatf("%s: the read after the clear is in way %0d, expected %0d",
                                                          what, sf_way_of(later), first_way));
  if (poison_mask_beats(8, all_i) != 2) test_error($sformatf("%s: the read after the clear got no data", what));
  foreach (review_snoops[index]) begin
    if (review_snoops[index].flit.htid >= HTID_W'(NUM_TRK)) begin
      test_error($sformatf("%s: victim snoop for line %h after the clear", what, review_snoops[index].flit.line));
      break;
    end
  end

  // Restore the mask and end idle
  drop_list.push_back(later);
  drop_lines();
  reg_write(REG_WAY_MASK0, 32'hFFFF);
  review_finish(20000);
  check_occupancy(what);
  fork_helper_leave("poison_mask_case");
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
    "err_poison_mask": begin
      watchdog_cycles = 100000;
      fork
        poison_mask_case(name);
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
