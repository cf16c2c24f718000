// Flush, scrub, poisoned-way clear and occupancy tests

localparam int unsigned MAINT_SETS[3] = '{700, 701, 702};
localparam int unsigned MAINT_WAYS = 4;
localparam int unsigned TAG_CODE_BITS = 41;
localparam int unsigned STATE_CODE_BITS = 25;
localparam int unsigned WAY_CODE_BITS = TAG_CODE_BITS + STATE_CODE_BITS;

// Read one filter row through the testbench access path
function automatic logic [SF_ROW_W-1:0] maint_row(input int unsigned set);
  case (set % SF_BANKS)
    0: return u_dut.u_sf.g_bank[0].u_bank.u_ram.g_flops.memory[set/SF_BANKS];
    1: return u_dut.u_sf.g_bank[1].u_bank.u_ram.g_flops.memory[set/SF_BANKS];
    2: return u_dut.u_sf.g_bank[2].u_bank.u_ram.g_flops.memory[set/SF_BANKS];
    default: return u_dut.u_sf.g_bank[3].u_bank.u_ram.g_flops.memory[set/SF_BANKS];
  endcase
endfunction

// Take the data bits out of a codeword, lowest data bit first
function automatic logic [63:0] maint_data(input logic [63:0] code, input int unsigned width);
  logic [63:0] data;
  int unsigned count;
  data  = '0;
  count = 0;
  for (int unsigned position = 1; position < width; position++) begin
    if ((position & (position - 1)) != 0) begin
      data[count] = code[position];
      count++;
    end
  end
  return data;
endfunction

