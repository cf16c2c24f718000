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

// Port timeline of each read, phases by the last port event seen
// Phases: 0 in the request buffer, 1 picked and not yet on AR, 2 AR to last R beat, 3 last R beat to last
// DAT_OUT beat, 4 last DAT_OUT beat to RSPI_COMP_ACK, 5 retried and not resent, 6 done.
localparam int RATE_PHASES = 7;
localparam int READ_IDS_AT_PORT = 64;

typedef struct {
  int              agent;
  logic [LINE_W-1:0] line;
  longint unsigned req;
  longint unsigned crd;
  longint unsigned retry;
  longint unsigned resend;
  longint unsigned ar;
  longint unsigned r_first;
  longint unsigned r_last;
  longint unsigned d_first;
  longint unsigned d_last;
  longint unsigned ack;
  longint unsigned turn;
  longint unsigned posted;
  int              phase;
  int              ars;
  int              id;
  int              htid;
  longint unsigned id_free;
} rate_read_t;

rate_read_t rate_log[$];
int rate_by_line[logic [LINE_W-1:0]];
int rate_by_txn[int];
int rate_by_id[int];
int rate_by_htid[int];
int rate_crd_wait[NUM_AGENTS][$];
longint unsigned rate_done_at[NUM_AGENTS][$];
longint unsigned rate_ar_at[int];
longint unsigned rate_posted_at[logic [LINE_W-1:0]];
longint unsigned rate_last_r_at[int];
longint unsigned rate_id_gap_sum;
int unsigned rate_id_gaps;
longint unsigned rate_id_gap_least;
longint unsigned rate_free_id_sum;
longint unsigned rate_waiting_cycles;
logic rate_probe_on;
logic rate_window_on;
int rate_phase_count[RATE_PHASES];
longint unsigned rate_phase_sum[RATE_PHASES];
int rate_dat_out_used;
int rate_rsp_out_used;
longint unsigned rate_ar_valid_cycles;
longint unsigned rate_ar_wait_cycles;
longint unsigned rate_r_valid_cycles;
longint unsigned rate_r_wait_cycles;
longint unsigned rate_r_idle_due_cycles;
longint unsigned rate_dat_out_cycles;
longint unsigned rate_rsp_out_cycles;
longint unsigned rate_dat_out_starved;
longint unsigned rate_rsp_out_starved;
longint unsigned rate_req_cycles;
int unsigned rate_ids_seen[int];
longint unsigned rate_trk_free_sum;
int unsigned rate_trk_free_samples;
int unsigned rate_trk_free_least;

initial begin
  rate_probe_on = 1'b0;
  rate_window_on = 1'b0;
end

// Move a read to a phase
function automatic void rate_move(input int index, input int phase);
  rate_phase_count[rate_log[index].phase]--;
  rate_phase_count[phase]++;
  rate_log[index].phase = phase;
endfunction

// Turn the timeline and the window counts on or off
function automatic void rate_probe_set(input logic probe, input logic window);
  rate_probe_on  = probe;
  rate_window_on = window;
endfunction

// Clear the timeline and the counts
function automatic void rate_probe_clear();
  rate_log.delete();
  rate_by_line.delete();
  rate_by_txn.delete();
  rate_by_id.delete();
  rate_by_htid.delete();
  rate_ar_at.delete();
  rate_ids_seen.delete();
  rate_posted_at.delete();
  rate_last_r_at.delete();
  rate_id_gap_sum = 0;
  rate_id_gaps = 0;
  rate_id_gap_least = 1000000;
  rate_free_id_sum = 0;
  rate_waiting_cycles = 0;
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    rate_crd_wait[agent].delete();
    rate_done_at[agent].delete();
  end
  for (int phase = 0; phase < RATE_PHASES; phase++) begin
    rate_phase_count[phase] = 0;
    rate_phase_sum[phase] = 0;
  end
  rate_dat_out_used = 0;
  rate_rsp_out_used = 0;
  rate_ar_valid_cycles = 0;
  rate_ar_wait_cycles = 0;
  rate_r_valid_cycles = 0;
  rate_r_wait_cycles = 0;
  rate_r_idle_due_cycles = 0;
  rate_dat_out_cycles = 0;
  rate_rsp_out_cycles = 0;
  rate_dat_out_starved = 0;
  rate_rsp_out_starved = 0;
  rate_req_cycles = 0;
  rate_trk_free_sum = 0;
  rate_trk_free_samples = 0;
  rate_trk_free_least = NUM_TRK;
