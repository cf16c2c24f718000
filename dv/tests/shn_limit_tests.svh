// Credit, victim-entry and backpressure tests

localparam int unsigned NO_CREDIT_SET = 1520;
localparam int unsigned NO_CREDIT_AGENT = 3;
localparam logic [TXN_W-1:0] NO_CREDIT_TXN = 8'd210;
localparam int unsigned NO_CREDIT_READS = 8;
localparam int unsigned NO_CREDIT_STABLE_CYCLES = 50;

localparam int unsigned KEPT_A_SET = 1600;
localparam int unsigned KEPT_B_FIRST_SET = 1610;
localparam int unsigned KEPT_B_SETS = 16;
localparam int unsigned KEPT_FIRST_HOLDER = 8;
localparam int unsigned KEPT_FIRST_REQUESTER = 12;
localparam int unsigned KEPT_HOLD_CYCLES = 800;

localparam int unsigned BEAT_FIRST_SET = 1700;
localparam int unsigned BEAT_LINES_PER_CA = 8;
localparam int unsigned BEAT_ROUNDS = 3;
localparam int unsigned BEAT_MIN_HELD_LINES = 64;

localparam int unsigned STAGE_CA_REGION = 9;
localparam int unsigned STAGE_IO_REGION = 10;
localparam int unsigned STAGE_IO_THREADS = 4;
localparam int unsigned STAGE_MIN_BACK_TO_BACK = 1000;
localparam int unsigned STAGE_SLOW_CREDIT_DELAY = 40;

localparam int unsigned STATUS_VIC_FREE_LSB = 16;

// ---------------------------------------------------------------------------
// Port counts

int unsigned dat_in_back_to_back;
int unsigned dat_in_credit_empty;
int unsigned aw_handshakes;
int unsigned w_handshakes;
int unsigned write_beats_in;
logic dat_in_previous;
int unsigned no_credit_sent;
int unsigned no_credit_returned;
int no_credit_held_at_extra;

initial begin
  dat_in_back_to_back = 0;
  dat_in_credit_empty = 0;
  aw_handshakes = 0;
  w_handshakes = 0;
  write_beats_in = 0;
  dat_in_previous = 1'b0;
  no_credit_sent = 0;
  no_credit_returned = 0;
  no_credit_held_at_extra = -1;
end

always @(posedge clk) begin
  if (rst_n) begin
    if (dat_in_valid && dat_in_previous) dat_in_back_to_back++;
    if (u_fabric.dat_in_credits == 0) dat_in_credit_empty++;
    if (axi_awvalid && axi_awready) aw_handshakes++;
    if (axi_wvalid && axi_wready) w_handshakes++;
    if (dat_in_valid && dat_in_flit.kind == DATI_WRITE) write_beats_in++;
  end
  dat_in_previous <= rst_n && dat_in_valid;
end

