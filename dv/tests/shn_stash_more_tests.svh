// More cache stashing tests

// ---------------------------------------------------------------------------
// Stashes while the 1,024-vector pool runs empty

// CAs 0 to 11 read the pool lines in three groups of four; line i belongs to group i mod 3
localparam int unsigned FULL_POOL_GROUPS = 3;
localparam int unsigned FULL_POOL_READERS = 4 * FULL_POOL_GROUPS;
localparam int unsigned FULL_POOL_THREADS = 4;
localparam int unsigned FULL_POOL_ENTRIES = 400;
localparam int unsigned FULL_POOL_LINES = FMP_VECTORS + 1;
localparam int unsigned FULL_POOL_STASH_SET = 1700;
localparam int unsigned FULL_POOL_HOLD = 1500;
localparam int unsigned FULL_POOL_FILL_LIMIT = 400000;

// Pool line i sits alone in set i
function automatic logic [LINE_W-1:0] full_pool_line(input int unsigned index);
  return line_in_set(index, 0);
endfunction

// Read one group's pool lines of a range, one lane of four
task automatic full_pool_reader(input int agent, input int unsigned first, input int unsigned last,
                                input int unsigned lane);
  for (int unsigned index = first + lane; index < last; index += FULL_POOL_THREADS) begin
    logic [LINE_BITS-1:0] data;
    if (index % FULL_POOL_GROUPS == agent % FULL_POOL_GROUPS) ca_read(agent, addr_of(full_pool_line(index), 0), data);
  end
endtask

// Share pool lines first to last - 1 with four CAs each
// Called by one process at a time only, because the task forks.
task automatic full_pool_fill(input int unsigned first, input int unsigned last);
  for (int agent = 0; agent < FULL_POOL_READERS; agent++) begin
    for (int unsigned lane = 0; lane < FULL_POOL_THREADS; lane++) begin
      fork
        automatic int reader = agent;
        automatic int unsigned thread = lane;
        full_pool_reader(reader, first, last, thread);
      join_none
    end
  end
  wait fork;
endtask

// Filter entry of a line in the design, read through the testbench access
task automatic full_pool_entry(input logic [LINE_W-1:0] line, output logic found, output sf_state_t state);
  int way;
  way = sf_way_of(line);
  found = way >= 0;
  state = found ? way_state(sf_row_read(set_of(line)), way) : '0;
endtask