endfunction

// Follow every read at the ports
always @(posedge clk) begin
  if (rst_n && rate_probe_on) begin
    logic due_waiting;

    // Fresh read or resend
    if (req_valid) begin
      logic [LINE_W-1:0] line;
      int key;
      int index;
      line  = req_flit.addr[PA_W-1:LINE_OFFSET_W];
      key   = int'(req_flit.src) * 256 + int'(req_flit.txn);
      index = -1;
      if (req_flit.opcode inside {REQ_RD_SHARED, REQ_RD_ONCE}) begin
        if (req_flit.allow_retry && !rate_by_line.exists(line)) begin
          rate_read_t entry;
          entry = '{agent: int'(req_flit.src), line: line, req: cycle, crd: 0, retry: 0, resend: 0, ar: 0, r_first: 0,
                    r_last: 0, d_first: 0, d_last: 0, ack: 0, turn: 0, posted: 0, phase: 0, ars: 0,
                    id: -1, htid: -1, id_free: 0};
          if (rate_posted_at.exists(line)) entry.posted = rate_posted_at[line];
          if (rate_done_at[req_flit.src].size() != 0) entry.turn = cycle - rate_done_at[req_flit.src].pop_front();
          rate_log.push_back(entry);
          index = rate_log.size() - 1;
          rate_phase_count[0]++;
          rate_by_line[line] = index;
          rate_by_txn[key] = index;
        end else if (!req_flit.allow_retry && rate_by_txn.exists(key)) begin
          index = rate_by_txn[key];
          rate_log[index].resend = cycle;
          rate_move(index, 0);
        end
      end
      rate_crd_wait[req_flit.src].push_back(index);
    end

    // Request credit back: the agent's oldest request left the buffer
    if (crd_valid && crd_agent < NUM_AGENTS && rate_crd_wait[crd_agent].size() != 0) begin
      int index;
      index = rate_crd_wait[crd_agent].pop_front();
      if (index >= 0 && rate_log[index].phase == 0) begin
        if (rate_log[index].crd == 0) rate_log[index].crd = cycle;
        rate_move(index, 1);
      end
    end

    // Retry of a read
    if (rsp_out_valid && rsp_out_flit.opcode == RSPO_RETRY) begin
      int key;
      key = int'(rsp_out_flit.dst) * 256 + int'(rsp_out_flit.txn);
      if (rate_by_txn.exists(key) && rate_log[rate_by_txn[key]].phase <= 1) begin
        if (rate_log[rate_by_txn[key]].retry == 0) rate_log[rate_by_txn[key]].retry = cycle;
        rate_move(rate_by_txn[key], 5);
      end
    end

    // AR handshake
    if (axi_arvalid && axi_arready) begin
      logic [LINE_W-1:0] line;
      line = axi_araddr[AXI_ADDR_W-1:LINE_OFFSET_W];
      rate_ar_at[int'(axi_arid)] = cycle;
      if (rate_window_on) rate_ids_seen[int'(axi_arid)] = 1;
      if (rate_window_on && rate_last_r_at.exists(int'(axi_arid))) begin
        longint unsigned gap;
        gap = cycle - rate_last_r_at[int'(axi_arid)];
        rate_id_gap_sum += gap;
        rate_id_gaps++;
        if (gap < rate_id_gap_least) rate_id_gap_least = gap;
      end
      if (rate_by_line.exists(line)) begin
        int index;
        index = rate_by_line[line];
        rate_log[index].ars++;
        if (rate_log[index].ar == 0) begin
          rate_log[index].ar = cycle;
          rate_log[index].id = int'(axi_arid);
          if (rate_last_r_at.exists(int'(axi_arid))) rate_log[index].id_free = rate_last_r_at[int'(axi_arid)];
        end
        rate_by_id[int'(axi_arid)] = index;
        if (rate_log[index].phase == 1) rate_move(index, 2);
      end
    end

    // R beats
    if (axi_rvalid && axi_rready) begin
      if (rate_by_id.exists(int'(axi_rid))) begin
        int index;
        index = rate_by_id[int'(axi_rid)];
        if (rate_log[index].r_first == 0) rate_log[index].r_first = cycle;
        if (axi_rlast) begin
          rate_log[index].r_last = cycle;
          if (rate_log[index].phase == 2) rate_move(index, 3);
        end
      end
      if (axi_rlast) begin
        rate_by_id.delete(int'(axi_rid));
        rate_ar_at.delete(int'(axi_rid));
        rate_last_r_at[int'(axi_rid)] = cycle;
      end
    end

    // DAT_OUT beats
    if (dat_out_valid) begin
      int key;
      key = int'(dat_out_flit.dst) * 256 + int'(dat_out_flit.txn);
      if (rate_by_txn.exists(key) && rate_log[rate_by_txn[key]].phase inside {[1 : 3]}) begin
        int index;
        index = rate_by_txn[key];
        if (rate_log[index].d_first == 0) begin
          rate_log[index].d_first = cycle;
          rate_log[index].htid = int'(dat_out_flit.htid);
          rate_by_htid[int'(dat_out_flit.htid)] = index;
        end else begin
          rate_log[index].d_last = cycle;
          rate_move(index, 4);
          rate_done_at[rate_log[index].agent].push_back(cycle);
        end
      end
    end

    // Acknowledgment ends the tracker
    if (rsp_in_valid && rsp_in_flit.opcode == RSPI_COMP_ACK && rate_by_htid.exists(int'(rsp_in_flit.htid))) begin
      int index;
      index = rate_by_htid[int'(rsp_in_flit.htid)];
      if (rate_log[index].phase == 4 && rate_log[index].agent == int'(rsp_in_flit.src)) begin
        rate_log[index].ack = cycle;
        rate_move(index, 6);
        rate_by_htid.delete(int'(rsp_in_flit.htid));
      end
    end

    // Outbound credits the home holds in use
    rate_dat_out_used += int'(dat_out_valid) - int'(dat_out_crd_rtn);
    rate_rsp_out_used += int'(rsp_out_valid) - int'(rsp_out_crd_rtn);

    // Per-cycle counts of the window
    if (rate_window_on) begin
      for (int phase = 0; phase < RATE_PHASES - 1; phase++) rate_phase_sum[phase] += longint'(rate_phase_count[phase]);
      if (axi_arvalid) rate_ar_valid_cycles++;
      if (axi_arvalid && !axi_arready) rate_ar_wait_cycles++;
      if (axi_rvalid) rate_r_valid_cycles++;
      if (axi_rvalid && !axi_rready) rate_r_wait_cycles++;
      if (dat_out_valid) rate_dat_out_cycles++;
      if (rsp_out_valid) rate_rsp_out_cycles++;
      if (req_valid) rate_req_cycles++;
      if (rate_dat_out_used >= DAT_OUT_CREDITS) rate_dat_out_starved++;
      if (rate_rsp_out_used >= RSP_OUT_CREDITS) rate_rsp_out_starved++;

      // R idle while a read is past its memory latency
      due_waiting = 1'b0;
      foreach (rate_ar_at[id]) if (rate_ar_at[id] + 122 <= cycle) due_waiting = 1'b1;
      if (!axi_rvalid && due_waiting) rate_r_idle_due_cycles++;

      // IDs free at the port while a picked read waits for its AR
      if (rate_phase_count[1] != 0) begin
        rate_waiting_cycles++;
        rate_free_id_sum += longint'(READ_IDS_AT_PORT - rate_ar_at.size());
      end
    end
  end
end

// Sample STATUS.TRK_FREE every 10 cycles of the window
task automatic rate_sample_trackers();
  while (!rate_window_on) @(posedge clk);
  while (rate_window_on) begin
    logic [APB_DATA_W-1:0] value;
    longint unsigned next;
    next = cycle + 10;
    reg_read(REG_STATUS, value);
    rate_trk_free_sum += longint'(value[15:8]);
    rate_trk_free_samples++;
    if (int'(value[15:8]) < rate_trk_free_least) rate_trk_free_least = int'(value[15:8]);
    while (cycle < next) @(posedge clk);
  end
endtask

// Print the phase times of the reads sent in the window, and the port occupancy
function automatic void rate_probe_report(input string name, input longint unsigned start, input longint unsigned stop);
  longint unsigned sums[10];
  int unsigned counts[10];
  longint unsigned worst_total;
  int unsigned retried;
  int unsigned extra_ars;
  longint unsigned cycles;
  string text;
  cycles = stop - start;
  for (int part = 0; part < 10; part++) begin
    sums[part] = 0;
    counts[part] = 0;
  end
  worst_total = 0;
  retried = 0;
  extra_ars = 0;
  foreach (rate_log[index]) begin
    rate_read_t entry;
    entry = rate_log[index];
    if (entry.req < start || entry.req >= stop || entry.ack == 0) continue;
    if (entry.retry != 0) begin
      retried++;
      if (entry.resend != 0) begin
        sums[8] += entry.resend - entry.retry;
        counts[8]++;
      end
      continue;
    end
    if (entry.ars > 1) extra_ars += entry.ars - 1;
    if (entry.crd == 0 || entry.ar == 0 || entry.r_first == 0 || entry.d_first == 0) continue;
    sums[0] += entry.crd - entry.req;
    sums[1] += entry.ar - entry.crd;
    sums[2] += entry.r_first - entry.ar;
    sums[3] += entry.r_last - entry.r_first;
    sums[4] += entry.d_first - entry.r_last;
    sums[5] += entry.d_last - entry.d_first;
    sums[6] += entry.ack - entry.d_last;
    for (int part = 0; part < 7; part++) counts[part]++;
    if (entry.turn != 0) begin
      sums[7] += entry.turn;
      counts[7]++;
    end
    sums[9] += entry.d_last - entry.req;
    counts[9]++;
    if (entry.d_last - entry.req > worst_total) worst_total = entry.d_last - entry.req;
  end
  for (int part = 0; part < 10; part++) if (counts[part] == 0) counts[part] = 1;

  // Reads that never finished at the ports, and each agent's lines in the window
  begin
    int unsigned open_reads[RATE_PHASES];
    int unsigned lines_of[NUM_AGENTS];
    int unsigned shown;
    longint unsigned post_sum;
    int unsigned posts;
    string lines_text;
    shown = 0;
    post_sum = 0;
    posts = 0;
    for (int phase = 0; phase < RATE_PHASES; phase++) open_reads[phase] = 0;
    for (int agent = 0; agent < NUM_AGENTS; agent++) lines_of[agent] = 0;
    foreach (rate_log[index]) begin
      rate_read_t entry;
      entry = rate_log[index];
      open_reads[entry.phase]++;
      if (entry.d_last >= start && entry.d_last < stop) lines_of[entry.agent]++;
      if (entry.phase != 6 && shown < 4) begin
        shown++;
        $display("INFO %s: read %0d of agent %0d left in phase %0d: REQ %0d, CRD %0d, AR %0d, last R %0d, DAT_OUT %0d", name,
                 index, entry.agent, entry.phase, entry.req, entry.crd, entry.ar, entry.r_last, entry.d_last);
      end
      if (entry.req >= start && entry.req < stop && entry.posted != 0) begin
        post_sum += entry.req - entry.posted;
        posts++;
      end
    end
    lines_text = "";
    begin
      int unsigned low_match;
      int unsigned high_match;
      int unsigned id_waits;
      longint unsigned id_wait_sum;
      int unsigned with_id;
      low_match = 0;
      high_match = 0;
      id_waits = 0;
      id_wait_sum = 0;
      with_id = 0;
      foreach (rate_log[index]) begin
        rate_read_t entry;
        entry = rate_log[index];
        if (entry.req < start || entry.req >= stop || entry.id < 0 || entry.htid < 0 || entry.retry != 0) continue;
        with_id++;
        if (entry.id == entry.htid % 64) low_match++;
        if (entry.id == entry.htid / 2) high_match++;

        // The read was picked while its own ID was still busy at the port
        if (entry.id_free > entry.crd + 6) begin
          id_waits++;
          id_wait_sum += entry.ar - entry.id_free;
        end
      end
      if (with_id == 0) with_id = 1;
      $display("INFO %s: of %0d reads, AXI ID equal to htid mod 64 for %0d and to htid / 2 for %0d; %0d picked while their own ID was busy, AR %0.1f cycles after that ID's last R beat",
               name, with_id, low_match, high_match, id_waits, real'(id_wait_sum) / (id_waits == 0 ? 1 : id_waits));
    end
    for (int agent = 0; agent < NUM_AGENTS; agent++) lines_text = {lines_text, $sformatf(" %0d", lines_of[agent])};
    $display("INFO %s: reads by final phase %0d %0d %0d %0d %0d %0d %0d, lines per agent in the window:%s", name,
             open_reads[0], open_reads[1], open_reads[2], open_reads[3], open_reads[4], open_reads[5], open_reads[6],
             lines_text);
    if (posts == 0) posts = 1;
    $display("INFO %s: testbench cycles from a worker's read call to its REQ flit %0.1f", name,
             real'(post_sum) / posts);
  end
  if (rate_id_gaps != 0) begin
    $display("INFO %s: AXI read ID reused %0.1f cycles after its last R beat on average, %0d at least; %0.1f IDs free at the port while a picked read waits for its AR (%0.1f%% of cycles)",
             name, real'(rate_id_gap_sum) / rate_id_gaps, rate_id_gap_least,
             real'(rate_free_id_sum) / (rate_waiting_cycles == 0 ? 1 : rate_waiting_cycles),
             100.0 * rate_waiting_cycles / cycles);
  end
  $display("INFO %s: %0d reads without retry sent in the window, %0d retried, %0d extra AR of one line", name,
           counts[9], retried, extra_ars);
  $display("INFO %s: cycles from REQ flit: to CRD %0.1f, CRD to AR %0.1f, AR to first R %0.1f, R beats %0.1f,",
           name, real'(sums[0]) / counts[0], real'(sums[1]) / counts[1], real'(sums[2]) / counts[2],
           real'(sums[3]) / counts[3]);
  $display("INFO %s: last R to first DAT_OUT %0.1f, DAT_OUT beats %0.1f, last DAT_OUT to COMP_ACK %0.1f,", name,
           real'(sums[4]) / counts[4], real'(sums[5]) / counts[5], real'(sums[6]) / counts[6]);
  $display("INFO %s: REQ flit to last DAT_OUT %0.1f (worst %0d), agent's last DAT_OUT to its next REQ flit %0.1f,",
           name, real'(sums[9]) / counts[9], worst_total, real'(sums[7]) / counts[7]);
  $display("INFO %s: retry to resend %0.1f", name, real'(sums[8]) / counts[8]);
  text = "";
  for (int phase = 0; phase < RATE_PHASES - 1; phase++) text = {text, $sformatf(" %0.1f", real'(rate_phase_sum[phase]) / real'(cycles))};
  $display("INFO %s: reads per phase on average (buffer, picked, AXI, to DAT_OUT, to ack, retried):%s", name, text);
  $display("INFO %s: %0d AXI read IDs used, AR valid %0.1f%% of cycles and waiting %0.1f%%, R valid %0.1f%%, held by RREADY %0.1f%%, idle with a read due %0.1f%%",
           name, rate_ids_seen.size(), 100.0 * rate_ar_valid_cycles / cycles, 100.0 * rate_ar_wait_cycles / cycles,
           100.0 * rate_r_valid_cycles / cycles, 100.0 * rate_r_wait_cycles / cycles,
           100.0 * rate_r_idle_due_cycles / cycles);
  $display("INFO %s: REQ %0.1f%%, DAT_OUT %0.1f%%, RSP_OUT %0.1f%% of cycles, out of DAT_OUT credits %0.1f%%, of RSP_OUT credits %0.1f%%",
           name, 100.0 * rate_req_cycles / cycles, 100.0 * rate_dat_out_cycles / cycles,
           100.0 * rate_rsp_out_cycles / cycles, 100.0 * rate_dat_out_starved / cycles,
           100.0 * rate_rsp_out_starved / cycles);
  if (rate_trk_free_samples != 0) begin
    $display("INFO %s: STATUS.TRK_FREE %0.1f on average over %0d samples, least %0d", name,
             real'(rate_trk_free_sum) / rate_trk_free_samples, rate_trk_free_samples, rate_trk_free_least);
  end
endfunction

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
    rate_posted_at[line] = cycle;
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
  int unsigned first_agent;
  longint unsigned window_start;
  real rate;
  if (!$value$plusargs("reads_per_agent=%d", per_agent)) per_agent = 7;
  if (!$value$plusargs("first_read_agent=%d", first_agent)) first_agent = 0;
  sequential = $test$plusargs("sequential_lines");
  if (!$value$plusargs("read_agents=%d", read_agents)) read_agents = NUM_AGENTS;
  if (per_agent < 1 || per_agent > IO_SLOTS || read_agents < 1 || first_agent + read_agents > NUM_AGENTS) begin
    test_error($sformatf("+reads_per_agent=%0d, +read_agents=%0d or +first_read_agent=%0d out of range", per_agent,
                         read_agents, first_agent));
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
  $display("INFO perf_mem_rate_oversub: agents %0d to %0d keep %0d reads each outstanding, %0d in all, %s lines",
           first_agent, first_agent + read_agents - 1, per_agent, read_agents * per_agent,
           sequential ? "sequential" : "random");

  // Follow the reads at the ports
  rate_probe_clear();
  rate_probe_on = 1'b1;
  fork
    rate_sample_trackers();
  join_none

  // Start the readers, agents from +first_read_agent on, +read_agents of them
  random_stop = 1'b0;
  for (int agent = first_agent; agent < first_agent + read_agents; agent++) begin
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

  // Count DAT_OUT lines, retries and grants over the window
  repeat (RATE_MEM_WARM_CYCLES) @(posedge clk);
  beats_start   = data_beats;
  retries_start = retries;
  grants_start  = rate_grants;
  reads_sum_start = rate_reads_sum;
  rate_reads_worst = 0;
  window_start = cycle;
  rate_window_on = 1'b1;
  repeat (RATE_MEM_WINDOW_CYCLES) @(posedge clk);
  rate_window_on = 1'b0;
  rate = real'(data_beats - beats_start) / 2.0 / real'(RATE_MEM_WINDOW_CYCLES);
  window_retries = retries - retries_start;
  window_grants = rate_grants - grants_start;
  $display("INFO perf_mem_rate_oversub: %0d lines, %0d retries and %0d grants in %0d cycles",
           (data_beats - beats_start) / 2, window_retries, window_grants, RATE_MEM_WINDOW_CYCLES);
  $display("INFO perf_mem_rate_oversub: AXI reads in flight %0.1f on average, at most %0d, of 64 IDs",
           real'(rate_reads_sum - reads_sum_start) / real'(RATE_MEM_WINDOW_CYCLES), rate_reads_worst);

  // Drain, then print where the reads of the window spent their time
  random_stop = 1'b1;
  wait fork;
  wait_idle(20000);
  rate_probe_on = 1'b0;
  rate_probe_report("perf_mem_rate_oversub", window_start, window_start + RATE_MEM_WINDOW_CYCLES);
  $display("FIGURE mem_oversub_retries %0d", window_retries);
  $display("FIGURE mem_oversub_credit_grants %0d", window_grants);
  $display("FIGURE mem_oversub_worst_latency_cycles %0d", worst_latency);
  report_figure("mem_oversub_read_lines_per_cycle", rate, 0.45, 1'b1);
endtask
