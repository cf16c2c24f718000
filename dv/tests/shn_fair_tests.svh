// Fair-sharing and isolation tests

localparam int unsigned FAIR_THREADS = 16;
localparam int unsigned HOT_LINES = 12;
localparam int unsigned HOT_FIRST_SET = 700;
localparam int unsigned STORM_MIN_RETRIES = 200;
localparam int unsigned VICTIM_MIN_RETRIES = 200;
localparam int unsigned VICTIM_MIN_GRANTS = 200;
localparam int unsigned VICTIM_RATE_PERCENT = 5;
localparam int unsigned VICTIM_HELD_LINES = 8;
localparam int unsigned SHARE_MIN_RETRIES = 2000;
localparam int unsigned SHARE_MIN_GRANTS = 2000;
localparam int unsigned STREAM_MIN_RETRIES = 1000;
localparam int unsigned FAIR_HOT_LINES = 16;
localparam int unsigned FAIR_MEMORY_THREADS = 0;
localparam int unsigned FAIR_WRITER_THREADS = 16;
localparam int unsigned FAIR_READER_THREADS = 4;
localparam int unsigned FAIR_WARMUP_CYCLES = 3000;
localparam int unsigned FAIR_SAMPLE_CYCLES = 64;
localparam int unsigned FAIR_NEAR_FULL = NUM_TRK - 8;
localparam int unsigned ISOLATION_FIRST_SET = 1900;
localparam int unsigned ISOLATION_MIN_RETRIES = 50;
localparam int unsigned ISOLATION_MIN_WAIT_CYCLES = 1000;
localparam int unsigned ISOLATION_MIN_SAMPLES = 100;
localparam int unsigned TRIGGER_RESERVE = 60;
localparam int unsigned TRIGGER_CYCLES = 5000;

// Retries, grants and resends per agent and class
int unsigned fair_retries[NUM_AGENTS][NUM_QOS];
int unsigned fair_grants[NUM_AGENTS][NUM_QOS];
int unsigned fair_resends[NUM_AGENTS][NUM_QOS];
int unsigned fair_fresh[NUM_AGENTS];
longint unsigned fair_open_retry[NUM_AGENTS][NUM_QOS][$];
int unsigned fair_matched_waits[NUM_AGENTS][$];
int unsigned fair_busy_peak;

// Port estimate of the trackers in use: requests that left the request buffer (credit returned)
// and were not retried, less the transactions the reference model has ended
int unsigned fair_credits;
int unsigned fair_retry_total;
int unsigned fair_req_flits;
int fair_trk_in_use;
int fair_trk_peak;
int fair_trk_at_retry;
int fair_buffer_peak;
int unsigned fair_near_full_cycles;
int unsigned fair_sampled_cycles;

// Isolation bookkeeping
logic iso_on;
logic iso_a_line[logic [LINE_W-1:0]];
int unsigned iso_victims;
int unsigned iso_a_victims;
int unsigned iso_a_wait_cycles;
int unsigned fair_credits_of[NUM_AGENTS];
int iso_a_in_use;
int iso_a_lowest_waiting;

initial begin
  iso_on = 1'b0;
  iso_victims = 0;
  iso_a_victims = 0;
  iso_a_wait_cycles = 0;
  iso_a_lowest_waiting = NUM_TRK;
  fair_busy_peak = 0;
  fair_credits = 0;
  fair_retry_total = 0;
  fair_req_flits = 0;
  fair_occupancy_clear();
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    fair_fresh[agent] = 0;
    fair_credits_of[agent] = 0;
    for (int qos = 0; qos < NUM_QOS; qos++) begin
      fair_retries[agent][qos] = 0;
      fair_grants[agent][qos]  = 0;
      fair_resends[agent][qos] = 0;
    end
  end
end