// The installed entry must name the target as sole owner in pointer mode
task automatic full_pool_expect_sole_owner(input string what, input logic [LINE_W-1:0] line, input int target);
  logic found;
  sf_state_t state;
  sf_ptr_t first;
  sf_ptr_t second;
  full_pool_entry(line, found, state);
  if (!found) begin
    test_error($sformatf("%s: the filter holds no entry for line %h", what, line));
    return;
  end
  first  = state.payload[2*$bits(sf_ptr_t)-1:$bits(sf_ptr_t)];
  second = state.payload[$bits(sf_ptr_t)-1:0];
  $display("INFO %s: line %h entry mode %0d, owner %0d/%0d, pointers %0d/%0d %0d/%0d", what, line, state.mode,
           state.owner.valid, state.owner.ca, first.valid, first.ca, second.valid, second.ca);
  if (state.mode != MODE_PTR || !state.owner.valid || state.owner.ca != CA_W'(target) || first.valid || second.valid)
  begin
    test_error($sformatf("%s: line %h entry is not a pointer-mode entry with ca%0d as sole owner", what, line, target));
  end
endtask

// Count the full-map entries of the pool lines in the design's filter
function automatic int unsigned full_pool_map_entries();
  int unsigned count;
  count = 0;
  for (int unsigned index = 0; index < FULL_POOL_LINES; index++) begin
    int way;
    way = sf_way_of(full_pool_line(index));
    if (way >= 0 && way_state(sf_row_read(set_of(full_pool_line(index))), way).mode == MODE_MAP) count++;
  end
  return count;
endfunction

task automatic full_pool_expect_count(input string what, input int unsigned expected);
  logic [APB_DATA_W-1:0] pool;
  reg_read(REG_OCC_POOL0, pool);
  $display("INFO stash_pool_empty_full: OCC_POOL0 reads %0d %s at cycle %0d", pool, what, cycle);
  if (pool != APB_DATA_W'(expected)) begin
    test_error($sformatf("stash_pool_empty_full: OCC_POOL0 reads %0d %s, expected %0d", pool, what, expected));
  end
endtask

// The pool has one vector left at a first stash and none at a second, whose take is held back while the
// last vector goes and a further line finds the pool empty. Neither install may take a vector.
task automatic test_stash_pool_empty_full();
  localparam int TARGET = 12;
  localparam int PROBE = 14;
  localparam int WRITER = NUM_CA;
  logic [LINE_W-1:0] first_line;
  logic [LINE_W-1:0] second_line;
  logic [LINE_W-1:0] lines[$];
  logic found;
  sf_state_t state;
  longint unsigned fill_start;
  longint offer_at;
  longint admitted;
  longint empty_at;
  rsp_in_flit_t answer;
  int htid;
  review_settle();
  first_line = line_in_set(FULL_POOL_STASH_SET, 0);
  second_line = line_in_set(FULL_POOL_STASH_SET + 1, 0);
  for (int agent = 0; agent < FULL_POOL_READERS; agent++) ca_entry_limit[agent] = FULL_POOL_ENTRIES;
  stash_enable(4'b0001);
  stash_policy(TARGET, STASH_FORCE_TAKE);

  // Share 1,023 lines with four CAs each, which leaves one vector of the pool
  stash_log_on = 1'b0;
  fill_start = cycle;
  full_pool_fill(0, FMP_VECTORS - 1);
  repeat (100) @(posedge clk);
  $display("INFO stash_pool_empty_full: %0d lines shared in %0d cycles", FMP_VECTORS - 1, cycle - fill_start);
  if (cycle - fill_start > FULL_POOL_FILL_LIMIT) test_error("setup: the pool fill ran past its cycle limit");
  full_pool_expect_count("with one vector left", FMP_VECTORS - 1);
  stash_log_on = 1'b1;

  // A stash with one vector left leaves that vector in the pool
  stash_snapshot_counts();
  stash_clear_logs();
  stash_write_case("stash_pool_empty_full, one vector left", WRITER, first_line, TARGET, 1'b0, 64'h5b00_0000,
                   OUTCOME_TAKE);
  stash_expect_counts("stash_pool_empty_full, one vector left", 1, 0, 0, 0);
  full_pool_expect_count("after the install with one vector left", FMP_VECTORS - 1);
  full_pool_expect_sole_owner("stash_pool_empty_full, one vector left", first_line, TARGET);

  // The pool runs empty while the second stash waits for its take answer
  stash_snapshot_counts();
  stash_clear_logs();
  u_fabric.rsp_in_last[TARGET] = u_fabric.cycle + FULL_POOL_HOLD;
  empty_at = -1;
  fork
    stash_write_case("stash_pool_empty_full, pool empty", WRITER, second_line, TARGET, 1'b1, 64'h5b00_0100,
                     OUTCOME_TAKE);
    begin
      stash_wait_offer(second_line, offer_at);
      full_pool_fill(FMP_VECTORS - 1, FMP_VECTORS);
      full_pool_expect_count("with the last vector taken and the stash offered", FMP_VECTORS);
      full_pool_fill(FMP_VECTORS, FULL_POOL_LINES);
      full_pool_expect_count("with a further line shared by four CAs", FMP_VECTORS);
      empty_at = longint'(cycle);
      htid = stash_write_htid(WRITER, second_line, admitted);
      if (stash_answer_cycle(TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, 0, answer) >= 0) begin
        test_error("setup: the take answer reached the home before the pool was empty");
      end
      if (stash_response_cycle(RSPO_WRITE_COMP, WRITER, htid, admitted) >= 0) begin
        test_error("setup: the stash ended before the pool was empty");
      end
      $display("INFO stash_pool_empty_full: pool empty at cycle %0d, offer of line %h at %0d not yet answered",
               empty_at, second_line, offer_at);
    end
  join
  stash_expect_counts("stash_pool_empty_full, pool empty", 1, 0, 0, 0);
  if (empty_at < 0 || stash_answer_cycle(TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, 0, answer) <= empty_at)
  begin
    test_error("setup: the take answer did not follow the empty pool");
  end
  full_pool_expect_count("after the install into the empty pool", FMP_VECTORS);
  full_pool_expect_sole_owner("stash_pool_empty_full, pool empty", second_line, TARGET);

  // The filter holds 1,024 full-map entries, and the last pool line became broadcast
  $display("INFO stash_pool_empty_full: %0d full-map entries among the pool lines", full_pool_map_entries());
  if (full_pool_map_entries() != FMP_VECTORS) begin
    test_error($sformatf("stash_pool_empty_full: %0d full-map entries among the pool lines, expected %0d",
                         full_pool_map_entries(), FMP_VECTORS));
  end
  full_pool_entry(full_pool_line(FULL_POOL_LINES - 1), found, state);
  if (!found || state.mode != MODE_BCAST) test_error("stash_pool_empty_full: the last pool line is not broadcast");

  // The next unique request of each stashed line is forwarded by the target alone
  for (int index = 0; index < 2; index++) begin
    logic [LINE_W-1:0] line;
    line = index == 0 ? first_line : second_line;
    stash_clear_logs();
    ca_write(PROBE, addr_of(line, 0), 64'h5b00_1000 + 64'(index));
    for (int agent = 0; agent < NUM_CA; agent++) begin
      if (stash_snoop_count(SNP_INV, agent, line, 0, cycle) != 0 ||
          stash_snoop_count(SNP_INV_HOME, agent, line, 0, cycle) != 0) begin
        test_error($sformatf("stash_pool_empty_full: ca%0d invalidated for line %h, so the install was no sole owner",
                             agent, line));
      end
    end
    if (stash_snoop_count(SNP_FWD_UNIQUE, TARGET, line, 0, cycle) != 1) begin
      test_error($sformatf("stash_pool_empty_full: the unique request of line %h was not forwarded by ca%0d", line,
                           TARGET));
    end
    expect_state(TARGET, line, 3'd0);
  end
  full_pool_expect_count("after the unique requests", FMP_VECTORS);

  // Write every pool line, which gives back every vector
  review_finish(20000);
  for (int unsigned index = 0; index < FULL_POOL_LINES; index++) lines.push_back(full_pool_line(index));
  stash_log_on = 1'b0;
  pool_write_lines(lines, 16'h9b05);
  stash_log_on = 1'b1;
  drop_list.push_back(first_line);
  drop_list.push_back(second_line);
  drop_lines();
  review_finish(20000);
  full_pool_expect_count("with every pool line written", 0);
  stash_check_counts();
  check_occupancy("stash_pool_empty_full");
endtask

// ---------------------------------------------------------------------------
// A stash offer waits for an SNP credit

localparam int unsigned CREDIT_WAIT_SET = 1720;
localparam int unsigned CREDIT_WAIT_HOLD = 400;
localparam int unsigned CREDIT_WAIT_LIMIT = 2000;

logic credit_wait_hold;

initial credit_wait_hold = 1'b0;

// Push every waiting SNP credit return past the next edge while the hold is on
always @(negedge clk) begin
  if (credit_wait_hold) begin
    foreach (u_fabric.snp_return_queue[index]) u_fabric.snp_return_queue[index] = u_fabric.cycle + 10;
  end
end

// Fifteen invalidations hold every SNP credit but the kept one while a stashing write reaches its offer
task automatic test_stash_snp_credit_wait();
  localparam int TARGET = 3;
  localparam int WRITER = NUM_CA;
  localparam int UPGRADER = 0;
  logic [LINE_W-1:0] shared;
  logic [LINE_W-1:0] line;
  int held_credits;
  longint order_at;
  longint released_at;
  longint offer_at;
  longint admitted;
  int htid;
  review_settle();
  shared = line_in_set(CREDIT_WAIT_SET, 0);
  line = line_in_set(CREDIT_WAIT_SET + 1, 0);
  stash_enable(4'b0001);
  stash_policy(TARGET, STASH_FORCE_TAKE);

  // Every CA shares one line
  for (int agent = 0; agent < NUM_CA; agent++) begin
    fork
      automatic int reader = agent;
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(reader, addr_of(shared, 0), value);
      end
    join_none
  end
  wait fork;
  repeat (50) @(posedge clk);

  // Keep every SNP credit from here on; the upgrade's 15 invalidations take all but the kept one
  if (credit_in_use != 0) test_error($sformatf("setup: %0d SNP credits in use before the hold", credit_in_use));
  credit_wait_hold = 1'b1;
  credit_kept_breaks = 0;
  ca_write(UPGRADER, addr_of(shared, 1), 64'h5c00_0000);
  repeat (20) @(posedge clk);
  held_credits = credit_in_use;
  $display("INFO stash_snp_credit_wait: %0d of %0d SNP credits in use after the upgrade, cycle %0d", held_credits,
           SNP_CREDITS, cycle);
  if (held_credits != int'(SNP_CREDITS) - 1) begin
    test_error($sformatf("setup: %0d SNP credits in use, expected %0d", held_credits, SNP_CREDITS - 1));
  end

  // The offer must wait through the hold and leave once the credits come back
  stash_snapshot_counts();
  stash_clear_logs();
  released_at = -1;
  fork
    stash_write_case("stash_snp_credit_wait", WRITER, line, TARGET, 1'b0, 64'h5c00_0100, OUTCOME_TAKE);
    begin
      stash_wait_responses(RSPO_ORDER_ACK, WRITER, 1);
      htid = stash_write_htid(WRITER, line, admitted);
      order_at = stash_response_cycle(RSPO_ORDER_ACK, WRITER, htid, admitted);
      repeat (CREDIT_WAIT_HOLD) @(posedge clk);
      if (credit_in_use != int'(SNP_CREDITS) - 1) begin
        test_error($sformatf("setup: %0d SNP credits in use at the end of the hold", credit_in_use));
      end
      if (stash_offer_count(line, 0, cycle) != 0) begin
        test_error($sformatf("stash_snp_credit_wait: SNP_STASH sent at %0d with only the kept credit left",
                             stash_offer_cycle(line, 0)));
      end

      // Give every credit back
      @(negedge clk);
      credit_wait_hold = 1'b0;
      foreach (u_fabric.snp_return_queue[index]) u_fabric.snp_return_queue[index] = u_fabric.cycle;
      released_at = longint'(cycle);
      $display("INFO stash_snp_credit_wait: order ack at %0d, credits given back at %0d", order_at, released_at);
    end
  join
  credit_wait_hold = 1'b0;

  // The offer left after the credits came back, on a pool credit
  offer_at = stash_offer_cycle(line, 0);
  $display("INFO stash_snp_credit_wait: SNP_STASH at %0d, %0d cycles after the credits came back", offer_at,
           offer_at - released_at);
  if (released_at < 0 || offer_at <= released_at) begin
    test_error($sformatf("stash_snp_credit_wait: SNP_STASH at %0d, credits given back at %0d", offer_at, released_at));
  end
  if (offer_at > released_at + CREDIT_WAIT_LIMIT) begin
    test_error($sformatf("stash_snp_credit_wait: SNP_STASH %0d cycles after the credits came back",
                         offer_at - released_at));
  end
  if (credit_kept_breaks != 0) begin
    test_error($sformatf("stash_snp_credit_wait: %0d snoops other than forwarding ones took the kept credit",
                         credit_kept_breaks));
  end
  stash_expect_counts("stash_snp_credit_wait", 1, 0, 0, 0);
  expect_state(UPGRADER, shared, 3'd3);
  drop_list.push_back(shared);
  drop_list.push_back(line);
  drop_lines();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_snp_credit_wait");
endtask

// ---------------------------------------------------------------------------
// A dropped partial stash and the early wake of its successor

localparam int unsigned DROP_WAKE_SET = 1730;
localparam int unsigned DROP_WAKE_HOLD = 400;

// A partial stashing write whose lookup finds a lost tag word in its row drops its stash. Its memory write
// is held back, so the read behind it must be woken early and take the merged line from the data buffer.
task automatic test_stash_drop_early_wake();
  localparam int TARGET = 3;
  localparam int WRITER = NUM_CA;
  localparam int READER = 5;
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  logic [63:0] value;
  int unsigned normal_stall;
  longint fill_at;
  longint hold_end;
  longint read_at;
  longint read_beat_at;
  longint write_at;
  longint admitted;
  logic [TXN_W-1:0] read_txn;
  int htid;
  review_settle();
  u_ref.ref_allow_sweep_victims(1'b1);
  stash_enable(4'b0001);
  stash_policy(TARGET, STASH_FORCE_DECLINE);
  line = line_in_set(DROP_WAKE_SET, 0);
  value = 64'h5d00_0000;
  expected = stash_after_write(line, value, STASH_WORD3_MASK);
  memory_before = u_mem.read_line(line);
  normal_stall = u_mem.stall_pct;
  clear_error_state();
  stash_snapshot_counts();
  stash_clear_logs();
  stash_lose_tag(DROP_WAKE_SET, 7);
  hold_end = -1;
  fork
    stash_io_write(WRITER, line, value, STASH_WORD3_MASK, 9, 1'b1, TARGET);
    begin
      stash_wait_admitted(WRITER, line, htid);
      ca_read(READER, addr_of(line, 0), data);
    end

    // Hold the memory address channels once the write's fill is on its way
    begin
      for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
        if (stash_memory_cycle(stash_reads, line, 0) >= 0) break;
        @(posedge clk);
      end
      fill_at = stash_memory_cycle(stash_reads, line, 0);
      if (fill_at < 0) test_error("setup: stash_drop_early_wake: no memory fill of the partial write");
      u_mem.stall_pct = 100;
      repeat (DROP_WAKE_HOLD) @(posedge clk);
      u_mem.stall_pct = normal_stall;
      hold_end = longint'(cycle);
    end
  join
  repeat (50) @(posedge clk);

  // The read's data came from the buffer ahead of the held memory write
  htid = stash_write_htid(WRITER, line, admitted);
  read_at = stash_request_cycle(READER, REQ_RD_SHARED, line, admitted);
  read_txn = '0;
  foreach (stash_requests[index]) begin
    if (longint'(stash_requests[index].cycle) == read_at && stash_requests[index].flit.src == AGENT_W'(READER)) begin
      read_txn = stash_requests[index].flit.txn;
    end
  end
  read_beat_at = -1;
  foreach (stash_beats[index]) begin
    if (read_beat_at < 0 && read_at >= 0 && longint'(stash_beats[index].cycle) > read_at &&
        stash_beats[index].flit.dst == AGENT_W'(READER) && stash_beats[index].flit.txn == read_txn) begin
      read_beat_at = longint'(stash_beats[index].cycle);
    end
  end
  write_at = stash_memory_cycle(stash_writes, line, admitted);
  $display("INFO stash_drop_early_wake: write htid %0d admitted %0d, fill %0d, read at %0d, read beat %0d, memory write %0d, hold end %0d",
           htid, admitted, fill_at, read_at, read_beat_at, write_at, hold_end);
  if (read_at < 0) test_error("setup: stash_drop_early_wake: no read shared of the reader behind the write");
  if (read_beat_at < 0 || write_at < 0 || read_beat_at >= write_at || read_beat_at >= hold_end) begin
    test_error($sformatf("stash_drop_early_wake: the read's data at %0d did not come ahead of the memory write at %0d",
                         read_beat_at, write_at));
  end
  if (data != expected) test_error($sformatf("stash_drop_early_wake: read %h, expected %h", data, expected));

  // One drop, no offer, and the line written to memory once
  stash_check_outcome("stash_drop_early_wake", WRITER, line, TARGET, OUTCOME_DROP, expected, memory_before, 1'b0);
  stash_expect_counts("stash_drop_early_wake", 0, 0, 1, 0);
  stash_expect_filter_log("stash_drop_early_wake", ERR_CODE_TAG_REBUILT, DROP_WAKE_SET);
  expect_state(TARGET, line, 3'd0);
  clear_error_state();
  drop_list.push_back(line);
  drop_lines();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_drop_early_wake");
endtask

// ---------------------------------------------------------------------------
// Entry points with their cycle limits

task automatic run_stash_more_test(input string name);
  case (name)
    "stash_pool_empty_full": begin
      watchdog_cycles = 600000;
      fork
        test_stash_pool_empty_full();
      join
    end
    "stash_snp_credit_wait": begin
      watchdog_cycles = 60000;
      fork
        test_stash_snp_credit_wait();
      join
    end
    "stash_drop_early_wake": begin
      watchdog_cycles = 60000;
      fork
        test_stash_drop_early_wake();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