// Count the agent's requests held by the home, where a credit returned in this cycle is not yet usable
always @(posedge clk) begin
  if (rst_n && req_valid && req_flit.src == AGENT_W'(NO_CREDIT_AGENT)) begin
    if (req_flit.txn == NO_CREDIT_TXN && no_credit_held_at_extra < 0) begin
      no_credit_held_at_extra = int'(no_credit_sent - no_credit_returned);
    end
    no_credit_sent++;
  end
  if (rst_n && crd_valid && crd_agent == AGENT_W'(NO_CREDIT_AGENT)) no_credit_returned++;
end

// ---------------------------------------------------------------------------
// Helpers

// Wait until every victim entry is free
task automatic wait_victims_free(input string what);
  logic [APB_DATA_W-1:0] status;
  int unsigned waited;
  waited = 0;
  do begin
    repeat (20) @(posedge clk);
    waited += 20;
    reg_read(REG_STATUS, status);
  end while (status[STATUS_VIC_FREE_LSB+:VIC_W+1] != (VIC_W + 1)'(NUM_VIC) && waited < 5000);
  if (status[STATUS_VIC_FREE_LSB+:VIC_W+1] != (VIC_W + 1)'(NUM_VIC)) begin
    test_error($sformatf("%s: VIC_FREE %0d after %0d cycles", what, status[STATUS_VIC_FREE_LSB+:VIC_W+1], waited));
  end
endtask

// Cycle of the first victim-snoop answer from a range of CAs, or -1
function automatic longint first_victim_answer(input int first, input int last);
  foreach (review_answers[index]) begin
    if (review_answers[index].flit.src >= AGENT_W'(first) && review_answers[index].flit.src < AGENT_W'(last) &&
        review_answers[index].flit.htid >= HTID_W'(NUM_TRK)) begin
      return longint'(review_answers[index].cycle);
    end
  end
  return -1;
endfunction

// Compare memory with the scoreboard for every listed line that no CA holds
task automatic check_memory_lines(input logic [LINE_W-1:0] lines[$], input string what);
  int unsigned compared;
  int unsigned wrong;
  compared = 0;
  wrong = 0;
  foreach (lines[index]) begin
    logic held;
    held = 1'b0;
    for (int agent = 0; agent < NUM_CA; agent++) if (ca_state(agent, lines[index]) != 3'd0) held = 1'b1;
    if (held) continue;
    compared++;
    if (u_mem.read_line(lines[index]) != shn_sb_pkg::sb_expected(lines[index])) begin
      logic [LINE_BITS-1:0] found;
      logic [LINE_BITS-1:0] expected;
      found = u_mem.read_line(lines[index]);
      expected = shn_sb_pkg::sb_expected(lines[index]);
      wrong++;
      if (wrong <= 4) begin
        test_error($sformatf("%s: memory line %h differs from its last write (version %0d, memory %0d versions old)",
                             what, lines[index], shn_sb_pkg::sb_version(lines[index]),
                             shn_sb_pkg::version_age(lines[index], found)));
        for (int word = 0; word < LINE_BYTES / 8; word++) begin
          if (found[word*64+:64] != expected[word*64+:64]) begin
            $display("INFO %s: line %h word %0d memory %h expected %h", what, lines[index], word,
                     found[word*64+:64], expected[word*64+:64]);
          end
        end
      end
    end
  end
  $display("INFO %s: %0d lines compared with memory, %0d wrong", what, compared, wrong);
  if (compared == 0) test_error($sformatf("%s: no line left to compare with memory", what));
  if (wrong > 4) test_error($sformatf("%s: %0d memory lines differ from their last write", what, wrong));
endtask

// ---------------------------------------------------------------------------
// Request credits

// A request sent without a credit is dropped and logged, and no credit comes back for it
task automatic test_err_req_no_credit();
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] status;
  logic [LINE_W-1:0] extra;
  int unsigned previous;
  int unsigned issued;
  int unsigned stable;
  int unsigned waited;
  monitor_on = 1'b1;
  clear_err_logs();
  snapshot_err_counts();
  previous = u_ref.agent_errors;
  extra = line_in_set(NO_CREDIT_SET, NO_CREDIT_READS);
  no_credit_sent = 0;
  no_credit_returned = 0;
  no_credit_held_at_extra = -1;

  // Fill the agent's four buffer entries while initialization holds the pipeline input
  issued = 0;
  stable = 0;
  waited = 0;
  while (stable < NO_CREDIT_STABLE_CYCLES && waited < 1000) begin
    @(posedge clk);
    waited++;
    if (no_credit_sent - no_credit_returned == REQ_CREDITS && no_credit_sent == issued) begin
      stable++;
    end else begin
      stable = 0;
      if (no_credit_sent == issued && issued < NO_CREDIT_READS) begin
        fork
          automatic logic [LINE_W-1:0] line = line_in_set(NO_CREDIT_SET, issued);
          begin
            logic [LINE_BITS-1:0] value;
            ca_read(NO_CREDIT_AGENT, addr_of(line, 0), value);
          end
        join_none
        issued++;
      end
    end
  end
  $display("INFO err_req_no_credit: %0d reads sent, %0d credits back, cycle %0d", no_credit_sent,
           no_credit_returned, cycle);
  if (stable < NO_CREDIT_STABLE_CYCLES) test_error("the agent's four buffer entries never stayed full");

  // Send one more request, lending the fabric model a credit so that it lets the flit through
  u_ref.announced_agent_faults = 1;
  u_fabric.req_credits[NO_CREDIT_AGENT]++;
  send_raw_request(NO_CREDIT_AGENT, REQ_RD_SHARED, NO_CREDIT_TXN, addr_of(extra, 0), 1'b1, 3'd0);
  waited = 0;
  while (no_credit_held_at_extra < 0 && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  reg_read(REG_STATUS, status);
  $display("INFO err_req_no_credit: extra request sent with %0d requests held, STATUS %h", no_credit_held_at_extra,
           status);

  // The check needs the buffer entries still held when the extra flit arrived
  if (no_credit_held_at_extra != REQ_CREDITS) begin
    test_error($sformatf("the extra request arrived with %0d requests held, so it had a credit",
                         no_credit_held_at_extra));
  end

  // The reference model flagged the extra request as sent without a credit
  if (u_ref.announced_agent_faults != 0) test_error("the reference model did not flag the request without a credit");
  u_ref.announced_agent_faults = 0;

  // The reads complete once initialization has ended
  wait fork;
  protocol_case("request without a credit", ERR_CODE_CREDIT, NO_CREDIT_AGENT, 1'b1, extra, 0, previous,
                NO_CREDIT_AGENT, NO_CREDIT_TXN);
  if (no_credit_returned != no_credit_sent - 1) begin
    test_error($sformatf("%0d credits returned for %0d requests, one of them sent without a credit",
                         no_credit_returned, no_credit_sent));
  end

  // The dropped request left nothing behind on its line
  ca_read(NO_CREDIT_AGENT, addr_of(extra, 0), data);
  expect_state(NO_CREDIT_AGENT, extra, 3'd2);
  review_finish(20000);
  check_occupancy("err_req_no_credit");
endtask

// ---------------------------------------------------------------------------
// Victim entries

// Partition B fills the victim buffer while partition A's miss needs a victim
task automatic test_dir_victim_kept_entry();
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] status;
  logic [LINE_W-1:0] a_lines[3];
  int unsigned b_victims;
  int unsigned waited;
  longint unsigned hold_start;
  longint a_victim_at;
  longint first_answer;
  review_settle();

  // A is CAs 0 to 7 on way 0, B is CAs 8 to 15 on way 1
  for (int agent = 8; agent < NUM_CA; agent++) set_partition(agent, 1);
  reg_write(REG_WAY_MASK0, 32'h0001);
  reg_write(REG_WAY_MASK0 + 12'h4, 32'h0002);

  // A takes a victim entry and releases it again
  for (int index = 0; index < 3; index++) a_lines[index] = line_in_set(KEPT_A_SET, index);
  ca_read(1, addr_of(a_lines[0], 0), data);
  repeat (50) @(posedge clk);
  ca_read(2, addr_of(a_lines[1], 0), data);
  wait_victims_free("dir_victim_kept_entry, A's first victim");
  if (count_victim_snoops(a_lines[0], 1) == 0) test_error("A's second line made no victim of its first");
  expect_state(1, a_lines[0], 3'd0);

  // B's holders take way 1 of sixteen sets
  for (int index = 0; index < KEPT_B_SETS; index++) begin
    fork
      automatic int holder = KEPT_FIRST_HOLDER + index / 4;
      automatic logic [LINE_W-1:0] line = line_in_set(KEPT_B_FIRST_SET + index, 0);
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(holder, addr_of(line, 0), value);
      end
    join_none
  end
  wait fork;
  repeat (50) @(posedge clk);

  // Hold back the holders' answers so that B's victims stay open
  clear_review_logs();
  hold_start = u_fabric.cycle;
  for (int holder = KEPT_FIRST_HOLDER; holder < KEPT_FIRST_REQUESTER; holder++) begin
    u_fabric.rsp_in_last[holder] = hold_start + KEPT_HOLD_CYCLES;
    u_fabric.dat_in_last[holder] = hold_start + KEPT_HOLD_CYCLES;
  end

  // B misses in every one of those sets, needing more victims than the buffer has
  for (int index = 0; index < KEPT_B_SETS; index++) begin
    fork
      automatic int requester = KEPT_FIRST_REQUESTER + index / 4;
      automatic logic [LINE_W-1:0] line = line_in_set(KEPT_B_FIRST_SET + index, 1);
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(requester, addr_of(line, 0), value);
      end
    join_none
  end
  repeat (200) @(posedge clk);
  b_victims = 0;
  for (int index = 0; index < KEPT_B_SETS; index++) begin
    if (count_victim_snoops(line_in_set(KEPT_B_FIRST_SET + index, 0), -1) != 0) b_victims++;
  end
  reg_read(REG_STATUS, status);
  $display("INFO dir_victim_kept_entry: B holds %0d victims, VIC_FREE %0d, cycle %0d", b_victims,
           status[STATUS_VIC_FREE_LSB+:VIC_W+1], cycle);

  // Stimulus checks: B filled what it may take and no B victim has ended yet
  if (b_victims < NUM_VIC - NUM_PARTS) test_error($sformatf("B made only %0d victims", b_victims));
  if (first_victim_answer(KEPT_FIRST_HOLDER, KEPT_FIRST_REQUESTER) >= 0) begin
    test_error("a holder answered before A's miss was sent");
  end

  // One entry stays kept for each of the three partitions that hold no victim
  if (status[STATUS_VIC_FREE_LSB+:VIC_W+1] != (VIC_W + 1)'(NUM_PARTS - 1)) begin
    test_error($sformatf("VIC_FREE %0d with B's misses waiting, expected %0d kept for the other partitions",
                         status[STATUS_VIC_FREE_LSB+:VIC_W+1], NUM_PARTS - 1));
  end

  // A's next miss takes the entry kept for A while B's victims wait for their answers
  fork
    begin
      logic [LINE_BITS-1:0] value;
      ca_read(3, addr_of(a_lines[2], 0), value);
    end
  join_none
  a_victim_at = -1;
  waited = 0;
  while (a_victim_at < 0 && waited < 2 * KEPT_HOLD_CYCLES) begin
    @(posedge clk);
    waited++;
    a_victim_at = first_victim_cycle(a_lines[1]);
  end
  first_answer = first_victim_answer(KEPT_FIRST_HOLDER, KEPT_FIRST_REQUESTER);
  $display("INFO dir_victim_kept_entry: A's victim snoop at cycle %0d, first answer to a B victim at %0d",
           a_victim_at, first_answer);
  if (a_victim_at < 0) begin
    test_error("A's miss made no victim");
  end else if (first_answer >= 0 && first_answer < a_victim_at) begin
    test_error($sformatf("A's victim waited for a B victim to end (snoop at %0d, B answer at %0d)", a_victim_at,
                         first_answer));
  end
  wait fork;

  // Every miss got its line, and every victim ended
  expect_state(2, a_lines[1], 3'd0);
  expect_state(3, a_lines[2], 3'd2);
  for (int index = 0; index < KEPT_B_SETS; index++) begin
    expect_state(KEPT_FIRST_HOLDER + index / 4, line_in_set(KEPT_B_FIRST_SET + index, 0), 3'd0);
    expect_state(KEPT_FIRST_REQUESTER + index / 4, line_in_set(KEPT_B_FIRST_SET + index, 1), 3'd2);
  end
  wait_victims_free("dir_victim_kept_entry, end");
  review_finish(20000);
  check_occupancy("dir_victim_kept_entry");
endtask

// ---------------------------------------------------------------------------
// Memory write backpressure

// Many write-backs queue their beats while the memory holds WREADY low
task automatic test_dir_write_beat_stall();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] lines[$];
  int unsigned hold_cycles;
  int unsigned queued;
  int unsigned moved;
  int unsigned arrived;
  review_settle();
  for (int round = 0; round < BEAT_ROUNDS; round++) begin
    hold_cycles = 200 + 200 * round;

    // Every CA makes eight lines dirty
    for (int agent = 0; agent < NUM_CA; agent++) begin
      fork
        automatic int writer = agent;
        automatic int unsigned turn = round;
        for (int index = 0; index < BEAT_LINES_PER_CA; index++) begin
          logic [LINE_W-1:0] line;
          line = line_in_set(BEAT_FIRST_SET + writer * BEAT_LINES_PER_CA + index, turn);
          ca_write(writer, addr_of(line, index % 8), {8'hbe, 8'(turn), 8'(writer), 8'(index), 32'h5ea1});
        end
      join_none
    end
    wait fork;
    for (int agent = 0; agent < NUM_CA; agent++) begin
      for (int index = 0; index < BEAT_LINES_PER_CA; index++) begin
        lines.push_back(line_in_set(BEAT_FIRST_SET + agent * BEAT_LINES_PER_CA + index, round));
      end
    end

    // Hold W while every line is written back
    u_mem.hold_write_data = 1'b1;
    queued = aw_handshakes;
    moved = w_handshakes;
    arrived = write_beats_in;
    for (int agent = 0; agent < NUM_CA; agent++) begin
      fork
        automatic int writer = agent;
        automatic int unsigned turn = round;
        for (int index = 0; index < BEAT_LINES_PER_CA; index++) begin
          ca_evict(writer, addr_of(line_in_set(BEAT_FIRST_SET + writer * BEAT_LINES_PER_CA + index, turn), 0));
        end
      join_none
    end
    repeat (hold_cycles) @(posedge clk);
    queued = aw_handshakes - queued;
    moved = w_handshakes - moved;
    arrived = (write_beats_in - arrived) / BEATS_PER_LINE;
    $display("INFO dir_write_beat_stall: round %0d, W held for %0d cycles, %0d lines written back, %0d writes addressed",
             round, hold_cycles, arrived, queued);
    u_mem.hold_write_data = 1'b0;
    wait fork;

    // Stimulus checks: lines waited behind the held W channel and no beat moved
    if (arrived < BEAT_MIN_HELD_LINES) test_error($sformatf("only %0d lines written back while W was held", arrived));
    if (moved != 0) test_error($sformatf("%0d W beats moved while WREADY was held low", moved));
    wait_idle(20000);
  end

  // Memory holds every written-back line, and reading them back matches the scoreboard
  check_memory_lines(lines, "dir_write_beat_stall");
  for (int agent = 0; agent < NUM_CA; agent++) begin
    fork
      automatic int reader = agent;
      for (int index = 0; index < BEAT_LINES_PER_CA; index++) begin
        logic [LINE_BITS-1:0] value;
        ca_read(reader, addr_of(lines[(reader * BEAT_LINES_PER_CA + index + 5) % lines.size()], 0), value);
      end
    join_none
  end
  wait fork;
  review_finish(20000);
  check_occupancy("dir_write_beat_stall");
endtask

// ---------------------------------------------------------------------------
// Inbound data under load

logic [LINE_W-1:0] stage_lines[$];
logic [LINE_W-1:0] stage_targets[NUM_IO][$];

// Write fresh lines; the small cache writes the older ones back
task automatic stage_ca_worker(input int agent, input int unsigned thread);
  int unsigned count;
  count = 0;
  while (!stream_stop) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] value;
    line = LINE_W'({8'(STAGE_CA_REGION), 8'(agent), 4'(thread), 18'(count)});
    if (count % 4 == 3) begin
      ca_read(agent, addr_of(line, 0), value);
    end else begin
      ca_write(agent, addr_of(line, count % 8), {8'(agent), 8'(thread), 16'(count), 32'hda7a_0000});
      stage_lines.push_back(line);
      stage_targets[agent%NUM_IO].push_back(line);
    end
    count++;
  end
endtask

// Full writes of fresh lines, reads once, and partial writes over lines the CAs made dirty.
// Each IO agent writes over its own share of those lines, because the scoreboard orders an I/O write
// when RSPO_ORDER_ACK reaches the agent and the fabric may deliver two agents' acknowledgments in
// either order.
task automatic stage_io_worker(input int agent, input int unsigned thread);
  int unsigned count;
  int unsigned stream;
  count = 0;
  stream = (agent - NUM_CA) * STAGE_IO_THREADS + thread;
  while (!stream_stop) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] value;
    line = LINE_W'({8'(STAGE_IO_REGION), 8'(agent), 4'(thread), 18'(count)});
    case (count % 3)
      0: begin
        io_write(agent, addr_of(line, 0), {8'(agent), 8'(thread), 16'(count), 32'h10f0_0000}, '1, stream, 1'b0);
        stage_lines.push_back(line);
      end
      1: io_read(agent, addr_of(line, 0), value);
      default: begin
        if (stage_targets[agent-NUM_CA].size() > 16) begin
          line = stage_targets[agent-NUM_CA][stage_targets[agent-NUM_CA].size()-1-$urandom_range(15, 0)];
          io_write(agent, addr_of(line, 0), {8'(agent), 8'(thread), 16'(count), 32'h9a27_0000},
                   64'h0000_0000_0000_00ff << (8 * (count % 8)), stream, 1'b1);
        end
      end
    endcase
    count++;
  end
endtask

// DAT_IN beats arrive back to back while memory reads, memory writes and DAT_OUT share the data buffer
task automatic test_dir_dat_in_stall();
  int unsigned run_cycles;
  int unsigned ca_threads;
  int unsigned hold_w_cycles;
  int unsigned slow_credit_cycles;
  int unsigned normal_credit_delay;
  longint unsigned next_report;
  longint unsigned start_at;
  longint unsigned stop_at;
  if (!$value$plusargs("stage_cycles=%d", run_cycles)) run_cycles = 20000;
  if (!$value$plusargs("stage_threads=%d", ca_threads)) ca_threads = 4;

  // Cycles of every thousand in which W is held, and in which outbound credits come back late
  if (!$value$plusargs("stage_hold_w=%d", hold_w_cycles)) hold_w_cycles = 0;
  if (!$value$plusargs("stage_slow_credit=%d", slow_credit_cycles)) slow_credit_cycles = 0;
  normal_credit_delay = u_fabric.credit_delay_max;
  review_settle();
  fair_deep_agents();
  stage_lines.delete();
  foreach (stage_targets[io]) stage_targets[io].delete();
  stream_stop = 1'b0;
  dat_in_back_to_back = 0;
  dat_in_credit_empty = 0;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    for (int thread = 0; thread < ca_threads; thread++) begin
      fork
        automatic int worker = agent;
        automatic int unsigned lane = thread;
        stage_ca_worker(worker, lane);
      join_none
    end
  end
  for (int agent = NUM_CA; agent < NUM_AGENTS; agent++) begin
    for (int thread = 0; thread < STAGE_IO_THREADS; thread++) begin
      fork
        automatic int worker = agent;
        automatic int unsigned lane = thread;
        stage_io_worker(worker, lane);
      join_none
    end
  end

  // Report progress until the run ends
  start_at = cycle;
  stop_at = cycle + run_cycles;
  next_report = cycle + 5000;
  while (cycle < stop_at) begin
    @(posedge clk);
    u_mem.hold_write_data = (cycle - start_at) % 1000 < hold_w_cycles;
    u_fabric.credit_delay_max = (cycle - start_at) % 1000 < slow_credit_cycles ? STAGE_SLOW_CREDIT_DELAY :
        normal_credit_delay;
    if (cycle >= next_report) begin
      $display("INFO dir_dat_in_stall: cycle %0d, %0d lines written, %0d back-to-back DAT_IN beats, %0d cycles with no DAT_IN credit",
               cycle, stage_lines.size(), dat_in_back_to_back, dat_in_credit_empty);
      next_report += 5000;
    end
  end
  u_mem.hold_write_data = 1'b0;
  u_fabric.credit_delay_max = normal_credit_delay;
  stream_stop = 1'b1;
  wait fork;
  $display("INFO dir_dat_in_stall: %0d lines written, %0d back-to-back DAT_IN beats, %0d cycles with no DAT_IN credit",
           stage_lines.size(), dat_in_back_to_back, dat_in_credit_empty);
  if (dat_in_back_to_back < STAGE_MIN_BACK_TO_BACK) begin
    test_error($sformatf("only %0d back-to-back DAT_IN beats", dat_in_back_to_back));
  end
  review_finish(20000);
  check_memory_lines(stage_lines, "dir_dat_in_stall");
  check_occupancy("dir_dat_in_stall");
endtask
