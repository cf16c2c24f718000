// Top-level test sequences

// Line and address helpers
function automatic logic [LINE_W-1:0] line_in_set(input int unsigned set, input int unsigned index);
  logic [SET_W-1:0] high;
  high = SET_W'(index + 1);
  return LINE_W'({high, SET_W'(set) ^ high});
endfunction

function automatic logic [PA_W-1:0] addr_of(input logic [LINE_W-1:0] line, input int unsigned word);
  return {line, 3'(word), 3'd0};
endfunction

// State of a line in a CA's cache, from the exported copies
function automatic logic [2:0] ca_state(input int agent, input logic [LINE_W-1:0] line);
  for (int copy = 0; copy < CA_ENTRIES; copy++) begin
    if (copy_valid[agent][copy] && copy_line[agent][copy] == line) return copy_state[agent][copy];
  end
  return 3'd0;
endfunction

function automatic string state_text(input logic [2:0] state);
  case (state)
    3'd0: return "I";
    3'd1: return "S";
    3'd2: return "E";
    3'd3: return "M";
    3'd4: return "O";
    default: return "?";
  endcase
endfunction

task automatic expect_state(input int agent, input logic [LINE_W-1:0] line,
                            input logic [2:0] state);
  logic [2:0] seen;
  seen = ca_state(agent, line);
  if (seen != state) begin
    test_error($sformatf(
               "ca%0d line %h in %0d, expected %0d (I=0 S=1 E=2 M=3 O=4)", agent, line, seen, state
               ));
  end
endtask

// Port monitor: snoops and request flits seen at the home
typedef struct packed {
  longint unsigned cycle;
  snp_flit_t       flit;
} snoop_record_t;

snoop_record_t snoop_log[$];
longint unsigned request_cycle[logic [LINE_W-1:0]];
longint unsigned read_flit_cycles[$];
int unsigned req_flits;
int unsigned read_flits;
int unsigned retries;
int unsigned stale_completions;
int unsigned data_beats;
logic monitor_on;

initial begin
  monitor_on = 1'b0;
  req_flits = 0;
  read_flits = 0;
  retries = 0;
  stale_completions = 0;
  data_beats = 0;
end

always @(posedge clk) begin
  if (rst_n && monitor_on) begin
    if (snp_valid) snoop_log.push_back('{cycle: cycle, flit: snp_flit});
    if (req_valid) begin
      req_flits++;
      if (req_flit.opcode == REQ_RD_SHARED) begin
        read_flits++;
        read_flit_cycles.push_back(cycle);
      end
      if (req_flit.opcode inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE}) begin
        request_cycle[req_flit.addr[PA_W-1:LINE_OFFSET_W]] = cycle;
      end
    end
    if (rsp_out_valid && rsp_out_flit.opcode == RSPO_RETRY) retries++;
    if (rsp_out_valid && rsp_out_flit.opcode == RSPO_COMP_STALE) stale_completions++;
    if (dat_out_valid) data_beats++;
  end
end

function automatic int count_snoops(input snp_op_e op, input int dst,
                                    input logic [LINE_W-1:0] line);
  int count;
  count = 0;
  foreach (snoop_log[index]) begin
    if (snoop_log[index].flit.opcode == op && snoop_log[index].flit.dst == AGENT_W'(dst) &&
        snoop_log[index].flit.line == line) begin
      count++;
    end
  end
  return count;
endfunction

task automatic expect_snoops(input snp_op_e op, input int dst, input logic [LINE_W-1:0] line,
                             input int count);
  if (count_snoops(op, dst, line) != count) begin
    test_error($sformatf(
               "%0d %s to ca%0d for line %h, expected %0d",
               count_snoops(
                   op, dst, line
               ),
               op.name(),
               dst,
               line,
               count
               ));
  end
endtask

// Calls in progress of the helper tasks that fork
// A task is inlined at each call site, and every task variable that a fork branch reads is then kept in one
// copy for that site, even in an automatic task, so two calls from one site that overlap see each other's
// variables (Verilator 5.052). A helper that forks is therefore never called again while a call of it is in
// progress, and a branch that outlives its call reads only variables declared in its own fork.
int unsigned fork_helper_calls[string];

function automatic void fork_helper_enter(input string name);
  if (!fork_helper_calls.exists(name)) fork_helper_calls[name] = 0;
  if (fork_helper_calls[name] != 0) begin
    test_error($sformatf("%s called while %0d call of it is in progress", name, fork_helper_calls[name]));
  end
  fork_helper_calls[name]++;
endfunction

function automatic void fork_helper_leave(input string name);
  fork_helper_calls[name]--;
endfunction

// Wait for the home to finish its initialization
task automatic settle();
  repeat (50) @(posedge clk);
  monitor_on = 1'b1;
endtask