// Watch retries, grants and resends at the home's ports
always @(posedge clk) begin
  if (!rst_n) begin
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      for (int qos = 0; qos < NUM_QOS; qos++) fair_open_retry[agent][qos].delete();
    end
  end else begin
    if (rsp_out_valid && rsp_out_flit.dst < NUM_AGENTS) begin
      if (rsp_out_flit.opcode == RSPO_RETRY) begin
        fair_retries[rsp_out_flit.dst][rsp_out_flit.qos]++;
        fair_open_retry[rsp_out_flit.dst][rsp_out_flit.qos].push_back(cycle);
      end else if (rsp_out_flit.opcode == RSPO_CREDIT_GRANT) begin
        fair_grants[rsp_out_flit.dst][rsp_out_flit.qos]++;

        // Match each grant to the oldest retry it answers
        if (fair_open_retry[rsp_out_flit.dst][rsp_out_flit.qos].size() != 0) begin
          fair_matched_waits[rsp_out_flit.dst].push_back(
              int'(cycle - fair_open_retry[rsp_out_flit.dst][rsp_out_flit.qos].pop_front()));
        end
      end
    end
    if (req_valid && req_flit.src < NUM_AGENTS) begin
      if (req_flit.allow_retry) fair_fresh[req_flit.src]++;
      else fair_resends[req_flit.src][req_flit.qos]++;
    end
    if ($countones(slot_busy) > fair_busy_peak) fair_busy_peak = $countones(slot_busy);

    // Estimate the trackers in use and the request-buffer occupancy
    if (req_valid) fair_req_flits++;
    if (crd_valid) fair_credits++;
    if (crd_valid && crd_agent < NUM_AGENTS) fair_credits_of[crd_agent]++;
    if (rsp_out_valid && rsp_out_flit.opcode == RSPO_RETRY) fair_retry_total++;
    fair_trk_in_use = int'(fair_credits) - int'(fair_retry_total) - int'(u_ref.transactions_checked);
    if (fair_trk_in_use > fair_trk_peak) fair_trk_peak = fair_trk_in_use;
    if (int'(fair_req_flits - fair_credits) > fair_buffer_peak) fair_buffer_peak = int'(fair_req_flits - fair_credits);
    if (fair_trk_in_use >= int'(NUM_TRK) - 8) fair_near_full_cycles++;
    fair_sampled_cycles++;
    if (rsp_out_valid && rsp_out_flit.opcode == RSPO_RETRY && fair_trk_in_use < fair_trk_at_retry)
      fair_trk_at_retry = fair_trk_in_use;

    // Victim snoops, and cycles in which partition A has a retried request waiting
    if (iso_on) begin
      int a_waiting;
      if (req_valid && req_flit.src < 8 && req_flit.allow_retry &&
          req_flit.opcode inside {REQ_RD_SHARED, REQ_RD_UNIQUE}) begin
        iso_a_line[req_flit.addr[PA_W-1:LINE_OFFSET_W]] = 1'b1;
      end
      if (snp_valid && snp_flit.htid >= HTID_W'(NUM_TRK)) begin
        iso_victims++;
        if (iso_a_line.exists(snp_flit.line)) begin
          iso_a_victims++;
          if (iso_a_victims <= 5)
            $display("INFO uc_isolation: victim snoop htid %0d to ca%0d for A's line %h", snp_flit.htid,
                     snp_flit.dst, snp_flit.line);
        end
      end
      a_waiting = 0;
      iso_a_in_use = 0;
      for (int agent = 0; agent < 8; agent++) begin
        a_waiting += retried_waiting[agent];
        iso_a_in_use += int'(fair_credits_of[agent]) - int'(fair_retries[agent][0] + fair_retries[agent][1]) -
            int'(u_ref.finished_by_agent[agent]);
      end
      if (a_waiting > 0) begin
        iso_a_wait_cycles++;
        if (iso_a_in_use < iso_a_lowest_waiting) iso_a_lowest_waiting = iso_a_in_use;
      end
    end
  end
end

function automatic void fair_occupancy_clear();
  fair_trk_peak = 0;
  fair_trk_at_retry = NUM_TRK;
  fair_buffer_peak = 0;
  fair_near_full_cycles = 0;
  fair_sampled_cycles = 0;
endfunction

function automatic void fair_occupancy_report(input string name);
  $display("INFO %s: port estimate of trackers in use peaked at %0d, at least %0d in %0d of %0d cycles", name,
           fair_trk_peak, NUM_TRK - 8, fair_near_full_cycles, fair_sampled_cycles);
  $display("INFO %s: fewest trackers in use at a retry %0d, request buffer peaked at %0d", name,
           fair_trk_at_retry, fair_buffer_peak);
endfunction

// Write one word of a hot line, so that requests wait in same-line chains
function automatic logic [LINE_W-1:0] hot_line(input int unsigned first_set, input int unsigned index);
  return line_in_set(first_set + index, 0);
endfunction

task automatic hot_worker(input int agent, input int unsigned thread, input int unsigned first_set,
                          input int unsigned lines);
  int unsigned count;
  count = 0;
  while (!stream_stop) begin
    logic [LINE_W-1:0] line;
    line = hot_line(first_set, $urandom_range(lines - 1, 0));
    ca_write(agent, addr_of(line, $urandom_range(7, 0)), {8'(agent), 8'(thread), 48'(count)});
    count++;
  end
endtask

// Start the retries for the isolation test. Streams of misses to memory do not fill the trackers
// at the reset configuration, so partition 3, which has no agents, is owed 60 trackers until agents
// of both halves are retried. Its minimum then returns to zero, unless +keep_reserve is given, as
// the suite does.
task automatic fair_start_retries(input string name);
  int unsigned low_before;
  int unsigned high_before;
  int unsigned waited;
  low_before = retries_of(0, 8);
  high_before = retries_of(8, NUM_CA);
  reg_write(REG_TRK_MIN0 + 12'hC, TRIGGER_RESERVE);
  waited = 0;
  while ((retries_of(0, 8) == low_before || retries_of(8, NUM_CA) == high_before) && waited < TRIGGER_CYCLES) begin
    @(posedge clk);
    waited++;
  end
  if (!$test$plusargs("keep_reserve")) reg_write(REG_TRK_MIN0 + 12'hC, 0);
  $display("INFO %s: partition 3 owed %0d trackers for %0d cycles, %0d retries by then, minimum now %0d", name,
           TRIGGER_RESERVE, waited, retries_of(0, NUM_CA) - low_before - high_before,
           $test$plusargs("keep_reserve") ? TRIGGER_RESERVE : 0);
endtask

// Let every CA use all of its cache entries and request slots
task automatic fair_deep_agents();
  for (int agent = 0; agent < NUM_CA; agent++) begin
    ca_entry_limit[agent] = CA_ENTRIES;
    ca_slot_limit[agent]  = AGENT_SLOTS;
  end
endtask

function automatic int unsigned retries_of(input int first, input int last);
  int unsigned total;
  total = 0;
  for (int agent = first; agent < last; agent++) total += fair_retries[agent][0] + fair_retries[agent][1];
  return total;
endfunction

function automatic int unsigned grants_of(input int first, input int last);
  int unsigned total;
  total = 0;
  for (int agent = first; agent < last; agent++) total += fair_grants[agent][0] + fair_grants[agent][1];
  return total;
endfunction

// At rest every retried request has had exactly one grant and one resend
task automatic check_grants_settled();
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    for (int qos = 0; qos < NUM_QOS; qos++) begin
      if (fair_grants[agent][qos] != fair_retries[agent][qos] ||
          fair_resends[agent][qos] != fair_grants[agent][qos]) begin
        test_error($sformatf("agent %0d class %0d: %0d retries, %0d grants, %0d resends", agent, qos,
                             fair_retries[agent][qos], fair_grants[agent][qos], fair_resends[agent][qos]));
      end
    end
  end
endtask

// ---------------------------------------------------------------------------
// Retry storm

int unsigned storm_finished;

// Half the threads read or write fresh lines, half write a few hot lines
task automatic storm_worker(input int agent, input int unsigned thread, input int unsigned count);
  for (int unsigned index = 0; index < count; index++) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] value;
    line = LINE_W'({8'd7, 8'(agent), 4'(thread), 18'(index)});
    if (thread >= FAIR_THREADS / 2) begin
      line = hot_line(HOT_FIRST_SET, $urandom_range(HOT_LINES - 1, 0));
      ca_write(agent, addr_of(line, $urandom_range(7, 0)), {8'(agent), 8'(thread), 48'(index)});
    end else if ($urandom_range(3, 0) == 0) begin
      ca_write(agent, addr_of(line, index % 8), {8'(agent), 8'(thread), 48'(index)});
    end else begin
      ca_read(agent, addr_of(line, 0), value);
    end
  end
  storm_finished++;
endtask

// Sixteen CAs with sixteen threads each overfill the 128 trackers at the reset configuration
task automatic test_retry_storm();
  int unsigned per_thread;
  int unsigned retried;
  int unsigned granted;
  if (!$value$plusargs("storm_txns=%d", per_thread)) per_thread = 24;
  settle();
  fair_deep_agents();
  fair_occupancy_clear();
  storm_finished = 0;

  // Start every thread
  for (int agent = 0; agent < NUM_CA; agent++) begin
    for (int thread = 0; thread < FAIR_THREADS; thread++) begin
      fork
        automatic int worker = agent;
        automatic int lane = thread;
        storm_worker(worker, lane, per_thread);
      join_none
    end
  end

  // Report progress until every thread is done
  while (storm_finished < NUM_CA * FAIR_THREADS) begin
    repeat (2000) @(posedge clk);
    $display("INFO retry_storm: cycle %0d, %0d of %0d threads done, %0d retries, %0d grants, %0d trackers", cycle,
             storm_finished, NUM_CA * FAIR_THREADS, retries_of(0, NUM_AGENTS), grants_of(0, NUM_AGENTS),
             fair_trk_in_use);
  end
  wait fork;
  wait_idle(20000);

  // Retry and grant must both have run, in both classes
  retried = retries_of(0, NUM_AGENTS);
  granted = grants_of(0, NUM_AGENTS);
  fair_occupancy_report("retry_storm");
  $display("INFO retry_storm: %0d requests at most outstanding, %0d retries, %0d grants, matched wait p99 %0d",
           fair_busy_peak, retried, granted, percentile(fair_matched_waits[0], 99));
  for (int qos = 0; qos < NUM_QOS; qos++) begin
    int unsigned class_retries;
    class_retries = 0;
    for (int agent = 0; agent < NUM_AGENTS; agent++) class_retries += fair_retries[agent][qos];
    $display("INFO retry_storm: class %0d saw %0d retries", qos, class_retries);
    if (class_retries == 0) test_error($sformatf("class %0d was never retried", qos));
  end
  if (retried < STORM_MIN_RETRIES)
    test_error($sformatf("only %0d retries, at least %0d expected with the trackers full", retried,
                         STORM_MIN_RETRIES));
  check_grants_settled();
endtask

task automatic run_retry_storm();
  watchdog_cycles = 200000;
  test_retry_storm();
endtask

// ---------------------------------------------------------------------------
// Fair sharing

logic [LINE_W-1:0] victim_held[$];

// Window counters at the ports, and tracker occupancy read from STATUS.TRK_FREE
logic fair_sampling;
longint unsigned fair_window_cycle;
int unsigned fair_window_fresh;
int unsigned fair_window_accepted;
int unsigned fair_window_retries;
int unsigned fair_window_grants;
int unsigned fair_occ_samples;
longint unsigned fair_occ_sum;
int unsigned fair_occ_peak;
int unsigned fair_occ_low;
int unsigned fair_occ_near_full;
longint unsigned fair_outstanding_sum;

initial fair_sampling = 1'b0;

function automatic int unsigned fresh_of(input int first, input int last);
  int unsigned total;
  total = 0;
  for (int agent = first; agent < last; agent++) total += fair_fresh[agent];
  return total;
endfunction

function automatic int unsigned accepted_of(input int first, input int last);
  int unsigned total;
  total = 0;
  for (int agent = first; agent < last; agent++) total += accepted_count[agent];
  return total;
endfunction

// Sample the trackers in use and the requests the agents hold until told to stop
task automatic fair_sample_trackers();
  logic [APB_DATA_W-1:0] status;
  while (fair_sampling) begin
    int unsigned in_use;
    reg_read(REG_STATUS, status);
    in_use = NUM_TRK - int'(status[15:8]);
    fair_occ_samples++;
    fair_occ_sum += in_use;
    if (in_use > fair_occ_peak) fair_occ_peak = in_use;
    if (in_use < fair_occ_low) fair_occ_low = in_use;
    if (in_use >= FAIR_NEAR_FULL) fair_occ_near_full++;
    for (int agent = 0; agent < NUM_CA; agent++) fair_outstanding_sum += $countones(slot_busy[agent]);
    repeat (FAIR_SAMPLE_CYCLES) @(posedge clk);
  end
endtask

// Open a measurement window
task automatic fair_window_start();
  fork_helper_enter("fair_window_start");
  fair_window_cycle = cycle;
  fair_window_fresh = fresh_of(0, NUM_CA);
  fair_window_accepted = accepted_of(0, NUM_CA);
  fair_window_retries = retries_of(0, NUM_CA);
  fair_window_grants = grants_of(0, NUM_CA);
  fair_occ_samples = 0;
  fair_occ_sum = 0;
  fair_occ_peak = 0;
  fair_occ_low = NUM_TRK;
  fair_occ_near_full = 0;
  fair_outstanding_sum = 0;
  fair_sampling = 1'b1;
  fork
    fair_sample_trackers();
  join_none
  fork_helper_leave("fair_window_start");
endtask

// Close the window and print offered load, admission rate and tracker occupancy
task automatic fair_window_report(input string name);
  real cycles;
  real samples;
  fair_sampling = 1'b0;
  cycles = real'(cycle - fair_window_cycle);
  samples = fair_occ_samples == 0 ? 1.0 : real'(fair_occ_samples);
  $display("INFO %s: %0.0f cycles, %0.1f requests held by the CAs on average, %0.3f fresh REQ flits per cycle",
           name, cycles, real'(fair_outstanding_sum) / samples,
           real'(fresh_of(0, NUM_CA) - fair_window_fresh) / cycles);
  $display("INFO %s: %0.3f requests accepted per cycle, %0.3f retries and %0.3f grants per cycle", name,
           real'(accepted_of(0, NUM_CA) - fair_window_accepted) / cycles,
           real'(retries_of(0, NUM_CA) - fair_window_retries) / cycles,
           real'(grants_of(0, NUM_CA) - fair_window_grants) / cycles);
  $display("INFO %s: trackers in use (STATUS.TRK_FREE) mean %0.1f, lowest %0d, peak %0d", name,
           real'(fair_occ_sum) / samples, fair_occ_low, fair_occ_peak);
  $display("INFO %s: at least %0d trackers in use in %0d of %0d samples", name, FAIR_NEAR_FULL, fair_occ_near_full,
           fair_occ_samples);
  if (fair_occ_samples == 0) test_error("no tracker occupancy sample was taken");
endtask

// Read hot lines and keep the copies until a writer's snoop takes them, so that the writes snoop
// sharers as well as the owner
task automatic hot_reader(input int agent, input int unsigned first_set, input int unsigned lines);
  while (!stream_stop) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] value;
    line = hot_line(first_set, $urandom_range(lines - 1, 0));
    if (ca_state(agent, line) != 3'd0) begin
      @(posedge clk);
      continue;
    end
    ca_read(agent, addr_of(line, 0), value);
  end
endtask

// Saturate class 0 from every CA other than skip with writes and reads of the hot lines. A CA holds
// at most one request per line, so with 16 lines up to 16 requests per CA wait in same-line chains,
// each on a tracker, and most of them snoop the line's last writer. The threads start while the home initializes, so the
// request buffers are full when its pipeline opens.
// Misses to memory are left out unless +memory_threads asks for them. They take admission slots
// and hold their trackers for little more than the memory round trip, which keeps the trackers
// short of full.
task automatic start_saturation(input int skip, input int unsigned region);
  int unsigned memory_threads;
  int unsigned writer_threads;
  int unsigned reader_threads;
  int unsigned lines;
  fork_helper_enter("start_saturation");
  if (!$value$plusargs("hot_lines=%d", lines)) lines = FAIR_HOT_LINES;
  if (!$value$plusargs("memory_threads=%d", memory_threads)) memory_threads = FAIR_MEMORY_THREADS;
  if (!$value$plusargs("writer_threads=%d", writer_threads)) writer_threads = FAIR_WRITER_THREADS;
  if (!$value$plusargs("reader_threads=%d", reader_threads)) reader_threads = FAIR_READER_THREADS;
  $display("INFO saturation: %0d memory, %0d hot-line writer and %0d hot-line reader threads per CA on %0d lines",
           memory_threads, writer_threads, reader_threads, lines);
  for (int agent = 0; agent < NUM_CA; agent++) begin
    if (agent == skip) continue;
    ca_class_select[agent] = 2'b10;
    for (int thread = 0; thread < memory_threads + writer_threads + reader_threads; thread++) begin
      fork
        automatic int worker = agent;
        automatic int lane = thread;
        automatic int unsigned memory_lanes = memory_threads;
        automatic int unsigned writer_lanes = writer_threads;
        automatic int unsigned hot_lines = lines;
        automatic int unsigned stream_region = region;
        if (lane < memory_lanes) stream_worker(worker, lane, stream_region);
        else if (lane < memory_lanes + writer_lanes) hot_worker(worker, lane, HOT_FIRST_SET, hot_lines);
        else hot_reader(worker, HOT_FIRST_SET, hot_lines);
      join_none
    end
  end
  fork_helper_leave("start_saturation");
endtask

// Wait for the home to finish its initialization with traffic already waiting
task automatic fair_settle();
  repeat (HOME_INIT_CYCLES) @(posedge clk);
  clear_review_logs();
endtask

// One fresh request of the victim: a read of a new line, or the eviction of its oldest line
task automatic victim_request(input int victim, input int unsigned number);
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] value;
  if (victim_held.size() >= VICTIM_HELD_LINES) begin
    line = victim_held.pop_front();
    ca_evict(victim, addr_of(line, 0));
  end else begin
    line = LINE_W'({8'd2, 8'(victim), 22'(number)});
    victim_held.push_back(line);
    ca_read(victim, addr_of(line, 0), value);
  end
endtask

// Fifteen agents saturate class 0 at the reset configuration while the victim sends requests at a
// 5% rate
task automatic test_perf_retry_fairness();
  int unsigned victim_cycles;
  int unsigned victim;
  int unsigned victim_events;
  int unsigned fresh_start;
  int unsigned victim_retries;
  int unsigned victim_grants;
  int unsigned stream_retries;
  if (!$value$plusargs("victim_cycles=%d", victim_cycles)) victim_cycles = 30000;
  victim = 1;
  settle();
  review_log_on = 1'b0;
  fair_deep_agents();
  ca_class_select[victim] = 2'b10;
  stream_stop = 1'b0;
  start_saturation(victim, 1);
  fair_settle();
  repeat (FAIR_WARMUP_CYCLES) @(posedge clk);
  $display("INFO perf_retry_fairness: cycle %0d, streamers retried %0d times since reset", cycle,
           retries_of(0, NUM_CA) - retries_of(victim, victim + 1));
  stream_retries = retries_of(0, NUM_CA) - retries_of(victim, victim + 1);
  fair_occupancy_clear();
  fair_window_start();

  // The victim sends a fresh request with a 5% chance each cycle
  $display("INFO perf_retry_fairness: victim ca%0d starts at cycle %0d for %0d cycles", victim, cycle,
           victim_cycles);
  retry_waits[victim].delete();
  fair_matched_waits[victim].delete();
  victim_retries = fair_retries[victim][0];
  victim_grants = fair_grants[victim][0];
  fresh_start = fair_fresh[victim];
  victim_events = 0;
  for (int unsigned step = 0; step < victim_cycles; step++) begin
    @(posedge clk);
    if ($urandom_range(99, 0) < VICTIM_RATE_PERCENT) begin
      fork
        automatic int unsigned number = victim_events;
        victim_request(victim, number);
      join_none
      victim_events++;
    end
    if (step % 5000 == 4999) begin
      $display("INFO perf_retry_fairness: cycle %0d, victim %0d retries, %0d grants, streamers %0d retries, %0d trackers",
               cycle, fair_retries[victim][0] - victim_retries, fair_grants[victim][0] - victim_grants,
               retries_of(0, NUM_CA) - retries_of(victim, victim + 1) - stream_retries, fair_trk_in_use);
    end
  end
  stream_retries = retries_of(0, NUM_CA) - retries_of(victim, victim + 1) - stream_retries;
  fair_window_report("perf_retry_fairness");
  fair_occupancy_report("perf_retry_fairness");
  stream_stop = 1'b1;
  wait fork;
  review_log_on = 1'b1;
  review_finish(20000);
  victim_retries = fair_retries[victim][0] - victim_retries;
  victim_grants  = fair_grants[victim][0] - victim_grants;

  // Victim wait from each retry to the next grant
  $display("INFO perf_retry_fairness: victim offered %0d fresh requests in %0d cycles (%0.2f%%)",
           fair_fresh[victim] - fresh_start, victim_cycles,
           100.0 * real'(fair_fresh[victim] - fresh_start) / real'(victim_cycles));
  $display("INFO perf_retry_fairness: victim %0d retries, %0d grants, %0d waits, worst %0d, streamers %0d retries",
           victim_retries, victim_grants, retry_waits[victim].size(), percentile(retry_waits[victim], 100),
           stream_retries);
  $display("INFO perf_retry_fairness: victim wait matched one grant per retry, p99 %0d, worst %0d",
           percentile(fair_matched_waits[victim], 99), percentile(fair_matched_waits[victim], 100));
  if (stream_retries < STREAM_MIN_RETRIES)
    test_error($sformatf("the streamers were retried %0d times, at least %0d needed to show full trackers",
                         stream_retries, STREAM_MIN_RETRIES));
  if (victim_retries < VICTIM_MIN_RETRIES)
    test_error($sformatf("the victim was retried %0d times, at least %0d needed", victim_retries,
                         VICTIM_MIN_RETRIES));
  if (victim_grants < VICTIM_MIN_GRANTS)
    test_error($sformatf("the victim was granted %0d times, at least %0d needed", victim_grants,
                         VICTIM_MIN_GRANTS));
  report_figure("victim_retry_grant_p99_cycles", real'(percentile(retry_waits[victim], 99)), 256.0, 1'b0);
  check_grants_settled();
endtask

task automatic run_perf_retry_fairness();
  watchdog_cycles = 200000;
  test_perf_retry_fairness();
endtask

// All sixteen agents saturate class 0 at the reset configuration; each one's share of accepted
// requests over the window
task automatic test_perf_stream_share();
  int unsigned fair_cycles;
  int unsigned accepted_start[NUM_CA];
  int unsigned agent_retries_start[NUM_CA];
  int unsigned retries_start;
  int unsigned grants_start;
  int unsigned window_retries;
  int unsigned window_grants;
  int unsigned total;
  real worst_share;
  if (!$value$plusargs("fair_cycles=%d", fair_cycles)) fair_cycles = 100000;
  settle();
  review_log_on = 1'b0;
  fair_deep_agents();
  stream_stop = 1'b0;
  start_saturation(-1, 3);
  fair_settle();
  repeat (FAIR_WARMUP_CYCLES) @(posedge clk);
  $display("INFO perf_stream_share: cycle %0d, agents retried %0d times since reset", cycle, retries_of(0, NUM_CA));
  fair_occupancy_clear();
  fair_window_start();
  for (int agent = 0; agent < NUM_CA; agent++) begin
    accepted_start[agent] = accepted_count[agent];
    agent_retries_start[agent] = retries_of(agent, agent + 1);
  end
  retries_start = retries_of(0, NUM_CA);
  grants_start = grants_of(0, NUM_CA);
  for (int unsigned step = 0; step < fair_cycles; step += 10000) begin
    repeat (10000) @(posedge clk);
    $display("INFO perf_stream_share: window cycle %0d of %0d, %0d retries, %0d grants, %0d trackers",
             step + 10000, fair_cycles, retries_of(0, NUM_CA) - retries_start, grants_of(0, NUM_CA) - grants_start,
             fair_trk_in_use);
  end
  total = 0;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    accepted_start[agent] = accepted_count[agent] - accepted_start[agent];
    total += accepted_start[agent];
  end
  window_retries = retries_of(0, NUM_CA) - retries_start;
  window_grants = grants_of(0, NUM_CA) - grants_start;
  fair_window_report("perf_stream_share");
  fair_occupancy_report("perf_stream_share");
  stream_stop = 1'b1;
  wait fork;

  // Share of each agent against one sixteenth
  worst_share = 0.0;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    real share;
    real deviation;
    share = total == 0 ? 0.0 : real'(accepted_start[agent]) / real'(total);
    deviation = (share - 1.0 / NUM_CA) * NUM_CA;
    if (deviation < 0.0) deviation = -deviation;
    if (deviation > worst_share) worst_share = deviation;
    $display("INFO perf_stream_share: ca%0d accepted %0d of %0d (share %0.4f), retried %0d times", agent,
             accepted_start[agent], total, share, retries_of(agent, agent + 1) - agent_retries_start[agent]);
  end
  $display("INFO perf_stream_share: %0d retries and %0d grants in the window", window_retries, window_grants);
  if (total < fair_cycles / 8) test_error($sformatf("only %0d requests accepted in the window", total));
  if (window_retries < SHARE_MIN_RETRIES || window_grants < SHARE_MIN_GRANTS)
    test_error($sformatf("only %0d retries and %0d grants in the window, so the agents did not contend",
                         window_retries, window_grants));
  report_figure("stream_share_max_deviation", worst_share, 0.10, 1'b0);
  review_log_on = 1'b1;
  review_finish(20000);
  check_grants_settled();
endtask

task automatic run_perf_stream_share();
  watchdog_cycles = 300000;
  test_perf_stream_share();
endtask

// ---------------------------------------------------------------------------
// Isolation

// Read B's own lines of the shared sets and keep them
task automatic isolation_set_worker(input int agent, input int unsigned sets);
  int unsigned count;
  count = 0;
  while (!stream_stop) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] value;
    line = line_in_set(ISOLATION_FIRST_SET + (count % sets), 8 + (agent - 8) * 16 + (count / sets) % 16);
    if (ca_state(agent, line) == 3'd0) begin
      ca_read(agent, addr_of(line, 0), value);
      set_fills[agent]++;
    end
    count++;
  end
endtask

// Stash lines of the shared sets into B's CAs from B's IO agents, so that installs fill B's ways there
logic iso_stash;
int unsigned iso_stash_writes;

initial iso_stash = 1'b0;

task automatic isolation_stash_worker(input int agent);
  int unsigned count;
  count = 0;
  while (!stream_stop) begin
    logic [LINE_W-1:0] line;
    line = line_in_set(ISOLATION_FIRST_SET + count % 2, 300 + (agent - NUM_CA) * 64 + (count / 2) % 64);
    io_write_stash(agent, addr_of(line, 0), {8'(agent), 8'h5C, 48'(count)}, '1, agent - NUM_CA, 1'b0,
                   8 + $urandom_range(7, 0));
    iso_stash_writes++;
    count++;
  end
endtask

task automatic test_uc_isolation();
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] occupancy;
  logic [LINE_W-1:0] held[$];
  int unsigned minimum;
  int unsigned samples;
  int unsigned below;
  int unsigned lowest;
  int unsigned total_fills;
  int unsigned a_retries;
  int unsigned a_grants;
  longint unsigned started;
  longint unsigned next_report;
  int unsigned sets;
  int a_waiting;
  minimum = 48;
  sets = 2;
  settle();
  fair_deep_agents();

  // A is CAs 0 to 7 on ways 0 to 7, B is CAs 8 to 15 on ways 8 to 15
  // The admission rule guarantees B only its agents' first trackers while A's minimum and the
  // 60 trackers owed to partition 3 are kept, so B's requests are not held to the 2,000-cycle
  // bound here. Their worst latency is printed.
  for (int agent = 8; agent < NUM_CA; agent++) set_partition(agent, 1);
  for (int agent = 8; agent < NUM_CA; agent++) u_checker.latency_free[agent] = 1'b1;
  if (iso_stash) begin
    for (int agent = NUM_CA + 2; agent < NUM_AGENTS; agent++) begin
      set_partition(agent, 1);
      u_checker.latency_free[agent] = 1'b1;
    end
    reg_write(REG_STASH_CTRL, 32'h2);
  end
  reg_write(REG_WAY_MASK0, 32'h00FF);
  reg_write(REG_WAY_MASK0 + 12'h4, 32'hFF00);
  reg_write(REG_TRK_MIN0, minimum);
  iso_on = 1'b1;
  iso_victims = 0;
  iso_a_wait_cycles = 0;
  a_retries = retries_of(0, 8);
  a_grants = grants_of(0, 8);
  stream_avoid_first = ISOLATION_FIRST_SET;
  stream_avoid_sets = sets;
  stream_stop = 1'b0;

  // A parks six lines in each shared set and streams memory reads elsewhere on eight threads per agent
  for (int set = 0; set < sets; set++) begin
    for (int index = 0; index < 6; index++) begin
      held.push_back(line_in_set(ISOLATION_FIRST_SET + set, index));
      fork
        automatic int owner = (set * 6 + index) % 8;
        automatic logic [LINE_W-1:0] line = line_in_set(ISOLATION_FIRST_SET + set, index);
        ca_read(owner, addr_of(line, 0), data);
      join_none
    end
  end
  for (int agent = 0; agent < 8; agent++) begin
    for (int thread = 0; thread < 8; thread++) begin
      fork
        automatic int worker = agent;
        automatic int lane = thread;
        stream_worker(worker, lane, 6);
      join_none
    end
  end

  // B streams memory reads and hot-line writes, and keeps refilling its ways of the shared sets
  for (int agent = 8; agent < NUM_CA; agent++) set_fills[agent] = 0;
  for (int agent = 8; agent < NUM_CA; agent++) begin
    for (int thread = 0; thread < 12; thread++) begin
      fork
        automatic int worker = agent;
        automatic int lane = thread;
        if (lane < 8) stream_worker(worker, lane, 8);
        else hot_worker(worker, lane, HOT_FIRST_SET, 8);
      join_none
    end
    fork
      automatic int worker = agent;
      isolation_set_worker(worker, sets);
    join_none
  end
  iso_stash_writes = 0;
  if (iso_stash) begin
    for (int agent = NUM_CA + 2; agent < NUM_AGENTS; agent++) begin
      fork
        automatic int worker = agent;
        isolation_stash_worker(worker);
      join_none
    end
  end
  fair_settle();
  fair_start_retries("uc_isolation");
  fair_occupancy_clear();
  iso_a_lowest_waiting = NUM_TRK;
  iso_a_wait_cycles = 0;
  started = cycle;
  a_retries = retries_of(0, 8);
  a_grants = grants_of(0, 8);

  // Sample A's trackers at every register read while A has a retried request waiting
  samples = 0;
  below = 0;
  lowest = NUM_TRK;
  total_fills = 0;
  next_report = cycle + 5000;
  while ((total_fills < 4 * 8 * sets || cycle < started + 20000) && cycle < watchdog_cycles - 60000) begin
    reg_read(REG_OCC_TRK0, occupancy);
    a_waiting = 0;
    for (int agent = 0; agent < 8; agent++) a_waiting += retried_waiting[agent];
    if (a_waiting > 0) begin
      samples++;
      if (occupancy[7:0] < minimum) below++;
      if (occupancy[7:0] < lowest) lowest = occupancy[7:0];
    end
    total_fills = 0;
    for (int agent = 8; agent < NUM_CA; agent++) total_fills += set_fills[agent];
    if (cycle >= next_report) begin
      $display("INFO uc_isolation: cycle %0d, B filled %0d lines, %0d samples with A waiting, %0d trackers", cycle,
               total_fills, samples, fair_trk_in_use);
      next_report += 5000;
    end
  end
  fair_occupancy_report("uc_isolation");
  stream_stop = 1'b1;
  wait fork;
  iso_on = 1'b0;
  a_retries = retries_of(0, 8) - a_retries;
  a_grants = grants_of(0, 8) - a_grants;
  $display("INFO uc_isolation: B filled %0d lines into %0d ways of %0d sets, %0d victim snoops",
           total_fills, 8 * sets, sets, iso_victims);
  $display("INFO uc_isolation: A waited %0d of %0d cycles, %0d retries, %0d grants, %0d samples, %0d below %0d",
           iso_a_wait_cycles, cycle - started, a_retries, a_grants, samples, below, minimum);
  $display("INFO uc_isolation: port estimate of A's trackers while A waited, lowest %0d against minimum %0d",
           iso_a_lowest_waiting, minimum);
  $display("INFO uc_isolation: B's worst request latency %0d cycles, not bounded in this test", u_checker.worst_free);

  // Stimulus checks: B overflowed its ways and A had to wait
  if (total_fills < 4 * 8 * sets) test_error("B did not stream four times its way capacity");
  if (iso_victims == 0) test_error("B caused no back-invalidation, so its ways never overflowed");
  if (a_retries < ISOLATION_MIN_RETRIES || a_grants < ISOLATION_MIN_RETRIES ||
      iso_a_wait_cycles < ISOLATION_MIN_WAIT_CYCLES) begin
    test_error($sformatf("A waited %0d cycles with %0d retries and %0d grants, too little to test its minimum",
                         iso_a_wait_cycles, a_retries, a_grants));
  end
  if (samples < ISOLATION_MIN_SAMPLES)
    test_error($sformatf("only %0d register samples while A waited", samples));

  // No back-invalidation touched A's lines, and A still holds the lines it parked
  foreach (held[index]) begin
    if (ca_state(index % 8, held[index]) == 3'd0) test_error($sformatf("A lost line %h", held[index]));
  end
  if (iso_a_victims != 0) test_error($sformatf("%0d victim snoops for A's lines", iso_a_victims));
  if (below != 0)
    test_error($sformatf("A held %0d trackers in %0d of %0d samples, below its minimum %0d", lowest, below,
                         samples, minimum));
  if (iso_stash) begin
    stash_report("uc_isolation_stash");
    if (stash_seen(STASH_SEEN_TAKEN) == 0) test_error("no stash was installed in B's ways");
  end
  report_figure("isolation_a_back_invalidations", real'(iso_a_victims), 0.0, 1'b0);
  report_figure("isolation_a_lowest_trackers_while_waiting", real'(samples == 0 ? 0 : lowest), real'(minimum),
                1'b1);
  review_finish(20000);
endtask

task automatic run_uc_isolation();
  watchdog_cycles = 300000;
  test_uc_isolation();
endtask

task automatic run_uc_isolation_stash();
  watchdog_cycles = 300000;
  iso_stash = 1'b1;
  test_uc_isolation();
  stash_check_counts();
endtask

// ---------------------------------------------------------------------------
// Fresh requests wait behind an agent of their partition and class

localparam int unsigned WAIT_CLASS_SCARCE_MIN = 108;
localparam int unsigned WAIT_CLASS_ANSWER_CYCLES = 60;

task automatic test_dir_admit_wait_class();
  logic [LINE_BITS-1:0] data;
  int unsigned retries_before[NUM_CA];
  int unsigned waited;
  int holder;
  int same_class;
  int other_class;
  int other_part;
  holder = 0;
  same_class = 2;
  other_class = 1;
  other_part = 3;
  review_settle();
  for (int agent = 0; agent < NUM_CA; agent++) retries_before[agent] = retry_count[agent];

  // Put the holder and the same-class agent in class 0, the other-class agent in class 1
  ca_class_select[holder] = 2'b10;
  ca_class_select[same_class] = 2'b10;
  ca_class_select[other_class] = 2'b11;
  ca_class_select[other_part] = 2'b10;
  set_partition(other_part, 1);

  // Leave no slack, so that only a first tracker is admitted
  // Partition 2 has no agents, and its minimum with the 20 agent reserves owes all 128 trackers.
  reg_write(REG_TRK_MIN0 + 12'h8, WAIT_CLASS_SCARCE_MIN);

  // The holder takes its first tracker and is retried on its second request
  $display("INFO dir_admit_wait_class: ca%0d sends two reads of class 0", holder);
  fork
    ca_read(holder, addr_of(LINE_W'({8'd9, 8'd0, 26'd1}), 0), data);
    ca_read(holder, addr_of(LINE_W'({8'd9, 8'd0, 26'd2}), 0), data);
  join_none
  waited = 0;
  while (retry_count[holder] == retries_before[holder] && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  if (retry_count[holder] == retries_before[holder]) test_error("the holder's second read was not retried");
  $display("INFO dir_admit_wait_class: ca%0d retried after %0d cycles and waits for a grant", holder, waited);

  // Idle agents send their first request while the holder waits
  fork
    ca_read(same_class, addr_of(LINE_W'({8'd9, 8'd2, 26'd1}), 0), data);
    ca_read(other_class, addr_of(LINE_W'({8'd9, 8'd1, 26'd1}), 0), data);
    ca_read(other_part, addr_of(LINE_W'({8'd9, 8'd3, 26'd1}), 0), data);
  join_none
  repeat (WAIT_CLASS_ANSWER_CYCLES) @(posedge clk);
  $display("INFO dir_admit_wait_class: retries after %0d cycles: same class %0d, other class %0d, other partition %0d",
           WAIT_CLASS_ANSWER_CYCLES, retry_count[same_class] - retries_before[same_class],
           retry_count[other_class] - retries_before[other_class],
           retry_count[other_part] - retries_before[other_part]);
  if (retry_count[same_class] == retries_before[same_class])
    test_error($sformatf("ca%0d's first request was admitted while ca%0d of its partition waited in its class", same_class,
                         holder));
  if (retry_count[other_class] != retries_before[other_class])
    test_error($sformatf("ca%0d of class 1 was retried with no agent waiting in class 1", other_class));
  if (retry_count[other_part] != retries_before[other_part])
    test_error($sformatf("ca%0d of partition 1 was retried behind an agent of partition 0", other_part));

  // Release the trackers and let every request finish
  reg_write(REG_TRK_MIN0 + 12'h8, 0);
  wait fork;
  review_finish(20000);
  check_grants_settled();
  for (int agent = 0; agent < NUM_CA; agent++) ca_class_select[agent] = 2'b00;
endtask

task automatic run_dir_admit_wait_class();
  watchdog_cycles = 100000;
  test_dir_admit_wait_class();
endtask
