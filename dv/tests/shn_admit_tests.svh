// Admission review and corner-case tests

// Acknowledgments held in the fabric stay there until released
localparam longint unsigned ADMIT_HOLD_CYCLES = 64'd1_000_000_000;
localparam int unsigned ADMIT_ANSWER_LIMIT = 1500;
localparam int unsigned ADMIT_SETTLE_CYCLES = 20;

// Minimum lowered while its trackers are held
localparam int unsigned LOWERED_MIN = 56;
localparam int unsigned LOWERED_RAISED_MIN = 108;
localparam int unsigned LOWERED_LINES = 8;
localparam int unsigned LOWERED_FIRST_B = 8;
localparam int unsigned LOWERED_IDLE_CA = 15;
localparam int unsigned LOWERED_FLOOD_CYCLES = 300;
localparam int unsigned LOWERED_FIRST_SET = 256;
localparam int unsigned LOWERED_WATCH_CYCLES = 48;
localparam int unsigned TRK_PAUSE_CYCLES = 4;
localparam int unsigned RETURNS_PER_CYCLE = 2;
localparam int unsigned SAMPLE_LAG_CYCLES = 3;

// First tracker and trackers ending together
localparam int unsigned FIRST_MIN = 4;
localparam int unsigned FIRST_HOLDER = 0;
localparam int unsigned FIRST_NEWCOMER = 1;
localparam int unsigned TOGETHER_CA = 2;
localparam int unsigned TOGETHER_IO = NUM_CA + 1;
localparam int unsigned TOGETHER_ROUNDS = 8;
localparam int unsigned TOGETHER_SAME_CYCLE = 3;
localparam int unsigned TOGETHER_WAIT_CYCLES = 300;
localparam int unsigned TOGETHER_FIRSTS = 2;
localparam int unsigned TOGETHER_MIN_READS = 100;

// Order after a retry
localparam int unsigned ORDER_AGENT = 3;
localparam int unsigned ORDER_SLACK = 40;

// Corner cases of the filter, the chains and the data buffer
localparam int unsigned BANK_LINES = 8;
localparam int unsigned BANK_ROUNDS = 2;
localparam int unsigned PARK_ROUNDS = 4;
localparam int unsigned PARK_FIRST_SET = 1700;
localparam int unsigned PARK_STEP_CYCLES = 60;
localparam int unsigned WAKE_LINES = 12;
localparam int unsigned WAKE_ROUNDS = 4;
localparam int unsigned MERGE_LINES = 8;
localparam int unsigned MERGE_ROUNDS = 6;
localparam int unsigned MERGE_WRITER = NUM_CA;
localparam int unsigned MERGE_ADDER = NUM_CA + 1;
localparam int unsigned MERGE_READER = NUM_CA + 2;
localparam int unsigned MERGE_FIRST_HOLD = 100;
localparam int unsigned MERGE_HOLD_STEP = 20;
localparam int unsigned MERGE_SUCCESSOR_GAP = 10;
localparam int unsigned POOL_LINES = 4;
localparam int unsigned POOL_ROUNDS = 6;
localparam int unsigned POOL_FIRST_SET = 1720;

// Moved agent's first tracker
localparam int unsigned MOVED_HOLDER = 4;
localparam int unsigned MOVED_AGENT = 5;
localparam int unsigned MOVED_ASKER = 6;
localparam int unsigned MOVED_MIN = 3;
localparam int unsigned MOVED_FILLER_MIN = 104;

// ---------------------------------------------------------------------------
// Port records

typedef struct packed {
  longint unsigned  cycle;
  logic [TXN_W-1:0] txn;
  logic             fresh;
} admit_event_t;

admit_event_t admit_arrivals[NUM_AGENTS][$];
admit_event_t admit_retries[NUM_AGENTS][$];
longint unsigned admit_grant_cycles[NUM_AGENTS][$];
longint unsigned admit_ack_cycles[NUM_AGENTS][$];
longint unsigned admit_write_last_cycle;
longint unsigned admit_write_last_fabric_cycle;
int unsigned admit_write_last_count;
longint unsigned admit_write_response_cycle;
int unsigned admit_write_response_count;
rsp_in_flit_t admit_kept_acks[NUM_AGENTS][$];
logic admit_log_on;

// Register watchers of the row 19 and row 20 tests
logic lowered_watching;
logic together_watching;
logic together_stop;
int together_lowest;
int unsigned together_reads;

initial begin
  admit_log_on = 1'b0;
  lowered_watching = 1'b0;
  together_watching = 1'b0;
  admit_write_last_count = 0;
  admit_write_response_count = 0;
end

always @(posedge clk) begin
  if (rst_n && admit_log_on) begin
    if (req_valid && req_flit.src < NUM_AGENTS) begin
      admit_arrivals[req_flit.src].push_back('{cycle: cycle, txn: req_flit.txn, fresh: req_flit.allow_retry});
    end
    if (rsp_out_valid && rsp_out_flit.dst < NUM_AGENTS) begin
      if (rsp_out_flit.opcode == RSPO_RETRY) begin
        admit_retries[rsp_out_flit.dst].push_back('{cycle: cycle, txn: rsp_out_flit.txn, fresh: 1'b1});
      end
      if (rsp_out_flit.opcode == RSPO_CREDIT_GRANT) admit_grant_cycles[rsp_out_flit.dst].push_back(cycle);
    end
    if (rsp_in_valid && rsp_in_flit.opcode == RSPI_COMP_ACK && rsp_in_flit.src < NUM_AGENTS) begin
      admit_ack_cycles[rsp_in_flit.src].push_back(cycle);
    end
    if (axi_wvalid && axi_wready && axi_wlast) begin
      admit_write_last_cycle = cycle;
      admit_write_last_fabric_cycle = u_fabric.cycle;
      admit_write_last_count++;
    end
    if (axi_bvalid && axi_bready) begin
      admit_write_response_cycle = cycle;
      admit_write_response_count++;
    end
  end
end

// Take the first access cycle of every register read, counted as the write monitor counts
longint unsigned admit_read_access_cycle;
logic admit_apb_access;

initial admit_apb_access = 1'b0;

always @(negedge clk) begin
  if (apb_psel && apb_penable && !apb_pwrite && !admit_apb_access) admit_read_access_cycle = cycle;
  admit_apb_access = apb_psel && apb_penable;
end

function automatic void admit_clear_records();
  admit_log_on = 1'b1;
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    admit_arrivals[agent].delete();
    admit_retries[agent].delete();
    admit_grant_cycles[agent].delete();
    admit_ack_cycles[agent].delete();
  end
endfunction

// ---------------------------------------------------------------------------
// Acknowledgments held in the fabric

// Hold every later RSP_IN flit of an agent
function automatic void admit_hold_acks(input int agent);
  u_fabric.rsp_in_last[agent] = u_fabric.cycle + ADMIT_HOLD_CYCLES;
endfunction

// Send an agent's held flits now, keeping its first acknowledgments back
function automatic void admit_release_acks(input int agent, input int unsigned keep, input logic hold_again);
  int index;
  index = 0;
  while (index < u_fabric.rsp_in_queue[agent].size()) begin
    if (keep != 0 && u_fabric.rsp_in_queue[agent][index].flit.opcode == RSPI_COMP_ACK) begin
      admit_kept_acks[agent].push_back(u_fabric.rsp_in_queue[agent][index].flit);
      u_fabric.rsp_in_queue[agent].delete(index);
      keep--;
    end else begin
      u_fabric.rsp_in_queue[agent][index].due = u_fabric.cycle;
      index++;
    end
  end
  u_fabric.rsp_in_last[agent] = hold_again ? u_fabric.cycle + ADMIT_HOLD_CYCLES : u_fabric.cycle;