// Count valid entries and full-map entries per partition, and find lines of a range
task automatic maint_scan(input logic [LINE_W-1:0] base, input logic [LINE_W-1:0] limit,
                          output int unsigned entries[NUM_PARTS],
                          output int unsigned vectors[NUM_PARTS], output int unsigned in_range);
  logic [SF_ROW_W-1:0] row;
  logic [63:0] tag_data;
  logic [63:0] state_data;
  sf_tag_t tag_word;
  sf_state_t state;
  logic [LINE_W-1:0] line;
  for (int part = 0; part < NUM_PARTS; part++) begin
    entries[part] = 0;
    vectors[part] = 0;
  end
  in_range = 0;
  for (int unsigned set = 0; set < SF_SETS; set++) begin
    row = maint_row(set);
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      state_data = maint_data(64'(row[way*WAY_CODE_BITS+:STATE_CODE_BITS]), STATE_CODE_BITS);
      tag_data = maint_data(64'(row[way*WAY_CODE_BITS+STATE_CODE_BITS+:TAG_CODE_BITS]),
                            TAG_CODE_BITS);
      tag_word = sf_tag_t'(tag_data[$bits(sf_tag_t)-1:0]);
      state = sf_state_t'(state_data[$bits(sf_state_t)-1:0]);
      if (tag_word.valid) begin
        entries[tag_word.part]++;
        if (state.mode == MODE_MAP) vectors[state.part]++;
        line = {tag_word.tag, SET_W'(set) ^ tag_word.tag[SET_W-1:0]};
        if (state.mode != MODE_POISON && line >= base && line <= limit) in_range++;
      end
    end
  end
endtask

// Compare the occupancy registers with the filter contents and the idle counts
task automatic maint_check_counts(input string when, input logic [LINE_W-1:0] base,
                                  input logic [LINE_W-1:0] limit, output int unsigned in_range);
  int unsigned entries[NUM_PARTS];
  int unsigned vectors[NUM_PARTS];
  logic [APB_DATA_W-1:0] value;
  maint_scan(base, limit, entries, vectors, in_range);
  for (int part = 0; part < NUM_PARTS; part++) begin
    reg_read(REG_OCC_SF0 + APB_ADDR_W'(16 * part), value);
    if (value != entries[part]) begin
      test_error($sformatf("%s: OCC_SF%0d reads %0d, the filter holds %0d entries", when, part,
                           value, entries[part]));
    end
    reg_read(REG_OCC_POOL0 + APB_ADDR_W'(16 * part), value);
    if (value != vectors[part]) begin
      test_error($sformatf("%s: OCC_POOL%0d reads %0d, the filter holds %0d full-map entries",
                           when, part, value, vectors[part]));
    end
    reg_read(REG_OCC_TRK0 + APB_ADDR_W'(16 * part), value);
    if (value != 0) test_error($sformatf("%s: OCC_TRK%0d reads %0d when idle", when, part, value));
  end
  reg_read(REG_STATUS, value);
  if (value[15:8] != 8'(NUM_TRK)) test_error($sformatf("%s: TRK_FREE %0d", when, value[15:8]));
  if (value[20:16] != 5'(NUM_VIC)) test_error($sformatf("%s: VIC_FREE %0d", when, value[20:16]));
  if (!value[0]) test_error($sformatf("%s: INIT_DONE clear", when));
  $display("INFO maint: %s, partition 0 holds %0d entries and %0d vectors", when, entries[0],
           vectors[0]);
endtask

// Stop flag of the background traffic, kept in the module so that forked workers see it
logic maint_traffic_stop;

// Flush part of a populated region while other agents keep requesting
task automatic test_maint_flush_range();
  logic [LINE_W-1:0] lines[$];
  logic [LINE_W-1:0] sorted[$];
  logic [LINE_W-1:0] base;
  logic [LINE_W-1:0] limit;
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] value;
  logic [2:0] held_before[NUM_CA][$];
  int unsigned in_range;
  int unsigned polls;
  review_settle();

  // Fill the sets with dirty lines and lines shared by four CAs
  foreach (MAINT_SETS[set_index]) begin
    for (int index = 0; index < MAINT_WAYS; index++) begin
      lines.push_back(line_in_set(MAINT_SETS[set_index], index));
    end
  end
  foreach (lines[index]) begin
    if (index % 2 == 0) begin
      ca_write(index % 8, addr_of(lines[index], 0), 64'hf100_0000_0000_0000 | 64'(index));
    end else begin
      for (int agent = 8; agent < 12; agent++) ca_read(agent, addr_of(lines[index], 0), data);
    end
  end
  repeat (200) @(posedge clk);
  maint_check_counts("after the fill", '1, '0, in_range);

  // Take the middle half of the lines as the range
  sorted = lines;
  sorted.sort();
  base  = sorted[lines.size()/4];
  limit = sorted[lines.size()*3/4 - 1];
  foreach (lines[index]) begin
    for (int agent = 0; agent < NUM_CA; agent++) begin
      held_before[agent].push_back(ca_state(agent, lines[index]));
    end
  end
  clear_review_logs();

  // Keep two CAs requesting lines outside the range
  maint_traffic_stop = 1'b0;
  for (int agent = 12; agent < 14; agent++) begin
    fork
      automatic int worker = agent;
      begin
        int unsigned count;
        logic [LINE_W-1:0] line;
        logic [LINE_BITS-1:0] seen;
        count = 0;
        while (!maint_traffic_stop) begin
          line = line_in_set(900 + (count % 16), worker);
          if (line < base || line > limit) begin
            if (count % 3 == 0) ca_write(worker, addr_of(line, 1), 64'(count));
            else ca_read(worker, addr_of(line, 0), seen);
          end
          count++;
        end
      end
    join_none
  end

  // Flush the range
  reg_write(REG_FLUSH_BASE_LO, base[31:0]);
  reg_write(REG_FLUSH_BASE_HI, 32'(base[LINE_W-1:32]));
  reg_write(REG_FLUSH_LIMIT_LO, limit[31:0]);
  reg_write(REG_FLUSH_LIMIT_HI, 32'(limit[LINE_W-1:32]));
  reg_write(REG_FLUSH_CTRL, 32'h1);
  reg_read(REG_STATUS, value);
  if (!value[STATUS_FLUSH_BUSY_BIT]) test_error("FLUSH_BUSY clear right after the start");
  reg_write_refused(REG_FLUSH_BASE_LO, 32'h0);
  polls = 0;
  do begin
    repeat (100) @(posedge clk);
    reg_read(REG_STATUS, value);
    polls++;
  end while (value[STATUS_FLUSH_BUSY_BIT] && polls < 1000);
  if (value[STATUS_FLUSH_BUSY_BIT]) test_error("flush still busy after 100,000 cycles");
  reg_read(REG_IRQ_STATUS, value);
  if (!value[IRQ_FLUSH_DONE_BIT]) test_error("IRQ_STATUS.FLUSH_DONE not set");
  $display("INFO maint: flush of %h to %h done after about %0d cycles", base, limit, polls * 104);
  maint_traffic_stop = 1'b1;
  wait fork;
  wait_idle(20000);
  repeat (200) @(posedge clk);

  // Every line of the range is gone from the caches and the filter, the others stay
  foreach (lines[index]) begin
    if (lines[index] >= base && lines[index] <= limit) begin
      if (count_victim_snoops(lines[index], -1) == 0) begin
        test_error($sformatf("line %h in the range saw no victim snoop", lines[index]));
      end
      for (int agent = 0; agent < NUM_CA; agent++) expect_state(agent, lines[index], 3'd0);
      if (u_mem.read_line(lines[index]) != shn_sb_pkg::sb_expected(lines[index])) begin
        test_error($sformatf("memory lacks flushed line %h", lines[index]));
      end
    end else begin
      if (count_victim_snoops(lines[index], -1) != 0) begin
        test_error($sformatf("line %h outside the range was flushed", lines[index]));
      end
      for (int agent = 0; agent < 12; agent++) begin
        if (ca_state(agent, lines[index]) != held_before[agent][index]) begin
          test_error($sformatf("ca%0d changed its copy of line %h outside the range", agent,
                               lines[index]));
        end
      end
    end
  end
  maint_check_counts("after the flush", base, limit, in_range);
  if (in_range != 0) test_error($sformatf("%0d filter entries of the range left", in_range));

  // Flush everything and expect an empty filter
  reg_write(REG_FLUSH_BASE_LO, 32'h0);
  reg_write(REG_FLUSH_BASE_HI, 32'h0);
  reg_write(REG_FLUSH_LIMIT_LO, 32'hFFFF_FFFF);
  reg_write(REG_FLUSH_LIMIT_HI, 32'h3FF);
  reg_write(REG_IRQ_STATUS, 32'hFF);
  reg_write(REG_FLUSH_CTRL, 32'h1);
  polls = 0;
  do begin
    repeat (100) @(posedge clk);
    reg_read(REG_STATUS, value);
    polls++;
  end while (value[STATUS_FLUSH_BUSY_BIT] && polls < 1000);
  if (value[STATUS_FLUSH_BUSY_BIT]) test_error("full flush still busy after 100,000 cycles");
  wait_idle(20000);
  repeat (200) @(posedge clk);
  maint_check_counts("after the full flush", '0, '1, in_range);
  if (in_range != 0) test_error($sformatf("%0d filter entries left after the full flush", in_range));
  for (int agent = 0; agent < NUM_CA; agent++) begin
    foreach (lines[index]) expect_state(agent, lines[index], 3'd0);
  end
  review_finish(20000);
endtask

// Flip one bit of a filter row through the testbench access path
task automatic maint_flip(input int unsigned set, input int unsigned position);
  case (set % SF_BANKS)
    0: u_dut.u_sf.g_bank[0].u_bank.u_ram.g_flops.memory[set/SF_BANKS][position] ^= 1'b1;
    1: u_dut.u_sf.g_bank[1].u_bank.u_ram.g_flops.memory[set/SF_BANKS][position] ^= 1'b1;
    2: u_dut.u_sf.g_bank[2].u_bank.u_ram.g_flops.memory[set/SF_BANKS][position] ^= 1'b1;
    default: u_dut.u_sf.g_bank[3].u_bank.u_ram.g_flops.memory[set/SF_BANKS][position] ^= 1'b1;
  endcase
endtask

// Find the way of a set that holds a line, -1 if none
function automatic int maint_way_of(input int unsigned set, input logic [LINE_W-1:0] line);
  logic [SF_ROW_W-1:0] row;
  logic [63:0] tag_data;
  sf_tag_t tag_word;
  row = maint_row(set);
  for (int way = 0; way < SF_WAYS; way++) begin
    tag_data = maint_data(64'(row[way*WAY_CODE_BITS+STATE_CODE_BITS+:TAG_CODE_BITS]),
                          TAG_CODE_BITS);
    tag_word = sf_tag_t'(tag_data[$bits(sf_tag_t)-1:0]);
    if (tag_word.valid && {tag_word.tag, SET_W'(set) ^ tag_word.tag[SET_W-1:0]} == line) return way;
  end
  return -1;
endfunction

// Count the poisoned ways of the filter
function automatic int unsigned maint_poisoned();
  logic [SF_ROW_W-1:0] row;
  logic [63:0] tag_data;
  logic [63:0] state_data;
  sf_tag_t tag_word;
  sf_state_t state;
  int unsigned count;
  count = 0;
  for (int unsigned set = 0; set < SF_SETS; set++) begin
    row = maint_row(set);
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      state_data = maint_data(64'(row[way*WAY_CODE_BITS+:STATE_CODE_BITS]), STATE_CODE_BITS);
      tag_data = maint_data(64'(row[way*WAY_CODE_BITS+STATE_CODE_BITS+:TAG_CODE_BITS]),
                            TAG_CODE_BITS);
      tag_word = sf_tag_t'(tag_data[$bits(sf_tag_t)-1:0]);
      state = sf_state_t'(state_data[$bits(sf_state_t)-1:0]);
      if (tag_word.valid && state.mode == MODE_POISON) count++;
    end
  end
  return count;
endfunction

// Run scrub over every set once
task automatic maint_scrub_pass();
  logic [APB_DATA_W-1:0] value;
  reg_write(REG_SCRUB_CTRL, 32'h0001_0001);
  reg_read(REG_STATUS, value);
  if (!value[2]) test_error("SCRUB_BUSY clear with scrub enabled");
  repeat (SF_SETS * 8) @(posedge clk);
  reg_write(REG_SCRUB_CTRL, 32'h0100_0000);
  repeat (20) @(posedge clk);
  reg_read(REG_STATUS, value);
  if (value[2]) test_error("SCRUB_BUSY set with scrub disabled");
endtask

// Scrub a corrected and a poisoned row, then clear the poisoned ways
task automatic test_maint_scrub_clear();
  localparam int unsigned SINGLE_SET = 300;
  localparam int unsigned DOUBLE_SET = 301;
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] value;
  logic [LINE_W-1:0] single_line;
  logic [LINE_W-1:0] poison_lines[2];
  int way;
  int ways[2];
  int unsigned in_range;
  int unsigned entries_before;
  review_settle();
  u_ref.ref_allow_sweep_victims(1'b1);

  // Hold one dirty line in the first set and two clean lines in the second
  single_line = line_in_set(SINGLE_SET, 0);
  ca_write(0, addr_of(single_line, 0), 64'h5c5c_0000_0000_0001);
  poison_lines[0] = line_in_set(DOUBLE_SET, 0);
  poison_lines[1] = line_in_set(DOUBLE_SET, 1);
  ca_read(1, addr_of(poison_lines[0], 0), data);
  ca_read(2, addr_of(poison_lines[1], 0), data);
  wait_idle(20000);
  maint_check_counts("before the errors", '1, '0, in_range);
  reg_read(REG_OCC_SF0, value);
  entries_before = value;
  reg_write(REG_ERR_CTRL, 32'h3);
  reg_write(REG_IRQ_STATUS, 32'hFF);

  // Correct a single-bit error in a state word
  way = maint_way_of(SINGLE_SET, single_line);
  if (way < 0) test_error("the dirty line has no filter entry");
  maint_flip(SINGLE_SET, way * WAY_CODE_BITS + 6);
  maint_scrub_pass();
  reg_read(REG_ERR_COUNT0, value);
  if (value != 1) test_error($sformatf("filter single-bit count %0d after scrub, expected 1", value));
  reg_read(REG_ERR_LOG_INFO, value);
  if (!value[31] || value[3:0] != 4'd1 || value[23:13] != 11'(SINGLE_SET) || value[12:9] != 4'(way)
      || value[26:24] != 3'd3) begin
    test_error($sformatf("error log %h after the corrected error in set %0d way %0d", value,
                         SINGLE_SET, way));
  end
  reg_read(REG_ERR_LOG_LINE_LO, value);
  if (value != single_line[31:0]) test_error($sformatf("error log line %h", value));
  reg_read(REG_IRQ_STATUS, value);
  if (!value[0]) test_error("IRQ_STATUS.SF_SBE not set by scrub");
  maint_scrub_pass();
  reg_read(REG_ERR_COUNT0, value);
  if (value != 1) test_error("the corrected row was not written back: scrub counted it again");

  // Poison two ways with double-bit errors in their tag words
  reg_write(REG_ERR_CTRL, 32'h3);
  // Find both ways before a flipped tag can match the other line
  foreach (poison_lines[index]) begin
    ways[index] = maint_way_of(DOUBLE_SET, poison_lines[index]);
    if (ways[index] < 0) test_error("a clean line has no filter entry");
  end
  foreach (poison_lines[index]) begin
    maint_flip(DOUBLE_SET, ways[index] * WAY_CODE_BITS + STATE_CODE_BITS + 3);
    maint_flip(DOUBLE_SET, ways[index] * WAY_CODE_BITS + STATE_CODE_BITS + 5);
    $display("INFO maint: tag word of way %0d in set %0d now %h", ways[index], DOUBLE_SET,
             maint_row(DOUBLE_SET)[ways[index]*WAY_CODE_BITS+STATE_CODE_BITS+:TAG_CODE_BITS]);
  end
  maint_scrub_pass();
  reg_read(REG_ERR_COUNT0 + 12'h4, value);
  if (value != 1) test_error($sformatf("filter double-bit count %0d after scrub, expected 1", value));
  reg_read(REG_ERR_LOG_INFO, value);
  if (value[3:0] != 4'd4 || value[23:13] != 11'(DOUBLE_SET)) begin
    test_error($sformatf("error log %h after the poisoned row", value));
  end
  reg_read(REG_POISON_COUNT, value);
  if (value != 2 || maint_poisoned() != 2) begin
    test_error($sformatf("POISON_COUNT %0d with %0d poisoned ways, expected 2", value,
                         maint_poisoned()));
  end
  reg_read(REG_OCC_SF0, value);
  if (value != entries_before) test_error("poisoned ways left the entry count");

  // Drop the lost lines from the caches, then clear the poisoned ways
  ca_evict(1, addr_of(poison_lines[0], 0));
  ca_evict(2, addr_of(poison_lines[1], 0));
  wait_idle(20000);
  reg_write(REG_POISON_CLEAR, 32'h1);
  reg_read(REG_STATUS, value);
  if (!value[3]) test_error("POISON_CLEAR_BUSY clear right after the start");
  repeat (SF_SETS * 8) @(posedge clk);
  reg_read(REG_STATUS, value);
  if (value[3]) test_error("poisoned-way clear still busy");
  reg_read(REG_IRQ_STATUS, value);
  if (!value[7]) test_error("IRQ_STATUS.POISON_CLEAR_DONE not set");
  reg_read(REG_POISON_COUNT, value);
  if (value != 0 || maint_poisoned() != 0) begin
    test_error($sformatf("POISON_COUNT %0d with %0d poisoned ways after the clear", value,
                         maint_poisoned()));
  end
  maint_check_counts("after the clear", '1, '0, in_range);
  reg_read(REG_OCC_SF0, value);
  if (value != entries_before - 2) begin
    test_error($sformatf("OCC_SF0 %0d after the clear, expected %0d", value, entries_before - 2));
  end
  review_finish(20000);
endtask

// ---------------------------------------------------------------------------
// Scrub under saturating traffic

localparam int unsigned WAIT_SETS = 48;
localparam int unsigned WAIT_COUNT = 63;
localparam int unsigned WAIT_VISIT_SLACK = 16;
localparam int unsigned WAIT_CA_FIRST_SET = 1024;
localparam int unsigned WAIT_IO_FIRST_SET = 1600;
localparam int unsigned WAIT_READ_FIRST_SET = 1700;
localparam int unsigned WAIT_CA_THREADS = 8;
localparam int unsigned WAIT_IO_THREADS = 6;
localparam int unsigned WAIT_IO_READERS = 2;
localparam int unsigned WAIT_EVICT_DELAY = 16;
localparam int unsigned WAIT_WARMUP_CYCLES = 3000;
localparam int unsigned WAIT_RATE_CYCLES = 2000;

// Traffic settings, which plusargs can change
int unsigned wait_ca_threads;
int unsigned wait_io_threads;
int unsigned wait_io_readers;
int unsigned wait_evict_delay;

// Traffic state and counts
logic wait_stop;
int unsigned wait_pairs;
int unsigned wait_writes;
int unsigned wait_reads;
int unsigned wait_picks;
int unsigned wait_lookups;
int unsigned wait_chained;
int unsigned wait_refused;
int unsigned wait_empty_slots;

// Scrub operations seen at the walker
logic wait_probe_on;
int unsigned wait_refused_cycles;
int wait_take_set[$];
int unsigned wait_take_count[$];
longint unsigned wait_take_cycle[$];

initial begin
  wait_stop = 1'b0;
  wait_probe_on = 1'b0;
  wait_picks = 0;
  wait_lookups = 0;
  wait_chained = 0;
  wait_refused = 0;
  wait_empty_slots = 0;
end

// Count requests leaving the buffers, the pipeline slots and what took them, and record each scrub operation
always @(posedge clk) begin
  if (rst_n) begin
    if (crd_valid && crd_agent < NUM_AGENTS) wait_picks++;
    if (u_dut.u_sf.look_take) wait_lookups++;
    if (!u_dut.u_sf.hp1_valid) wait_empty_slots++;
    if (u_dut.u_trk.admitted && u_dut.u_trk.chained) wait_chained++;
    if (u_dut.u_trk.refused) wait_refused++;
    if (wait_probe_on) begin
      // Count a refusal where the walker holds back waiting requests
      if (u_dut.u_sf.u_walk.op_urgent && !u_dut.u_sf.init_active && u_dut.u_sf.fmp.ready &&
          (u_dut.req_bus.valid || u_dut.u_trk.ready_valid))
        wait_refused_cycles++;
      if (u_dut.u_sf.u_walk.op_take && u_dut.u_sf.u_walk.op_kind == shn_sf_pkg::MAINT_SCRUB) begin
        wait_take_set.push_back(int'(u_dut.u_sf.u_walk.op_set));
        wait_take_count.push_back(int'(u_dut.u_sf.u_walk.wait_cycles));
        wait_take_cycle.push_back(cycle);
      end
    end
  end
end

// Line of one reader thread, held by an owner that never requests it
function automatic int wait_owner(input int reader, input int unsigned thread);
  return (reader + 1 + int'(thread)) % NUM_CA;
endfunction

function automatic logic [LINE_W-1:0] wait_ca_line(input int reader, input int unsigned thread);
  return line_in_set(WAIT_CA_FIRST_SET + reader * wait_ca_threads + thread, 0);
endfunction

function automatic logic [LINE_W-1:0] wait_io_line(input int io, input int unsigned thread);
  return line_in_set(WAIT_IO_FIRST_SET + io * wait_io_threads + thread, 0);
endfunction

function automatic logic [LINE_W-1:0] wait_read_line(input int io, input int unsigned thread);
  return line_in_set(WAIT_READ_FIRST_SET + io * wait_io_readers + thread, 0);
endfunction

// Read the thread's own line, which its owner forwards, then evict it
// The evict waits until the read's acknowledgment has surely ended its tracker, or it would be chained.
task automatic wait_ca_worker(input int reader, input int unsigned thread);
  logic [LINE_BITS-1:0] data;
  while (!wait_stop) begin
    ca_read(reader, addr_of(wait_ca_line(reader, thread), 0), data);
    repeat (wait_evict_delay) @(posedge clk);
    ca_evict(reader, addr_of(wait_ca_line(reader, thread), 0));
    wait_pairs++;
  end
endtask

// Write the thread's own line, which no CA holds, on a stream of its own
task automatic wait_io_worker(input int io, input int unsigned thread);
  int unsigned count;
  count = 0;
  while (!wait_stop) begin
    io_write(NUM_CA + io, addr_of(wait_io_line(io, thread), 0), {16'h3c0b, 8'(io), 8'(thread), 32'(count)}, '1,
             int'(io * wait_io_threads + thread) % NUM_STREAMS, 1'b0);
    wait_writes++;
    count++;
  end
endtask

// Read the thread's own line once, which no CA holds, from memory
task automatic wait_io_reader(input int io, input int unsigned thread);
  logic [LINE_BITS-1:0] data;
  while (!wait_stop) begin
    io_read(NUM_CA + io, addr_of(wait_read_line(io, thread), 0), data);
    wait_reads++;
  end
endtask

// Every thread has lines of its own, so that no request is chained behind another on its line, because a chained
// request leaves its pipeline slot empty. The CA threads read lines that another CA owns and evict them again, and
// the IO threads write or read once lines that no CA holds. Reads and evicts alone would need one RSP_IN flit per
// lookup, and writes three RSP_OUT flits, so the mix keeps every channel below its rate.
task automatic wait_traffic_start();
  fork_helper_enter("wait_traffic_start");
  if (!$value$plusargs("wait_ca_threads=%d", wait_ca_threads)) wait_ca_threads = WAIT_CA_THREADS;
  if (!$value$plusargs("wait_io_threads=%d", wait_io_threads)) wait_io_threads = WAIT_IO_THREADS;
  if (!$value$plusargs("wait_io_readers=%d", wait_io_readers)) wait_io_readers = WAIT_IO_READERS;
  if (!$value$plusargs("wait_evict_delay=%d", wait_evict_delay)) wait_evict_delay = WAIT_EVICT_DELAY;
  $display("INFO maint_wait_full: %0d threads a CA, %0d writers and %0d readers an IO agent, evicts %0d cycles late",
           wait_ca_threads, wait_io_threads, wait_io_readers, wait_evict_delay);
  fair_deep_agents();
  for (int owner = 0; owner < NUM_CA; owner++) begin
    fork
      automatic int writer = owner;
      for (int reader = 0; reader < NUM_CA; reader++) begin
        for (int unsigned thread = 0; thread < wait_ca_threads; thread++) begin
          if (wait_owner(reader, thread) == writer) begin
            ca_write(writer, addr_of(wait_ca_line(reader, thread), 0), {16'h3c0a, 8'(writer), 8'(reader), 32'(thread)});
          end
        end
      end
    join_none
  end
  wait fork;
  wait_stop   = 1'b0;
  wait_pairs  = 0;
  wait_writes = 0;
  wait_reads  = 0;
  for (int reader = 0; reader < NUM_CA; reader++) begin
    for (int unsigned thread = 0; thread < wait_ca_threads; thread++) begin
      fork
        automatic int worker = reader;
        automatic int unsigned lane = thread;
        wait_ca_worker(worker, lane);
      join_none
    end
  end
  for (int io = 0; io < NUM_IO; io++) begin
    for (int unsigned thread = 0; thread < wait_io_threads; thread++) begin
      fork
        automatic int writer = io;
        automatic int unsigned lane = thread;
        wait_io_worker(writer, lane);
      join_none
    end
    for (int unsigned thread = 0; thread < wait_io_readers; thread++) begin
      fork
        automatic int reader = io;
        automatic int unsigned lane = thread;
        wait_io_reader(reader, lane);
      join_none
    end
  end
  fork_helper_leave("wait_traffic_start");
endtask

// Report the load of a window
function automatic void wait_report(input string when, input longint unsigned cycles, input int unsigned picks,
                                    input int unsigned lookups, input int unsigned empty, input int unsigned chained,
                                    input int unsigned refused);
  $display("INFO maint_wait_full: %s, %0.3f requests a cycle left the buffers, lookups took %0.3f of the slots",
           when, real'(picks) / real'(cycles), real'(lookups) / real'(cycles));
  $display("INFO maint_wait_full: %s, %0d slots empty, %0d requests chained and %0d retried in %0d cycles", when,
           empty, chained, refused, cycles);
endfunction

// Scrub sets with single-bit errors while the traffic leaves the walker no free slot, so that each operation
// waits out its count, takes the slot that the pipeline then keeps free, and the walk goes on to the next set
task automatic test_maint_wait_full();
  logic [APB_DATA_W-1:0] value;
  logic [APB_DATA_W-1:0] start_count;
  longint unsigned started;
  longint unsigned finished;
  int unsigned picks_start;
  int unsigned lookups_start;
  int unsigned empty_start;
  int unsigned chained_start;
  int unsigned refused_start;
  int unsigned bound;
  real rate_before;
  real rate_during;
  review_settle();
  clear_error_state();
  wait_traffic_start();
  repeat (WAIT_WARMUP_CYCLES) @(posedge clk);

  // Put a single-bit error into a tag word of each of the first sets, which no request reads
  for (int set = 0; set < WAIT_SETS; set++) sf_flip_word(set, 0, 1'b1, '{4});
  reg_read(REG_ERR_COUNT0, start_count);

  // Measure the load before the scrub
  started = cycle;
  picks_start = wait_picks;
  lookups_start = wait_lookups;
  empty_start = wait_empty_slots;
  chained_start = wait_chained;
  refused_start = wait_refused;
  repeat (WAIT_RATE_CYCLES) @(posedge clk);
  rate_before = real'(wait_picks - picks_start) / real'(cycle - started);
  wait_report("before the scrub", cycle - started, wait_picks - picks_start, wait_lookups - lookups_start,
              wait_empty_slots - empty_start, wait_chained - chained_start, wait_refused - refused_start);

  // Scrub back to back until every error is corrected
  wait_refused_cycles = 0;
  wait_take_set.delete();
  wait_take_count.delete();
  wait_take_cycle.delete();
  wait_probe_on = 1'b1;
  started = cycle;
  picks_start = wait_picks;
  lookups_start = wait_lookups;
  empty_start = wait_empty_slots;
  chained_start = wait_chained;
  refused_start = wait_refused;
  bound = WAIT_SETS * (WAIT_COUNT + 1 + WAIT_VISIT_SLACK);
  reg_write(REG_SCRUB_CTRL, 32'h0000_0001);
  do begin
    repeat (8) @(posedge clk);
    reg_read(REG_ERR_COUNT0, value);
  end while (value - start_count < WAIT_SETS && cycle - started < 2 * bound);
  finished = cycle;
  rate_during = real'(wait_picks - picks_start) / real'(finished - started);
  reg_write(REG_SCRUB_CTRL, 32'h0100_0000);
  wait_probe_on = 1'b0;
  wait_report("during the scrub", finished - started, wait_picks - picks_start, wait_lookups - lookups_start,
              wait_empty_slots - empty_start, wait_chained - chained_start, wait_refused - refused_start);
  $display("INFO maint_wait_full: %0d rows corrected in %0d cycles, %0.1f cycles a set", value - start_count,
           finished - started, real'(finished - started) / real'(WAIT_SETS));
  $display("INFO maint_wait_full: %0d scrub operations, %0d cycles in which the walker alone refused waiting requests",
           wait_take_set.size(), wait_refused_cycles);

  // Every error was corrected within the bound of one wait and one pass a set
  if (value - start_count != WAIT_SETS) begin
    test_error($sformatf("scrub corrected %0d of %0d rows in %0d cycles under traffic", value - start_count, WAIT_SETS,
                         finished - started));
  end else if (finished - started > bound) begin
    test_error($sformatf("scrub took %0d cycles for %0d sets, bound %0d", finished - started, WAIT_SETS, bound));
  end
  if (finished - started < WAIT_SETS * (WAIT_COUNT + 1)) begin
    test_error($sformatf("scrub took only %0d cycles for %0d sets, so it found free slots", finished - started,
                         WAIT_SETS));
  end
  for (int set = 0; set < WAIT_SETS; set++) expect_row_clean(set, "maint_wait_full");

  // Each operation on a set with an error waited out its count, then took a slot; the walk went on in set order
  if (wait_take_set.size() < WAIT_SETS) begin
    test_error($sformatf("%0d scrub operations seen at the walker, at least %0d expected", wait_take_set.size(),
                         WAIT_SETS));
  end else begin
    for (int index = 0; index < int'(WAIT_SETS); index++) begin
      if (wait_take_set[index] != index) begin
        test_error($sformatf("scrub operation %0d visited set %0d", index, wait_take_set[index]));
      end else if (wait_take_count[index] != WAIT_COUNT) begin
        test_error($sformatf("scrub of set %0d took a slot after %0d cycles of waiting, expected %0d", index,
                             wait_take_count[index], WAIT_COUNT));
      end
      if (index > 0 && wait_take_cycle[index] - wait_take_cycle[index-1] < WAIT_COUNT + 1) begin
        test_error($sformatf("scrub of set %0d came %0d cycles after the previous one", index,
                             wait_take_cycle[index] - wait_take_cycle[index-1]));
      end
    end
  end

  // The pipeline refused requests for one cycle for each operation
  if (wait_refused_cycles > wait_take_set.size()) begin
    test_error($sformatf("the walker alone refused waiting requests in %0d cycles for %0d operations",
                         wait_refused_cycles, wait_take_set.size()));
  end

  // Requests lost at most one slot in 64
  if (rate_during < rate_before * real'(WAIT_COUNT) / real'(WAIT_COUNT + 1) - 0.02)
    test_error($sformatf("requests left at %0.3f a cycle during the scrub, %0.3f before", rate_during, rate_before));

  // The first correction is logged from the filter rows
  reg_read(REG_ERR_LOG_INFO, value);
  if (!value[31] || value[3:0] != 4'(ERR_CODE_SF_SBE) || value[26:24] != 3'd3 || value[23:13] != 11'd0) begin
    test_error($sformatf("error log %h after the scrub, expected code %0d from source 3 in set 0", value,
                         ERR_CODE_SF_SBE));
  end
  reg_read(REG_IRQ_STATUS, value);
  if (!value[IRQ_SF_SBE_BIT]) test_error($sformatf("IRQ_STATUS %h after the scrub, SF_SBE not set", value));
  wait_stop = 1'b1;
  wait fork;
  $display("INFO maint_wait_full: %0d read and evict pairs, %0d writes, %0d reads once", wait_pairs, wait_writes,
           wait_reads);
  review_finish(20000);
  check_occupancy("maint_wait_full");
endtask
