// Port fault tests

localparam int unsigned ERR_CLASS_DBUF_SINGLE = 3;
localparam int unsigned DBUF_MASK_LSB = DBUF_WORDS * DBUF_CODE_W;
localparam int unsigned DBUF_MASK_W = BEAT_W / 8;
localparam int unsigned UNWRITTEN_ROUNDS = 3;
localparam int unsigned UNWRITTEN_PER_AGENT = 32;
localparam int unsigned UNWRITTEN_FIRST_SET = 200;
localparam int unsigned STREAMS_PER_IO = NUM_STREAMS / NUM_IO;
localparam int unsigned OUT_CREDIT_EVICTS = 24;
localparam int unsigned OUT_CREDIT_READS = 12;
localparam int unsigned OUT_CREDIT_READ_ONCES = 8;
localparam int unsigned OUT_CREDIT_HOLD_WAIT = 1500;
localparam int unsigned OUT_CREDIT_HOLD_EXTRA = 200;

// ---------------------------------------------------------------------------
// Data-buffer words that nothing wrote

function automatic logic [LINE_W-1:0] unwritten_line(input int unsigned round, input int io, input int unsigned index);
  return line_in_set(UNWRITTEN_FIRST_SET + round * NUM_IO * UNWRITTEN_PER_AGENT + io * UNWRITTEN_PER_AGENT + index, 3);
endfunction