endfunction

// Send every held and kept flit of an agent, and hold no more
function automatic void admit_release_all(input int agent);
  admit_release_acks(agent, 0, 1'b0);
  while (admit_kept_acks[agent].size() != 0) begin
    u_fabric.rsp_in_queue[agent].push_back('{due: u_fabric.cycle, flit: admit_kept_acks[agent].pop_front()});
  end
endfunction

// ---------------------------------------------------------------------------
// Helpers

function automatic logic [LINE_W-1:0] admit_line(input int unsigned region, input int agent, input int unsigned index);
  return LINE_W'({8'(region), 8'(agent), 26'(index)});
endfunction

// A line of its own set for each agent and index up to 15
function automatic logic [LINE_W-1:0] lowered_line(input int unsigned round, input int agent, input int unsigned index);
  return line_in_set(LOWERED_FIRST_SET + 16 * int'(agent) + index, round);
endfunction

// Lines of bank 0, of the atomic chains and of the merges
function automatic logic [LINE_W-1:0] bank_line(input int unsigned round, input int agent, input int unsigned index);
  return line_in_set(SF_BANKS * (int'(agent) * BANK_LINES + index), 1 + round);
endfunction

function automatic logic [LINE_W-1:0] wake_line(input int unsigned round, input int unsigned index);
  return admit_line(8'h71, int'(round), index);
endfunction

function automatic logic [LINE_W-1:0] merge_line(input int unsigned round, input int unsigned index);
  return admit_line(8'h72, int'(round), index);
endfunction

// Answers so far, a retry or an admission, for agents first to last - 1
function automatic int unsigned admit_answers(input int first, input int last);
  int unsigned total;
  total = 0;
  for (int agent = first; agent < last; agent++) total += accepted_count[agent] + retry_count[agent];
  return total;
endfunction

function automatic int unsigned admit_retries_of(input int first, input int last);
  int unsigned total;
  total = 0;
  for (int agent = first; agent < last; agent++) total += retry_count[agent];
  return total;
endfunction

// Wait until agents first to last - 1 have had a number of answers more
task automatic admit_wait_answers(input int first, input int last, input int unsigned baseline, input int unsigned more,
                                  input string what);
  int unsigned waited;
  waited = 0;
  while (admit_answers(
      first, last
  ) < baseline + more && waited < ADMIT_ANSWER_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (admit_answers(first, last) < baseline + more) begin
    test_error(
        $sformatf(
        "%s: %0d of %0d requests answered after %0d cycles", what, admit_answers(first, last) - baseline, more, waited
        ));
  end
endtask

// Read TRK_FREE and OCC_TRK0 to 3 and compare; a negative expectation is not checked
task automatic admit_expect_trackers(input string what, input int free, input int part0, input int part1,
                                     input int part2, input int part3);
  logic [APB_DATA_W-1:0] value;
  int expected[NUM_PARTS];
  int seen[NUM_PARTS];
  int free_seen;
  repeat (ADMIT_SETTLE_CYCLES) @(posedge clk);
  expected = '{part0, part1, part2, part3};
  reg_read(REG_STATUS, value);
  free_seen = int'(value[15:8]);
  for (int part = 0; part < NUM_PARTS; part++) begin
    reg_read(REG_OCC_TRK0 + APB_ADDR_W'(16 * part), value);
    seen[part] = int'(value[7:0]);
  end
  $display("INFO %s: TRK_FREE %0d, OCC_TRK %0d %0d %0d %0d", what, free_seen, seen[0], seen[1], seen[2], seen[3]);
  if (free >= 0 && free_seen != free)
    test_error($sformatf("%s: TRK_FREE reads %0d, expected %0d", what, free_seen, free));
  for (int part = 0; part < NUM_PARTS; part++) begin
    if (expected[part] >= 0 && seen[part] != expected[part]) begin
      test_error($sformatf("%s: OCC_TRK%0d reads %0d, expected %0d", what, part, seen[part], expected[part]));
    end
  end
endtask

// Read a register and the cycle whose count it returns, three before the first access cycle
task automatic admit_read_sampled(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] value,
                                  output longint sampled);
  reg_read(addr, value);
  sampled = longint'(admit_read_access_cycle) - longint'(SAMPLE_LAG_CYCLES);
endtask

// Set every tracker minimum back to zero
task automatic admit_clear_minimums();
  for (int part = NUM_PARTS - 1; part >= 0; part--) reg_write(REG_TRK_MIN0 + APB_ADDR_W'(4 * part), 0);
endtask

// ---------------------------------------------------------------------------
// Design review row 19: a lowered minimum with trackers still held for the partition

// Read TRK_FREE while A's held trackers go back to the free ones, two a cycle at most. Each register write
// pauses the home for four cycles, so every one is back by the count of cycle raised + 4 + held / 2 + 1.
task automatic lowered_watch_returns(input longint lowered, input longint raised, input int start_free,
                                     input int end_free);
  logic [APB_DATA_W-1:0] value;
  longint sampled;
  longint previous_sample;
  longint deadline;
  longint back;
  int previous_free;
  int free_seen;
  int unsigned samples;
  deadline = raised + longint'(TRK_PAUSE_CYCLES) + longint'((end_free - start_free + 1) / int'(RETURNS_PER_CYCLE)) + 1;
  previous_sample = lowered;
  previous_free = start_free;
  back = -1;
  samples = 0;
  do begin
    admit_read_sampled(REG_STATUS, value, sampled);
    free_seen = int'(value[15:8]);
    samples++;
    if (free_seen < previous_free) begin
      test_error($sformatf("TRK_FREE fell from %0d in cycle %0d to %0d in cycle %0d while A's requests were refused",
                           previous_free, previous_sample, free_seen, sampled));
    end else if (free_seen - previous_free > int'(RETURNS_PER_CYCLE) * int'(sampled - previous_sample)) begin
      test_error($sformatf(
                 "TRK_FREE rose from %0d in cycle %0d to %0d in cycle %0d, more than %0d returns a cycle",
                 previous_free, previous_sample, free_seen, sampled, RETURNS_PER_CYCLE));
    end
    if (sampled >= deadline && free_seen != end_free) begin
      test_error($sformatf("TRK_FREE is %0d in cycle %0d, expected %0d once every held tracker is back by cycle %0d",
                           free_seen, sampled, end_free, deadline));
    end
    if (free_seen == end_free && back < 0) back = sampled;
    previous_sample = sampled;
    previous_free   = free_seen;
  end while (sampled < raised + longint'(LOWERED_WATCH_CYCLES));
  $display("INFO review_trk_held_min_lowered: TRK_MIN0 written in cycle %0d and TRK_MIN1 in %0d, %0d free in cycle %0d",
           lowered, raised, end_free, back);
  $display("INFO review_trk_held_min_lowered: %0d TRK_FREE reads up to cycle %0d", samples, sampled);
  lowered_watching = 1'b0;
endtask

task automatic test_review_trk_held_min_lowered();
  int unsigned retried_before;
  int unsigned answers_before;
  int unsigned flood_admitted;
  int unsigned asked;
  int b_agents;
  b_agents = LOWERED_IDLE_CA - LOWERED_FIRST_B;
  review_settle();
  fair_deep_agents();

  // A is CAs 0 to 7, B is CAs 8 to 15 with CA 15 idle, the IO agents stay idle in A
  for (int agent = LOWERED_FIRST_B; agent < NUM_CA; agent++) set_partition(agent, 1);
  reg_write(REG_TRK_MIN0, LOWERED_MIN);
  for (int agent = 0; agent < NUM_CA; agent++) admit_hold_acks(agent);

  // A takes 64 trackers, 56 beyond its agents' first, and B takes 56
  retried_before = admit_retries_of(0, NUM_AGENTS);
  for (int agent = 0; agent < LOWERED_IDLE_CA; agent++) begin
    for (int index = 0; index < LOWERED_LINES; index++) begin
      fork
        automatic int reader = agent;
        automatic logic [LINE_W-1:0] line = lowered_line(0, agent, index);
        begin
          logic [LINE_BITS-1:0] value;
          ca_read(reader, addr_of(line, 0), value);
        end
      join_none
    end
  end
  wait fork;
  if (admit_retries_of(0, NUM_AGENTS) != retried_before)
    test_error("stimulus: a request was retried while A and B filled");
  admit_expect_trackers("review_trk_held_min_lowered, filled", NUM_TRK - 120, 64, 56, 0, 0);

  // A pauses with one transaction per agent; the others end and are held for A
  for (int agent = 0; agent < LOWERED_FIRST_B; agent++) admit_release_acks(agent, 1, 1'b1);
  repeat (100) @(posedge clk);
  admit_expect_trackers("review_trk_held_min_lowered, A paused", NUM_TRK - 120, 64, 56, 0, 0);

  // Lower A's minimum to 0, then raise B's to 108, so that B and the idle agents are owed more than is free
  reg_write(REG_TRK_MIN0, 0);
  reg_write(REG_TRK_MIN0 + 12'h4, LOWERED_RAISED_MIN);

  // Watch the held trackers go back while A floods
  lowered_watching = 1'b1;
  fork
    lowered_watch_returns(write_cycle_of(REG_TRK_MIN0), write_cycle_of(REG_TRK_MIN0 + 12'h4), NUM_TRK - 120,
                          NUM_TRK - 120 + (LOWERED_LINES - 1) * LOWERED_FIRST_B);
  join_none

  // A sends a read from every agent on every free request slot
  $display("INFO review_trk_held_min_lowered: minimums rewritten at cycle %0d, A floods", cycle);
  answers_before = admit_answers(0, LOWERED_FIRST_B);
  retried_before = admit_retries_of(0, LOWERED_FIRST_B);
  for (int agent = 0; agent < LOWERED_FIRST_B; agent++) begin
    for (int index = LOWERED_LINES; index < 2 * LOWERED_LINES; index++) begin
      fork
        automatic int reader = agent;
        automatic logic [LINE_W-1:0] line = lowered_line(0, agent, index);
        begin
          logic [LINE_BITS-1:0] value;
          ca_read(reader, addr_of(line, 0), value);
        end
      join_none
    end
  end
  repeat (LOWERED_FLOOD_CYCLES) @(posedge clk);
  wait (!lowered_watching);
  flood_admitted = admit_answers(0, LOWERED_FIRST_B) - answers_before -
      (admit_retries_of(0, LOWERED_FIRST_B) - retried_before);
  $display("INFO review_trk_held_min_lowered: A's flood had %0d admissions and %0d retries by cycle %0d",
           flood_admitted, admit_retries_of(0, LOWERED_FIRST_B) - retried_before, cycle);

  // A is above its minimum of 0, so every tracker held for it has been returned
  admit_expect_trackers("review_trk_held_min_lowered, A's held trackers returned",
                        NUM_TRK - 120 + (LOWERED_LINES - 1) * LOWERED_FIRST_B, LOWERED_FIRST_B,
                        LOWERED_LINES * b_agents, 0, 0);

  // B asks for what it is owed beyond its agents' first, and the idle CA for its first tracker
  answers_before = admit_answers(LOWERED_FIRST_B, NUM_CA);
  retried_before = admit_retries_of(LOWERED_FIRST_B, NUM_CA);
  asked = 0;
  for (int agent = LOWERED_FIRST_B; agent <= LOWERED_IDLE_CA; agent++) begin
    int count;
    count = agent == LOWERED_IDLE_CA ? 1 : LOWERED_LINES;
    for (int index = 0; index < count; index++) begin
      fork
        automatic int reader = agent;
        automatic logic [LINE_W-1:0] line = lowered_line(1, agent, index);
        begin
          logic [LINE_BITS-1:0] value;
          ca_read(reader, addr_of(line, 0), value);
        end
      join_none
      asked++;
    end
  end
  admit_wait_answers(LOWERED_FIRST_B, NUM_CA, answers_before, asked, "review_trk_held_min_lowered, B");
  $display("INFO review_trk_held_min_lowered: B and its idle CA were retried on %0d of %0d requests", admit_retries_of(
           LOWERED_FIRST_B, NUM_CA) - retried_before, asked);

  // Every request of B and of its idle CA lowers what is owed, and A's held trackers count as free above A's minimum
  if (admit_retries_of(LOWERED_FIRST_B, NUM_CA) != retried_before) begin
    test_error($sformatf(
               "%0d of %0d requests of B and its idle CA were retried, while A's trackers held above its minimum of 0 went to A",
               admit_retries_of(
                   LOWERED_FIRST_B, NUM_CA
               ) - retried_before,
               asked
               ));
  end
  if (flood_admitted != 0) begin
    test_error($sformatf(
               "A was admitted %0d requests beyond its agents' first with %0d owed to B and the idle agents",
               flood_admitted,
               LOWERED_RAISED_MIN - (LOWERED_LINES - 1) * b_agents + NUM_IO + 1
               ));
  end
  admit_expect_trackers("review_trk_held_min_lowered, B served", NUM_TRK - 121, LOWERED_FIRST_B,
                        (2 * LOWERED_LINES) * b_agents + 1, 0, 0);

  // Let everything end
  admit_clear_minimums();
  for (int agent = 0; agent < NUM_CA; agent++) admit_release_all(agent);
  wait fork;
  review_finish(20000);
  check_grants_settled();
  check_occupancy("review_trk_held_min_lowered");
endtask

// ---------------------------------------------------------------------------
// Design review row 20: a first tracker, and two completions in one cycle, keep H'(p) at its minimum

// Read OCC_TRK1 until told to stop. Both agents of B keep their first tracker throughout, so H'(1) is
// OCC_TRK1 less two.

task automatic together_watch_occupancy();
  logic [APB_DATA_W-1:0] value;
  longint sampled;
  together_lowest = NUM_TRK;
  together_reads  = 0;
  while (!together_stop) begin
    admit_read_sampled(REG_OCC_TRK0 + APB_ADDR_W'(16), value, sampled);
    together_reads++;
    if (int'(value[7:0]) < together_lowest) together_lowest = int'(value[7:0]);
    if (int'(value[7:0]) < FIRST_MIN + TOGETHER_FIRSTS) begin
      test_error($sformatf("OCC_TRK1 is %0d in cycle %0d, so H'(1) fell to %0d below its minimum of %0d",
                           value[7:0], sampled, int'(value[7:0]) - int'(TOGETHER_FIRSTS), FIRST_MIN));
    end
  end
  together_watching = 1'b0;
endtask

task automatic test_review_trk_held_first_tracker();
  logic [LINE_BITS-1:0] value;
  int unsigned acks_before;
  int unsigned writes_before;
  int unsigned responses_before;
  int unsigned same_cycle_rounds;
  int ack_lag;
  int gap;
  int unsigned waited;
  logic atomic_done;
  longint ack_cycle;
  review_settle();
  fair_deep_agents();
  admit_clear_records();

  // Case 1: A's minimum is 4 and CA 0 holds five trackers, so H'(0) is 4
  reg_write(REG_TRK_MIN0, FIRST_MIN);
  admit_hold_acks(FIRST_HOLDER);
  admit_hold_acks(FIRST_NEWCOMER);
  for (int index = 0; index <= FIRST_MIN; index++) begin
    fork
      automatic logic [LINE_W-1:0] line = admit_line(8'h41, FIRST_HOLDER, index);
      begin
        logic [LINE_BITS-1:0] data;
        ca_read(FIRST_HOLDER, addr_of(line, 0), data);
      end
    join_none
  end
  wait fork;
  admit_expect_trackers("review_trk_held_first_tracker, CA 0 holds five", NUM_TRK - 5, 5, 0, 0, 0);

  // One of CA 0's trackers ends and is held for A
  admit_release_acks(FIRST_HOLDER, FIRST_MIN, 1'b1);
  admit_expect_trackers("review_trk_held_first_tracker, one held", NUM_TRK - 5, 5, 0, 0, 0);

  // CA 1 takes its first tracker from the free ones, and the held one stays held
  ca_read(FIRST_NEWCOMER, addr_of(admit_line(8'h41, FIRST_NEWCOMER, 0), 0), value);
  admit_expect_trackers("review_trk_held_first_tracker, CA 1's first tracker", NUM_TRK - 6, 6, 0, 0, 0);

  // Clear case 1
  reg_write(REG_TRK_MIN0, 0);
  admit_release_all(FIRST_HOLDER);
  admit_release_all(FIRST_NEWCOMER);
  wait_idle(5000);
  admit_expect_trackers("review_trk_held_first_tracker, case 1 cleared", NUM_TRK, 0, 0, 0, 0);

  // Case 2: B's minimum is 4, a CA of B holds four trackers and an IO agent of B its first
  set_partition(TOGETHER_CA, 1);
  set_partition(TOGETHER_IO, 1);
  reg_write(REG_TRK_MIN0 + 12'h4, FIRST_MIN);
  admit_hold_acks(TOGETHER_CA);
  admit_hold_acks(TOGETHER_IO);
  for (int index = 0; index < FIRST_MIN; index++) begin
    fork
      automatic logic [LINE_W-1:0] line = admit_line(8'h42, TOGETHER_CA, index);
      begin
        logic [LINE_BITS-1:0] data;
        ca_read(TOGETHER_CA, addr_of(line, 0), data);
      end
    join_none
  end
  io_read(TOGETHER_IO, addr_of(admit_line(8'h42, TOGETHER_IO, 0), 0), value);
  wait fork;

  // Each round brings H'(1) to 5, and then a read's acknowledgment and an atomic's AXI write response reach the
  // home in one cycle. The home ends at most one tracker per cycle, so one of the two is freed and the other held,
  // and H'(1) ends the round at 4. Which one was held, and the cycle in which each ended, is not visible.
  // Both messages are held back and let go on falling edges, and after a round that misses, the earlier one is let
  // go later by the gap seen.
  same_cycle_rounds = 0;
  ack_lag = 0;
  for (int round = 0; round < TOGETHER_ROUNDS && same_cycle_rounds < TOGETHER_SAME_CYCLE; round++) begin

    // Another read of the CA and an atomic of the IO agent, whose write response is held
    writes_before = admit_write_last_count;
    responses_before = admit_write_response_count;
    u_mem.hold_write_response = 1'b1;
    ca_read(TOGETHER_CA, addr_of(admit_line(8'h42, TOGETHER_CA, FIRST_MIN + round), 0), value);

    // H'(1) has reached 4, and from now on it must never read below it
    if (round == 0) begin
      together_stop = 1'b0;
      together_watching = 1'b1;
      fork
        together_watch_occupancy();
      join_none
    end
    atomic_done = 1'b0;
    fork
      begin
        logic [63:0] old_value;
        io_atomic(TOGETHER_IO, addr_of(admit_line(8'h43, TOGETHER_IO, round), 0), AMO_ADD, 64'd1, 64'd0, old_value);
        atomic_done = 1'b1;
      end
    join_none
    repeat (TOGETHER_WAIT_CYCLES) @(posedge clk);
    if (admit_write_last_count != writes_before + 1 || admit_write_response_count != responses_before) begin
      test_error($sformatf(
                 "round %0d: %0d memory writes and %0d write responses before the release, expected 1 and 0",
                 round,
                 admit_write_last_count - writes_before,
                 admit_write_response_count - responses_before
                 ));
      break;
    end
    admit_expect_trackers($sformatf("review_trk_held_first_tracker, round %0d start", round), NUM_TRK - 7, 0,
                          FIRST_MIN + 3, 0, 0);
    if (u_fabric.rsp_in_queue[TOGETHER_CA].size() == 0 ||
        u_fabric.rsp_in_queue[TOGETHER_CA][0].flit.opcode != RSPI_COMP_ACK) begin
      test_error($sformatf("round %0d: no acknowledgment of CA %0d held", round, TOGETHER_CA));
      break;
    end

    // Let the write response and the CA's oldest held acknowledgment go, ack_lag cycles apart
    acks_before = admit_ack_cycles[TOGETHER_CA].size();
    @(negedge clk);
    if (ack_lag < 0) begin
      u_fabric.rsp_in_queue[TOGETHER_CA][0].due = u_fabric.cycle;
      repeat (-ack_lag) @(negedge clk);
      u_mem.hold_write_response = 1'b0;
    end else begin
      u_mem.hold_write_response = 1'b0;
      repeat (ack_lag) @(negedge clk);
      u_fabric.rsp_in_queue[TOGETHER_CA][0].due = u_fabric.cycle;
    end
    waited = 0;
    while ((admit_write_response_count == responses_before || admit_ack_cycles[TOGETHER_CA].size() == acks_before) &&
           waited < ADMIT_ANSWER_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (admit_write_response_count == responses_before || admit_ack_cycles[TOGETHER_CA].size() == acks_before) begin
      test_error($sformatf(
                 "round %0d: %0d write responses and %0d acknowledgments after the release, expected 1 and 1",
                 round,
                 admit_write_response_count - responses_before,
                 admit_ack_cycles[TOGETHER_CA].size() - acks_before
                 ));
      break;
    end
    ack_cycle = longint'(admit_ack_cycles[TOGETHER_CA][acks_before]);
    gap = int'(ack_cycle - longint'(admit_write_response_cycle));
    $display("INFO review_trk_held_first_tracker: round %0d, acknowledgment at %0d, write response at %0d", round,
             ack_cycle, admit_write_response_cycle);
    if (gap == 0) same_cycle_rounds++;
    else ack_lag -= gap;

    waited = 0;
    while (!atomic_done && waited < ADMIT_ANSWER_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!atomic_done) begin
      test_error($sformatf("round %0d: the atomic got no answer", round));
      break;
    end

    // One of the two is held for B, so H'(1) stays at 4
    admit_expect_trackers($sformatf("review_trk_held_first_tracker, round %0d end", round), NUM_TRK - 6, 0,
                          FIRST_MIN + 2, 0, 0);
  end

  // Stop watching OCC_TRK1
  together_stop = 1'b1;
  wait (!together_watching);
  $display("INFO review_trk_held_first_tracker: %0d OCC_TRK1 reads after H'(1) reached 4, lowest %0d", together_reads,
           together_lowest);
  if (together_reads < TOGETHER_MIN_READS) begin
    test_error($sformatf("stimulus: only %0d OCC_TRK1 reads, expected %0d or more", together_reads, TOGETHER_MIN_READS));
  end

  // Fail a run that never brought the two ends into one cycle
  $display("INFO review_trk_held_first_tracker: %0d rounds had both ends at the ports in one cycle", same_cycle_rounds);
  if (same_cycle_rounds < TOGETHER_SAME_CYCLE) begin
    test_error($sformatf(
               "stimulus: %0d of %0d rounds brought the acknowledgment and the write response into one cycle",
               same_cycle_rounds,
               TOGETHER_SAME_CYCLE
               ));
  end

  // Let everything end
  u_mem.hold_write_response = 1'b0;
  admit_clear_minimums();
  admit_release_all(TOGETHER_CA);
  admit_release_all(TOGETHER_IO);
  review_finish(20000);
  check_occupancy("review_trk_held_first_tracker");
endtask

// ---------------------------------------------------------------------------
// Design review row 21: a retried request keeps its place ahead of the agent's later requests of its class

// Send one read of a CA in the background and wait for its retry
task automatic order_read_retried(input int agent, input int unsigned index);
  int unsigned retries_before;
  int unsigned waited;
  fork_helper_enter("order_read_retried");
  retries_before = admit_retries[agent].size();
  fork
    automatic int reader = agent;
    automatic logic [LINE_W-1:0] line = admit_line(8'h51, agent, index);
    begin
      logic [LINE_BITS-1:0] value;
      ca_read(reader, addr_of(line, 0), value);
    end
  join_none
  waited = 0;
  while (admit_retries[agent].size() == retries_before && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  if (admit_retries[agent].size() == retries_before) test_error($sformatf("stimulus: CA %0d was not retried", agent));
  fork_helper_leave("order_read_retried");
endtask

task automatic test_review_order_after_retry();
  logic [TXN_W-1:0] older_txn;
  logic [TXN_W-1:0] later_txn;
  longint older_resend;
  longint later_admission;
  longint later_arrival;
  longint second_grant;
  logic later_retried;
  logic [LINE_BITS-1:0] value;
  int arrivals_before;
  int retries_before;
  int waited;
  review_settle();
  admit_clear_records();

  // Every CA uses class 0, CA 3 is alone in B, and D owes every spare tracker
  for (int agent = 0; agent < NUM_CA; agent++) ca_class_select[agent] = 2'b10;
  set_partition(ORDER_AGENT, 1);
  reg_write(REG_TRK_MIN0 + 12'hC, TRK_MIN_TOTAL_LIMIT);
  for (int agent = 0; agent < NUM_CA; agent++) admit_hold_acks(agent);

  // Every CA takes its first tracker
  for (int agent = 0; agent < NUM_CA; agent++) begin
    fork
      automatic int reader = agent;
      automatic logic [LINE_W-1:0] line = admit_line(8'h51, agent, 0);
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(reader, addr_of(line, 0), value);
      end
    join_none
  end
  wait fork;
  admit_expect_trackers("review_order_after_retry, first trackers", NUM_TRK - NUM_CA, NUM_CA - 1, 1, 0, 0);

  // Every CA is retried on two more reads, CA 3 last; CA 3's second is the older request
  for (int agent = 0; agent < NUM_CA; agent++) begin
    if (agent == ORDER_AGENT) continue;
    order_read_retried(agent, 1);
    order_read_retried(agent, 2);
  end
  order_read_retried(ORDER_AGENT, 1);
  order_read_retried(ORDER_AGENT, 2);
  older_txn = admit_retries[ORDER_AGENT][1].txn;
  repeat (20) @(posedge clk);

  // Free trackers for every retried request; after its first grant CA 3 waits behind the 15 others again, and its
  // older request is still not resent
  reg_write(REG_TRK_MIN0 + 12'hC, TRK_MIN_TOTAL_LIMIT - ORDER_SLACK);
  waited = 0;
  while (admit_grant_cycles[ORDER_AGENT].size() == 0 && waited < ADMIT_ANSWER_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (admit_grant_cycles[ORDER_AGENT].size() == 0) test_error("stimulus: CA 3 got no grant");

  // CA 3 sends the later request at once
  arrivals_before = admit_arrivals[ORDER_AGENT].size();
  fork
    begin
      logic [LINE_BITS-1:0] value;
      ca_read(ORDER_AGENT, addr_of(admit_line(8'h51, ORDER_AGENT, 3), 0), value);
    end
  join_none

  // Wait until all three reads of CA 3 have their lines
  waited = 0;
  while (waited < ADMIT_ANSWER_LIMIT && !(ca_state(
      ORDER_AGENT, admit_line(8'h51, ORDER_AGENT, 1)
  ) != 3'd0 && ca_state(
      ORDER_AGENT, admit_line(8'h51, ORDER_AGENT, 2)
  ) != 3'd0 && ca_state(
      ORDER_AGENT, admit_line(8'h51, ORDER_AGENT, 3)
  ) != 3'd0)) begin
    @(posedge clk);
    waited++;
  end

  // Find the later request's arrival and admission, and the older one's resend
  later_arrival = -1;
  later_admission = -1;
  later_txn = '0;
  foreach (admit_arrivals[ORDER_AGENT][index]) begin
    if (index >= arrivals_before && admit_arrivals[ORDER_AGENT][index].fresh && later_arrival < 0) begin
      later_arrival = longint'(admit_arrivals[ORDER_AGENT][index].cycle);
      later_txn = admit_arrivals[ORDER_AGENT][index].txn;
    end
  end
  older_resend = -1;
  foreach (admit_arrivals[ORDER_AGENT][index]) begin
    if (admit_arrivals[ORDER_AGENT][index].txn == older_txn && !admit_arrivals[ORDER_AGENT][index].fresh &&
        older_resend < 0) begin
      older_resend = longint'(admit_arrivals[ORDER_AGENT][index].cycle);
    end
  end
  if (admit_retries[ORDER_AGENT].size() > 2) begin
    foreach (admit_arrivals[ORDER_AGENT][index]) begin
      if (admit_arrivals[ORDER_AGENT][index].txn == later_txn && !admit_arrivals[ORDER_AGENT][index].fresh &&
          longint'(admit_arrivals[ORDER_AGENT][index].cycle) > later_arrival && later_admission < 0) begin
        later_admission = longint'(admit_arrivals[ORDER_AGENT][index].cycle);
      end
    end
  end else begin
    later_admission = later_arrival;
  end
  second_grant = admit_grant_cycles[ORDER_AGENT].size() > 1 ? longint'(admit_grant_cycles[ORDER_AGENT][1]) : -1;
  $display(
      "INFO review_order_after_retry: grants to CA 3 at %0d and %0d, later request sent at %0d, older resent at %0d, later admitted at %0d",
      admit_grant_cycles[ORDER_AGENT][0], second_grant, later_arrival, older_resend, later_admission);

  // The later request arrived while the older one waited for its resend
  if (later_arrival < 0 || (older_resend >= 0 && later_arrival >= older_resend)) begin
    test_error("stimulus: the later request did not arrive before the older one was resent");
  end

  // So it was retried, and the older request was admitted first
  later_retried = 1'b0;
  foreach (admit_retries[ORDER_AGENT][index]) begin
    if (admit_retries[ORDER_AGENT][index].txn == later_txn && longint'(admit_retries[ORDER_AGENT][index].cycle) >
        later_arrival) begin
      later_retried = 1'b1;
    end
  end
  if (!later_retried) begin
    test_error("the later request was admitted while an older retried request of its class waited for its resend");
  end
  if (older_resend < 0 || later_admission < 0) begin
    test_error($sformatf("older request resent at %0d, later request admitted at %0d", older_resend, later_admission));
  end else if (later_admission < older_resend) begin
    test_error($sformatf(
               "the later request was admitted at cycle %0d, before the older one's resend at %0d",
               later_admission,
               older_resend
               ));
  end

  // With every retried request of CA 3 resent, a fresh one of the class is judged by the admission rule alone
  retries_before = admit_retries[ORDER_AGENT].size();
  ca_read(ORDER_AGENT, addr_of(admit_line(8'h51, ORDER_AGENT, 4), 0), value);
  if (admit_retries[ORDER_AGENT].size() != retries_before) begin
    test_error("CA 3's fresh request was retried after every retried request of its class had been resent");
  end

  // Let everything end
  admit_clear_minimums();
  for (int agent = 0; agent < NUM_CA; agent++) admit_release_all(agent);
  wait fork;
  review_finish(20000);
  check_grants_settled();
  for (int agent = 0; agent < NUM_CA; agent++) ca_class_select[agent] = 2'b00;
  check_occupancy("review_order_after_retry");
endtask

// ---------------------------------------------------------------------------
// Design review row 22: a moved agent keeps one exempt tracker in its old partition

task automatic test_review_trk_moved_agent_first();
  logic [LINE_BITS-1:0] value;
  int unsigned retried_before;
  int unsigned answers_before;
  review_settle();
  admit_clear_records();

  // A's minimum is 3, C's is 104, and D (no agents) makes up the rest
  set_partition(MOVED_ASKER, 2);
  reg_write(REG_TRK_MIN0, MOVED_MIN);
  reg_write(REG_TRK_MIN0 + 12'hC, MOVED_FILLER_MIN);
  admit_hold_acks(MOVED_HOLDER);
  admit_hold_acks(MOVED_AGENT);
  admit_hold_acks(MOVED_ASKER);

  // The asker takes its first tracker, CA 5 one and CA 4 three, all in A except the asker
  retried_before = admit_retries_of(0, NUM_AGENTS);
  ca_read(MOVED_ASKER, addr_of(admit_line(8'h61, MOVED_ASKER, 0), 0), value);
  ca_read(MOVED_AGENT, addr_of(admit_line(8'h61, MOVED_AGENT, 0), 0), value);
  for (int index = 0; index < MOVED_MIN; index++) begin
    fork
      automatic logic [LINE_W-1:0] line = admit_line(8'h61, MOVED_HOLDER, index);
      begin
        logic [LINE_BITS-1:0] data;
        ca_read(MOVED_HOLDER, addr_of(line, 0), data);
      end
    join_none
  end
  wait fork;
  if (admit_retries_of(0, NUM_AGENTS) != retried_before) test_error("stimulus: a request was retried while A filled");
  admit_expect_trackers("review_trk_moved_agent_first, filled", NUM_TRK - 5, 4, 0, 1, 0);

  // CA 5 moves to B and takes a second tracker there
  set_partition(MOVED_AGENT, 1);
  repeat (10) @(posedge clk);
  ca_read(MOVED_AGENT, addr_of(admit_line(8'h61, MOVED_AGENT, 1), 0), value);
  if (admit_retries_of(0, NUM_AGENTS) != retried_before) test_error("stimulus: CA 5's request in B was retried");
  admit_expect_trackers("review_trk_moved_agent_first, CA 5 moved", NUM_TRK - 6, 4, 1, 1, 0);

  // Each recorded partition exempts one of CA 5's trackers, so A is owed one
  // 122 trackers are free and 122 are owed (1 to A, 104 to D, 17 idle agents), so a request of C beyond
  // its agent's first is retried.
  answers_before = admit_answers(MOVED_ASKER, MOVED_ASKER + 1);
  fork
    begin
      logic [LINE_BITS-1:0] data;
      ca_read(MOVED_ASKER, addr_of(admit_line(8'h61, MOVED_ASKER, 1), 0), data);
    end
  join_none
  admit_wait_answers(MOVED_ASKER, MOVED_ASKER + 1, answers_before, 1, "review_trk_moved_agent_first, C");
  if (admit_retries_of(MOVED_ASKER, MOVED_ASKER + 1) == 0) begin
    test_error("CA 6 of C was admitted beyond its first tracker with as many trackers owed as free");
  end
  admit_expect_trackers("review_trk_moved_agent_first, C asked", NUM_TRK - 6, 4, 1, 1, 0);

  // B's minimum becomes 1; CA 5's tracker in B is its first there and exempt, so B is owed one, and CA 5's next
  // request lowers what is owed and is admitted with 122 free and 123 owed
  reg_write(REG_TRK_MIN0 + 12'h4, 1);
  repeat (10) @(posedge clk);
  retried_before = admit_retries_of(MOVED_AGENT, MOVED_AGENT + 1);
  answers_before = admit_answers(MOVED_AGENT, MOVED_AGENT + 1);
  fork
    begin
      logic [LINE_BITS-1:0] data;
      ca_read(MOVED_AGENT, addr_of(admit_line(8'h61, MOVED_AGENT, 2), 0), data);
    end
  join_none
  admit_wait_answers(MOVED_AGENT, MOVED_AGENT + 1, answers_before, 1, "review_trk_moved_agent_first, B");
  if (admit_retries_of(MOVED_AGENT, MOVED_AGENT + 1) != retried_before) begin
    test_error("CA 5's second request in B was retried, so its first tracker in B was not exempt there");
  end
  admit_expect_trackers("review_trk_moved_agent_first, B owed one", NUM_TRK - 7, 4, 2, 1, 0);

  // CA 5's tracker in A ends while A is below its minimum without it, and is held for A, where it was recorded
  if (u_fabric.rsp_in_queue[MOVED_AGENT].size() == 0 ||
      u_fabric.rsp_in_queue[MOVED_AGENT][0].flit.opcode != RSPI_COMP_ACK) begin
    test_error("stimulus: no acknowledgment of CA 5 held");
  end else begin
    u_fabric.rsp_in_queue[MOVED_AGENT][0].due = u_fabric.cycle;
  end
  admit_expect_trackers("review_trk_moved_agent_first, CA 5's tracker in A ended", NUM_TRK - 7, 4, 2, 1, 0);

  // Let everything end
  admit_clear_minimums();
  admit_release_all(MOVED_HOLDER);
  admit_release_all(MOVED_AGENT);
  admit_release_all(MOVED_ASKER);
  wait fork;
  review_finish(20000);
  check_grants_settled();
  check_occupancy("review_trk_moved_agent_first");
endtask

// ---------------------------------------------------------------------------
// Filter bank write queue

// Every CA misses on lines of bank 0 at once, then reads another CA's lines, and a third CA reads them after the
// write-backs, so that one bank takes a row write for nearly every lookup
task automatic test_bank_queue_full();
  logic [63:0] values[NUM_CA][BANK_LINES];
  review_settle();
  fair_deep_agents();
  bank_read_writes = 0;
  for (int round = 0; round < BANK_ROUNDS; round++) begin
    // Write: a miss and an install per line
    for (int agent = 0; agent < NUM_CA; agent++) begin
      for (int index = 0; index < BANK_LINES; index++) begin
        values[agent][index] = {16'hba00 | 16'(round), 16'(agent), 32'(index)};
        fork
          automatic int writer = agent;
          automatic int word = index % 8;
          automatic logic [LINE_W-1:0] line = bank_line(round, agent, index);
          automatic logic [63:0] value = values[agent][index];
          ca_write(writer, addr_of(line, word), value);
        join_none
      end
    end
    wait fork;

    // Read: a forwarding snoop and a row write per line
    for (int agent = 0; agent < NUM_CA; agent++) begin
      for (int index = 0; index < BANK_LINES; index++) begin
        fork
          automatic int reader = (agent + 1) % NUM_CA;
          automatic int writer = agent;
          automatic int number = index;
          automatic logic [LINE_W-1:0] line = bank_line(round, agent, index);
          begin
            logic [LINE_BITS-1:0] data;
            ca_read(reader, addr_of(line, number % 8), data);
            if (data[(number%8)*64+:64] != values[writer][number]) begin
              test_error($sformatf(
                         "ca%0d read %h from line %h, ca%0d wrote %h",
                         reader,
                         data[(number%8)*64+:64],
                         line,
                         writer,
                         values[writer][number]
                         ));
            end
          end
        join_none
      end
    end
    wait fork;

    // The writer and the reader share each line, the writer as owner
    for (int agent = 0; agent < NUM_CA; agent++) begin
      for (int index = 0; index < BANK_LINES; index++) begin
        expect_state(agent, bank_line(round, agent, index), 3'd4);
        expect_state((agent + 1) % NUM_CA, bank_line(round, agent, index), 3'd1);
      end
    end

    // The owners write back, then a third CA reads each line: filter hits with no snoop, one row write each
    for (int agent = 0; agent < NUM_CA; agent++) begin
      fork
        automatic int writer = agent;
        for (int index = 0; index < BANK_LINES; index++) ca_evict(writer, addr_of(bank_line(round, writer, index), 0));
      join_none
    end
    wait fork;
    for (int agent = 0; agent < NUM_CA; agent++) begin
      for (int index = 0; index < BANK_LINES; index++) begin
        fork
          automatic int reader = (agent + 2) % NUM_CA;
          automatic int writer = agent;
          automatic int number = index;
          automatic logic [LINE_W-1:0] line = bank_line(round, agent, index);
          begin
            logic [LINE_BITS-1:0] data;
            ca_read(reader, addr_of(line, number % 8), data);
            if (data[(number%8)*64+:64] != values[writer][number]) begin
              test_error($sformatf(
                         "ca%0d read %h from line %h after its write-back, ca%0d wrote %h",
                         reader,
                         data[(number%8)*64+:64],
                         line,
                         writer,
                         values[writer][number]
                         ));
            end
          end
        join_none
      end
    end
    wait fork;
    for (int agent = 0; agent < NUM_CA; agent++) begin
      for (int index = 0; index < BANK_LINES; index++) begin
        expect_state(agent, bank_line(round, agent, index), 3'd0);
        expect_state((agent + 1) % NUM_CA, bank_line(round, agent, index), 3'd1);
        expect_state((agent + 2) % NUM_CA, bank_line(round, agent, index), 3'd1);
        drop_list.push_back(bank_line(round, agent, index));
      end
    end
    drop_lines();
    $display("INFO bank_queue_full: round %0d done at cycle %0d", round, cycle);
  end
  review_finish(20000);
  check_occupancy("bank_queue_full");

  // Stimulus check: a lookup read a bank in a cycle in which the bank wrote a row
  $display("INFO bank_queue_full: %0d cycles in which a bank was read and written", bank_read_writes);
  if (bank_read_writes == 0) test_error("no bank was read and written in one cycle");
endtask

// ---------------------------------------------------------------------------
// Set reservation ended by an invalid way

// A write chained behind a read invalidates the reserved way's line before the reserving lookup takes it
task automatic test_park_release_invalid();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] held_line;
  logic [LINE_W-1:0] missing_line;
  logic [LINE_BITS-1:0] expected;
  review_settle();
  admit_clear_records();
  reg_write(REG_WAY_MASK0, 32'h0001);
  for (int round = 0; round < PARK_ROUNDS; round++) begin
    held_line = line_in_set(PARK_FIRST_SET + round, 0);
    missing_line = line_in_set(PARK_FIRST_SET + round, 1);
    clear_review_logs();

    // CA 0 reads the line into the only way of A's mask and holds its acknowledgment
    admit_hold_acks(0);
    ca_read(0, addr_of(held_line, 0), data);

    // An IO write of the line chains behind the read
    fork
      io_write(NUM_CA + round % NUM_IO, addr_of(held_line, 0), {16'h9a00, 16'(round), 32'h1}, '1, round, 1'b0);
    join_none
    repeat (PARK_STEP_CYCLES) @(posedge clk);

    // A miss in the set finds the way busy and reserves it, then a read of the line is parked
    fork
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(1, addr_of(missing_line, 0), value);
      end
    join_none
    repeat (PARK_STEP_CYCLES) @(posedge clk);
    fork
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(2, addr_of(held_line, 0), value);
        expected = shn_sb_pkg::sb_expected(held_line);
        if (value != expected)
          test_error($sformatf("round %0d: ca2 read %h, the write left %h", round, value, expected));
      end
    join_none
    repeat (PARK_STEP_CYCLES) @(posedge clk);

    // The read ends, the write invalidates the line, and the reserving miss takes the way without a victim
    admit_release_all(0);
    wait fork;
    if (count_victim_snoops(held_line, -1) != 0) begin
      test_error($sformatf(
                 "round %0d: %0d victim snoops for line %h, which the write had invalidated",
                 round,
                 count_victim_snoops(
                     held_line, -1
                 ),
                 held_line
                 ));
    end
    expect_state(0, held_line, 3'd0);
    expect_state(2, held_line, 3'd2);
    expect_state(1, missing_line, 3'd0);
    drop_list.push_back(held_line);
    drop_lines();
  end
  reg_write(REG_WAY_MASK0, 32'hFFFF);
  wait_victims_free("park_release_invalid");
  review_finish(20000);
  check_occupancy("park_release_invalid");
endtask

// ---------------------------------------------------------------------------
// Early wake and data buffer merges

// Wait until a number of atomics have finished
int unsigned wake_done;

task automatic wake_wait_atomics(input int unsigned round, input int unsigned total);
  int unsigned waited;
  waited = 0;
  while (wake_done < total && waited < 4 * ADMIT_ANSWER_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (wake_done < total) test_error($sformatf("round %0d: %0d of %0d atomics finished", round, wake_done, total));
endtask

// Chains of atomics on several lines, all started at once, so that their handoffs meet at the copy port
task automatic test_early_wake_copy_port();
  logic [63:0] start[WAKE_LINES];
  logic [63:0] final_value;
  logic [LINE_BITS-1:0] start_line;
  review_settle();
  wake_done   = 0;

  // CAs stream reads meanwhile, so that the data buffer's ports stay busy
  stream_stop = 1'b0;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    for (int thread = 0; thread < 2; thread++) begin
      fork
        automatic int worker = agent;
        automatic int lane = thread;
        stream_worker(worker, lane, 8'h73);
      join_none
    end
  end
  for (int round = 0; round < WAKE_ROUNDS; round++) begin
    for (int index = 0; index < WAKE_LINES; index++) begin
      start_line   = shn_sb_pkg::sb_expected(wake_line(round, index));
      start[index] = start_line[63:0];
    end

    // Each line gets four atomics from one IO agent, and the lines' first memory reads return together
    // One agent per line keeps the old values of a line in the order the agent checks them.
    for (int index = 0; index < WAKE_LINES; index++) begin
      for (int agent = 0; agent < NUM_IO; agent++) begin
        fork
          automatic int worker = NUM_CA + index % NUM_IO;
          automatic logic [LINE_W-1:0] line = wake_line(round, index);
          begin
            logic [63:0] old_value;
            io_atomic(worker, addr_of(line, 0), AMO_ADD, 64'd1, 64'd0, old_value);
            wake_done++;
          end
        join_none
      end
    end
    wake_wait_atomics(round, (round + 1) * WAKE_LINES * NUM_IO);

    // Every line counted every add
    for (int index = 0; index < WAKE_LINES; index++) begin
      io_atomic(NUM_CA, addr_of(wake_line(round, index), 0), AMO_ADD, 64'd0, 64'd0, final_value);
      if (final_value != start[index] + NUM_IO) begin
        test_error($sformatf(
                   "round %0d line %0d: counter %0d after %0d adds", round, index, final_value - start[index], NUM_IO));
      end
    end
  end
  stream_stop = 1'b1;
  wait fork;
  review_finish(20000);
  for (int round = 0; round < WAKE_ROUNDS; round++) begin
    for (int index = 0; index < WAKE_LINES; index++) begin
      if (u_mem.read_line(wake_line(round, index)) != shn_sb_pkg::sb_expected(wake_line(round, index))) begin
        test_error($sformatf("memory lacks the final counter of round %0d line %0d", round, index));
      end
    end
  end
  check_occupancy("early_wake_copy_port");
endtask

// Partial writes whose data arrives late, each followed by an atomic and a read once of its line
task automatic test_dbuf_read_behind_merge();
  logic [63:0] start[MERGE_LINES];
  logic [LINE_BITS-1:0] start_line;
  logic [LINE_BITS-1:0] data;
  logic [63:0] final_value;
  review_settle();
  for (int round = 0; round < MERGE_ROUNDS; round++) begin
    for (int index = 0; index < MERGE_LINES; index++) begin
      start_line   = shn_sb_pkg::sb_expected(merge_line(round, index));
      start[index] = start_line[63:0];
    end

    // The writer's beats are held in the fabric for a time that grows with the round
    u_fabric.dat_in_last[MERGE_WRITER] = u_fabric.cycle + MERGE_FIRST_HOLD + longint'(round * MERGE_HOLD_STEP);
    for (int index = 0; index < MERGE_LINES; index++) begin
      fork
        automatic int number = index;
        automatic logic [LINE_W-1:0] line = merge_line(round, index);
        io_write(MERGE_WRITER, addr_of(line, 1), {16'h3e00, 16'(round), 32'(number)}, 64'h0000_0000_0000_ff00, number,
                 1'b1);
      join_none
    end
    repeat (MERGE_SUCCESSOR_GAP) @(posedge clk);
    for (int index = 0; index < MERGE_LINES; index++) begin
      fork
        automatic logic [LINE_W-1:0] line = merge_line(round, index);
        begin
          logic [63:0] old_value;
          io_atomic(MERGE_ADDER, addr_of(line, 0), AMO_ADD, 64'd1, 64'd0, old_value);
        end
        begin
          logic [LINE_BITS-1:0] value;
          io_read(MERGE_READER, addr_of(line, 0), value);
        end
      join_none
    end
    wait fork;

    // Each line holds the written word and the counted add
    for (int index = 0; index < MERGE_LINES; index++) begin
      io_read(MERGE_READER, addr_of(merge_line(round, index), 0), data);
      if (data[63:0] != start[index] + 1) begin
        test_error($sformatf("round %0d line %0d: word 0 is %h, expected %h", round, index, data[63:0], start[index] + 1
                   ));
      end
      if (data != shn_sb_pkg::sb_expected(merge_line(round, index))) begin
        test_error($sformatf("round %0d line %0d: the read once differs from the line's last write", round, index));
      end
    end
  end
  review_finish(20000);
  check_occupancy("dbuf_read_behind_merge");
endtask

// ---------------------------------------------------------------------------
// Pool vectors of lines that keep changing sharers

// Every CA shares a few lines and then evicts and reads them again at once, so that lookups of one full-map
// entry follow each other closely
task automatic test_pool_vector_bypass();
  logic [LINE_BITS-1:0] data;
  review_settle();
  fair_deep_agents();
  for (int round = 0; round < POOL_ROUNDS; round++) begin
    for (int agent = 0; agent < NUM_CA; agent++) begin
      fork
        automatic int reader = agent;
        begin
          for (int index = 0; index < POOL_LINES; index++) begin
            logic [LINE_BITS-1:0] value;
            ca_read(reader, addr_of(line_in_set(POOL_FIRST_SET + index, 0), 0), value);
          end
        end
      join_none
    end
    wait fork;
    for (int agent = 0; agent < NUM_CA; agent++) begin
      fork
        automatic int reader = agent;
        begin
          for (int index = 0; index < POOL_LINES; index++) begin
            logic [LINE_BITS-1:0] value;
            ca_evict(reader, addr_of(line_in_set(POOL_FIRST_SET + index, 0), 0));
            if ((reader + index) % 2 == 0) ca_read(reader, addr_of(line_in_set(POOL_FIRST_SET + index, 0), 0), value);
          end
        end
      join_none
    end
    wait fork;

    // Half the CAs hold each line again; a write then leaves it with the writer alone
    for (int index = 0; index < POOL_LINES; index++) begin
      for (int agent = 0; agent < NUM_CA; agent++) begin
        logic [2:0] state;
        state = ca_state(agent, line_in_set(POOL_FIRST_SET + index, 0));
        if ((agent + index) % 2 == 0 ? state == 3'd0 : state != 3'd0) begin
          test_error($sformatf("round %0d: ca%0d holds line %0d in %s", round, agent, index, state_text(state)));
        end
      end
    end
    for (int index = 0; index < POOL_LINES; index++) begin
      ca_write(NUM_CA - 1 - index % 2, addr_of(line_in_set(POOL_FIRST_SET + index, 0), 2), {
               16'hf00d, 16'(round), 32'(index)});
      for (int agent = 0; agent < NUM_CA; agent++) begin
        expect_state(agent, line_in_set(POOL_FIRST_SET + index, 0), agent == NUM_CA - 1 - index % 2 ? 3'd3 : 3'd0);
      end
      ca_read(index % NUM_CA, addr_of(line_in_set(POOL_FIRST_SET + index, 0), 2), data);
      if (data[2*64+:64] != {16'hf00d, 16'(round), 32'(index)}) test_error($sformatf("line %0d lost its write", index));
      drop_list.push_back(line_in_set(POOL_FIRST_SET + index, 0));
    end
    drop_lines();
  end
  review_finish(20000);
  check_occupancy("pool_vector_bypass");
endtask

// ---------------------------------------------------------------------------
// Entry points with their cycle limits

task automatic run_admit_test(input string name);
  case (name)
    "review_trk_held_min_lowered": begin
      watchdog_cycles = 100000;
      fork
        test_review_trk_held_min_lowered();
      join
    end
    "review_trk_held_first_tracker": begin
      watchdog_cycles = 100000;
      fork
        test_review_trk_held_first_tracker();
      join
    end
    "review_order_after_retry": begin
      watchdog_cycles = 100000;
      fork
        test_review_order_after_retry();
      join
    end
    "review_trk_moved_agent_first": begin
      watchdog_cycles = 100000;
      fork
        test_review_trk_moved_agent_first();
      join
    end
    "bank_queue_full": begin
      watchdog_cycles = 200000;
      fork
        test_bank_queue_full();
      join
    end
    "park_release_invalid": begin
      watchdog_cycles = 100000;
      fork
        test_park_release_invalid();
      join
    end
    "early_wake_copy_port": begin
      watchdog_cycles = 200000;
      fork
        test_early_wake_copy_port();
      join
    end
    "dbuf_read_behind_merge": begin
      watchdog_cycles = 200000;
      fork
        test_dbuf_read_behind_merge();
      join
    end
    "pool_vector_bypass": begin
      watchdog_cycles = 200000;
      fork
        test_pool_vector_bypass();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
