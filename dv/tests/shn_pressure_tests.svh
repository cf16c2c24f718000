// Pool exhaustion, class weight, aging, retry count and grant wait tests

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
localparam int unsigned GRANT_AGING_LIMIT = 4;
localparam int unsigned GRANT_MIN_EVENTS = 400;
localparam int unsigned GRANT_TRIGGER_RESERVE = 108;
localparam int unsigned GRANT_TRIGGER_CYCLES = 5000;
localparam int unsigned GRANT_BURST_PENDING = 16;
localparam int unsigned GRANT_BURST_CYCLES = 2000;
localparam int unsigned GRANT_BURSTS_MAX = 40;
localparam int unsigned GRANT_SETTLE_CYCLES = 300;
localparam int unsigned GRANT_QUIET_CYCLES = 32;
localparam int unsigned GRANT_PAUSE_CYCLES = 4;

// Most picks of other agents while a request is its agent's head, AGING_LIMIT + 19 and 1,042 in any case
localparam int unsigned INGRESS_AGED_OTHERS = 19;
localparam int unsigned INGRESS_PICKS_MAX = 1042;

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
function automatic int unsigned grant_wait_bound(input int unsigned limit);
  return NUM_AGENTS * (limit + 4) + 32;
endfunction

localparam int unsigned ZERO_GRANT_BOUND = NUM_AGENTS * (ZERO_LIMIT + 4) + 32;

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
int unsigned ingress_worst_wait[NUM_QOS];

// Picks of other agents while an agent has a head. The head starts in the cycle of its agent's previous CRD
// pulse, or in the cycle after an arrival if its agent had no request waiting, and its picks are the CRD pulses
// after that cycle and before the agent's next one. The arrival and fresh flag taken with a pulse are those of
// the agent's oldest request, which holds while no resent request waits behind a fresh one.
logic aging_on;
logic aging_limit_valid;
int unsigned aging_limit;
longint unsigned aging_from;
int unsigned aging_checked;
int unsigned aging_worst_others;
longint unsigned press_head_cycle[NUM_AGENTS][$];
int unsigned press_head_mark[NUM_AGENTS][$];

// Checks of requests that arrived while their agent had no request waiting
logic press_head_fresh[NUM_AGENTS][$];
int unsigned aging_fresh_checked[NUM_AGENTS];
int unsigned aging_fresh_waited[NUM_AGENTS];
int unsigned aging_fresh_worst[NUM_AGENTS];

// Grant records while both classes have retries pending
logic grant_on;
int unsigned grant_class_events[NUM_QOS];
int unsigned grant_both_events;
int unsigned grant_run_other;
int unsigned grant_worst_run;
logic grant_run_valid;

// Wait of an agent with retries pending in a class, from the cycle after its retry or its last grant, or
// from the first cycle in which every agent can be reserved a tracker, to its next grant
int unsigned grant_agent_pending[NUM_AGENTS][NUM_QOS];
longint unsigned grant_wait_from[NUM_AGENTS][NUM_QOS];
logic grant_bound_on;
longint unsigned grant_bound_from;
int unsigned grant_bound;
int unsigned grant_bound_checked;
int unsigned grant_worst_wait[NUM_QOS];
int unsigned grant_other_flits;
int unsigned grant_fresh_requests;
longint unsigned grant_last_retry;
longint unsigned press_last_fresh;
longint unsigned trk_min3_written;

initial begin
  ingress_on = 1'b0;
  aging_on = 1'b0;
  aging_limit_valid = 1'b0;
  aging_limit = 0;
  aging_from = 0;
  aging_checked = 0;
  aging_worst_others = 0;
  grant_on = 1'b0;
  grant_bound_on = 1'b0;
  grant_bound_from = 0;
  grant_bound = 0;
  grant_bound_checked = 0;
  grant_other_flits = 0;
  grant_fresh_requests = 0;
  grant_last_retry = 0;
  press_last_fresh = 0;
  trk_min3_written = 0;
end

function automatic void ingress_clear();
  foreach (ingress_class_picks[qos]) ingress_class_picks[qos] = 0;
  foreach (ingress_worst_wait[qos]) ingress_worst_wait[qos] = 0;
  ingress_both_picks = 0;
endfunction

function automatic void grant_clear();
  foreach (grant_class_events[qos]) grant_class_events[qos] = 0;
  grant_both_events = 0;
  grant_run_other   = 0;
  grant_worst_run   = 0;
  grant_run_valid   = 1'b0;
  grant_bound_checked = 0;
  foreach (grant_worst_wait[qos]) grant_worst_wait[qos] = 0;
endfunction

