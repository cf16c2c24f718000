// Throughput under bank and tracker pressure

// ---------------------------------------------------------------------------
// Filter-hit reads of one filter bank

localparam int unsigned RATE_HIT_LINES = 100;
localparam logic [LINE_W-1:0] RATE_HIT_BASE = LINE_W'(42'h302000);
localparam int RATE_HIT_READER = 0;
localparam int RATE_HIT_SHARER = 14;
localparam int RATE_HIT_FILLER = 15;

logic [LINE_W-1:0] rate_hit_line[RATE_HIT_LINES];
logic [1:0] rate_hit_beats[RATE_HIT_LINES];
logic [LINE_BITS-1:0] rate_hit_data[RATE_HIT_LINES];
int unsigned rate_hit_answers;
int unsigned rate_hit_retries;
logic [TXN_W-1:0] rate_hit_retried[$];
logic rate_hit_on;

// Take every answer to the raw reader: resend on grants, check and acknowledge data
task automatic rate_hit_handler();
  while (rate_hit_on) begin
    @(posedge clk);
    while (g_ca[RATE_HIT_READER].u_agent.model.raw_responses.size() != 0) begin
      rsp_out_flit_t flit;
      flit = g_ca[RATE_HIT_READER].u_agent.model.raw_responses.pop_front();
      if (flit.opcode == RSPO_RETRY) begin
        rate_hit_retries++;
        rate_hit_retried.push_back(flit.txn);
      end else if (flit.opcode == RSPO_CREDIT_GRANT) begin
        if (rate_hit_retried.size() == 0) begin
          test_error("a credit grant reached the reader with no retried request");
        end else begin
          logic [TXN_W-1:0] txn;
          txn = rate_hit_retried.pop_front();
          send_raw_request(RATE_HIT_READER, REQ_RD_SHARED, txn, addr_of(rate_hit_line[txn], 0), 1'b0, 3'd0);
        end
      end else begin
        test_error($sformatf("reader got %s for txn %0d", flit.opcode.name(), flit.txn));
      end
    end
    while (g_ca[RATE_HIT_READER].u_agent.model.raw_data.size() != 0) begin
      dat_out_flit_t flit;
      int index;
      flit  = g_ca[RATE_HIT_READER].u_agent.model.raw_data.pop_front();
      index = int'(flit.txn);
      if (index >= RATE_HIT_LINES) begin
        test_error($sformatf("reader got a beat for txn %0d, which it never sent", flit.txn));
        continue;
      end

      // Check each beat: state S from the home, no error, once
      if (flit.state != ST_S) test_error($sformatf("line %h granted %0d, expected S", rate_hit_line[index], flit.state));
      if (flit.err) test_error($sformatf("line %h beat %0d flagged", rate_hit_line[index], flit.beat));
      if (rate_hit_beats[index][flit.beat]) test_error($sformatf("line %h beat %0d twice", rate_hit_line[index], flit.beat));
      rate_hit_beats[index][flit.beat] = 1'b1;
      if (flit.beat) rate_hit_data[index][LINE_BITS-1:BEAT_W] = flit.data;
      else rate_hit_data[index][BEAT_W-1:0] = flit.data;

      // Compare the line and acknowledge it
      if (rate_hit_beats[index] == 2'b11) begin
        shn_sb_pkg::sb_check_read(rate_hit_line[index], rate_hit_data[index], RATE_HIT_READER);
        rate_hit_answers++;
        send_raw_response(RATE_HIT_READER, RSPI_COMP_ACK, flit.htid);
      end
    end
  end
endtask

// Lines 4 apart all fall in filter bank 0; +hit_line_stride=1 spreads them over the banks
task automatic test_perf_hit_rate_one_bank();
  int unsigned stride;
  int unsigned reads;
  int unsigned retried;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  longint unsigned deadline;
  logic [SF_BANKS-1:0] banks;
  real rate;
  if (!$value$plusargs("hit_line_stride=%d", stride)) stride = 4;
  settle();
  for (int index = 0; index < RATE_HIT_LINES; index++) begin
    rate_hit_line[index]  = RATE_HIT_BASE + LINE_W'(stride * index);
    rate_hit_beats[index] = 2'b00;
    rate_hit_data[index]  = '0;
  end
  rate_hit_answers = 0;
  rate_hit_retries = 0;
  rate_hit_retried.delete();

  // Give the sharer room for every line
  ca_entry_limit[RATE_HIT_SHARER] = 2 * RATE_HIT_LINES;
  ca_entry_limit[RATE_HIT_FILLER] = 2 * RATE_HIT_LINES;

  // Leave each line shared by CA 14 alone, ten lines at a time
  for (int group = 0; group < RATE_HIT_LINES / 10; group++) begin
    for (int offset = 0; offset < 10; offset++) begin
      fork
        automatic int index = group * 10 + offset;
        begin
          logic [LINE_BITS-1:0] value;
          ca_read(RATE_HIT_FILLER, addr_of(rate_hit_line[index], 0), value);
          ca_read(RATE_HIT_SHARER, addr_of(rate_hit_line[index], 0), value);
          ca_evict(RATE_HIT_FILLER, addr_of(rate_hit_line[index], 0));
        end
      join_none
    end
    wait fork;
  end
  wait_idle(5000);

  // Check the holders and count the filter banks the lines fall in
  banks = '0;
  for (int index = 0; index < RATE_HIT_LINES; index++) begin
    if (ca_line_state(RATE_HIT_SHARER, rate_hit_line[index]) != 3'd1 ||
        ca_line_state(RATE_HIT_FILLER, rate_hit_line[index]) != 3'd0) begin
      test_error($sformatf("line %h in %s at ca%0d and %s at ca%0d, expected S and I", rate_hit_line[index],
                           state_text(ca_line_state(RATE_HIT_SHARER, rate_hit_line[index])), RATE_HIT_SHARER,
                           state_text(ca_line_state(RATE_HIT_FILLER, rate_hit_line[index])), RATE_HIT_FILLER));
    end
    banks[set_of(rate_hit_line[index])%SF_BANKS] = 1'b1;
  end
  $display("INFO perf_hit_rate_one_bank: %0d lines %0d apart in %0d filter banks, held in S by ca%0d alone at cycle %0d",
           RATE_HIT_LINES, stride, $countones(banks), RATE_HIT_SHARER, cycle);
  if (stride % SF_BANKS == 0 && $countones(banks) != 1) begin
    test_error($sformatf("stimulus: lines %0d apart fall in %0d filter banks, expected one", stride, $countones(banks)));
  end

  // Send every read at once; the fabric passes them as request credits come back
  snoop_log.delete();
  reads   = read_flit_cycles.size();
  retried = retries;
  g_ca[RATE_HIT_READER].u_agent.model.raw_mode = 1'b1;
  rate_hit_on = 1'b1;
  fork
    rate_hit_handler();
  join_none
  for (int index = 0; index < RATE_HIT_LINES; index++) begin
    send_raw_request(RATE_HIT_READER, REQ_RD_SHARED, TXN_W'(index), addr_of(rate_hit_line[index], 0), 1'b1, 3'd0);
  end

  // Wait for every line
  deadline = cycle + 20000;
  while (rate_hit_answers < RATE_HIT_LINES && cycle < deadline) @(posedge clk);
  rate_hit_on = 1'b0;
  wait fork;
  g_ca[RATE_HIT_READER].u_agent.model.raw_mode = 1'b0;
  if (rate_hit_answers != RATE_HIT_LINES) begin
    test_error($sformatf("%0d of %0d reads answered", rate_hit_answers, RATE_HIT_LINES));
  end
  if (read_flit_cycles.size() < reads + RATE_HIT_LINES) begin
    test_error($sformatf("%0d of %0d read flits seen", read_flit_cycles.size() - reads, RATE_HIT_LINES));
    return;
  end

  // Rate over the read flits, as perf_hit_rate takes it
  first_cycle = read_flit_cycles[reads];
  last_cycle  = read_flit_cycles[reads+RATE_HIT_LINES-1] + 1;
  rate = real'(RATE_HIT_LINES - (retries - retried)) / real'(last_cycle - first_cycle);
  $display("INFO perf_hit_rate_one_bank: %0d reads in %0d cycles, %0d retried, %0d snoops", RATE_HIT_LINES,
           last_cycle - first_cycle, retries - retried, snoop_log.size());
  if (snoop_log.size() != 0) test_error("hit reads caused snoops");
  if (retries != retried || rate_hit_retries != 0) begin
    test_error($sformatf("%0d hit reads retried", rate_hit_retries));
  end
  wait_idle(10000);
  report_figure("hit_read_one_bank_accept_per_cycle", rate, 1.0, 1'b1);
endtask

// ---------------------------------------------------------------------------
// Memory reads with more offered than trackers

localparam int unsigned RATE_MEM_WARM_CYCLES = 600;
localparam int unsigned RATE_MEM_WINDOW_CYCLES = 3000;
localparam int unsigned RATE_MEM_LOW_W = 2 * SET_W;
localparam int unsigned RATE_MEM_COUNT_W = LINE_W - RATE_MEM_LOW_W - AGENT_W - 5;

int unsigned rate_grants;
int unsigned rate_reads_in_flight;
int unsigned rate_reads_worst;
longint unsigned rate_reads_sum;

initial begin
  rate_grants = 0;
  rate_reads_in_flight = 0;
  rate_reads_worst = 0;
  rate_reads_sum = 0;
end

// Count credit grants, and the AXI reads between AR handshake and last R beat
always @(posedge clk) begin
  if (rst_n && monitor_on) begin
    if (rsp_out_valid && rsp_out_flit.opcode == RSPO_CREDIT_GRANT) rate_grants++;
    if (axi_arvalid && axi_arready) rate_reads_in_flight++;
    if (axi_rvalid && axi_rready && axi_rlast) rate_reads_in_flight--;
    rate_reads_sum += rate_reads_in_flight;
    if (rate_reads_in_flight > rate_reads_worst) rate_reads_worst = rate_reads_in_flight;
  end
end

// Wait for STATUS.INIT_DONE
// The pipeline input is held until the init walkers finish, so a rate window that opens earlier
// counts cycles in which no read can be taken.
task automatic wait_home_init(input string what);
  logic [APB_DATA_W-1:0] value;
  longint unsigned start;
  start = cycle;
  reg_read(REG_STATUS, value);
  while (!value[STATUS_INIT_DONE_BIT] && cycle - start < 2 * HOME_INIT_CYCLES) begin
    @(posedge clk);
    reg_read(REG_STATUS, value);
  end
  if (!value[STATUS_INIT_DONE_BIT]) begin
    test_error($sformatf("%s: STATUS.INIT_DONE still clear after %0d cycles", what, cycle - start));
  end
  $display("INFO %s: initialization done at cycle %0d", what, cycle);
endtask

// Read new lines one after another until told to stop
// A line is random below its agent, thread and count fields, or the next of one sequence with +sequential_lines.
task automatic rate_mem_worker(input int agent, input int thread, input int threads, input logic sequential);
  int unsigned count;
  count = 0;
  while (!random_stop) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] value;

    // Pick a line no agent has read
    if (sequential) begin
      line = LINE_W'(32'h0100_0000) + LINE_W'((count * NUM_AGENTS + agent) * threads + thread);
    end else begin
      line = {AGENT_W'(agent), 5'(thread), RATE_MEM_COUNT_W'(count), RATE_MEM_LOW_W'($urandom)};
    end
    if (agent < NUM_CA) ca_read(agent, addr_of(line, 0), value);
    else io_read(agent, addr_of(line, 0), value);
    count++;
  end
endtask

task automatic test_perf_mem_rate_oversub();
  int unsigned per_agent;
  int unsigned beats_start;
  int unsigned retries_start;
  int unsigned grants_start;
  int unsigned window_retries;
  int unsigned window_grants;
  longint unsigned reads_sum_start;
  logic sequential;
  int unsigned read_agents;
  int unsigned warm_cycles;
  int unsigned window_cycles;
  real rate;
  if (!$value$plusargs("reads_per_agent=%d", per_agent)) per_agent = 7;
  if (!$value$plusargs("rate_warm_cycles=%d", warm_cycles)) warm_cycles = RATE_MEM_WARM_CYCLES;
  if (!$value$plusargs("rate_window_cycles=%d", window_cycles)) window_cycles = RATE_MEM_WINDOW_CYCLES;
  sequential = $test$plusargs("sequential_lines");
  if (!$value$plusargs("read_agents=%d", read_agents)) read_agents = NUM_AGENTS;
  if (per_agent < 1 || per_agent > IO_SLOTS || read_agents < 1 || read_agents > NUM_AGENTS || window_cycles < 1) begin
    test_error($sformatf("+reads_per_agent=%0d, +read_agents=%0d or +rate_window_cycles=%0d out of range", per_agent,
                         read_agents, window_cycles));
    return;
  end
  settle();

  // Memory and fabric of the throughput figure: R without gaps, credits back at once
  u_mem.pace_pct = 0;
  u_mem.stall_pct = 20;
  u_fabric.credit_delay_max = 0;

  // Let every agent keep its reads outstanding and every CA keep its lines
  for (int agent = 0; agent < NUM_CA; agent++) begin
    ca_entry_limit[agent] = CA_CACHE_ENTRIES;
    if (ca_slot_limit[agent] < per_agent) ca_slot_limit[agent] = per_agent;
  end
  for (int io = 0; io < NUM_IO; io++) io_slot_limit[io] = IO_SLOTS;

  // Leave latency unbounded here, because the 2,000-cycle bound belongs to the sharing figure and not to this load
  for (int agent = 0; agent < NUM_AGENTS; agent++) u_checker.latency_free[agent] = 1'b1;
  $display("INFO perf_mem_rate_oversub: %0d agents keep %0d reads each outstanding, %0d in all, resends %s",
           read_agents, per_agent, read_agents * per_agent,
           u_fabric.resend_first ? "ahead of queued fresh reads" : "in send order");

  // Start the readers, agents 0 up with +read_agents
  random_stop = 1'b0;
  for (int agent = 0; agent < read_agents; agent++) begin
    for (int thread = 0; thread < per_agent; thread++) begin
      fork
        automatic int reader = agent;
        automatic int worker = thread;
        automatic int threads = per_agent;
        automatic logic in_order = sequential;
        rate_mem_worker(reader, worker, threads, in_order);
      join_none
    end
  end

  // Count DAT_OUT lines, retries and grants over the window, which opens after initialization
  wait_home_init("perf_mem_rate_oversub");
  repeat (warm_cycles) @(posedge clk);
  beats_start   = data_beats;
  retries_start = retries;
  grants_start  = rate_grants;
  reads_sum_start = rate_reads_sum;
  rate_reads_worst = 0;
  repeat (window_cycles) @(posedge clk);
  rate = real'(data_beats - beats_start) / 2.0 / real'(window_cycles);
  window_retries = retries - retries_start;
  window_grants = rate_grants - grants_start;
  $display("INFO perf_mem_rate_oversub: %0d lines, %0d retries and %0d grants in %0d cycles",
           (data_beats - beats_start) / 2, window_retries, window_grants, window_cycles);
  $display("INFO perf_mem_rate_oversub: AXI reads in flight %0.1f on average, at most %0d, of 64 IDs",
           real'(rate_reads_sum - reads_sum_start) / real'(window_cycles), rate_reads_worst);

  // Drain
  random_stop = 1'b1;
  wait fork;
  wait_idle(20000);
  $display("FIGURE mem_oversub_retries %0d", window_retries);
  $display("FIGURE mem_oversub_credit_grants %0d", window_grants);
  $display("FIGURE mem_oversub_worst_latency_cycles %0d", worst_latency);
  report_figure("mem_oversub_read_lines_per_cycle", rate, 0.45, 1'b1);
endtask

// Memory reads at rising depths in one run
localparam int unsigned RATE_STEP_WARM_CYCLES = 3000;
localparam int unsigned RATE_STEP_WINDOW_CYCLES = 6000;
localparam int unsigned RATE_STEP_SPARE_READERS = 2;

// Raise the reads each agent keeps outstanding from 7 to 8 to 12 without a pause, and on to 16,
// 20 and 24 with +rate_steps_deep
// The CAs fill their caches during the 12-read step and evict as they read.
task automatic test_perf_mem_rate_steps();
  int unsigned depths[$];
  int unsigned beats_start;
  int unsigned retries_start;
  int unsigned grants_start;
  int unsigned threads;
  real rate;
  depths = '{7, 8, 12};
  if ($test$plusargs("rate_steps_deep")) depths = '{7, 8, 12, 16, 20, 24};
  if (!u_fabric.same_cycle) begin
    test_error("perf_mem_rate_steps needs +fab_same_cycle, so that the fabric passes each flit in the cycle it is sent");
    return;
  end
  settle();

  // Set the memory of the throughput figure
  // The model counts from the cycle after the AR handshake, so 119 puts the first R beat 120 cycles after the AR.
  u_mem.read_latency = 119;
  u_mem.pace_pct = 0;
  u_mem.stall_pct = 20;

  // Pass flits at once and resent reads ahead of new ones
  u_fabric.latency_max = 0;
  u_fabric.credit_delay_max = 0;
  u_fabric.resend_first = 1'b1;

  // Leave latency unbounded, because the 2,000-cycle bound belongs to the sharing figure and not to this load
  for (int agent = 0; agent < NUM_CA; agent++) ca_entry_limit[agent] = CA_CACHE_ENTRIES;
  for (int agent = 0; agent < NUM_AGENTS; agent++) u_checker.latency_free[agent] = 1'b1;
  wait_home_init("perf_mem_rate_steps");

  random_stop = 1'b0;
  threads = 0;
  for (int step = 0; step < depths.size(); step++) begin
    // Hold each agent to its depth, with spare readers that send the next read as soon as a slot frees
    for (int agent = 0; agent < NUM_CA; agent++) ca_slot_limit[agent] = depths[step];
    for (int io = 0; io < NUM_IO; io++) io_slot_limit[io] = depths[step];
    $display("INFO perf_mem_rate_steps: %0d agents keep %0d reads each outstanding from cycle %0d", NUM_AGENTS,
             depths[step], cycle);
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      for (int thread = threads; thread < depths[step] + RATE_STEP_SPARE_READERS; thread++) begin
        fork
          automatic int reader = agent;
          automatic int worker = thread;
          rate_mem_worker(reader, worker, 1, 1'b0);
        join_none
      end
    end
    threads = depths[step] + RATE_STEP_SPARE_READERS;

    // Count DAT_OUT lines over the window
    repeat (RATE_STEP_WARM_CYCLES) @(posedge clk);
    beats_start   = data_beats;
    retries_start = retries;
    grants_start  = rate_grants;
    repeat (RATE_STEP_WINDOW_CYCLES) @(posedge clk);
    rate = real'(data_beats - beats_start) / 2.0 / real'(RATE_STEP_WINDOW_CYCLES);
    $display("INFO perf_mem_rate_steps: %0d reads each, %0d lines, %0d retries and %0d grants in %0d cycles",
             depths[step], (data_beats - beats_start) / 2, retries - retries_start, rate_grants - grants_start,
             RATE_STEP_WINDOW_CYCLES);
    report_figure($sformatf("mem_steps_%0d_read_lines_per_cycle", depths[step]), rate, 0.45, 1'b1);
  end

  // Drain
  random_stop = 1'b1;
  wait fork;
  wait_idle(20000);
endtask