// Read shared and unique to fresh lines
task automatic test_dir_read();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  settle();

  // Read shared: miss gives E, then forwarding gives S and O
  line = line_in_set(5, 0);
  ca_read(0, addr_of(line, 0), data);
  expect_state(0, line, 3'd2);
  ca_read(1, addr_of(line, 0), data);
  expect_state(0, line, 3'd4);
  expect_state(1, line, 3'd1);
  ca_read(2, addr_of(line, 0), data);
  expect_state(2, line, 3'd1);
  $display("INFO dir_read: shared reads done");

  // Read unique: miss gives E, the store makes M
  line = line_in_set(6, 0);
  ca_write(3, addr_of(line, 1), 64'h0300_0000_0000_0001);
  expect_state(3, line, 3'd3);
  ca_write(4, addr_of(line, 2), 64'h0400_0000_0000_0002);
  expect_state(3, line, 3'd0);
  expect_state(4, line, 3'd3);
  ca_read(5, addr_of(line, 0), data);
  if (data[1*64+:64] != 64'h0300_0000_0000_0001 || data[2*64+:64] != 64'h0400_0000_0000_0002) begin
    test_error("line read after two stores lacks a store");
  end
  $display("INFO dir_read: unique reads done");

  // Several agents read one fresh line at once
  line = line_in_set(7, 0);
  for (int agent = 6; agent < 12; agent++) begin
    fork
      automatic int reader = agent;
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(reader, addr_of(line, 0), value);
      end
    join_none
  end
  wait fork;

  // Several agents store to one fresh line at once
  line = line_in_set(8, 0);
  for (int agent = 8; agent < 16; agent++) begin
    fork
      automatic int writer = agent;
      ca_write(writer, addr_of(line, writer - 8), 64'(writer) << 56 | 64'hbeef);
    join_none
  end
  wait fork;
  ca_read(0, addr_of(line, 0), data);
  for (int agent = 8; agent < 16; agent++) begin
    if (data[(agent-8)*64+:64] != (64'(agent) << 56 | 64'hbeef))
      test_error("concurrent store lost");
  end
  wait_idle(5000);
endtask

// S to M upgrades
task automatic test_dir_upgrade();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  int unsigned with_data;
  settle();

  // Make two sharers with no owner
  line = line_in_set(9, 0);
  ca_read(0, addr_of(line, 0), data);
  ca_read(1, addr_of(line, 0), data);
  ca_read(2, addr_of(line, 0), data);
  ca_evict(0, addr_of(line, 0));
  expect_state(1, line, 3'd1);
  expect_state(2, line, 3'd1);

  // Upgrade from a listed sharer with no owner
  ca_write(1, addr_of(line, 3), 64'h1111);
  expect_state(1, line, 3'd3);
  expect_state(2, line, 3'd0);
  expect_snoops(SNP_INV, 2, line, 1);

  // Upgrade from O
  ca_read(3, addr_of(line, 0), data);
  expect_state(1, line, 3'd4);
  ca_write(1, addr_of(line, 4), 64'h2222);
  expect_state(1, line, 3'd3);
  expect_state(3, line, 3'd0);
  $display("INFO dir_upgrade: listed upgrades done");

  // Two sharers upgrade at once: one copy is lost in flight and must get data
  line = line_in_set(10, 0);
  ca_read(4, addr_of(line, 0), data);
  ca_read(5, addr_of(line, 0), data);
  ca_read(6, addr_of(line, 0), data);
  ca_evict(4, addr_of(line, 0));
  with_data = g_ca[5].u_agent.upgrades_with_data + g_ca[6].u_agent.upgrades_with_data;
  fork
    ca_write(5, addr_of(line, 5), 64'h5555);
    ca_write(6, addr_of(line, 6), 64'h6666);
  join
  if (g_ca[5].u_agent.upgrades_with_data + g_ca[6].u_agent.upgrades_with_data == with_data) begin
    test_error("no upgrade lost its copy in flight");
  end
  ca_read(7, addr_of(line, 0), data);
  if (data[5*64+:64] != 64'h5555 || data[6*64+:64] != 64'h6666)
    test_error("racing upgrade lost a store");
  wait_idle(5000);
endtask

// Write-back of M and O lines
task automatic test_dir_writeback();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  settle();

  // M line written back, then read by another agent
  line = line_in_set(11, 0);
  ca_write(0, addr_of(line, 0), 64'hfeed_0001);
  ca_evict(0, addr_of(line, 0));
  repeat (200) @(posedge clk);
  if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line))
    test_error("memory lacks written-back line");
  ca_read(1, addr_of(line, 0), data);
  if (data[63:0] != 64'hfeed_0001) test_error("read after write-back lost the store");
  expect_state(1, line, 3'd2);

  // O line written back while a sharer stays
  line = line_in_set(11, 1);
  ca_write(2, addr_of(line, 7), 64'hfeed_0002);
  ca_read(3, addr_of(line, 0), data);
  expect_state(2, line, 3'd4);
  ca_evict(2, addr_of(line, 0));
  repeat (200) @(posedge clk);
  if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line)) test_error("memory lacks O line");
  ca_read(4, addr_of(line, 0), data);
  expect_state(4, line, 3'd1);
  if (data[7*64+:64] != 64'hfeed_0002) test_error("read after O write-back lost the store");

  // Capacity evictions of dirty lines
  for (int index = 0; index < 12; index++) begin
    ca_write(5, addr_of(line_in_set(12, index), 0), 64'hc0de_0000 + 64'(index));
  end
  for (int index = 0; index < 12; index++) begin
    ca_read(6, addr_of(line_in_set(12, index), 0), data);
    if (data[63:0] != 64'hc0de_0000 + 64'(index)) test_error("capacity write-back lost a store");
  end
  wait_idle(5000);
endtask

// Clean evictions from E and S
task automatic test_dir_evict();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  settle();

  // E evict, then a new reader misses and gets E
  line = line_in_set(13, 0);
  ca_read(0, addr_of(line, 0), data);
  expect_state(0, line, 3'd2);
  ca_evict(0, addr_of(line, 0));
  expect_state(0, line, 3'd0);
  ca_read(1, addr_of(line, 0), data);
  expect_state(1, line, 3'd2);
  expect_snoops(SNP_FWD_SHARED, 0, line, 0);

  // S evicts leave the line free
  line = line_in_set(13, 1);
  ca_read(2, addr_of(line, 0), data);
  ca_read(3, addr_of(line, 0), data);
  ca_read(4, addr_of(line, 0), data);
  ca_evict(3, addr_of(line, 0));
  ca_evict(4, addr_of(line, 0));
  ca_evict(2, addr_of(line, 0));
  ca_read(5, addr_of(line, 0), data);
  expect_state(5, line, 3'd2);
  expect_snoops(SNP_INV, 3, line, 0);
  expect_snoops(SNP_INV, 4, line, 0);
  wait_idle(5000);
endtask

// Owner forwarding, shared and unique
task automatic test_dir_fwd();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  settle();
  line = line_in_set(14, 0);
  ca_write(0, addr_of(line, 0), 64'hf0f0);
  ca_read(1, addr_of(line, 0), data);
  expect_snoops(SNP_FWD_SHARED, 0, line, 1);
  expect_state(0, line, 3'd4);
  expect_state(1, line, 3'd1);
  ca_write(2, addr_of(line, 1), 64'hf1f1);
  expect_snoops(SNP_FWD_UNIQUE, 0, line, 1);
  expect_snoops(SNP_INV, 1, line, 1);
  expect_state(0, line, 3'd0);
  expect_state(1, line, 3'd0);
  expect_state(2, line, 3'd3);
  ca_write(3, addr_of(line, 2), 64'hf2f2);
  expect_snoops(SNP_FWD_UNIQUE, 2, line, 1);
  ca_read(4, addr_of(line, 0), data);
  if (data[63:0] != 64'hf0f0 || data[127:64] != 64'hf1f1 || data[191:128] != 64'hf2f2) begin
    test_error("forwarded line lost a store");
  end
  wait_idle(5000);
endtask

// Write-backs crossing an invalidating or forwarding-unique snoop
task automatic test_dir_wb_race();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  settle();
  for (int index = 0; index < 16; index++) begin
    line = line_in_set(800 + index, 0);
    ca_write(0, addr_of(line, 0), 64'ha000 + 64'(index));
    if (index % 2 == 1) ca_read(2, addr_of(line, 0), data);

    // Evict from the owner while another agent takes the line
    fork
      ca_evict(0, addr_of(line, 0));
      begin
        repeat (index % 4) @(posedge clk);
        ca_write(1, addr_of(line, 1), 64'hb000 + 64'(index));
      end
    join
    ca_read(3, addr_of(line, 0), data);
    if (data[63:0] != 64'ha000 + 64'(index) || data[127:64] != 64'hb000 + 64'(index)) begin
      test_error($sformatf("line %h lost a store across a write-back race", line));
    end
  end
  $display("INFO dir_wb_race: %0d stale write-back completions seen", stale_completions);
  wait_idle(5000);
endtask

// Random traffic from the caching agents over a small colliding pool
int unsigned random_done;
int unsigned random_target;
logic random_stop;
logic aborts_expected;
logic [LINE_W-1:0] random_pool[$];

task automatic build_pool(input int unsigned sets, input int unsigned lines_per_set);
  random_pool.delete();
  for (int set = 0; set < sets; set++) begin
    for (int index = 0; index < lines_per_set; index++)
    random_pool.push_back(line_in_set(100 + set, index));
  end
endtask

task automatic random_worker(input int agent, input int unsigned thread);
  int unsigned count;
  count = 0;
  while (!random_stop && random_done < random_target) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] data;
    logic ok;
    int unsigned choice;
    line   = random_pool[$urandom_range(random_pool.size()-1, 0)];
    choice = $urandom_range(99, 0);
    if (choice < 50) begin
      agent_run(agent, CMD_READ, addr_of(line, 0), '0, '0, '0, ok, data);
    end else if (choice < 85) begin
      agent_run(agent, CMD_WRITE, addr_of(line, $urandom_range(7, 0)), {
                8'(agent), 8'(thread), 16'(count), 32'(random_done)}, '0, '0, ok, data);
    end else begin
      agent_run(agent, CMD_EVICT, addr_of(line, 0), '0, '0, '0, ok, data);
    end
    if (!ok && !aborts_expected) test_error($sformatf("ca%0d random command failed", agent));
    count++;
    random_done++;
    if (random_done % 2000 == 0) begin
      $display("INFO %0d transactions at cycle %0d, %0d loads checked", random_done, cycle,
               shn_sb_pkg::reads_checked);
    end
  end
endtask

task automatic start_random(input int unsigned target, input int unsigned threads);
  fork_helper_enter("start_random");
  random_done   = 0;
  random_target = target;
  random_stop   = 1'b0;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    for (int thread = 0; thread < threads; thread++) begin
      fork
        automatic int worker_agent = agent;
        automatic int worker_thread = thread;
        random_worker(worker_agent, worker_thread);
      join_none
    end
  end
  fork_helper_leave("start_random");
endtask

// Mix I/O reads and writes into the random traffic, a share of the writes stashing into a random CA
// Each IO agent writes only its own quarter of the pool and uses streams of its own, because an agent
// waits only for its own previous write of a stream, and stream numbers are global to the home.
task automatic random_io_worker(input int agent, input int unsigned stash_percent);
  int unsigned count;
  count = 0;
  while (!random_stop && random_done < random_target) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] data;
    logic [63:0] mask;
    logic [7:0] stream;
    logic ok;
    int unsigned pick;
    logic partial;
    pick = $urandom_range(random_pool.size() / NUM_IO - 1, 0) * NUM_IO + (agent - NUM_CA);
    line = random_pool[pick];
    partial = 1'($urandom_range(1, 0));
    mask = partial ? {$urandom, $urandom} : '1;
    stream = 8'((agent - NUM_CA) * 8 + $urandom_range(3, 0));
    if ($urandom_range(99, 0) < 25) begin
      agent_run(agent, CMD_IO_READ, addr_of(line, 0), '0, '0, '0, ok, data);
    end else if ($urandom_range(99, 0) < stash_percent) begin
      requests_run_stash(agent, partial ? CMD_IO_WRITE_PARTIAL : CMD_IO_WRITE_FULL, addr_of(line, 0),
                         {8'(agent), 8'hA5, 16'(count), 32'(random_done)}, mask, stream,
                         $urandom_range(NUM_CA - 1, 0), ok, data);
    end else begin
      agent_run(agent, partial ? CMD_IO_WRITE_PARTIAL : CMD_IO_WRITE_FULL, addr_of(line, 0),
                {8'(agent), 8'h5A, 16'(count), 32'(random_done)}, mask, stream, ok, data);
    end
    if (!ok && !aborts_expected) test_error($sformatf("agent %0d random I/O command failed", agent));
    count++;
    random_done++;
  end
endtask

// A narrower way mask and filter errors at stash takes let installs be cancelled (+stash_ways, +stash_errors)
task automatic test_rand_sharing();
  int unsigned target;
  int unsigned stash_percent;
  int unsigned pool_sets;
  int unsigned pool_lines;
  int unsigned stash_ways;
  int unsigned error_percent;
  logic stash_on;
  logic two_ways;
  if (!$value$plusargs("txns=%d", target)) target = 20000;
  stash_on = test_name == "rand_sharing_stash" || test_name == "rand_stash_cancel" ||
             test_name == "rand_stash_cancel_narrow" || test_name == "rand_stash_take_mix";
  if (!$value$plusargs("stash_percent=%d", stash_percent)) stash_percent = 50;
  if (!$value$plusargs("pool_sets=%d", pool_sets)) pool_sets = 4;
  if (!$value$plusargs("pool_lines=%d", pool_lines)) pool_lines = 6;
  if (!$value$plusargs("stash_ways=%d", stash_ways)) stash_ways = SF_WAYS;
  if (!$value$plusargs("stash_errors=%d", error_percent)) error_percent = 0;
  settle();
  build_pool(pool_sets, pool_lines);

  // Hold partition 0 on two masked ways to the reservation order, not to 2,000 cycles
  // Set reservation gives no cycle bound for a lookup that waits for the reservation, only that
  // it reserves after at most one reservation for each lookup refused before it, which
  // shn_sf_checker asserts. On two ways most misses wait there, and each request also waits for
  // the misses ahead of it in its line's chain. Every agent is in partition 0 at reset.
  two_ways = stash_on && stash_ways == 2;
  if (two_ways) begin
    for (int agent = 0; agent < NUM_AGENTS; agent++) u_checker.latency_free[agent] = 1'b1;
  end

  // Stashing writes come from the IO agents, with stashing on in every partition
  if (stash_on) begin
    rand_stash_count_outcomes();
    if (stash_ways < SF_WAYS) rand_stash_narrow_ways(stash_ways);
    reg_write(REG_STASH_CTRL, 32'hF);
    $display("INFO rand_sharing: IO agents mixed in, %0d%% of their writes stash", stash_percent);
    rand_stash_take_rates();
  end
  start_random(target, 2);
  if (stash_on) begin
    for (int agent = NUM_CA; agent < NUM_AGENTS; agent++) begin
      fork
        automatic int worker = agent;
        random_io_worker(worker, stash_percent);
      join_none
    end
    if (error_percent != 0) begin
      fork
        rand_stash_filter_errors(stash_ways, error_percent);
      join_none
    end
  end
  wait fork;
  $display("INFO %0d transactions done at cycle %0d", random_done, cycle);
  wait_idle(10000);
  if (stash_on) begin
    stash_report("rand_sharing");
    stash_check_counts();
    if (stash_records.size() == 0) test_error("no stashing write was sent");
    if (stash_seen(STASH_SEEN_TAKEN) == 0 || stash_seen(STASH_SEEN_DECLINED) == 0)
      test_error("the random run took or declined no stash");
    if (stash_ways < SF_WAYS || error_percent != 0) begin
      rand_stash_check_cancels(error_percent != 0, stash_ways);
    end
    rand_stash_check_rates();
  end
  if (two_ways) begin
    $display("INFO rand_sharing: worst request latency %0d cycles on two masked ways, bounded by the reservation order only",
             u_checker.worst_free);
    $display("INFO rand_sharing: %0d reservations taken after a wait, at most %0d lookups ahead",
             u_dut.u_sf.u_checker.waits_bounded, u_dut.u_sf.u_checker.worst_ahead);
    if (u_dut.u_sf.u_checker.waits_bounded == 0) begin
      test_error("rand_sharing: no lookup waited for the set reservation");
    end
  end
endtask

// Filter-hit reads without a snoop
task automatic test_perf_hit_rate();
  logic [LINE_BITS-1:0] data;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  int unsigned reads;
  int unsigned retried;
  real rate;
  real best;
  settle();

  // Line n is held in S by agent n+1 only, with no owner
  for (int index = 0; index < NUM_CA; index++) begin
    logic [LINE_W-1:0] line;
    line = line_in_set(300 + index, 0);
    ca_read(index, addr_of(line, 0), data);
    ca_read((index + 1) % NUM_CA, addr_of(line, 0), data);
    ca_evict(index, addr_of(line, 0));
  end
  wait_idle(5000);

  // Each agent reads four lines it does not hold, all at once
  best = 0.0;
  for (int round = 0; round < 4; round++) begin
    snoop_log.delete();
    reads   = read_flit_cycles.size();
    retried = retries;
    for (int agent = 0; agent < NUM_CA; agent++) begin
      for (int step = 1; step <= 4; step++) begin
        fork
          automatic int reader = agent;
          automatic int target = (agent + step) % NUM_CA;
          begin
            logic [LINE_BITS-1:0] value;
            ca_read(reader, addr_of(line_in_set(300 + target, 0), 0), value);
          end
        join_none
      end
    end
    wait fork;
    first_cycle = read_flit_cycles[reads];
    last_cycle  = read_flit_cycles[reads+NUM_CA*4-1] + 1;
    if (snoop_log.size() != 0) test_error("hit reads caused snoops");
    rate = real'(NUM_CA * 4 - (retries - retried)) / real'(last_cycle - first_cycle);
    $display("INFO round %0d: %0d reads in %0d cycles, %0d retried", round, NUM_CA * 4,
             last_cycle - first_cycle, retries - retried);
    if (rate > best) best = rate;

    // Drop the copies again
    for (int agent = 0; agent < NUM_CA; agent++) begin
      for (int step = 1; step <= 4; step++) begin
        fork
          automatic int reader = agent;
          automatic int target = (agent + step) % NUM_CA;
          ca_evict(reader, addr_of(line_in_set(300 + target, 0), 0));
        join_none
      end
    end
    wait fork;
    wait_idle(5000);
  end
  report_figure("hit_read_accept_per_cycle", best, 1.0, 1'b1);
endtask

// Random memory reads
task automatic test_perf_mem_rate();
  int unsigned beats_start;
  longint unsigned start_cycle;
  real rate;
  settle();
  random_stop = 1'b0;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    for (int thread = 0; thread < 6; thread++) begin
      fork
        automatic int reader = agent;
        automatic int worker = thread;
        begin
          int unsigned count;
          count = 0;
          while (!random_stop) begin
            logic [LINE_W-1:0] line;
            logic [LINE_BITS-1:0] value;
            line = line_in_set(($urandom_range(2047, 0)),
                               1000 + reader * 64 + worker * 8 + (count % 8));
            line = {8'(count / 8), line[LINE_W-9:0]};
            ca_read(reader, addr_of(line, 0), value);
            ca_evict(reader, addr_of(line, 0));
            count++;
          end
        end
      join_none
    end
  end
  wait_home_init("perf_mem_rate");
  repeat (1000) @(posedge clk);
  beats_start = data_beats;
  start_cycle = cycle;
  repeat (4000) @(posedge clk);
  rate = real'(data_beats - beats_start) / 2.0 / real'(cycle - start_cycle);
  random_stop = 1'b1;
  wait fork;
  wait_idle(10000);
  report_figure("mem_read_lines_per_cycle", rate, 0.45, 1'b1);
endtask

// Request-to-forwarding-snoop latency, idle and under snoop load
task automatic measure_forward(input int owner, input int reader, input logic [LINE_W-1:0] line,
                               output int latency);
  logic [LINE_BITS-1:0] data;
  ca_write(owner, addr_of(line, 0), 64'h77);
  snoop_log.delete();
  ca_read(reader, addr_of(line, 0), data);
  latency = -1;
  foreach (snoop_log[index]) begin
    if (snoop_log[index].flit.opcode == SNP_FWD_SHARED && snoop_log[index].flit.line == line &&
        latency < 0) begin
      latency = int'(snoop_log[index].cycle - request_cycle[line]);
    end
  end
  if (latency < 0) test_error($sformatf("no forwarding snoop for line %h", line));
endtask

task automatic test_perf_fwd_latency();
  int latency;
  int worst_idle;
  int worst_load;
  settle();

  // Idle
  worst_idle = 0;
  for (int index = 0; index < 8; index++) begin
    measure_forward(0, 1, line_in_set(400 + index, 0), latency);
    if (latency > worst_idle) worst_idle = latency;
  end
  $display("INFO idle: worst %0d cycles from REQ flit to forwarding snoop", worst_idle);

  // Under snoop load: agents 4 to 15 share and write a pool of lines
  build_pool(8, 4);
  random_done   = 0;
  random_target = 1000000;
  random_stop   = 1'b0;
  for (int agent = 4; agent < NUM_CA; agent++) begin
    fork
      automatic int worker_agent = agent;
      random_worker(worker_agent, 0);
    join_none
  end
  repeat (500) @(posedge clk);
  worst_load = 0;
  for (int index = 0; index < 8; index++) begin
    measure_forward(2, 3, line_in_set(500 + index, 0), latency);
    if (latency > worst_load) worst_load = latency;
  end
  random_stop = 1'b1;
  wait fork;
  wait_idle(10000);

  // Acceptance is two cycles after the flit with the ingress idle
  report_figure("fwd_latency_idle_cycles", real'(worst_idle - 2), 8.0, 1'b0);
  report_figure("fwd_latency_load_cycles", real'(worst_load - 2), 8.0, 1'b0);
endtask

// I/O reads, writes and atomics
task automatic test_io_read_write();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  settle();
  line = line_in_set(600, 0);
  io_read(NUM_CA, addr_of(line, 0), data);
  ca_write(0, addr_of(line, 0), 64'h1234);
  io_read(NUM_CA + 1, addr_of(line, 0), data);
  if (data[63:0] != 64'h1234) test_error("read once missed the owner's data");
  io_write(NUM_CA + 2, addr_of(line, 0), 64'h5000, '1, 3, 1'b0);
  expect_state(0, line, 3'd0);
  ca_read(1, addr_of(line, 0), data);
  ca_write(2, addr_of(line, 1), 64'h9999);
  io_write(NUM_CA + 3, addr_of(line, 0), 64'h6000, 64'h0000_0000_0000_00f0, 4, 1'b1);
  ca_read(3, addr_of(line, 0), data);
  if (data[1*64+:64] != 64'h9999) test_error("partial write lost the owner's bytes");

  // Stream order over many lines
  for (int index = 0; index < 32; index++) begin
    fork
      automatic int number = index;
      io_write(NUM_CA + number % NUM_IO, addr_of(line_in_set(610 + number, 0), 0),
               64'(number) << 32, '1, number % 4, 1'b0);
    join_none
  end
  wait fork;
  wait_idle(10000);
endtask

task automatic test_io_atomic_cas();
  logic [63:0] old_value;
  logic [LINE_BITS-1:0] start_line;
  logic [LINE_W-1:0] line;
  settle();
  line = line_in_set(700, 0);
  // Twenty workers spread over the I/O agents
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    fork
      automatic int worker = NUM_CA + agent % NUM_IO;
      begin
        logic [63:0] seen;
        logic [63:0] value;
        logic [LINE_BITS-1:0] initial_line;
        initial_line = shn_sb_pkg::sb_expected(line);
        seen = initial_line[63:0];
        forever begin
          io_atomic(worker, addr_of(line, 0), AMO_CAS, seen, seen + 1, value);
          if (value == seen || !rst_n) break;
          seen = value;
        end
      end
    join_none
  end
  wait fork;
  io_atomic(NUM_CA, addr_of(line, 0), AMO_ADD, 64'd0, 64'd0, old_value);
  start_line = shn_sb_pkg::sb_initial_line(line);
  if (old_value != start_line[63:0] + 64'(NUM_AGENTS)) begin
    test_error($sformatf("counter %0d after %0d increments", old_value, NUM_AGENTS));
  end
  wait_idle(10000);
endtask

// Print a figure against its target
task automatic report_figure(input string name, input real value, input real target,
                             input logic at_least);
  logic met;
  met = at_least ? value >= target : value <= target;
  $display("FIGURE %s %0.3f %0.3f", name, value, target);
  if (!met) begin
    $display("INFO target missed: %s %0.3f, target %s %0.3f", name, value,
             at_least ? "at least" : "at most", target);
    test_error($sformatf("target missed: %s %0.3f, target %0.3f", name, value, target));
  end
endtask

// Select a test by name
// Each test runs in a fork of its own, so that Verilator makes it a function of its own. Called
// inline, every test would land in one coroutine whose C++ takes many minutes to compile.
task automatic run_test(input string name);
  aborts_expected = 1'b0;
  random_stop = 1'b0;
  case (name)
    "dir_read": begin
      watchdog_cycles = 100000;
      fork
        test_dir_read();
      join
    end
    "dir_upgrade": begin
      watchdog_cycles = 100000;
      fork
        test_dir_upgrade();
      join
    end
    "dir_writeback": begin
      watchdog_cycles = 100000;
      fork
        test_dir_writeback();
      join
    end
    "dir_evict": begin
      watchdog_cycles = 100000;
      fork
        test_dir_evict();
      join
    end
    "dir_fwd": begin
      watchdog_cycles = 100000;
      fork
        test_dir_fwd();
      join
    end
    "dir_wb_race": begin
      watchdog_cycles = 100000;
      fork
        test_dir_wb_race();
      join
    end
    "retry_storm": fork
      run_retry_storm();
    join
    "rand_sharing", "rand_sharing_stash", "rand_stash_cancel", "rand_stash_cancel_narrow", "rand_stash_take_mix": begin
      watchdog_cycles = 3000000;
      fork
        test_rand_sharing();
      join
    end
    "reset_mid_traffic": begin
      watchdog_cycles = 1000000;
      fork
        test_reset_mid_traffic();
      join
    end
    "perf_hit_rate": begin
      watchdog_cycles = 300000;
      fork
        test_perf_hit_rate();
      join
    end
    "perf_mem_rate": begin
      watchdog_cycles = 300000;
      fork
        test_perf_mem_rate();
      join
    end
    "perf_hit_rate_one_bank": begin
      watchdog_cycles = 200000;
      fork
        test_perf_hit_rate_one_bank();
      join
    end
    "perf_mem_rate_oversub": begin
      watchdog_cycles = 100000;
      fork
        test_perf_mem_rate_oversub();
      join
    end
    "perf_mem_rate_steps": begin
      watchdog_cycles = 200000;
      fork
        test_perf_mem_rate_steps();
      join
    end
    "perf_fwd_latency": begin
      watchdog_cycles = 300000;
      fork
        test_perf_fwd_latency();
      join
    end
    "io_read_write": begin
      watchdog_cycles = 200000;
      fork
        test_io_read_write();
      join
    end
    "io_atomic_cas": begin
      watchdog_cycles = 200000;
      fork
        test_io_atomic_cas();
      join
    end
    "dir_busy_way_fill": fork
      run_dir_busy_way_fill();
    join
    "dir_replay_spec_read": fork
      run_dir_replay_spec_read();
    join
    "dir_pool_exhaust_upgrade": fork
      run_dir_pool_exhaust_upgrade();
    join
    "rand_cfg_rewrite": fork
      run_rand_cfg_rewrite();
    join
    "perf_fullmap_hits": fork
      run_perf_fullmap_hits();
    join
    "perf_retry_fairness": fork
      run_perf_retry_fairness();
    join
    "perf_stream_share": fork
      run_perf_stream_share();
    join
    "dir_admit_first_tracker": fork
      run_dir_admit_first_tracker();
    join
    "dir_admit_wait_class": fork
      run_dir_admit_wait_class();
    join
    "dir_stream_slow_snoop": fork
      run_dir_stream_slow_snoop();
    join
    "dir_stream_cross_slice": fork
      run_dir_stream_cross_slice();
    join
    "dir_tag_dbe_dirty": fork
      run_dir_tag_dbe_dirty();
    join
    "dir_tag_dbe_busy": fork
      run_dir_tag_dbe_busy();
    join
    "dir_flush_full_set": fork
      run_dir_flush_full_set();
    join
    "maint_flush_range": begin
      watchdog_cycles = 400000;
      fork
        test_maint_flush_range();
      join
    end
    "maint_wait_full": begin
      watchdog_cycles = 100000;
      fork
        test_maint_wait_full();
      join
    end
    "maint_scrub_clear": begin
      watchdog_cycles = 200000;
      fork
        test_maint_scrub_clear();
      join
    end
    "dir_busy_way_starve": fork
      run_dir_busy_way_starve();
    join
    "dir_resv_oldest": fork
      run_dir_resv_oldest();
    join
    "dir_amo_chain_latency": fork
      run_dir_amo_chain_latency();
    join
    "uc_isolation": fork
      run_uc_isolation();
    join
    "uc_isolation_stash": fork
      run_uc_isolation_stash();
    join
    "uc_cas_counter": fork
      run_uc_cas_counter();
    join
    "cc_wb_cross_inv": fork
      run_cc_wb_cross_inv();
    join
    "cc_backinv_race": fork
      run_cc_backinv_race();
    join
    "cc_upgrade_lost": fork
      run_cc_upgrade_lost();
    join
    "cc_pool_exhaust": fork
      run_cc_pool_exhaust();
    join
    "cc_partial_dirty": fork
      run_cc_partial_dirty();
    join
    "evict_buffer_sweep", "evict_buffer_sweep_written_back", "err_poison_mask": fork
      run_sweep_test(name);
    join
    "err_req_no_credit": begin
      watchdog_cycles = 100000;
      fork
        test_err_req_no_credit();
      join
    end
    "dir_victim_kept_entry": begin
      watchdog_cycles = 100000;
      fork
        test_dir_victim_kept_entry();
      join
    end
    "dir_write_beat_stall": begin
      watchdog_cycles = 200000;
      fork
        test_dir_write_beat_stall();
      join
    end
    "dir_dat_in_stall": begin
      watchdog_cycles = 300000;
      fork
        test_dir_dat_in_stall();
      join
    end
    "err_snoop_beat_extra", "victim_answer_order", "err_victim_write", "err_log_fields", "cfg_way_mask_window",
        "cfg_trk_min_window", "cfg_pool_limit_window", "victim_clean_data_first": fork
      run_order_test(name);
    join
    "err_owner_ack": begin
      watchdog_cycles = 100000;
      fork
        test_err_owner_ack();
      join
    end
    "err_owner_ack_slot": begin
      watchdog_cycles = 100000;
      fork
        test_err_owner_ack_slot();
      join
    end
    "snp_credit_kept", "victim_buffer_full", "retry_aged_head", "set_reserve_second": fork
      run_cov_test(name);
    join
    "cc_pool_empty", "qos_weights", "err_retry_count_full", "retry_aging_zero", "qos_grant_wait",
        "qos_head_start": fork
      run_pressure_test(name);
    join
    "review_trk_held_min_lowered", "review_trk_held_first_tracker", "review_order_after_retry",
        "review_trk_moved_agent_first", "bank_queue_full", "park_release_invalid", "early_wake_copy_port",
        "dbuf_read_behind_merge", "pool_vector_bypass": fork
      run_admit_test(name);
    join
    "stash_review_s1", "stash_review_s2", "stash_review_s3", "stash_review_s4", "stash_review_s5", "stash_outcomes",
        "stash_dirty_partial", "stash_target_wb", "stash_victim", "stash_pool_empty", "stash_stream_mix",
        "stash_install_dbe", "stash_many", "stash_reset", "perf_stash_latency", "stash_review_s6", "stash_review_s7",
        "stash_review_s8": fork
      run_stash_test(name);
    join
    "stash_wrong_answer": fork
      run_answer_test(name);
    join
    "stash_pool_empty_full", "stash_snp_credit_wait", "stash_drop_early_wake": fork
      run_stash_more_test(name);
    join
    "stash_order_ack", "stash_target_evict", "stash_reset_phases": fork
      run_stash_race_test(name);
    join
    "dbuf_unwritten_words", "err_credit_return_out", "cfg_part_move_load": fork
      run_port_fault_test(name);
    join
    "stash_beat_err", "stash_fill_err": fork
      run_stash_close_test(name);
    join
    "io_reorder_answers": fork
      run_reorder_test(name);
    join
    default: run_err_test(name);
  endcase
endtask

`include "shn_cov_tests.svh"
`include "shn_resv_tests.svh"