// Merge the enabled bytes of a write over a line
function automatic logic [LINE_BITS-1:0] merge_enabled(input logic [LINE_BITS-1:0] base, input logic [LINE_BITS-1:0] data,
                                                       input logic [LINE_BYTES-1:0] mask);
  logic [LINE_BITS-1:0] merged;
  merged = base;
  for (int unsigned byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
    if (mask[byte_index]) merged[byte_index*8+:8] = data[byte_index*8+:8];
  end
  return merged;
endfunction

// Line of an IO agent's write: word n is the value plus n
function automatic logic [LINE_BITS-1:0] io_write_line(input logic [63:0] value);
  logic [LINE_BITS-1:0] line_data;
  for (int word = 0; word < LINE_BITS / 64; word++) line_data[word*64+:64] = value + 64'(word);
  return line_data;
endfunction

// Require random power-up content in the data buffer, without which the test proves nothing
task automatic check_dbuf_power_up();
  int unsigned zero_words;
  int unsigned masked_words;
  logic [DBUF_MASK_LSB+DBUF_MASK_W-1:0] word;
  zero_words   = 0;
  masked_words = 0;
  for (int htid = 0; htid < NUM_TRK; htid++) begin
    for (int beat = 0; beat < 2; beat++) begin
      word = beat == 0 ? u_dut.u_dbuf.g_bank[0].u_ram.g_flops.memory[htid] :
          u_dut.u_dbuf.g_bank[1].u_ram.g_flops.memory[htid];
      if (word[DBUF_MASK_LSB-1:0] == '0) zero_words++;
      if (word[DBUF_MASK_LSB+:DBUF_MASK_W] != '0) masked_words++;
    end
  end
  $display("INFO dbuf_unwritten_words: %0d of %0d data-buffer words zero at power-up, %0d with byte-mask bits set",
           zero_words, 2 * NUM_TRK, masked_words);
  if (zero_words > NUM_TRK / 8 || masked_words < NUM_TRK) begin
    test_error("the data-buffer RAM does not start with random content, so unwritten words are not exercised");
  end
endtask

// Check the data-buffer single-bit count and the first-error log after a round
task automatic check_dbuf_round(input string what, inout logic [APB_DATA_W-1:0] count_before);
  logic [APB_DATA_W-1:0] count;
  logic [APB_DATA_W-1:0] info;
  reg_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * ERR_CLASS_DBUF_SINGLE), count);
  reg_read(REG_ERR_LOG_INFO, info);
  $display("INFO %s: ERR_COUNT3 %0d (grew by %0d), ERR_LOG_INFO %h", what, count, count - count_before, info);
  if (count != count_before) begin
    test_error($sformatf("%s: ERR_COUNT3 grew by %0d with no error forced", what, count - count_before));
  end
  if (info[ERR_LOG_VALID_BIT] && int'(info[ERR_LOG_SOURCE_LSB+:3]) == ERR_SOURCE_DBUF) begin
    test_error($sformatf("%s: the first-error log holds a data-buffer event (%h, code %0d)", what, info, info[3:0]));
  end else if (info[ERR_LOG_VALID_BIT]) begin
    test_error($sformatf("%s: the first-error log holds an event with no error forced (%h)", what, info));
  end
  count_before = count;
  reg_write(REG_ERR_CTRL, ERR_CTRL_CLEAR_LOG);
endtask

// Expected lines of a round and the lines found wrong
logic [LINE_BITS-1:0] unwritten_expected[logic [LINE_W-1:0]];
int unsigned unwritten_wrong;

// One round: every IO agent sends its partial writes at once, then each line is read back
task automatic unwritten_round(input int unsigned round, input logic every_byte);
  string kind;
  unwritten_expected.delete();
  unwritten_wrong = 0;
  for (int io = 0; io < NUM_IO; io++) begin
    for (int unsigned index = 0; index < UNWRITTEN_PER_AGENT; index++) begin
      logic [LINE_W-1:0] line;
      logic [63:0] value;
      logic [63:0] mask;
      line  = unwritten_line(round, io, index);
      value = {8'(NUM_CA + io), 8'(round), 16'(index), $urandom};
      mask  = every_byte ? '1 : {$urandom, $urandom};
      unwritten_expected[line] = merge_enabled(u_mem.read_line(line), io_write_line(value), mask);
      fork
        automatic int writer = NUM_CA + io;
        automatic logic [LINE_W-1:0] written = line;
        automatic logic [63:0] written_value = value;
        automatic logic [63:0] written_mask = mask;
        automatic int stream = io * STREAMS_PER_IO + int'(index % STREAMS_PER_IO);
        io_write(writer, addr_of(written, 0), written_value, written_mask, stream, 1'b1);
      join_none
    end
  end
  wait fork;
  repeat (100) @(posedge clk);

  // Memory holds the written bytes over its old line
  foreach (unwritten_expected[line]) begin
    if (u_mem.read_line(line) != unwritten_expected[line]) begin
      unwritten_wrong++;
      if (unwritten_wrong <= 4) test_error($sformatf("round %0d: memory line %h differs from the merged write", round, line));
    end
  end

  // Read every line back through the home
  for (int io = 0; io < NUM_IO; io++) begin
    for (int unsigned index = 0; index < UNWRITTEN_PER_AGENT; index++) begin
      fork
        automatic int reader = NUM_CA + (io + 1) % NUM_IO;
        automatic logic [LINE_W-1:0] line = unwritten_line(round, io, index);
        automatic logic [LINE_BITS-1:0] line_data = unwritten_expected[line];
        begin
          logic [LINE_BITS-1:0] data;
          io_read(reader, addr_of(line, 0), data);
          if (data != line_data) begin
            unwritten_wrong++;
            if (unwritten_wrong <= 8) test_error($sformatf("round %0d: line %h read back wrong", round, line));
          end
        end
      join_none
    end
  end
  wait fork;
  kind = every_byte ? " with every byte enabled" : "";
  $display("INFO dbuf_unwritten_words: round %0d, %0d partial writes%s, %0d lines wrong", round,
           NUM_IO * UNWRITTEN_PER_AGENT, kind, unwritten_wrong);
endtask

task automatic test_dbuf_unwritten_words();
  logic [APB_DATA_W-1:0] count;
  check_dbuf_power_up();
  for (int io = 0; io < NUM_IO; io++) io_slot_limit[io] = IO_SLOTS;
  reg_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * ERR_CLASS_DBUF_SINGLE), count);
  if (count != 0) test_error($sformatf("ERR_COUNT3 reads %0d after reset", count));
  for (int unsigned round = 0; round < UNWRITTEN_ROUNDS; round++) begin
    unwritten_round(round, round == UNWRITTEN_ROUNDS - 1);
    check_dbuf_round($sformatf("dbuf_unwritten_words round %0d", round), count);
  end
  for (int io = 0; io < NUM_IO; io++) io_slot_limit[io] = IO_SLOTS_USED;
  review_finish(20000);
  for (int index = 0; index < ERR_CLASSES; index++) begin
    reg_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * index), count);
    if (count != 0) test_error($sformatf("ERR_COUNT%0d reads %0d with no error forced", index, count));
  end
endtask

