// Pool exhaustion, class weight, retry count and maintenance wait tests

localparam int unsigned POOL_GROUPS = 4;
localparam int unsigned POOL_GROUP_LINES = 360;
localparam int unsigned POOL_ENTRIES = 320;
localparam int unsigned POOL_CA_THREADS = 4;
localparam int unsigned POOL_EPISODES = 3;
localparam int unsigned POOL_LOW_MARK = 768;
localparam int unsigned POOL_SAMPLE_CYCLES = 16;
localparam int unsigned POOL_CYCLE_LIMIT = 400000;
localparam int unsigned POOL_IO_THREADS = 4;

localparam int unsigned SLOT_LINE_FIRST_SET = 1024;
localparam int unsigned SLOT_OWNED_LINES = 2;
localparam int unsigned SLOT_THREADS = 6;
localparam int unsigned SLOT_WARMUP_CYCLES = 3000;

localparam int unsigned WEIGHT_WINDOW_CYCLES = 6000;
localparam real WEIGHT_SHARE_TOLERANCE = 0.05;
localparam int unsigned INGRESS_AGING_LIMIT = 64;
localparam int unsigned INGRESS_AGED_PICKS = NUM_AGENTS + 4;
localparam int unsigned GRANT_AGING_LIMIT = 4;
localparam int unsigned GRANT_AGED_SLACK = 5;
localparam int unsigned GRANT_MIN_EVENTS = 400;
localparam int unsigned GRANT_TRIGGER_RESERVE = 108;
localparam int unsigned GRANT_TRIGGER_CYCLES = 5000;

localparam int unsigned COUNT_RAW_AGENT = 15;
localparam int unsigned COUNT_HOLDERS = 14;
localparam int unsigned COUNT_HOLD_THREADS = 10;
localparam int unsigned COUNT_PENDING_MAX = 255;
localparam int unsigned COUNT_FIRST_SET = 400;
localparam int unsigned COUNT_HOLD_CYCLES = 12000;

localparam int unsigned ZERO_AGENT = 15;
localparam int unsigned ZERO_HOLDERS = 14;
localparam int unsigned ZERO_HOLD_THREADS = 10;
localparam int unsigned ZERO_HOLD_CYCLES = 10000;
localparam int unsigned ZERO_FIRST_SET = 600;
localparam int unsigned ZERO_REFUSED_CYCLES = 500;
localparam int unsigned ZERO_LIMIT = 0;

// Longest wait for a grant once a tracker can be reserved for the agent, 20 x (AGING_LIMIT + 4) + 32 cycles
localparam int unsigned ZERO_GRANT_BOUND = NUM_AGENTS * (ZERO_LIMIT + 4) + 32;

localparam int unsigned SCRUB_SETS = 48;
localparam int unsigned SCRUB_WAIT_COUNT = 63;
localparam int unsigned SCRUB_VISIT_SLACK = 16;
localparam int unsigned SCRUB_VISIT_LEAST = 48;

// ---------------------------------------------------------------------------
// Port counters shared by the tests of this file

int unsigned press_req_of[NUM_AGENTS];
int unsigned press_crd_of[NUM_AGENTS];
longint unsigned press_arrivals[NUM_AGENTS][$];
int unsigned press_picks;
int unsigned press_grants[NUM_QOS];
int unsigned press_retries[NUM_QOS];

initial begin
  press_picks = 0;
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    press_req_of[agent] = 0;
    press_crd_of[agent] = 0;
  end
  foreach (press_grants[qos]) begin
    press_grants[qos]  = 0;
    press_retries[qos] = 0;
  end
end

// Ingress pick records: the class picked and whether both classes waited in the request buffers
logic ingress_on;
int unsigned ingress_class_picks[NUM_QOS];
int unsigned ingress_both_picks;
int unsigned ingress_aged_requests;
int unsigned ingress_worst_aged_picks;
int unsigned ingress_worst_wait[NUM_QOS];
int unsigned ingress_limit;
longint unsigned ingress_aged_pick[NUM_AGENTS][$];

// Grant records while both classes have retries pending
logic grant_on;
int unsigned grant_class_events[NUM_QOS];
int unsigned grant_both_events;
int unsigned grant_run_other;
int unsigned grant_worst_run;
logic grant_run_valid;

initial begin
  ingress_on = 1'b0;
  grant_on = 1'b0;
  ingress_limit = 0;
end

function automatic void ingress_clear();
  foreach (ingress_class_picks[qos]) ingress_class_picks[qos] = 0;
  foreach (ingress_worst_wait[qos]) ingress_worst_wait[qos] = 0;
  ingress_both_picks = 0;
  ingress_aged_requests = 0;
  ingress_worst_aged_picks = 0;
endfunction

function automatic void grant_clear();
  foreach (grant_class_events[qos]) grant_class_events[qos] = 0;
  grant_both_events = 0;
  grant_run_other   = 0;
  grant_worst_run   = 0;
  grant_run_valid   = 1'b0;
endfunction