// Class of a CA at the reset class selection
function automatic int class_of(input int agent);
  return agent % 2;
endfunction

// Check a grant wait against the bound of the specification's Grant wait section
function automatic void grant_wait_check(input int agent, input int qos, input longint unsigned granted);
  longint unsigned started;
  started = grant_wait_from[agent][qos];
  if (started < grant_bound_from) started = grant_bound_from;
  if (granted < started) return;
  grant_bound_checked++;
  if (int'(granted - started) > int'(grant_worst_wait[qos])) grant_worst_wait[qos] = int'(granted - started);
  if (granted - started > longint'(grant_bound))
    test_error($sformatf(
               "agent %0d class %0d: grant in cycle %0d, %0d cycles after cycle %0d, bound %0d",
               agent,
               qos,
               granted,
               granted - started,
               started,
               grant_bound
               ));
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      press_req_of[agent] = 0;
      press_crd_of[agent] = 0;
      press_arrivals[agent].delete();
      press_head_cycle[agent].delete();
      press_head_mark[agent].delete();
      press_head_fresh[agent].delete();
      foreach (grant_agent_pending[agent][qos]) grant_agent_pending[agent][qos] = 0;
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

    // Note the completing cycle of a TRK_MIN3 write
    if (apb_psel && apb_penable && apb_pwrite && apb_pready && apb_paddr == REG_TRK_MIN0 + 12'hC)
      trk_min3_written = cycle;

    // A request leaves its buffer with its credit
    if (crd_valid && crd_agent < NUM_AGENTS) begin
      if (press_arrivals[crd_agent].size() != 0) begin
        longint unsigned arrival;
        longint unsigned head_cycle;
        int unsigned others;
        logic fresh;
        arrival = press_arrivals[crd_agent].pop_front();
        head_cycle = press_head_cycle[crd_agent].pop_front();
        others = press_picks - press_head_mark[crd_agent].pop_front();
        fresh = press_head_fresh[crd_agent].pop_front();
        if (ingress_on && crd_agent < NUM_CA) begin
          int qos;
          qos = class_of(int'(crd_agent));
          if (waiting[0] > 0 && waiting[1] > 0) begin
            ingress_both_picks++;
            ingress_class_picks[qos]++;
          end
          if (int'(cycle - arrival) > int'(ingress_worst_wait[qos])) ingress_worst_wait[qos] = int'(cycle - arrival);
        end

        // Aging bound, under an unchanged limit and in any case
        if (aging_on) begin
          if (others > INGRESS_PICKS_MAX)
            test_error($sformatf(
                       "agent %0d: %0d other requests picked while its request was the head from cycle %0d, at most %0d in any case",
                       crd_agent, others, head_cycle, INGRESS_PICKS_MAX));
          if (aging_limit_valid && head_cycle >= aging_from) begin
            aging_checked++;
            if (others > aging_worst_others) aging_worst_others = others;
            if (fresh) begin
              aging_fresh_checked[crd_agent]++;
              if (others > aging_limit) aging_fresh_waited[crd_agent]++;
              if (others > aging_fresh_worst[crd_agent]) aging_fresh_worst[crd_agent] = others;
            end
            if (others > aging_limit + INGRESS_AGED_OTHERS)
              test_error($sformatf(
                         "agent %0d: %0d other requests picked while its request was the head from cycle %0d, aging limit %0d, bound %0d",
                         crd_agent, others, head_cycle, aging_limit, aging_limit + INGRESS_AGED_OTHERS));
          end
        end
      end
      press_picks++;
      press_crd_of[crd_agent]++;

      // The next request of the agent, if already here, is the head from this cycle
      if (press_arrivals[crd_agent].size() != 0) press_head_cycle[crd_agent][0] = cycle;
    end

    // Count picks from the end of the head's first cycle
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      if (press_arrivals[agent].size() != 0 && press_head_cycle[agent][0] == cycle)
        press_head_mark[agent][0] = press_picks;
    end
    if (req_valid && req_flit.src < NUM_AGENTS) begin
      if (press_arrivals[req_flit.src].size() == 0) begin
        press_head_cycle[req_flit.src].push_back(cycle + 1);
        press_head_mark[req_flit.src].push_back(press_picks);
        press_head_fresh[req_flit.src].push_back(1'b1);
      end else begin
        press_head_cycle[req_flit.src].push_back(0);
        press_head_mark[req_flit.src].push_back(0);
        press_head_fresh[req_flit.src].push_back(1'b0);
      end
      press_req_of[req_flit.src]++;
      press_arrivals[req_flit.src].push_back(cycle);
      if (req_flit.allow_retry) press_last_fresh = cycle;
      if (grant_bound_on && req_flit.allow_retry) grant_fresh_requests++;
    end

    // Only grants may use RSP_OUT while the grant bound is checked
    if (rsp_out_valid && rsp_out_flit.opcode != RSPO_CREDIT_GRANT && grant_bound_on) grant_other_flits++;

    // Retries and grants per class; a grant is judged by what was pending before it
    if (rsp_out_valid && rsp_out_flit.opcode == RSPO_RETRY) begin
      press_retries[rsp_out_flit.qos]++;
      grant_last_retry = cycle;
      if (rsp_out_flit.dst < NUM_AGENTS) begin
        if (grant_agent_pending[rsp_out_flit.dst][rsp_out_flit.qos] == 0)
          grant_wait_from[rsp_out_flit.dst][rsp_out_flit.qos] = cycle + 1;
        grant_agent_pending[rsp_out_flit.dst][rsp_out_flit.qos]++;
      end
    end
    if (rsp_out_valid && rsp_out_flit.opcode == RSPO_CREDIT_GRANT) begin
      press_grants[rsp_out_flit.qos]++;

      // Wait counted from the cycle after the agent's first retry or last grant, or from the bound's start
      if (rsp_out_flit.dst < NUM_AGENTS && grant_agent_pending[rsp_out_flit.dst][rsp_out_flit.qos] != 0) begin
        if (grant_bound_on) grant_wait_check(int'(rsp_out_flit.dst), int'(rsp_out_flit.qos), cycle);
        grant_agent_pending[rsp_out_flit.dst][rsp_out_flit.qos]--;
        grant_wait_from[rsp_out_flit.dst][rsp_out_flit.qos] = cycle + 1;
      end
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
  fork_helper_enter("pool_write_lines");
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
  fork_helper_leave("pool_write_lines");
endtask

// ---------------------------------------------------------------------------
// Saturating traffic of short transactions: forwarded shared reads and evicts

logic slot_stop;
logic slot_hold_reads;
logic slot_hold_evicts;
int unsigned slot_done;

initial begin
  slot_stop = 1'b0;
  slot_hold_reads = 1'b0;
  slot_hold_evicts = 1'b0;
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
    while (slot_hold_reads) @(posedge clk);
    ca_read(agent, addr_of(line, 0), data);
    while (slot_hold_evicts) @(posedge clk);
    ca_evict(agent, addr_of(line, 0));
    slot_done++;
  end
endtask

// Each CA owns two lines and the others read them, so that most reads are forwarded
task automatic slot_start();
  fork_helper_enter("slot_start");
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
  fork_helper_leave("slot_start");
endtask

// ---------------------------------------------------------------------------
// Class weights and aging in the ingress arbiter and the grant engine

task automatic set_qos(input int unsigned weight0, input int unsigned weight1, input int unsigned limit);
  logic [APB_DATA_W-1:0] setting;
  logic [APB_DATA_W-1:0] value;
  setting = {6'd0, 10'(limit), 8'd0, 4'(weight1), 4'(weight0)};
  aging_limit_valid = 1'b0;
  reg_write(REG_QOS_CTRL, setting);
  reg_read(REG_QOS_CTRL, value);
  if (value != setting) test_error($sformatf("QOS_CTRL reads %h after a write of %h", value, setting));

  // Heads from here on wait under the new limit
  aging_limit = limit;
  aging_from = cycle;
  aging_limit_valid = 1'b1;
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
  ingress_clear();
  ingress_on = 1'b1;
  repeat (WEIGHT_WINDOW_CYCLES) @(posedge clk);
  ingress_on = 1'b0;
endtask

// Whether each class has at least a number of retries pending at the port
function automatic logic grant_both_pending(input int unsigned least);
  return press_retries[0] - press_grants[0] >= least && press_retries[1] - press_grants[1] >= least;
endfunction

// Gather retried reads of both classes while partition 3, which has no agents, is owed every tracker beyond
// the agents' first, then release those trackers. The threads send their reads together and hold their evicts
// until the burst is over, so RSP_OUT carries only the grants, which then come one a cycle while both classes
// wait. No head fails its reservation, and only the weights decide the class of each grant.
task automatic grant_bursts(input int unsigned weight0, input int unsigned weight1, input int unsigned limit);
  int unsigned bursts;
  int unsigned waited;
  int unsigned released[NUM_QOS];
  set_qos(weight0, weight1, limit);
  grant_clear();
  grant_bound = grant_wait_bound(limit);
  bursts = 0;
  foreach (released[qos]) released[qos] = 0;
  while (grant_both_events < GRANT_MIN_EVENTS && bursts < GRANT_BURSTS_MAX) begin
    // Let every thread finish its pair, then send all reads at once against the minimum
    slot_hold_reads = 1'b1;
    repeat (GRANT_SETTLE_CYCLES) @(posedge clk);
    reg_write(REG_TRK_MIN0 + 12'hC, GRANT_TRIGGER_RESERVE);
    slot_hold_evicts = 1'b1;
    slot_hold_reads  = 1'b0;

    // Wait until the buffers are empty and no fresh read or retry has come for a while
    for (waited = 0; waited < GRANT_TRIGGER_CYCLES; waited++) begin
      int unsigned buffered;
      buffered = 0;
      for (int agent = 0; agent < NUM_CA; agent++) buffered += press_req_of[agent] - press_crd_of[agent];
      if (buffered == 0 && cycle - press_last_fresh > GRANT_QUIET_CYCLES &&
          cycle - grant_last_retry > GRANT_QUIET_CYCLES && grant_both_pending(GRANT_BURST_PENDING))
        break;
      @(posedge clk);
    end
    if (waited == GRANT_TRIGGER_CYCLES) begin
      reg_write(REG_TRK_MIN0 + 12'hC, 0);
      slot_hold_evicts = 1'b0;
      test_error($sformatf(
                 "%0d and %0d retries pending while partition 3 was owed %0d trackers",
                 press_retries[0] - press_grants[0],
                 press_retries[1] - press_grants[1],
                 GRANT_TRIGGER_RESERVE
                 ));
      return;
    end

    // Release the trackers. After the pause of four cycles every agent can be reserved one, because at most
    // one read per thread is live or reserved. The grant bound holds from then until every retry is granted.
    foreach (released[qos]) released[qos] += press_retries[qos] - press_grants[qos];
    grant_other_flits = 0;
    grant_fresh_requests = 0;
    reg_write(REG_TRK_MIN0 + 12'hC, 0);
    grant_bound_from = trk_min3_written + GRANT_PAUSE_CYCLES + 1;
    grant_bound_on = 1'b1;
    grant_on = 1'b1;
    for (waited = 0; waited < GRANT_BURST_CYCLES; waited++) begin
      if (press_retries[0] == press_grants[0] && press_retries[1] == press_grants[1]) break;
      @(posedge clk);
    end
    grant_on = 1'b0;
    grant_bound_on = 1'b0;

    // A retry still pending must not be overdue, and nothing may have broken the bound's conditions
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      for (int qos = 0; qos < NUM_QOS; qos++) begin
        longint unsigned started;
        started = grant_wait_from[agent][qos] < grant_bound_from ? grant_bound_from : grant_wait_from[agent][qos];
        if (grant_agent_pending[agent][qos] != 0 && cycle > started + longint'(grant_bound))
          test_error($sformatf(
                     "agent %0d class %0d: no grant from cycle %0d to %0d, bound %0d",
                     agent,
                     qos,
                     started,
                     cycle,
                     grant_bound
                     ));
      end
    end
    if (grant_other_flits != 0 || grant_fresh_requests != 0)
      test_error($sformatf(
                 "%0d RSP_OUT flits other than grants and %0d fresh requests while the grant bound was checked",
                 grant_other_flits,
                 grant_fresh_requests
                 ));
    slot_hold_evicts = 1'b0;
    bursts++;
  end
  $display(
      "INFO qos_weights: %0d grant bursts with weights %0d and %0d and aging limit %0d, %0d and %0d retries pending at the releases",
      bursts, weight0, weight1, limit, released[0], released[1]);
  $display(
      "INFO qos_weights: %0d grants checked against the wait bound of %0d cycles, longest waits %0d and %0d cycles, at most %0d class 0 grants in a row",
      grant_bound_checked, grant_bound, grant_worst_wait[0], grant_worst_wait[1], grant_worst_run);
  if (grant_bound_checked == 0) test_error("no grant was checked against the wait bound");
endtask

// Check the ingress aging bound over the checks since the last call
task automatic aging_report(input string test, input string what);
  $display(
      "INFO %s: %s, aging limit %0d, %0d requests checked, at most %0d other picks while at the head, bound %0d",
      test, what, aging_limit, aging_checked, aging_worst_others, aging_limit + INGRESS_AGED_OTHERS);
  if (aging_checked == 0) test_error($sformatf("%s: no request was checked against the aging bound", what));
  aging_checked = 0;
  aging_worst_others = 0;
endtask

task automatic test_qos_weights();
  int unsigned retries_before;
  review_settle();

  // The bound on grant waits assumes RSP_OUT credits returned at once
  u_fabric.credit_delay_max = 0;
  slot_start();
  repeat (SLOT_WARMUP_CYCLES) @(posedge clk);
  aging_on = 1'b1;

  // Ingress: both classes wait in the request buffers, no request is retried
  retries_before = press_retries[0] + press_retries[1];
  ingress_window(3, 1, 1023);
  expect_share("ingress picks", ingress_class_picks, ingress_both_picks, 3, 1, 1000);
  aging_report("qos_weights", "ingress weights 3 and 1");
  ingress_window(1, 4, 1023);
  expect_share("ingress picks", ingress_class_picks, ingress_both_picks, 1, 4, 1000);
  aging_report("qos_weights", "ingress weights 1 and 4");
  if (press_retries[0] + press_retries[1] != retries_before)
    test_error($sformatf(
               "%0d requests retried during the ingress windows", press_retries[0] + press_retries[1] - retries_before
               ));

  // Ingress aging under heavy weights
  ingress_window(15, 1, INGRESS_AGING_LIMIT);
  aging_report("qos_weights", "ingress weights 15 and 1");
  $display("INFO qos_weights: worst waits in the request buffers %0d and %0d cycles", ingress_worst_wait[0],
           ingress_worst_wait[1]);

  // Grants while both classes have retries pending
  grant_bursts(3, 1, 1023);
  expect_share("grants", grant_class_events, grant_both_events, 3, 1, GRANT_MIN_EVENTS);
  aging_report("qos_weights", "grant bursts, weights 3 and 1");
  grant_bursts(1, 4, 1023);
  expect_share("grants", grant_class_events, grant_both_events, 1, 4, GRANT_MIN_EVENTS);
  aging_report("qos_weights", "grant bursts, weights 1 and 4");

  // Grant aging under heavy weights
  grant_bursts(15, 1, GRANT_AGING_LIMIT);
  aging_report("qos_weights", "grant bursts, weights 15 and 1");

  // Drain
  set_qos(1, 1, 128);
  slot_stop = 1'b1;
  wait fork;
  aging_on = 1'b0;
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
// Grant wait behind a backlog of the other class

localparam int unsigned WAIT_AGING_LIMIT = 1;
localparam int unsigned WAIT_WEIGHT_HEAVY = 15;
localparam int unsigned WAIT_WAITERS = 10;
localparam int unsigned WAIT_WAITER_READS = 2;
localparam int unsigned WAIT_BACKLOG_READS = 24;
localparam int unsigned WAIT_FIRST_SET = 1200;
localparam int unsigned WAIT_ENTRY_LIMIT = 64;
localparam int unsigned WAIT_HOLD_CYCLES = 400;
localparam int unsigned WAIT_QUIET_CYCLES = 32;
localparam int unsigned WAIT_SETUP_CYCLES = 3000;
localparam int unsigned WAIT_BURST_CYCLES = 2000;
localparam int unsigned WAIT_MARGIN_CYCLES = 8;

// Cycles by which the port counts of trackers held or reserved may lag the home: a grant reserves its tracker
// up to three cycles before it is seen on RSP_OUT, and an ended tracker counts for one cycle more
localparam int unsigned WAIT_LAG_TRACKERS = 4;

int unsigned wait_reads_done;
int wait_held_peak;
int wait_slack_low;

// The j-th line that a reader reads, which another CA holds in M
function automatic logic [LINE_W-1:0] wait_line(input int reader, input int unsigned index, output int owner);
  owner = (reader + 1 + int'(index % (NUM_CA - 1))) % NUM_CA;
  return line_in_set(WAIT_FIRST_SET + owner * NUM_CA + reader, index / (NUM_CA - 1));
endfunction

// Reads of each CA: two for a waiter, whose first takes its first tracker, and a backlog for the others
function automatic int unsigned wait_reads_of(input int reader);
  return reader < WAIT_WAITERS ? WAIT_WAITER_READS : WAIT_BACKLOG_READS;
endfunction

// Port estimate of the trackers an agent holds or has reserved: requests that left its buffer and were not
// retried, less those ended, plus grants not yet resent and requests in its buffer
function automatic int wait_held_of(input int agent);
  return int'(fair_credits_of[agent]) - int'(fair_retries[agent][0] + fair_retries[agent][1]) -
      int'(u_ref.finished_by_agent[agent]) + int'(fair_grants[agent][0] + fair_grants[agent][1]) -
      int'(fair_resends[agent][0] + fair_resends[agent][1]) + int'(press_req_of[agent] - press_crd_of[agent]);
endfunction

// Trackers left beyond what a grant needs under the admission rule, F - 1 less what is owed, with no minimum
// set. An agent seen with nothing held is counted as owed, which the lag can only overstate.
function automatic int wait_slack(output int held);
  int owed;
  held = 0;
  owed = 0;
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    int mine;
    mine = wait_held_of(agent);
    held += mine;
    if (mine <= 0) owed++;
  end
  return int'(NUM_TRK) - held - int'(WAIT_LAG_TRACKERS) - 1 - owed;
endfunction

// Waiters (CAs 0 to 9, class 1) each have one read retried, and CAs 10 to 15 (class 0) a backlog of 23 each,
// while partition 3 is owed every tracker beyond the agents' first. Releasing the trackers then gives up to one
// grant a cycle. Under weights of 15 and 1 an engine that does not age would grant the last waiter only after
// about 16 grants per waiter, or after the whole backlog, later than the bound at an aging limit of 1.
task automatic test_qos_grant_wait();
  int unsigned waited;
  int unsigned expected_done;
  int unsigned waiters;
  int unsigned backlog;
  int unsigned reads;
  int unsigned without_aging;
  longint unsigned hold_until;
  int held;
  int slack;
  review_settle();

  // The bound assumes RSP_OUT credits returned at once
  u_fabric.credit_delay_max = 0;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    ca_entry_limit[agent] = WAIT_ENTRY_LIMIT;
    ca_slot_limit[agent]  = AGENT_SLOTS;
    ca_class_select[agent] = agent < WAIT_WAITERS ? 2'b11 : 2'b10;
  end
  set_qos(WAIT_WEIGHT_HEAVY, 1, WAIT_AGING_LIMIT);
  grant_clear();
  grant_bound = grant_wait_bound(WAIT_AGING_LIMIT);
  $display("INFO qos_grant_wait: weights %0d and 1, aging limit %0d, grant wait bound %0d cycles", WAIT_WEIGHT_HEAVY,
           WAIT_AGING_LIMIT, grant_bound);

  // Owners take the lines in M
  reads = 0;
  for (int reader = 0; reader < NUM_CA; reader++) begin
    for (int unsigned index = 0; index < wait_reads_of(reader); index++) begin
      fork
        automatic int target = reader;
        automatic int unsigned step = index;
        begin
          int owner;
          logic [LINE_W-1:0] line;
          line = wait_line(target, step, owner);
          ca_write(owner, addr_of(line, 0), {16'h6a17, 8'(owner), 8'(target), 32'(step)});
        end
      join_none
      reads++;
    end
  end
  wait fork;

  // Owe partition 3 every tracker beyond the agents' first, then send every read
  // The fabric holds back every CA's RSP_IN flits for a while, so each CA keeps its first tracker and its
  // other reads are retried, whatever order they reach the home in.
  reg_write(REG_TRK_MIN0 + 12'hC, GRANT_TRIGGER_RESERVE);
  repeat (GRANT_PAUSE_CYCLES + 2) @(posedge clk);
  hold_until = u_fabric.cycle + WAIT_HOLD_CYCLES;
  for (int agent = 0; agent < NUM_CA; agent++) u_fabric.rsp_in_last[agent] = hold_until;
  wait_reads_done = 0;
  for (int reader = 0; reader < NUM_CA; reader++) begin
    for (int unsigned index = 0; index < wait_reads_of(reader); index++) begin
      fork
        automatic int target = reader;
        automatic int unsigned step = index;
        begin
          int owner;
          logic [LINE_BITS-1:0] data;
          ca_read(target, addr_of(wait_line(target, step, owner), 0), data);
          wait_reads_done++;
        end
      join_none
    end
  end

  // Wait until the first reads are done and no request or retry has come for a while
  expected_done = NUM_CA;
  for (waited = 0; waited < WAIT_SETUP_CYCLES; waited++) begin
    int unsigned buffered;
    buffered = 0;
    for (int agent = 0; agent < NUM_AGENTS; agent++) buffered += press_req_of[agent] - press_crd_of[agent];
    if (buffered == 0 && u_fabric.cycle > hold_until && wait_reads_done >= expected_done &&
        cycle - press_last_fresh > WAIT_QUIET_CYCLES && cycle - grant_last_retry > WAIT_QUIET_CYCLES)
      break;
    @(posedge clk);
  end
  waiters = 0;
  backlog = 0;
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    if (grant_agent_pending[agent][1] != 0) waiters++;
    backlog += grant_agent_pending[agent][0];
  end
  $display("INFO qos_grant_wait: %0d reads, %0d done, %0d agents wait in class 1, %0d retries of class 0 pending",
           reads, wait_reads_done, waiters, backlog);

  // The backlog must outlast the bound for an engine that serves class 1 only by weight
  if (waited == WAIT_SETUP_CYCLES)
    test_error($sformatf("the retries did not settle in %0d cycles", WAIT_SETUP_CYCLES));
  if (wait_reads_done != expected_done)
    test_error($sformatf("%0d reads done before the release, %0d expected", wait_reads_done, expected_done));
  without_aging = (WAIT_WEIGHT_HEAVY + 1) * waiters;
  if (backlog + waiters < without_aging) without_aging = backlog + waiters;
  $display("INFO qos_grant_wait: without aging the last waiter would wait about %0d grants", without_aging);
  if (waiters < WAIT_WAITERS || without_aging < grant_bound + WAIT_MARGIN_CYCLES)
    test_error($sformatf("%0d waiters and %0d retries of class 0 cannot outlast the bound of %0d", waiters, backlog,
                         grant_bound));

  // Release the trackers and check the bound from the end of the pause
  grant_other_flits = 0;
  grant_fresh_requests = 0;
  wait_held_peak = 0;
  wait_slack_low = NUM_TRK;
  reg_write(REG_TRK_MIN0 + 12'hC, 0);
  @(posedge clk);
  if (cycle > trk_min3_written + 2)
    test_error($sformatf("the release write was not seen (last TRK_MIN3 write in cycle %0d)", trk_min3_written));
  grant_bound_from = trk_min3_written + GRANT_PAUSE_CYCLES + 1;
  grant_bound_on = 1'b1;
  grant_on = 1'b1;
  for (waited = 0; waited < WAIT_BURST_CYCLES; waited++) begin
    if (press_retries[0] == press_grants[0] && press_retries[1] == press_grants[1]) break;
    @(posedge clk);
    slack = wait_slack(held);
    if (held > wait_held_peak) wait_held_peak = held;
    if (slack < wait_slack_low) wait_slack_low = slack;
  end
  grant_on = 1'b0;
  grant_bound_on = 1'b0;

  // Nothing may have broken the bound's conditions, and no retry may be left
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    for (int qos = 0; qos < NUM_QOS; qos++) begin
      if (grant_agent_pending[agent][qos] != 0)
        test_error($sformatf("agent %0d class %0d still waits %0d cycles after the bound's start", agent, qos,
                             cycle - grant_bound_from));
    end
  end
  if (grant_other_flits != 0 || grant_fresh_requests != 0)
    test_error($sformatf("%0d RSP_OUT flits other than grants and %0d fresh requests while the bound was checked",
                         grant_other_flits, grant_fresh_requests));
  if (wait_slack_low < 0)
    test_error($sformatf("trackers fell %0d short of what a grant needs, so a grant could be refused",
                         -wait_slack_low));
  $display(
      "INFO qos_grant_wait: %0d grants in %0d cycles from cycle %0d, longest waits %0d (class 0) and %0d (class 1), at most %0d trackers held or reserved, slack at least %0d",
      grant_bound_checked, waited, grant_bound_from, grant_worst_wait[0], grant_worst_wait[1], wait_held_peak,
      wait_slack_low);
  if (grant_bound_checked < waiters + backlog)
    test_error($sformatf("%0d grants checked, %0d retries were pending", grant_bound_checked, waiters + backlog));
  report_figure("grant_wait_worst_cycles", real'(grant_worst_wait[1]), real'(grant_bound), 1'b0);

  // Let the reads finish
  for (waited = 0; waited < WAIT_BURST_CYCLES && wait_reads_done < reads; waited++) @(posedge clk);
  if (wait_reads_done != reads) test_error($sformatf("%0d of %0d reads done", wait_reads_done, reads));
  wait fork;
  set_qos(1, 1, 128);
  for (int agent = 0; agent < NUM_CA; agent++) ca_class_select[agent] = 2'b00;
  review_finish(20000);
  check_grants_settled();
endtask

// ---------------------------------------------------------------------------
// Ingress aging of a request that finds its agent's buffer empty

localparam int unsigned HEAD_AGING_LIMIT = 4;
localparam int unsigned HEAD_FIRST_PROBE = 12;
localparam int unsigned HEAD_ROUNDS = 40;
localparam int unsigned HEAD_MIN_CHECKED = 100;
localparam int unsigned HEAD_MIN_WAITED = 20;

int unsigned head_probe_done;

// Class 0 streams forwarded reads and evicts from CAs 0 to 11 and keeps their buffers full. CAs 12 to 15
// send single class 1 reads together, each into an empty buffer, so that without aging the last of them would
// wait for about 16 picks per probe ahead of it.
task automatic test_qos_head_start();
  int unsigned checked;
  int unsigned waited;
  int unsigned worst;
  review_settle();
  for (int agent = 0; agent < NUM_CA; agent++) begin
    ca_entry_limit[agent] = CA_ENTRIES;
    ca_slot_limit[agent]  = AGENT_SLOTS;
    ca_class_select[agent] = agent < HEAD_FIRST_PROBE ? 2'b10 : 2'b11;
  end
  for (int agent = HEAD_FIRST_PROBE; agent < NUM_CA; agent++) ca_entry_limit[agent] = WAIT_ENTRY_LIMIT;

  // Start the stream
  for (int owner = 0; owner < NUM_CA; owner++) begin
    for (int index = 0; index < SLOT_OWNED_LINES; index++) begin
      fork
        automatic int writer = owner;
        automatic int unsigned line_index = index;
        ca_write(writer, addr_of(slot_line(writer, line_index), 0), {16'h5107, 16'(writer), 32'(line_index)});
      join_none
    end
  end
  wait fork;
  slot_stop = 1'b0;
  slot_done = 0;
  for (int agent = 0; agent < HEAD_FIRST_PROBE; agent++) begin
    for (int thread = 0; thread < 2 * SLOT_THREADS; thread++) begin
      fork
        automatic int worker = agent;
        slot_worker(worker);
      join_none
    end
  end
  repeat (SLOT_WARMUP_CYCLES) @(posedge clk);

  // Count from here under weights 15 and 1
  set_qos(15, 1, HEAD_AGING_LIMIT);
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    aging_fresh_checked[agent] = 0;
    aging_fresh_waited[agent] = 0;
    aging_fresh_worst[agent] = 0;
  end
  aging_checked = 0;
  aging_worst_others = 0;
  aging_on = 1'b1;

  // Send the probes in rounds
  for (int round = 0; round < HEAD_ROUNDS; round++) begin
    head_probe_done = 0;
    for (int agent = HEAD_FIRST_PROBE; agent < NUM_CA; agent++) begin
      fork
        automatic int prober = agent;
        automatic int unsigned step = round;
        begin
          logic [LINE_BITS-1:0] data;
          ca_read(prober, addr_of(LINE_W'({8'd13, 8'(prober), 4'd0, 18'(step)}), 0), data);
          head_probe_done++;
        end
      join_none
    end
    while (head_probe_done < NUM_CA - HEAD_FIRST_PROBE) @(posedge clk);
    repeat ($urandom_range(60, 20)) @(posedge clk);
    if (round % 10 == 9)
      $display("INFO qos_head_start: cycle %0d, %0d rounds, %0d stream pairs done", cycle, round + 1, slot_done);
  end

  // Probes checked from the cycle after their arrival
  checked = 0;
  waited = 0;
  worst = 0;
  for (int agent = HEAD_FIRST_PROBE; agent < NUM_CA; agent++) begin
    checked += aging_fresh_checked[agent];
    waited += aging_fresh_waited[agent];
    if (aging_fresh_worst[agent] > worst) worst = aging_fresh_worst[agent];
  end
  $display(
      "INFO qos_head_start: %0d probe requests found their buffer empty, %0d saw more than %0d other picks, at most %0d, bound %0d",
      checked, waited, HEAD_AGING_LIMIT, worst, HEAD_AGING_LIMIT + INGRESS_AGED_OTHERS);
  aging_report("qos_head_start", "probes and stream, weights 15 and 1");
  if (checked < HEAD_MIN_CHECKED)
    test_error($sformatf("only %0d probe requests checked from an empty buffer, %0d expected", checked,
                         HEAD_MIN_CHECKED));
  if (waited < HEAD_MIN_WAITED)
    test_error($sformatf("only %0d probe requests waited past the aging limit, so the stream did not contend", waited));
  report_figure("fresh_head_other_picks", real'(worst), real'(HEAD_AGING_LIMIT + INGRESS_AGED_OTHERS), 1'b0);

  // Drain
  set_qos(1, 1, 128);
  slot_stop = 1'b1;
  wait fork;
  aging_on = 1'b0;
  for (int agent = 0; agent < NUM_CA; agent++) ca_class_select[agent] = 2'b00;
  review_finish(20000);
  check_grants_settled();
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
    "qos_grant_wait": begin
      watchdog_cycles = 60000;
      fork
        test_qos_grant_wait();
      join
    end
    "qos_head_start": begin
      watchdog_cycles = 60000;
      fork
        test_qos_head_start();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