// ---------------------------------------------------------------------------
// Outbound credit returns beyond the initial count

// Wait until the fabric has seen a number of flits on a held channel, then a little longer
task automatic wait_held_flits(input logic data_channel, input int unsigned credits);
  int unsigned waited;
  waited = 0;
  while ((data_channel ? u_fabric.dat_out_used : u_fabric.rsp_out_used) < credits && waited < OUT_CREDIT_HOLD_WAIT) begin
    @(posedge clk);
    waited++;
  end
  repeat (OUT_CREDIT_HOLD_EXTRA) @(posedge clk);
endtask

// Pulse one extra return on an idle channel, check that it is logged, then hold every return under load
task automatic credit_return_out_case(input string what, input logic data_channel);
  int unsigned ref_before;
  int unsigned sent;
  int unsigned credits;
  credits = data_channel ? DAT_OUT_CREDITS : RSP_OUT_CREDITS;
  wait_idle(20000);
  if ((data_channel ? u_fabric.dat_out_used : u_fabric.rsp_out_used) != 0) begin
    test_error($sformatf("%s: stimulus: the home does not hold every credit before the extra return", what));
  end
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();
  ref_before = u_ref.agent_errors;

  // Hold the channel, then pulse one return the home never earned
  if (data_channel) begin
    u_fabric.dat_out_hold = 1'b1;
    u_fabric.dat_out_extra_returns = 1;
  end else begin
    u_fabric.rsp_out_hold = 1'b1;
    u_fabric.rsp_out_extra_returns = 1;
  end
  repeat (60) @(posedge clk);
  expect_error_log(what, ERR_CODE_CREDIT, -1, -1, -1, 1'b0, '0);
  expect_log_source(what, '{ERR_SOURCE_TRACKER});
  expect_count_growth(ERR_CLASS_PROTOCOL, 1, 1, what);
  expect_irq(what, IRQ_PROTOCOL_BIT, 1'b1);

  // The reference model counts the extra return as a fabric fault
  excuse_ref_faults(ref_before, 1, what);

  // Traffic that needs more flits than the home holds credits for
  if (data_channel) begin
    for (int unsigned index = 0; index < OUT_CREDIT_READS; index++) begin
      fork
        automatic int reader = int'(index);
        automatic logic [LINE_W-1:0] line = line_in_set(1400 + index, 1);
        begin
          logic [LINE_BITS-1:0] data;
          ca_read(reader, addr_of(line, 0), data);
        end
      join_none
    end
    for (int unsigned index = 0; index < OUT_CREDIT_READ_ONCES; index++) begin
      fork
        automatic int reader = NUM_CA + int'(index % NUM_IO);
        automatic logic [LINE_W-1:0] line = line_in_set(1420 + index, 1);
        begin
          logic [LINE_BITS-1:0] data;
          io_read(reader, addr_of(line, 0), data);
        end
      join_none
    end
  end else begin
    for (int unsigned index = 0; index < OUT_CREDIT_EVICTS; index++) begin
      fork
        automatic int holder = int'(index % (OUT_CREDIT_EVICTS / 2));
        automatic logic [LINE_W-1:0] line = line_in_set(1300 + index, 1);
        ca_evict(holder, addr_of(line, 0));
      join_none
    end
  end
  wait_held_flits(data_channel, credits);
  sent = data_channel ? u_fabric.dat_out_used : u_fabric.rsp_out_used;
  $display("INFO %s: %0d flits sent while every return was held, %0d credits held by the home", what, sent, credits);
  if (sent > credits) test_error($sformatf("%s: %0d flits sent on %0d credits, the extra return was counted", what, sent,
                                           credits));
  else if (sent < credits) test_error($sformatf("%s: only %0d flits sent on %0d credits", what, sent, credits));

  // Let the returns flow again and drain
  if (data_channel) u_fabric.dat_out_hold = 1'b0;
  else u_fabric.rsp_out_hold = 1'b0;
  wait fork;
  wait_idle(20000);
  expect_count_growth(ERR_CLASS_PROTOCOL, 1, 1, {what, ", after the traffic"});
  clear_error_state();
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) test_error($sformatf("%s: irq still high after IRQ_STATUS was cleared", what));
endtask

task automatic test_err_credit_return_out();
  review_settle();

  // Twelve CAs hold two lines each to evict
  for (int unsigned index = 0; index < OUT_CREDIT_EVICTS; index++) begin
    fork
      automatic int holder = int'(index % (OUT_CREDIT_EVICTS / 2));
      automatic logic [LINE_W-1:0] line = line_in_set(1300 + index, 1);
      begin
        logic [LINE_BITS-1:0] data;
        ca_read(holder, addr_of(line, 0), data);
      end
    join_none
  end
  wait fork;
  credit_return_out_case("extra RSP_OUT credit return", 1'b0);
  credit_return_out_case("extra DAT_OUT credit return", 1'b1);
  review_finish(20000);
  check_occupancy("err_credit_return_out");
endtask

// ---------------------------------------------------------------------------
// Partition moves under load

task automatic test_cfg_part_move_load();
  int unsigned moves;
  int unsigned gap_low;
  int unsigned gap_high;
  int unsigned threads;
  int unsigned least_free;
  int unsigned parts[NUM_AGENTS];
  logic [APB_DATA_W-1:0] status;
  if (!$value$plusargs("part_moves=%d", moves)) moves = 40;
  if (!$value$plusargs("move_gap_low=%d", gap_low)) gap_low = 50;
  if (!$value$plusargs("move_gap_high=%d", gap_high)) gap_high = 250;
  if (!$value$plusargs("move_threads=%d", threads)) threads = 12;
  review_settle();

  // Agent a in partition a mod 4, two trackers held for each
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    parts[agent] = agent % NUM_PARTS;
    set_partition(agent, parts[agent]);
  end
  for (int part = 0; part < NUM_PARTS; part++) reg_write(REG_TRK_MIN0 + APB_ADDR_W'(4 * part), 2);

  // Load: every agent keeps its threads busy on 24 hot lines
  for (int agent = 0; agent < NUM_CA; agent++) ca_slot_limit[agent] = threads;
  for (int io = 0; io < NUM_IO; io++) io_slot_limit[io] = threads;
  build_pool(4, 6);
  start_random(32'hFFFF_FFFF, threads);
  for (int agent = NUM_CA; agent < NUM_AGENTS; agent++) begin
    for (int unsigned thread = 0; thread < threads; thread++) begin
      fork
        automatic int worker = agent;
        random_io_worker(worker, 0);
      join_none
    end
  end
  repeat (1000) @(posedge clk);

  // Move one random agent at a time
  least_free = NUM_TRK;
  for (int unsigned move = 0; move < moves; move++) begin
    int agent;
    repeat ($urandom_range(gap_high, gap_low)) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (int'(status[15:8]) < least_free) least_free = status[15:8];
    agent = $urandom_range(NUM_AGENTS - 1, 0);
    parts[agent] = (parts[agent] + $urandom_range(NUM_PARTS - 1, 1)) % NUM_PARTS;
    set_partition(agent, parts[agent]);
  end
  $display("INFO cfg_part_move_load: %0d moves, %0d transactions, fewest free trackers seen %0d", moves, random_done,
           least_free);
  if (least_free != 0) test_error($sformatf("stimulus: %0d trackers stayed free, so the load did not fill them",
                                            least_free));
  random_stop = 1'b1;
  wait fork;
  for (int agent = 0; agent < NUM_CA; agent++) ca_slot_limit[agent] = 12;
  for (int io = 0; io < NUM_IO; io++) io_slot_limit[io] = IO_SLOTS_USED;
  review_finish(20000);
  check_grants_settled();

  // Lower the minimums so that the held trackers go back before the occupancy check
  for (int part = 0; part < NUM_PARTS; part++) reg_write(REG_TRK_MIN0 + APB_ADDR_W'(4 * part), 0);
  repeat (20) @(posedge clk);
  check_occupancy("cfg_part_move_load");
endtask

// ---------------------------------------------------------------------------
// Entry points with their cycle limits

task automatic run_port_fault_test(input string name);
  case (name)
    "dbuf_unwritten_words": begin
      watchdog_cycles = 200000;
      fork
        test_dbuf_unwritten_words();
      join
    end
    "err_credit_return_out": begin
      watchdog_cycles = 100000;
      fork
        test_err_credit_return_out();
      join
    end
    "cfg_part_move_load": begin
      watchdog_cycles = 400000;
      fork
        test_cfg_part_move_load();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