// Class of a CA at the reset class selection
function automatic int class_of(input int agent);
  return agent % 2;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      press_req_of[agent] = 0;
      press_crd_of[agent] = 0;
      press_arrivals[agent].delete();
      ingress_aged_pick[agent].delete();
    end
  end else begin
    int waiting[NUM_QOS];
    int pending[NUM_QOS];

    // Requests waiting in the buffers per class, before this cycle's arrivals and picks
    foreach (waiting[qos]) waiting[qos] = 0;
    for (int agent = 0; agent < NUM_CA; agent++) begin
      waiting[class_of(agent)] += int'(press_req_of[agent]) - int'(press_crd_of[agent]);
    end
    foreach (pending[qos]) pending[qos] = int'(press_retries[qos]) - int'(press_grants[qos]);

    // A request leaves its buffer with its credit, in arrival order within the agent
    if (crd_valid && crd_agent < NUM_AGENTS) begin
      press_picks++;
      press_crd_of[crd_agent]++;
      if (press_arrivals[crd_agent].size() != 0) begin
        longint unsigned arrival;
        arrival = press_arrivals[crd_agent].pop_front();
        if (ingress_on && crd_agent < NUM_CA) begin
          int qos;
          qos = class_of(int'(crd_agent));
          if (waiting[0] > 0 && waiting[1] > 0) begin
            ingress_both_picks++;
            ingress_class_picks[qos]++;
          end
          if (int'(cycle - arrival) > int'(ingress_worst_wait[qos])) ingress_worst_wait[qos] = int'(cycle - arrival);
        end
      end
      if (ingress_aged_pick[crd_agent].size() != 0) begin
        longint unsigned aged_at;
        aged_at = ingress_aged_pick[crd_agent].pop_front();
        if (ingress_on && aged_at != 0) begin
          ingress_aged_requests++;
          if (int'(press_picks - aged_at) > int'(ingress_worst_aged_picks))
            ingress_worst_aged_picks = int'(press_picks - aged_at);
        end
      end
    end

    // Note the pick count at which the oldest request of each agent is past the aging limit; a younger one
    // cannot leave before it
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      if (press_arrivals[agent].size() != 0 && ingress_aged_pick[agent][0] == 0 && ingress_limit != 0 &&
          cycle - press_arrivals[agent][0] > longint'(ingress_limit)) begin
        ingress_aged_pick[agent][0] = press_picks;
      end
    end
    if (req_valid && req_flit.src < NUM_AGENTS) begin
      press_req_of[req_flit.src]++;
      press_arrivals[req_flit.src].push_back(cycle);
      ingress_aged_pick[req_flit.src].push_back(0);
    end

    // Retries and grants per class; a grant is judged by what was pending before it
    if (rsp_out_valid && rsp_out_flit.opcode == RSPO_RETRY) press_retries[rsp_out_flit.qos]++;
    if (rsp_out_valid && rsp_out_flit.opcode == RSPO_CREDIT_GRANT) begin
      press_grants[rsp_out_flit.qos]++;
      if (grant_on && pending[0] > 0 && pending[1] > 0) begin
        grant_both_events++;
        grant_class_events[rsp_out_flit.qos]++;
      end

      // Class 0 grants in a row while class 1 has retries pending
      if (grant_on && rsp_out_flit.qos == 1'b1) begin
        if (grant_run_valid && grant_run_other > grant_worst_run) grant_worst_run = grant_run_other;
        grant_run_other = 0;
        grant_run_valid = 1'b1;
      end else if (grant_on && pending[1] > 0) begin
        grant_run_other++;
      end else begin
        grant_run_valid = 1'b0;
        grant_run_other = 0;
      end
    end
  end
end

// ---------------------------------------------------------------------------
// Full-map pool runs empty in mid-traffic

logic [LINE_W-1:0] pool_lines[POOL_GROUPS][$];
logic pool_drain;
logic pool_stop;
int unsigned pool_done;
int unsigned pool_broadcast_snoops;
int unsigned pool_writes;

initial begin
  pool_drain = 1'b0;
  pool_stop = 1'b0;
  pool_done = 0;
  pool_broadcast_snoops = 0;
  pool_writes = 0;
end

// Group of a pool line, or -1
function automatic int pool_group_of(input logic [LINE_W-1:0] line);
  int unsigned set;
  set = int'(line[SET_W-1:0] ^ SET_W'(1));
  if (line[LINE_W-1:SET_W] != 1 || set >= POOL_GROUPS * POOL_GROUP_LINES) return -1;
  return int'(set / POOL_GROUP_LINES);
endfunction

// An invalidation to a CA outside the line's group can only come from a broadcast entry
always @(posedge clk) begin
  if (rst_n && snp_valid && snp_flit.htid < HTID_W'(NUM_TRK) && snp_flit.opcode inside {SNP_INV, SNP_INV_HOME}) begin
    int group;
    group = pool_group_of(snp_flit.line);
    if (group >= 0 && int'(snp_flit.dst) % POOL_GROUPS != group) pool_broadcast_snoops++;
  end
end

// Lines of group g are shared by CAs g, g + 4, g + 8 and g + 12
task automatic pool_ca_worker(input int agent, input int unsigned thread);
  int group;
  int unsigned count;
  group = agent % POOL_GROUPS;
  count = 0;
  while (!pool_stop) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] data;
    logic ok;
    int unsigned choice;
    line   = pool_lines[group][$urandom_range(POOL_GROUP_LINES-1, 0)];
    choice = $urandom_range(99, 0);
    if (choice < (pool_drain ? 40 : 94)) begin
      agent_run(agent, CMD_READ, addr_of(line, 0), '0, '0, '0, ok, data);
    end else if (choice < (pool_drain ? 80 : 97)) begin
      agent_run(agent, CMD_WRITE, addr_of(line, $urandom_range(7, 0)), {8'(agent), 8'(thread), 48'(count)}, '0, '0, ok,
                data);
      pool_writes++;
    end else begin
      agent_run(agent, CMD_EVICT, addr_of(line, 0), '0, '0, '0, ok, data);
    end
    if (!ok) test_error($sformatf("ca%0d pool command failed", agent));
    count++;
    pool_done++;
  end
endtask

// Each IO agent writes the lines of its own group and reads once from any group
task automatic pool_io_worker(input int io);
  int unsigned count;
  count = 0;
  while (!pool_stop) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] data;
    int unsigned choice;
    choice = $urandom_range(99, 0);
    if (pool_drain && choice < 60) begin
      line = pool_lines[io][$urandom_range(POOL_GROUP_LINES-1, 0)];
      if (choice < 40) io_write(NUM_CA + io, addr_of(line, 0), {16'h9001, 16'(io), 32'(count)}, '1, io, 1'b0);
      else io_write(NUM_CA + io, addr_of(line, 0), {16'h9002, 16'(io), 32'(count)}, 64'h0000_0000_0000_ff00, io, 1'b1);
      pool_writes++;
    end else begin
      line = pool_lines[$urandom_range(POOL_GROUPS-1, 0)][$urandom_range(POOL_GROUP_LINES-1, 0)];
      io_read(NUM_CA + io, addr_of(line, 0), data);
      repeat ($urandom_range(20, 0)) @(posedge clk);
    end
    count++;
    pool_done++;
  end
endtask

// Fill the pool with reads until all 1,024 vectors are in use, then drain it with writes, several times
task automatic test_cc_pool_empty();
  logic [APB_DATA_W-1:0] value;
  int unsigned used;
  int unsigned used_peak;
  int unsigned empty_samples;
  int unsigned episodes;
  int unsigned refills;
  int unsigned samples;
  int unsigned episodes_wanted;
  longint unsigned started;
  int unsigned cycle_limit;
  logic [LINE_W-1:0] settle[$];
  if (!$value$plusargs("pool_episodes=%d", episodes_wanted)) episodes_wanted = POOL_EPISODES;
  if (!$value$plusargs("pool_cycles=%d", cycle_limit)) cycle_limit = POOL_CYCLE_LIMIT;
  review_settle();

  // CAs 8 to 15 go to partition 1, so the pool runs empty before either partition reaches its limit
  for (int agent = NUM_CA / 2; agent < NUM_CA; agent++) set_partition(agent, 1);
  for (int agent = 0; agent < NUM_CA; agent++) begin
    ca_entry_limit[agent] = POOL_ENTRIES;
    ca_slot_limit[agent]  = AGENT_SLOTS;
  end
  for (int group = 0; group < POOL_GROUPS; group++) begin
    pool_lines[group].delete();
    for (int index = 0; index < POOL_GROUP_LINES; index++) begin
      pool_lines[group].push_back(line_in_set(group * POOL_GROUP_LINES + index, 0));
    end
  end

  // Start all 20 agents
  pool_stop = 1'b0;
  pool_drain = 1'b0;
  pool_done = 0;
  started = cycle;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    for (int thread = 0; thread < POOL_CA_THREADS; thread++) begin
      fork
        automatic int worker = agent;
        automatic int lane = thread;
        pool_ca_worker(worker, lane);
      join_none
    end
  end
  for (int io = 0; io < NUM_IO; io++) begin
    fork
      automatic int worker = io;
      pool_io_worker(worker);
    join_none
  end

  // Follow the pool through the occupancy registers: empty at 1,024 vectors, refilled at the low mark
  used_peak = 0;
  empty_samples = 0;
  episodes = 0;
  refills = 0;
  samples = 0;
  while ((episodes < episodes_wanted || refills < episodes_wanted) && cycle - started < cycle_limit) begin
    repeat (POOL_SAMPLE_CYCLES) @(posedge clk);
    used = 0;
    for (int part = 0; part < 2; part++) begin
      reg_read(REG_OCC_POOL0 + APB_ADDR_W'(16 * part), value);
      used += int'(value);
    end
    samples++;
    if (used > used_peak) used_peak = used;
    if (used >= FMP_VECTORS) empty_samples++;
    if (!pool_drain && used >= FMP_VECTORS) begin
      episodes++;
      pool_drain = 1'b1;
      $display("INFO cc_pool_empty: pool empty (%0d vectors in use) at cycle %0d, episode %0d, %0d commands done",
               used, cycle, episodes, pool_done);
    end else if (pool_drain && used <= POOL_LOW_MARK) begin
      refills++;
      pool_drain = 1'b0;
      $display("INFO cc_pool_empty: pool back to %0d vectors in use at cycle %0d, refill %0d", used, cycle, refills);
    end
    if (samples % 500 == 0) begin
      $display("INFO cc_pool_empty: cycle %0d, %0d vectors in use, %0d commands, %0d loads checked", cycle, used,
               pool_done, shn_sb_pkg::reads_checked);
    end
  end
  pool_stop = 1'b1;
  wait fork;
  $display("INFO cc_pool_empty: %0d commands and %0d writes in %0d cycles", pool_done, pool_writes, cycle - started);
  $display("INFO cc_pool_empty: %0d empty episodes, %0d refills, %0d of %0d samples empty, peak %0d vectors", episodes,
           refills, empty_samples, samples, used_peak);
  $display("INFO cc_pool_empty: %0d invalidations outside a line's group (broadcast entries)", pool_broadcast_snoops);

  // The pool must have run empty and refilled several times, with broadcast entries made meanwhile
  if (episodes < episodes_wanted)
    test_error($sformatf("pool ran empty %0d times, expected %0d", episodes, episodes_wanted));
  if (refills < episodes_wanted)
    test_error($sformatf("pool refilled %0d times, expected %0d", refills, episodes_wanted));
  if (pool_broadcast_snoops == 0) test_error("no invalidation showed a broadcast entry");
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    if (press_req_of[agent] == 0) test_error($sformatf("agent %0d sent no request", agent));
  end
  review_finish(20000);

  // Settle every entry whose mode near the empty pool is still open, then compare the counts at rest
  // Only the next write, unique request or victim of such a line shows whether it got a vector.
  settle.delete();
  foreach (u_ref.directory[line]) begin
    if (u_ref.directory[line].flexible) settle.push_back(line);
  end
  foreach (u_ref.ghost[line]) settle.push_back(line);
  $display("INFO cc_pool_empty: writing %0d lines whose mode the reference model has not seen", settle.size());
  pool_write_lines(settle, 16'h9003);
  review_finish(20000);
  foreach (u_ref.directory[line]) begin
    if (u_ref.directory[line].flexible) test_error($sformatf("line %h still has an open mode after its write", line));
  end
  if (u_ref.ghost.num() != 0) test_error($sformatf("%0d emptied lines still have an open mode", u_ref.ghost.num()));
  check_occupancy("cc_pool_empty");

  // Write every pool line, which must give back every vector
  settle.delete();
  for (int group = 0; group < POOL_GROUPS; group++) begin
    foreach (pool_lines[group][index]) settle.push_back(pool_lines[group][index]);
  end
  pool_write_lines(settle, 16'h9004);
  review_finish(20000);
  check_occupancy("cc_pool_empty, every line written");
  for (int part = 0; part < 2; part++) begin
    reg_read(REG_OCC_POOL0 + APB_ADDR_W'(16 * part), value);
    $display("INFO cc_pool_empty: OCC_POOL%0d reads %0d with every pool line written", part, value);
    if (value != 0) test_error($sformatf("OCC_POOL%0d reads %0d with no full-map entry left", part, value));
  end
endtask

// Write whole lines from every IO agent, one stream a thread
task automatic pool_write_lines(input logic [LINE_W-1:0] lines[$], input logic [15:0] mark);
  for (int io = 0; io < NUM_IO; io++) begin
    for (int thread = 0; thread < POOL_IO_THREADS; thread++) begin
      fork
        automatic int worker = io;
        automatic int lane = thread;
        for (int index = worker * POOL_IO_THREADS + lane; index < lines.size(); index += NUM_IO * POOL_IO_THREADS) begin
          io_write(NUM_CA + worker, addr_of(lines[index], 0), {mark, 16'(worker), 32'(index)}, '1,
                   NUM_IO + worker * POOL_IO_THREADS + lane, 1'b0);
        end
      join_none
    end
  end
  wait fork;
endtask

// ---------------------------------------------------------------------------
// Saturating traffic of short transactions: forwarded shared reads and evicts

logic slot_stop;
int unsigned slot_done;

initial begin
  slot_stop = 1'b0;
  slot_done = 0;
end

function automatic logic [LINE_W-1:0] slot_line(input int owner, input int unsigned index);
  return line_in_set(SLOT_LINE_FIRST_SET + owner * SLOT_OWNED_LINES + index, 0);
endfunction

task automatic slot_worker(input int agent);
  while (!slot_stop) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] data;
    int owner;
    owner = (agent + 1 + $urandom_range(NUM_CA - 2, 0)) % NUM_CA;
    line  = slot_line(owner, $urandom_range(SLOT_OWNED_LINES - 1, 0));
    ca_read(agent, addr_of(line, 0), data);
    ca_evict(agent, addr_of(line, 0));
    slot_done++;
  end
endtask

// Each CA owns two lines and the others read them, so that most reads are forwarded
task automatic slot_start();
  for (int agent = 0; agent < NUM_CA; agent++) begin
    ca_entry_limit[agent] = CA_ENTRIES;
    ca_slot_limit[agent]  = AGENT_SLOTS;
  end
  for (int owner = 0; owner < NUM_CA; owner++) begin
    for (int index = 0; index < SLOT_OWNED_LINES; index++) begin
      ca_write(owner, addr_of(slot_line(owner, index), 0), {16'h5107, 16'(owner), 32'(index)});
    end
  end
  slot_stop = 1'b0;
  slot_done = 0;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    for (int thread = 0; thread < SLOT_THREADS; thread++) begin
      fork
        automatic int worker = agent;
        slot_worker(worker);
      join_none
    end
  end
endtask

// ---------------------------------------------------------------------------
// Class weights and aging in the ingress arbiter and the grant engine

task automatic set_qos(input int unsigned weight0, input int unsigned weight1, input int unsigned limit);
  logic [APB_DATA_W-1:0] setting;
  logic [APB_DATA_W-1:0] value;
  setting = {6'd0, 10'(limit), 8'd0, 4'(weight1), 4'(weight0)};
  reg_write(REG_QOS_CTRL, setting);
  reg_read(REG_QOS_CTRL, value);
  if (value != setting) test_error($sformatf("QOS_CTRL reads %h after a write of %h", value, setting));
endtask

// Check one class's share of the events taken while both classes waited
task automatic expect_share(input string what, input int unsigned class_events[NUM_QOS], input int unsigned both,
                            input int unsigned weight0, input int unsigned weight1, input int unsigned least);
  real share;
  real expected;
  share = both == 0 ? 0.0 : real'(class_events[0]) / real'(both);
  expected = real'(weight0) / real'(weight0 + weight1);
  $display(
      "INFO qos_weights: %s, weights %0d and %0d: class 0 took %0d and class 1 %0d of %0d, share %0.3f, expected %0.3f",
      what, weight0, weight1, class_events[0], class_events[1], both, share, expected);
  if (both < least)
    test_error($sformatf("%s: only %0d events with both classes waiting, expected %0d", what, both, least));
  else if (share < expected - WEIGHT_SHARE_TOLERANCE || share > expected + WEIGHT_SHARE_TOLERANCE)
    test_error($sformatf(
               "%s: class 0 share %0.3f, expected %0.3f within %0.2f", what, share, expected, WEIGHT_SHARE_TOLERANCE));
endtask

// Measure the ingress picks under one setting
task automatic ingress_window(input int unsigned weight0, input int unsigned weight1, input int unsigned limit);
  set_qos(weight0, weight1, limit);
  repeat (200) @(posedge clk);
  ingress_limit = limit;
  ingress_clear();
  ingress_on = 1'b1;
  repeat (WEIGHT_WINDOW_CYCLES) @(posedge clk);
  ingress_on = 1'b0;
  ingress_limit = 0;
endtask

task automatic grant_window(input int unsigned weight0, input int unsigned weight1, input int unsigned limit);
  set_qos(weight0, weight1, limit);
  repeat (200) @(posedge clk);
  grant_clear();
  grant_on = 1'b1;
  repeat (WEIGHT_WINDOW_CYCLES) @(posedge clk);
  grant_on = 1'b0;
endtask

task automatic test_qos_weights();
  int unsigned retries_before;
  int unsigned waited;
  review_settle();
  slot_start();
  repeat (SLOT_WARMUP_CYCLES) @(posedge clk);

  // Ingress: both classes wait in the request buffers, no request is retried
  retries_before = press_retries[0] + press_retries[1];
  ingress_window(3, 1, 1023);
  expect_share("ingress picks", ingress_class_picks, ingress_both_picks, 3, 1, 1000);
  ingress_window(1, 4, 1023);
  expect_share("ingress picks", ingress_class_picks, ingress_both_picks, 1, 4, 1000);
  if (press_retries[0] + press_retries[1] != retries_before)
    test_error($sformatf(
               "%0d requests retried during the ingress windows", press_retries[0] + press_retries[1] - retries_before
               ));

  // Ingress aging: with class 1 starved by the weights, the oldest request of an agent leaves within one pick of
  // each agent once it is past the limit
  ingress_window(15, 1, INGRESS_AGING_LIMIT);
  $display(
      "INFO qos_weights: ingress aging limit %0d, %0d requests aged, at most %0d picks after aging (bound %0d), worst waits %0d and %0d cycles",
      INGRESS_AGING_LIMIT, ingress_aged_requests, ingress_worst_aged_picks, INGRESS_AGED_PICKS, ingress_worst_wait[0],
      ingress_worst_wait[1]);
  if (ingress_aged_requests == 0) test_error("no request passed the ingress aging limit");
  if (ingress_worst_aged_picks > INGRESS_AGED_PICKS)
    test_error($sformatf("an aged request waited %0d picks, bound %0d", ingress_worst_aged_picks, INGRESS_AGED_PICKS));

  // Grants: partition 3 is owed trackers until both classes are retried, then waiting agents keep fresh requests retried
  set_qos(1, 1, 1023);
  reg_write(REG_TRK_MIN0 + 12'hC, GRANT_TRIGGER_RESERVE);
  waited = 0;
  while ((press_retries[0] < 50 || press_retries[1] < 50) && waited < GRANT_TRIGGER_CYCLES) begin
    @(posedge clk);
    waited++;
  end
  reg_write(REG_TRK_MIN0 + 12'hC, 0);
  if (press_retries[0] < 50 || press_retries[1] < 50)
    test_error($sformatf(
               "%0d and %0d retries while partition 3 was owed %0d trackers",
               press_retries[0],
               press_retries[1],
               GRANT_TRIGGER_RESERVE
               ));
  grant_window(3, 1, 1023);
  expect_share("grants", grant_class_events, grant_both_events, 3, 1, GRANT_MIN_EVENTS);
  grant_window(1, 4, 1023);
  expect_share("grants", grant_class_events, grant_both_events, 1, 4, GRANT_MIN_EVENTS);

  // Grant aging: class 0 may take at most the aging limit and the other three FIFO heads' grants in a row
  grant_window(15, 1, GRANT_AGING_LIMIT);
  $display(
      "INFO qos_weights: grant aging limit %0d, %0d grants with both classes pending, at most %0d class 0 grants in a row (bound %0d)",
      GRANT_AGING_LIMIT, grant_both_events, grant_worst_run, GRANT_AGING_LIMIT + 3 + GRANT_AGED_SLACK);
  if (grant_both_events < GRANT_MIN_EVENTS)
    test_error($sformatf("only %0d grants with both classes pending", grant_both_events));
  if (grant_worst_run > GRANT_AGING_LIMIT + 3 + GRANT_AGED_SLACK)
    test_error($sformatf(
               "class 1 waited %0d class 0 grants, bound %0d", grant_worst_run, GRANT_AGING_LIMIT + 3 + GRANT_AGED_SLACK
               ));

  // Drain
  set_qos(1, 1, 128);
  slot_stop = 1'b1;
  wait fork;
  $display("INFO qos_weights: %0d read and evict pairs, %0d retries, %0d grants", slot_done,
           press_retries[0] + press_retries[1], press_grants[0] + press_grants[1]);
  review_finish(20000);
  check_grants_settled();
endtask

// ---------------------------------------------------------------------------
// Pending retry count full

int unsigned count_raw_retries[256];
int unsigned count_raw_answers[256];
int unsigned count_raw_grants;
logic [1:0] count_raw_beats[256];
logic [LINE_BITS-1:0] count_raw_line_data[256];
logic [LINE_W-1:0] count_raw_line[256];
logic count_raw_retried[256];
logic [TXN_W-1:0] count_raw_order[$];
logic count_raw_hold_ack;
logic [HTID_W-1:0] count_raw_held_htid;
logic count_raw_on;
int unsigned count_hold_finished;

// Take every answer to the raw agent: resend on grants, acknowledge data
task automatic count_raw_handler();
  while (count_raw_on) begin
    @(posedge clk);
    while (g_ca[COUNT_RAW_AGENT].u_agent.model.raw_responses.size() != 0) begin
      rsp_out_flit_t flit;
      flit = g_ca[COUNT_RAW_AGENT].u_agent.model.raw_responses.pop_front();
      if (flit.opcode == RSPO_CREDIT_GRANT) begin
        count_raw_grants++;
        if (count_raw_order.size() == 0) begin
          test_error("a grant reached the raw agent with no retried request");
        end else begin
          logic [TXN_W-1:0] txn;
          txn = count_raw_order.pop_front();
          count_raw_retried[txn] = 1'b0;
          send_raw_request(COUNT_RAW_AGENT, REQ_RD_SHARED, txn, addr_of(count_raw_line[txn], 0), 1'b0, 3'd0);
        end
      end else if (flit.opcode == RSPO_RETRY) begin
        count_raw_retries[flit.txn]++;
        count_raw_retried[flit.txn] = 1'b1;
        count_raw_order.push_back(flit.txn);
      end else begin
        count_raw_answers[flit.txn]++;
        test_error($sformatf("raw agent got %s for txn %0d", flit.opcode.name(), flit.txn));
      end
    end
    while (g_ca[COUNT_RAW_AGENT].u_agent.model.raw_data.size() != 0) begin
      dat_out_flit_t flit;
      flit = g_ca[COUNT_RAW_AGENT].u_agent.model.raw_data.pop_front();
      count_raw_beats[flit.txn][flit.beat] = 1'b1;
      if (flit.beat) count_raw_line_data[flit.txn][LINE_BITS-1:BEAT_W] = flit.data;
      else count_raw_line_data[flit.txn][BEAT_W-1:0] = flit.data;
      if (count_raw_beats[flit.txn] == 2'b11) begin
        count_raw_answers[flit.txn]++;
        shn_sb_pkg::sb_check_read(count_raw_line[flit.txn], count_raw_line_data[flit.txn], COUNT_RAW_AGENT);
        count_raw_beats[flit.txn] = 2'b00;
        if (flit.txn != 0 || !count_raw_hold_ack) send_raw_response(COUNT_RAW_AGENT, RSPI_COMP_ACK, flit.htid);
        else count_raw_held_htid = flit.htid;
      end
    end
  end
endtask

task automatic count_hold_worker(input int agent, input int unsigned thread, input int unsigned count);
  for (int unsigned index = 0; index < count; index++) begin
    logic [LINE_BITS-1:0] data;
    ca_read(agent, addr_of(LINE_W'({8'd9, 8'(agent), 4'(thread), 18'(index)}), 0), data);
  end
  count_hold_finished++;
endtask

// CA 15 holds one tracker and has 255 requests retried while the trackers are full; a further fresh request,
// which reuses a txn against the agent rules, is dropped as code 11 from the retry engine
task automatic test_err_retry_count_full();
  longint unsigned hold_until;
  logic [LINE_W-1:0] extra;
  int unsigned retries_seen;
  int unsigned credits_before;
  review_settle();
  clear_error_state();
  snapshot_err_counts();
  for (int index = 0; index < 256; index++) begin
    count_raw_retries[index] = 0;
    count_raw_answers[index] = 0;
    count_raw_beats[index] = 2'b00;
    count_raw_retried[index] = 1'b0;
    count_raw_line[index] = line_in_set(COUNT_FIRST_SET + index, 3);
  end
  count_raw_order.delete();
  count_raw_grants = 0;
  count_raw_hold_ack = 1'b1;
  count_raw_on = 1'b1;
  g_ca[COUNT_RAW_AGENT].u_agent.model.raw_mode = 1'b1;
  fork
    count_raw_handler();
  join_none

  // The raw agent takes its tracker first and keeps it by holding back its acknowledgment
  send_raw_request(COUNT_RAW_AGENT, REQ_RD_SHARED, 8'd0, addr_of(count_raw_line[0], 0), 1'b1, 3'd0);
  while (count_raw_answers[0] == 0) @(posedge clk);

  // Holders fill the trackers with reads whose acknowledgments the fabric holds back
  hold_until = u_fabric.cycle + COUNT_HOLD_CYCLES;
  count_hold_finished = 0;
  for (int agent = 0; agent < COUNT_HOLDERS; agent++) begin
    u_fabric.rsp_in_last[agent] = hold_until;
    u_checker.latency_free[agent] = 1'b1;
    ca_slot_limit[agent] = AGENT_SLOTS;
    for (int thread = 0; thread < COUNT_HOLD_THREADS; thread++) begin
      fork
        automatic int worker = agent;
        automatic int lane = thread;
        count_hold_worker(worker, lane, 12);
      join_none
    end
  end
  while (press_retries[0] + press_retries[1] < 100) @(posedge clk);

  // 255 fresh requests, each refused while the trackers stay full
  for (int txn = 1; txn <= COUNT_PENDING_MAX; txn++) begin
    send_raw_request(COUNT_RAW_AGENT, REQ_RD_SHARED, TXN_W'(txn), addr_of(count_raw_line[txn], 0), 1'b1, 3'd0);
  end
  retries_seen = 0;
  while (retries_seen < COUNT_PENDING_MAX && u_fabric.cycle + 1000 < hold_until) begin
    @(posedge clk);
    retries_seen = 0;
    for (int txn = 1; txn <= COUNT_PENDING_MAX; txn++) retries_seen += count_raw_retries[txn];
  end
  $display("INFO err_retry_count_full: %0d retries to ca%0d by cycle %0d, %0d grants", retries_seen, COUNT_RAW_AGENT,
           cycle, count_raw_grants);
  if (retries_seen != COUNT_PENDING_MAX)
    test_error($sformatf("%0d of %0d requests retried while the trackers were full", retries_seen, COUNT_PENDING_MAX));
  if (count_raw_grants != 0)
    test_error($sformatf("%0d grants to the raw agent while the trackers were full", count_raw_grants));
  expect_count_growth(6, 0, 0, "err_retry_count_full, 255 pending");

  // One more fresh request of the class finds the count full
  extra = line_in_set(COUNT_FIRST_SET + 300, 3);
  credits_before = press_crd_of[COUNT_RAW_AGENT];
  send_raw_request(COUNT_RAW_AGENT, REQ_RD_SHARED, 8'd1, addr_of(extra, 0), 1'b1, 3'd0);
  repeat (300) @(posedge clk);
  if (press_crd_of[COUNT_RAW_AGENT] != credits_before + 1)
    test_error($sformatf(
               "%0d request credits returned for the dropped request", press_crd_of[COUNT_RAW_AGENT] - credits_before));
  if (count_raw_retries[1] != 1) test_error($sformatf("txn 1 retried %0d times", count_raw_retries[1]));
  if (u_ref.full_count_drops != 1)
    test_error($sformatf("reference model dropped %0d requests", u_ref.full_count_drops));
  expect_count_growth(6, 1, 1, "err_retry_count_full");
  expect_error_log("err_retry_count_full", 11, COUNT_RAW_AGENT, -1, -1, 1'b1, extra);
  begin
    logic [APB_DATA_W-1:0] info;
    reg_read(REG_ERR_LOG_INFO, info);
    if (info[26:24] != 3'd2) test_error($sformatf("error log source %0d, expected 2 (retry engine)", info[26:24]));
  end
  expect_irq("err_retry_count_full", IRQ_PROTOCOL_BIT, 1'b1);

  // Release the trackers; every retried request is granted, resent and answered once
  while (u_fabric.cycle < hold_until) @(posedge clk);
  count_raw_hold_ack = 1'b0;
  send_raw_response(COUNT_RAW_AGENT, RSPI_COMP_ACK, count_raw_held_htid);
  while (count_hold_finished < COUNT_HOLDERS * COUNT_HOLD_THREADS) @(posedge clk);
  while (count_raw_order.size() != 0 || count_raw_grants < COUNT_PENDING_MAX) begin
    @(posedge clk);
    if (u_fabric.cycle > hold_until + 30000) break;
  end
  repeat (2000) @(posedge clk);
  $display("INFO err_retry_count_full: %0d grants to ca%0d after the release", count_raw_grants, COUNT_RAW_AGENT);
  if (count_raw_grants != COUNT_PENDING_MAX)
    test_error($sformatf("%0d grants to the raw agent, expected %0d", count_raw_grants, COUNT_PENDING_MAX));
  for (int txn = 0; txn <= COUNT_PENDING_MAX; txn++) begin
    if (count_raw_answers[txn] != 1)
      test_error($sformatf("raw txn %0d answered %0d times", txn, count_raw_answers[txn]));
  end
  count_raw_on = 1'b0;
  wait fork;
  g_ca[COUNT_RAW_AGENT].u_agent.model.raw_mode = 1'b0;
  review_finish(20000);
  check_grants_settled();
endtask

// ---------------------------------------------------------------------------
// Grant wait at an aging limit of zero

logic zero_on;
logic [LINE_W-1:0] zero_line[2];
int unsigned zero_answers[2];
logic [1:0] zero_beats[2];
logic [LINE_BITS-1:0] zero_data[2];
logic [HTID_W-1:0] zero_held_htid;
int unsigned zero_retries;
int unsigned zero_grants;
longint unsigned zero_ack_cycle;
longint unsigned zero_grant_cycle;

initial zero_on = 1'b0;

// Time the agent's grant and the acknowledgment that ends its tracker at the ports
always @(posedge clk) begin
  if (zero_on && rst_n) begin
    if (rsp_out_valid && rsp_out_flit.dst == AGENT_W'(ZERO_AGENT) && rsp_out_flit.opcode == RSPO_CREDIT_GRANT &&
        zero_grant_cycle == 0)
      zero_grant_cycle = cycle;
    if (rsp_in_valid && rsp_in_flit.src == AGENT_W'(ZERO_AGENT) && rsp_in_flit.opcode == RSPI_COMP_ACK &&
        rsp_in_flit.htid == zero_held_htid && zero_ack_cycle == 0)
      zero_ack_cycle = cycle;
  end
end

task automatic zero_request(input int txn, input logic allow_retry);
  req_flit_t flit;
  flit = '0;
  flit.opcode = REQ_RD_SHARED;
  flit.src = AGENT_W'(ZERO_AGENT);
  flit.txn = TXN_W'(txn);
  flit.addr = addr_of(zero_line[txn], 0);
  flit.allow_retry = allow_retry;
  flit.qos = 1'b1;
  u_fabric.req_queue[ZERO_AGENT].push_back('{due: u_fabric.cycle, flit: flit});
endtask

// Take every answer to the raw agent: resend on the grant, hold the first read's acknowledgment
task automatic zero_handler();
  while (zero_on) begin
    @(posedge clk);
    while (g_ca[ZERO_AGENT].u_agent.model.raw_responses.size() != 0) begin
      rsp_out_flit_t flit;
      flit = g_ca[ZERO_AGENT].u_agent.model.raw_responses.pop_front();
      if (flit.opcode == RSPO_CREDIT_GRANT && flit.qos == 1'b1) begin
        zero_grants++;
        if (zero_retries != 1) test_error($sformatf("grant with %0d retries", zero_retries));
        else zero_request(1, 1'b0);
      end else if (flit.opcode == RSPO_RETRY && flit.qos == 1'b1 && flit.txn == TXN_W'(1)) begin
        zero_retries++;
      end else begin
        test_error($sformatf("raw agent got %s class %0d for txn %0d", flit.opcode.name(), flit.qos, flit.txn));
      end
    end
    while (g_ca[ZERO_AGENT].u_agent.model.raw_data.size() != 0) begin
      dat_out_flit_t flit;
      int txn;
      flit = g_ca[ZERO_AGENT].u_agent.model.raw_data.pop_front();
      txn = int'(flit.txn);
      if (txn > 1) begin
        test_error($sformatf("raw agent got data for txn %0d", txn));
        continue;
      end
      zero_beats[txn][flit.beat] = 1'b1;
      if (flit.beat) zero_data[txn][LINE_BITS-1:BEAT_W] = flit.data;
      else zero_data[txn][BEAT_W-1:0] = flit.data;
      if (zero_beats[txn] == 2'b11) begin
        zero_answers[txn]++;
        shn_sb_pkg::sb_check_read(zero_line[txn], zero_data[txn], ZERO_AGENT);
        zero_beats[txn] = 2'b00;
        if (txn == 0) zero_held_htid = flit.htid;
        else send_raw_response(ZERO_AGENT, RSPI_COMP_ACK, flit.htid);
      end
    end
  end
endtask

// With AGING_LIMIT at 0, fourteen class 0 agents fill the trackers and keep retries pending while the
// fabric holds back their acknowledgments. A class 1 agent that holds one tracker is retried and refused
// its grants until it ends that tracker. It then holds none, so a tracker can always be reserved for it,
// and its grant must follow within the bound of the specification.
task automatic test_retry_aging_zero();
  longint unsigned hold_until;
  longint unsigned waited;
  int class0_waiting;
  int unsigned class0_retries;
  review_settle();
  set_qos(1, 1, ZERO_LIMIT);
  $display("INFO retry_aging_zero: AGING_LIMIT %0d, grant bound %0d cycles", ZERO_LIMIT, ZERO_GRANT_BOUND);
  for (int txn = 0; txn < 2; txn++) begin
    zero_line[txn] = line_in_set(ZERO_FIRST_SET + txn, 5);
    zero_answers[txn] = 0;
    zero_beats[txn] = 2'b00;
  end
  zero_retries = 0;
  zero_grants = 0;
  zero_ack_cycle = 0;
  zero_grant_cycle = 0;
  zero_held_htid = '1;
  zero_on = 1'b1;
  u_checker.latency_free[ZERO_AGENT] = 1'b1;
  g_ca[ZERO_AGENT].u_agent.model.raw_mode = 1'b1;
  fork
    zero_handler();
  join_none

  // The class 1 agent takes its first tracker and keeps it
  zero_request(0, 1'b1);
  waited = 0;
  while (zero_answers[0] == 0 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (zero_answers[0] == 0) test_error("the first read of the class 1 agent was not answered");

  // Class 0 holders fill the trackers and are retried
  hold_until = u_fabric.cycle + ZERO_HOLD_CYCLES;
  count_hold_finished = 0;
  for (int agent = 0; agent < ZERO_HOLDERS; agent++) begin
    u_fabric.rsp_in_last[agent] = hold_until;
    u_checker.latency_free[agent] = 1'b1;
    ca_slot_limit[agent] = AGENT_SLOTS;
    ca_class_select[agent] = 2'b10;
    for (int thread = 0; thread < ZERO_HOLD_THREADS; thread++) begin
      fork
        automatic int worker = agent;
        automatic int lane = thread;
        count_hold_worker(worker, lane, 4);
      join_none
    end
  end
  waited = 0;
  while (press_retries[0] < 100 && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  $display("INFO retry_aging_zero: %0d class 0 retries by cycle %0d", press_retries[0], cycle);
  if (press_retries[0] < 100) test_error($sformatf("only %0d class 0 retries", press_retries[0]));

  // A second request of the class 1 agent is retried, and its grant refused while it holds its tracker
  zero_request(1, 1'b1);
  waited = 0;
  while (zero_retries == 0 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (zero_retries != 1) test_error($sformatf("the second class 1 request was retried %0d times", zero_retries));
  repeat (ZERO_REFUSED_CYCLES) @(posedge clk);
  if (zero_grants != 0) test_error("the class 1 agent was granted while it held its tracker and the trackers were full");

  // End its tracker; from then on it holds none and can be reserved
  class0_retries = press_retries[0];
  class0_waiting = int'(press_retries[0]) - int'(press_grants[0]);
  $display("INFO retry_aging_zero: cycle %0d, %0d class 0 retries waiting for grants, acknowledging the held read",
           cycle, class0_waiting);
  if (class0_waiting < 2) test_error($sformatf("only %0d class 0 retries waiting", class0_waiting));
  send_raw_response(ZERO_AGENT, RSPI_COMP_ACK, zero_held_htid);
  waited = 0;
  while ((zero_ack_cycle == 0 || zero_grant_cycle == 0) && waited < ZERO_GRANT_BOUND + 1000) begin
    @(posedge clk);
    waited++;
  end
  class0_waiting = int'(press_retries[0]) - int'(press_grants[0]);
  if (zero_ack_cycle == 0) begin
    test_error("the acknowledgment never reached the home");
  end else if (zero_grant_cycle == 0) begin
    test_error($sformatf("no grant within %0d cycles of the acknowledgment, bound %0d, with %0d class 0 retries waiting",
                         cycle - zero_ack_cycle, ZERO_GRANT_BOUND, class0_waiting));
  end else begin
    $display("INFO retry_aging_zero: grant %0d cycles after the acknowledgment, bound %0d, %0d class 0 retries waiting",
             zero_grant_cycle - zero_ack_cycle, ZERO_GRANT_BOUND, class0_waiting);
    if (zero_grant_cycle - zero_ack_cycle > ZERO_GRANT_BOUND)
      test_error($sformatf("grant %0d cycles after the acknowledgment, bound %0d", zero_grant_cycle - zero_ack_cycle,
                           ZERO_GRANT_BOUND));
  end
  if (class0_waiting < 2 || u_fabric.cycle >= hold_until)
    test_error($sformatf("the class 0 storm ended during the window (%0d retries waiting)", class0_waiting));
  $display("INFO retry_aging_zero: %0d class 0 retries during the window", press_retries[0] - class0_retries);

  // Release the holders; every request is answered once
  while (u_fabric.cycle < hold_until) @(posedge clk);
  waited = 0;
  while ((count_hold_finished < ZERO_HOLDERS * ZERO_HOLD_THREADS || zero_answers[1] == 0) && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  if (count_hold_finished < ZERO_HOLDERS * ZERO_HOLD_THREADS)
    test_error($sformatf("%0d of %0d holder threads finished", count_hold_finished, ZERO_HOLDERS * ZERO_HOLD_THREADS));
  for (int txn = 0; txn < 2; txn++) begin
    if (zero_answers[txn] != 1) test_error($sformatf("class 1 txn %0d answered %0d times", txn, zero_answers[txn]));
  end
  if (zero_grants != 1) test_error($sformatf("%0d grants to the class 1 agent, expected 1", zero_grants));
  zero_on = 1'b0;
  wait fork;
  g_ca[ZERO_AGENT].u_agent.model.raw_mode = 1'b0;
  set_qos(1, 1, 128);
  review_finish(20000);
  check_grants_settled();
endtask

// ---------------------------------------------------------------------------
// Maintenance under saturating traffic

task automatic test_maint_wait_full();
  logic [APB_DATA_W-1:0] value;
  logic [APB_DATA_W-1:0] start_count;
  longint unsigned started;
  longint unsigned finished;
  int unsigned picks_before;
  int unsigned picks_during;
  longint unsigned window;
  real rate_before;
  real rate_during;
  review_settle();
  clear_error_state();
  slot_start();
  repeat (SLOT_WARMUP_CYCLES) @(posedge clk);

  // A single-bit error in each of the first sets, which no request reads
  for (int set = 0; set < SCRUB_SETS; set++) sf_flip_word(set, 0, 1'b1, '{4});
  reg_read(REG_ERR_COUNT0, start_count);

  // Admission rate before the scrub
  picks_before = press_picks;
  window = cycle;
  repeat (2000) @(posedge clk);
  rate_before = real'(press_picks - picks_before) / real'(cycle - window);

  // Scrub every set back to back; each operation must wait out its count and then take a slot
  started = cycle;
  picks_during = press_picks;
  reg_write(REG_SCRUB_CTRL, 32'h0000_0001);
  do begin
    repeat (8) @(posedge clk);
    reg_read(REG_ERR_COUNT0, value);
  end while (value - start_count < SCRUB_SETS && cycle - started < SCRUB_SETS * 400);
  finished = cycle;
  rate_during = real'(press_picks - picks_during) / real'(finished - started);
  reg_write(REG_SCRUB_CTRL, 32'h0100_0000);
  $display("INFO maint_wait_full: %0d rows corrected in %0d cycles, %0.1f cycles a set", value - start_count,
           finished - started, real'(finished - started) / real'(SCRUB_SETS));
  $display("INFO maint_wait_full: requests left the buffers at %0.3f a cycle before the scrub and %0.3f during it",
           rate_before, rate_during);
  if (value - start_count < SCRUB_SETS) begin
    test_error($sformatf(
               "scrub corrected %0d of %0d rows in %0d cycles under traffic",
               value - start_count,
               SCRUB_SETS,
               finished - started
               ));
  end else begin
    if (finished - started > SCRUB_SETS * (SCRUB_WAIT_COUNT + 1 + SCRUB_VISIT_SLACK))
      test_error($sformatf(
                 "scrub took %0d cycles for %0d sets, bound %0d",
                 finished - started,
                 SCRUB_SETS,
                 SCRUB_SETS * (SCRUB_WAIT_COUNT + 1 + SCRUB_VISIT_SLACK)
                 ));
    if (finished - started < SCRUB_SETS * SCRUB_VISIT_LEAST)
      test_error(
          $sformatf(
          "scrub took only %0d cycles for %0d sets, so the traffic left it free slots", finished - started, SCRUB_SETS
          ));
  end
  if (rate_during < rate_before * real'(SCRUB_WAIT_COUNT) / real'(SCRUB_WAIT_COUNT + 1) - 0.02)
    test_error($sformatf("requests left at %0.3f a cycle during the scrub, %0.3f before", rate_during, rate_before));
  for (int set = 0; set < SCRUB_SETS; set++) expect_row_clean(set, "maint_wait_full");
  slot_stop = 1'b1;
  wait fork;
  $display("INFO maint_wait_full: %0d read and evict pairs", slot_done);
  review_finish(20000);
endtask

task automatic run_pressure_test(input string name);
  case (name)
    "cc_pool_empty": begin
      watchdog_cycles = 600000;
      fork
        test_cc_pool_empty();
      join
    end
    "qos_weights": begin
      watchdog_cycles = 200000;
      fork
        test_qos_weights();
      join
    end
    "err_retry_count_full": begin
      watchdog_cycles = 100000;
      fork
        test_err_retry_count_full();
      join
    end
    "retry_aging_zero": begin
      watchdog_cycles = 100000;
      fork
        test_retry_aging_zero();
      join
    end
    "maint_wait_full": begin
      watchdog_cycles = 100000;
      fork
        test_maint_wait_full();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
