// Design review, use-case and corner-case tests

// Register offsets
localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h000;
localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h004;
localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_INFO = 12'h010;
localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_LINE_LO = 12'h014;
localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG_LINE_HI = 12'h018;
localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT0 = 12'h020;
localparam logic [APB_ADDR_W-1:0] REG_PART_MAP0 = 12'h040;
localparam logic [APB_ADDR_W-1:0] REG_TRK_MIN0 = 12'h050;
localparam logic [APB_ADDR_W-1:0] REG_WAY_MASK0 = 12'h060;
localparam logic [APB_ADDR_W-1:0] REG_POOL_LIMIT0 = 12'h070;
localparam logic [APB_ADDR_W-1:0] REG_FLUSH_BASE_LO = 12'h080;
localparam logic [APB_ADDR_W-1:0] REG_FLUSH_BASE_HI = 12'h084;
localparam logic [APB_ADDR_W-1:0] REG_FLUSH_LIMIT_LO = 12'h088;
localparam logic [APB_ADDR_W-1:0] REG_FLUSH_LIMIT_HI = 12'h08C;
localparam logic [APB_ADDR_W-1:0] REG_FLUSH_CTRL = 12'h090;
localparam logic [APB_ADDR_W-1:0] REG_OCC_TRK0 = 12'h100;
localparam logic [APB_ADDR_W-1:0] REG_OCC_SF0 = 12'h104;
localparam logic [APB_ADDR_W-1:0] REG_OCC_POOL0 = 12'h108;

localparam int unsigned STATUS_FLUSH_BUSY_BIT = 1;
localparam int unsigned IRQ_SF_DBE_BIT = 1;
localparam int unsigned IRQ_FLUSH_DONE_BIT = 6;
localparam int unsigned ERR_CODE_TAG_REBUILT = 3;
localparam int unsigned ERR_CLASS_SF_DOUBLE = 1;
localparam int unsigned ERR_CLASS_AXI = 5;
localparam int unsigned TRK_MIN_TOTAL_LIMIT = 108;
localparam int unsigned HOME_INIT_CYCLES = 1100;

// Port records
typedef struct packed {
  longint unsigned cycle;
  snp_flit_t       flit;
} review_snoop_t;

typedef struct packed {
  longint unsigned cycle;
  rsp_in_flit_t    flit;
} review_answer_t;

typedef struct packed {
  longint unsigned    cycle;
  logic [AGENT_W-1:0] dst;
  logic [TXN_W-1:0]   txn;
  logic [HTID_W-1:0]  htid;
} review_data_t;

typedef struct packed {
  longint unsigned cycle;
  rsp_out_flit_t   flit;
} review_response_t;

review_snoop_t    review_snoops   [         $];
review_answer_t   review_answers  [         $];
review_data_t     review_data     [         $];
review_response_t review_responses[         $];
logic             review_log_on;

// Acceptance and retry bookkeeping per agent
int unsigned      accepted_count  [NUM_AGENTS];
int unsigned      retry_count     [NUM_AGENTS];
int unsigned      grant_count     [NUM_AGENTS];
int               retried_waiting [NUM_AGENTS];
logic             answer_pending  [NUM_AGENTS] [    256];
longint unsigned  pending_retry   [NUM_AGENTS] [NUM_QOS] [$];
int unsigned      retry_waits     [NUM_AGENTS] [      $];

// Agent counters, copied out of the generate blocks
int unsigned      upgrades_seen   [    NUM_CA];
int unsigned      set_fills       [    NUM_CA];

for (genvar ca = 0; ca < NUM_CA; ca++) begin : g_review_ca
  assign upgrades_seen[ca] = g_ca[ca].u_agent.upgrades_with_data;
end

// Memory writes per line, for races against a victim
logic [LINE_W-1:0] aw_line_of_id[AXI_WRITE_IDS];
longint unsigned write_done_cycle[logic [LINE_W-1:0]];

// Register shadows for read-modify-write
logic [APB_DATA_W-1:0] part_map_shadow[2];

initial begin
  review_log_on = 1'b1;
  part_map_shadow[0] = '0;
  part_map_shadow[1] = '0;
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    accepted_count[agent] = 0;
    retry_count[agent] = 0;
    grant_count[agent] = 0;
    retried_waiting[agent] = 0;
    for (int txn = 0; txn < 256; txn++) answer_pending[agent][txn] = 1'b0;
  end
end

// Mark the first answer of a request
function automatic void note_answer(input logic [AGENT_W-1:0] agent, input logic [TXN_W-1:0] txn, input logic retried,
                                    input logic qos);
  if (agent >= NUM_AGENTS || !answer_pending[agent][txn]) return;
  answer_pending[agent][txn] = 1'b0;
  if (retried) begin
    retry_count[agent]++;
    retried_waiting[agent]++;
    pending_retry[agent][qos].push_back(cycle);
  end else begin
    accepted_count[agent]++;
  end
endfunction

// Watch the home's ports
always @(posedge clk) begin
  if (!rst_n) begin
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      retried_waiting[agent] = 0;
      for (int txn = 0; txn < 256; txn++) answer_pending[agent][txn] = 1'b0;
      for (int qos = 0; qos < NUM_QOS; qos++) pending_retry[agent][qos].delete();
    end
  end else begin
    if (snp_valid && review_log_on) review_snoops.push_back('{cycle: cycle, flit: snp_flit});
    if (rsp_in_valid && review_log_on) review_answers.push_back('{cycle: cycle, flit: rsp_in_flit});
    if (dat_out_valid && review_log_on) begin
      review_data.push_back('{cycle: cycle, dst: dat_out_flit.dst, txn: dat_out_flit.txn, htid: dat_out_flit.htid
                            });
    end

    // Count a resent request as accepted at once
    if (req_valid && req_flit.src < NUM_AGENTS) begin
      if (req_flit.allow_retry) begin
        answer_pending[req_flit.src][req_flit.txn] = 1'b1;
      end else begin
        accepted_count[req_flit.src]++;
        retried_waiting[req_flit.src]--;
      end
    end

    // Match retries to the next grant of their class
    if (rsp_out_valid && rsp_out_flit.dst < NUM_AGENTS) begin
      if (rsp_out_flit.opcode == RSPO_CREDIT_GRANT) begin
        grant_count[rsp_out_flit.dst]++;
        foreach (pending_retry[rsp_out_flit.dst][rsp_out_flit.qos][index]) begin
          retry_waits[rsp_out_flit.dst].push_back(
              int'(cycle - pending_retry[rsp_out_flit.dst][rsp_out_flit.qos][index]));
        end
        pending_retry[rsp_out_flit.dst][rsp_out_flit.qos].delete();
      end else begin
        note_answer(rsp_out_flit.dst, rsp_out_flit.txn, rsp_out_flit.opcode == RSPO_RETRY, rsp_out_flit.qos);
      end
      if (review_log_on && rsp_out_flit.opcode inside {RSPO_ORDER_ACK, RSPO_WRITE_COMP, RSPO_COMP_STALE,
                                                    RSPO_COMP}) begin
        review_responses.push_back('{cycle: cycle, flit: rsp_out_flit});
      end
    end
    if (dat_out_valid) note_answer(dat_out_flit.dst, dat_out_flit.txn, 1'b0, 1'b0);
    if (axi_awvalid && axi_awready) aw_line_of_id[axi_awid] = axi_awaddr[PA_W-1:LINE_OFFSET_W];
    if (axi_bvalid && axi_bready) write_done_cycle[aw_line_of_id[axi_bid]] = cycle;
    for (int agent = 0; agent < NUM_CA; agent++) begin
      if (agent_fwd_valid[agent]) note_answer(agent_fwd_flit[agent].dst, agent_fwd_flit[agent].txn, 1'b0, 1'b0);
    end
  end
end

// Forget the port records
function automatic void clear_review_logs();
  review_snoops.delete();
  review_answers.delete();
  review_data.delete();
  review_responses.delete();
endfunction

// Victim snoops of one line, optionally to one CA
function automatic int count_victim_snoops(input logic [LINE_W-1:0] line, input int dst);
  int count;
  count = 0;
  foreach (review_snoops[index]) begin
    if (review_snoops[index].flit.htid >= HTID_W'(NUM_TRK) && review_snoops[index].flit.line == line &&
      (dst < 0 || review_snoops[index].flit.dst == AGENT_W'(dst))) begin
      count++;
    end
  end
  return count;
endfunction

function automatic longint first_victim_cycle(input logic [LINE_W-1:0] line);
  foreach (review_snoops[index]) begin
    if (review_snoops[index].flit.htid >= HTID_W'(NUM_TRK) && review_snoops[index].flit.line == line) begin
      return longint'(review_snoops[index].cycle);
    end
  end
  return -1;
endfunction

// Cycle of the requester's acknowledgment for the first fill it got on a line
function automatic longint comp_ack_cycle(input int agent, input longint unsigned after);
  foreach (review_data[index]) begin
    if (review_data[index].dst == AGENT_W'(agent) && review_data[index].cycle >= after) begin
      foreach (review_answers[other]) begin
        if (review_answers[other].flit.opcode == RSPI_COMP_ACK &&
          review_answers[other].flit.src == AGENT_W'(agent) &&
          review_answers[other].flit.htid == review_data[index].htid &&
          review_answers[other].cycle >= review_data[index].cycle) begin
          return longint'(review_answers[other].cycle);
        end
      end
      return -1;
    end
  end
  return -1;
endfunction

// First REQ flit of an agent for a line, from the other monitor
function automatic longint unsigned last_request_cycle(input logic [LINE_W-1:0] line);
  return request_cycle.exists(line) ? request_cycle[line] : 0;
endfunction

// Wait for the home to finish its initialization
task automatic review_settle();
  repeat (HOME_INIT_CYCLES) @(posedge clk);
  monitor_on = 1'b1;
  clear_review_logs();
endtask

// Drain the traffic and check that the reference model saw every transaction end
task automatic review_finish(input int unsigned limit);
  wait_idle(limit);
  u_ref.ref_check_idle();
endtask

// Write a register; a refused write fails the test
task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value);
  logic slverr;
  u_apb.apb_write(addr, value, 4'hf, slverr);
  if (slverr) test_error($sformatf("APB write of %h to %h answered PSLVERR", value, addr));
endtask

task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] value);
  logic slverr;
  u_apb.apb_read(addr, value, slverr);
  if (slverr) test_error($sformatf("APB read of %h answered PSLVERR", addr));
endtask

// Write a register that must be refused and must keep its value
task automatic reg_write_refused(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value);
  logic slverr;
  logic [APB_DATA_W-1:0] earlier;
  logic [APB_DATA_W-1:0] after;
  reg_read(addr, earlier);
  u_apb.apb_write(addr, value, 4'hf, slverr);
  if (!slverr) test_error($sformatf("APB write of %h to %h was not refused", value, addr));
  reg_read(addr, after);
  if (after != earlier) test_error($sformatf("refused write changed %h from %h to %h", addr, earlier, after));
endtask

// Move an agent to a partition and tell the reference model
task automatic set_partition(input int agent, input int part);
  int unsigned index;
  int unsigned shift;
  index = agent < 16 ? 0 : 1;
  shift = 2 * (agent % 16);
  part_map_shadow[index][shift+:2] = 2'(part);
  reg_write(REG_PART_MAP0 + APB_ADDR_W'(4 * index), part_map_shadow[index]);
  u_ref.ref_set_agent_part(agent, part);
endtask

task automatic set_pool_limit(input int part, input int unsigned limit);
  reg_write(REG_POOL_LIMIT0 + APB_ADDR_W'(4 * part), limit);
endtask

// Evict a list of lines from every CA that holds them
logic [LINE_W-1:0] drop_list[$];

task automatic drop_lines();
  fork_helper_enter("drop_lines");
  for (int agent = 0; agent < NUM_CA; agent++) begin
    fork
      automatic int holder = agent;
      begin
        foreach (drop_list[index]) begin
          if (ca_state(holder, drop_list[index]) != 3'd0) ca_evict(holder, addr_of(drop_list[index], 0));
        end
      end
    join_none
  end
  wait fork;
  drop_list.delete();
  fork_helper_leave("drop_lines");
endtask

// Fill every way of a set with lines held in M by CAs 0 to 7
logic [LINE_W-1:0] set_lines[SF_WAYS];

function automatic logic [63:0] fill_value(input int unsigned set, input int unsigned index);
  return 64'hd000_0000_0000_0000 | (64'(set) << 16) | 64'(index);
endfunction

task automatic fill_set_dirty(input int unsigned set);
  for (int index = 0; index < SF_WAYS; index++) begin
    set_lines[index] = line_in_set(set, index);
    ca_write(index % 8, addr_of(set_lines[index], 0), fill_value(set, index));
    drop_list.push_back(set_lines[index]);
  end
endtask

function automatic int victim_index(input logic [LINE_W-1:0] line);
  for (int index = 0; index < SF_WAYS; index++) begin
    if (count_victim_snoops(set_lines[index], -1) != 0) return index;
  end
  return -1;
endfunction

// Percentile of a list of waits
function automatic int unsigned percentile(input int unsigned values[$], input int unsigned pct);
  int unsigned sorted[$];
  int unsigned rank;
  if (values.size() == 0) return 0;
  sorted = values;
  sorted.sort();
  rank = (values.size() * pct + 99) / 100;
  if (rank == 0) rank = 1;
  return sorted[rank-1];
endfunction

// Stream reads and evicts of fresh lines until told to stop
logic        stream_stop;
int unsigned stream_avoid_first;
int unsigned stream_avoid_sets;

initial begin
  stream_avoid_first = 0;
  stream_avoid_sets  = 0;
end

task automatic stream_worker(input int agent, input int unsigned thread, input int unsigned region);
  int unsigned count;
  count = 0;
  while (!stream_stop) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] value;
    int unsigned set;
    line = LINE_W'({8'(region), 8'(agent), 4'(thread), 18'(count)});

    // Skip the sets that a test keeps for other lines
    set  = int'(line[SET_W-1:0] ^ line[2*SET_W-1:SET_W]);
    if (set >= stream_avoid_first && set < stream_avoid_first + stream_avoid_sets) begin
      count++;
      continue;
    end
    ca_read(agent, addr_of(line, 0), value);
    ca_evict(agent, addr_of(line, 0));
    count++;
  end
endtask

// Pick the stream lines of one set only
task automatic stream_set_worker(input int agent, input int unsigned first_set, input int unsigned sets,
                                 input int unsigned lines_per_set, input int unsigned offset);
  int unsigned count;
  count = 0;
  while (!stream_stop) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] value;
    line = line_in_set(first_set + (count % sets), offset + (count / sets) % lines_per_set);
    if (ca_state(agent, line) == 3'd0) begin
      ca_read(agent, addr_of(line, 0), value);
      set_fills[agent]++;
    end
    count++;
  end
endtask

// ---------------------------------------------------------------------------
// Design review cases

// A pending fill's way is never a victim
task automatic check_no_early_victim(input int agent, input logic [LINE_W-1:0] line, input longint unsigned issued);
  longint victim_at;
  longint ack_at;
  victim_at = first_victim_cycle(line);
  ack_at = comp_ack_cycle(agent, issued);
  if (ack_at < 0) test_error($sformatf("no acknowledgment seen from ca%0d for line %h", agent, line));
  if (victim_at >= 0 && ack_at >= 0 && victim_at < ack_at) begin
    test_error(
        $sformatf(
        "line %h victimized at cycle %0d before ca%0d acknowledged its fill at %0d", line, victim_at, agent, ack_at));
  end
endtask

task automatic test_dir_busy_way_fill();
  logic [LINE_BITS-1:0] data;
  int unsigned victims;
  review_settle();

  // Give partition 1 one way, then two ways
  for (int agent = 0; agent < 4; agent++) set_partition(agent, 1);
  victims = 0;
  for (int round = 0; round < 12; round++) begin
    logic [LINE_W-1:0] lines[3];
    longint unsigned issued[3];
    int unsigned ways;
    int unsigned set;
    ways = round < 6 ? 1 : 2;
    set  = 800 + round;
    if (round == 0 || round == 6) reg_write(REG_WAY_MASK0 + 12'h4, ways == 1 ? 32'h0001 : 32'h0003);
    clear_review_logs();

    // Start one more miss than there are ways, each while the earlier fills are pending
    for (int index = 0; index <= ways; index++) begin
      lines[index] = line_in_set(set, index);
      drop_list.push_back(lines[index]);
    end
    for (int index = 0; index <= ways; index++) begin
      fork
        automatic int requester = index;
        begin
          repeat (requester * (2 + round % 6)) @(posedge clk);
          issued[requester] = cycle;
          ca_write(requester, addr_of(lines[requester], requester), 64'hb05e_0000 | 64'(set) << 8 | 64'(requester));
        end
      join_none
    end
    wait fork;

    // Let the last acknowledgments cross the fabric
    // A CA finishes its access when it sends RSPI_COMP_ACK, and the home port sees the flit later.
    for (int index = 0; index <= ways; index++) begin
      int unsigned waited;
      waited = 0;
      while (comp_ack_cycle(index, issued[index]) < 0 && waited < 200) begin
        @(posedge clk);
        waited++;
      end
    end

    // Check the victims and the data
    for (int index = 0; index <= ways; index++) check_no_early_victim(index, lines[index], issued[index]);
    for (int index = 0; index <= ways; index++) begin
      if (count_victim_snoops(lines[index], -1) != 0) victims++;
      ca_read(8, addr_of(lines[index], 0), data);
      if (data[index*64+:64] != (64'hb05e_0000 | 64'(set) << 8 | 64'(index))) begin
        test_error($sformatf("line %h lost the store of ca%0d", lines[index], index));
      end
    end
    drop_lines();
    $display("INFO dir_busy_way_fill: round %0d with %0d ways done, %0d victims so far", round, ways, victims);
  end

  // Every round needs at least one victim, or the mask was not applied
  if (victims < 12) test_error($sformatf("only %0d victims in 12 rounds: the way mask did not bind", victims));
  review_finish(20000);
endtask

// A read racing the victim of its dirty line sees the dirty data
task automatic test_dir_replay_spec_read();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] missing;
  int learned;
  int races;
  review_settle();
  u_fabric.latency_max = 0;

  // Learn which way the seventeenth miss takes
  fill_set_dirty(900);
  clear_review_logs();
  missing = line_in_set(900, SF_WAYS);
  drop_list.push_back(missing);
  ca_read(8, addr_of(missing, 0), data);
  repeat (200) @(posedge clk);
  learned = victim_index(missing);
  if (learned < 0) begin
    test_error("a miss in a full set made no victim");
    learned = 0;
  end
  $display("INFO dir_replay_spec_read: the miss in a fresh full set takes line %0d", learned);
  drop_lines();

  // Race a read of that line against the miss at several offsets
  races = 0;
  for (int round = 0; round < 16; round++) begin
    int unsigned set;
    int offset;
    longint unsigned miss_flit;
    longint unsigned read_flit;
    logic [LINE_BITS-1:0] seen;
    set = 901 + round;
    offset = round % 8 - 2;
    fill_set_dirty(set);
    clear_review_logs();
    missing = line_in_set(set, SF_WAYS);
    drop_list.push_back(missing);
    fork
      begin
        if (offset < 0) repeat (-offset) @(posedge clk);
        ca_read(8, addr_of(missing, 0), data);
      end
      begin
        if (offset > 0) repeat (offset) @(posedge clk);
        ca_read(9 + round % 7, addr_of(set_lines[learned], 0), seen);
        if (seen[63:0] != fill_value(set, learned)) begin
          test_error($sformatf(
                     "read of line %h racing its victim got %h, expected dirty %h",
                     set_lines[learned],
                     seen[63:0],
                     fill_value(
                         set, learned
                     )
                     ));
        end
      end
    join
    miss_flit = last_request_cycle(missing);
    read_flit = last_request_cycle(set_lines[learned]);
    if (count_victim_snoops(
            set_lines[learned], -1
        ) != 0 && read_flit >= miss_flit && read_flit <= miss_flit + 3) begin
      races++;
    end
    repeat (200) @(posedge clk);
    for (int index = 0; index < SF_WAYS; index++) begin
      ca_read(15, addr_of(set_lines[index], 0), seen);
      if (seen[63:0] != fill_value(set, index))
        test_error($sformatf("line %h lost its dirty data", set_lines[index]));
    end
    drop_lines();
  end
  $display("INFO dir_replay_spec_read: %0d rounds raced the read within three cycles of the victim", races);
  if (races == 0) test_error("no round raced the read against the victim");
  u_fabric.latency_max = 6;
  review_finish(20000);
endtask

// Upgrades against broadcast entries made by a pool limit of zero
task automatic test_dir_pool_exhaust_upgrade();
  logic [LINE_BITS-1:0] data;
  int with_data;
  int unsigned broadcasts;
  review_settle();
  set_pool_limit(0, 0);

  // A third sharer must make the entry broadcast
  begin
    logic [LINE_W-1:0] line;
    line = line_in_set(1000, 0);
    for (int agent = 0; agent < 4; agent++) ca_read(agent, addr_of(line, 0), data);
    clear_review_logs();
    ca_write(9, addr_of(line, 0), 64'h9);
    broadcasts = 0;
    for (int agent = 4; agent < NUM_CA; agent++) begin
      if (agent != 9 && count_snoops_review(SNP_INV, agent, line) != 0) broadcasts++;
    end
    if (broadcasts != NUM_CA - 5) begin
      test_error($sformatf(
                 "a unique read of a line with three sharers invalidated %0d of %0d CAs that never held it",
                 broadcasts,
                 NUM_CA - 5
                 ));
    end
    $display("INFO dir_pool_exhaust_upgrade: broadcast reached %0d CAs that never held the line", broadcasts);
    drop_list.push_back(line);
    drop_lines();
  end

  // Sharers upgrade while another CA takes the line and two more read it
  with_data = 0;
  for (int agent = 0; agent < NUM_CA; agent++) with_data += upgrades_seen[agent];
  for (int round = 0; round < 24; round++) begin
    logic [LINE_W-1:0] line;
    int first;
    first = round % 8;
    line  = line_in_set(1001 + round, 0);
    ca_read(first, addr_of(line, 0), data);
    ca_read(first + 1, addr_of(line, 0), data);
    fork
      ca_write(first + 1, addr_of(line, 1), 64'h1000 + 64'(round));
      begin
        repeat (round % 4) @(posedge clk);
        ca_write(first + 2, addr_of(line, 2), 64'h2000 + 64'(round));
      end
      begin
        repeat (round % 3) @(posedge clk);
        ca_read(first + 3, addr_of(line, 0), data);
      end
      begin
        repeat (round % 5) @(posedge clk);
        ca_read(first + 4, addr_of(line, 0), data);
      end
    join
    ca_read(first + 5, addr_of(line, 0), data);
    if (data[1*64+:64] != 64'h1000 + 64'(round)) test_error($sformatf("round %0d lost the upgrade's store", round));
    if (data[2*64+:64] != 64'h2000 + 64'(round)) test_error($sformatf("round %0d lost the unique store", round));
    drop_list.push_back(line);
    drop_lines();
  end
  for (int agent = 0; agent < NUM_CA; agent++) with_data -= upgrades_seen[agent];
  $display("INFO dir_pool_exhaust_upgrade: %0d upgrades lost their copy and got data", -with_data);
  if (with_data == 0) test_error("no upgrade lost its copy in flight");

  // A sharer covered only by a broadcast entry with an owner upgrades
  for (int round = 0; round < 4; round++) begin
    logic [LINE_W-1:0] line;
    int owner;
    int upgrader;
    int unsigned home_data;
    owner    = round;
    upgrader = 4 + round;
    line     = line_in_set(1040 + round, 0);
    ca_write(owner, addr_of(line, 0), 64'h3100 + 64'(round));
    ca_read(upgrader, addr_of(line, 0), data);
    ca_read(8 + round, addr_of(line, 0), data);
    ca_read(12 + round, addr_of(line, 0), data);
    expect_state(owner, line, 3'd4);
    clear_review_logs();
    home_data = upgrades_seen[upgrader];
    ca_write(upgrader, addr_of(line, 1), 64'h3200 + 64'(round));
    if (count_snoops_review(SNP_FWD_UNIQUE, owner, line) != 0) begin
      test_error($sformatf("round %0d forwarded the line to an upgrade covered only by the broadcast", round));
    end
    if (count_snoops_review(SNP_INV_HOME, owner, line) != 1) begin
      test_error($sformatf("round %0d sent the owner no SNP_INV_HOME", round));
    end
    if (upgrades_seen[upgrader] == home_data) test_error($sformatf("round %0d upgrade got no data", round));
    ca_read(13 - round, addr_of(line, 0), data);
    if (data[0+:64] != 64'h3100 + 64'(round)) test_error($sformatf("round %0d lost the owner's dirty word", round));
    if (data[64+:64] != 64'h3200 + 64'(round)) test_error($sformatf("round %0d lost the upgrade's store", round));
    drop_list.push_back(line);
    drop_lines();
  end
  review_finish(20000);
endtask

function automatic int count_snoops_review(input snp_op_e op, input int dst, input logic [LINE_W-1:0] line);
  int count;
  count = 0;
  foreach (review_snoops[index]) begin
    if (review_snoops[index].flit.opcode == op && review_snoops[index].flit.dst == AGENT_W'(dst) &&
      review_snoops[index].flit.line == line) begin
      count++;
    end
  end
  return count;
endfunction

// Random traffic while the partition map, minimums and masks change
task automatic test_rand_cfg_rewrite();
  int unsigned target;
  int unsigned rewrites;
  if (!$value$plusargs("txns=%d", target)) target = 20000;
  review_settle();
  build_pool(4, 6);
  start_random(target, 2);
  rewrites = 0;
  while (random_done < random_target) begin
    int unsigned minimums[NUM_PARTS];
    int unsigned total;
    logic [APB_DATA_W-1:0] readback;
    repeat ($urandom_range(300, 50)) @(posedge clk);

    // Remap a few agents
    for (int step = 0; step < 3; step++) set_partition($urandom_range(NUM_AGENTS - 1, 0), $urandom_range(3, 0));

    // Rewrite the minimums, lowering before raising to stay under the limit
    total = 0;
    for (int part = 0; part < NUM_PARTS; part++) begin
      minimums[part] = $urandom_range(TRK_MIN_TOTAL_LIMIT / NUM_PARTS, 0);
      total += minimums[part];
    end
    for (int part = 0; part < NUM_PARTS; part++) reg_write(REG_TRK_MIN0 + APB_ADDR_W'(4 * part), 32'd0);
    for (int part = 0; part < NUM_PARTS; part++) begin
      reg_write(REG_TRK_MIN0 + APB_ADDR_W'(4 * part), minimums[part]);
      reg_read(REG_TRK_MIN0 + APB_ADDR_W'(4 * part), readback);
      if (readback[7:0] != 8'(minimums[part])) test_error($sformatf("TRK_MIN%0d reads %h", part, readback));
    end

    // A sum past the limit is refused
    if (rewrites % 4 == 0) reg_write_refused(REG_TRK_MIN0, TRK_MIN_TOTAL_LIMIT - total + minimums[0] + 1);

    // Rewrite the way masks
    for (int part = 0; part < NUM_PARTS; part++) begin
      logic [15:0] mask;
      mask = 16'($urandom);
      if (mask == 0) mask = 16'h8000;
      reg_write(REG_WAY_MASK0 + APB_ADDR_W'(4 * part), mask);
      reg_read(REG_WAY_MASK0 + APB_ADDR_W'(4 * part), readback);
      if (readback[15:0] != mask) test_error($sformatf("WAY_MASK%0d reads %h", part, readback));
    end
    if (rewrites % 4 == 1) reg_write_refused(REG_WAY_MASK0 + 12'h8, 32'h0);
    rewrites++;
    if (rewrites % 10 == 0) $display("INFO rand_cfg_rewrite: %0d rewrites, %0d transactions", rewrites, random_done);
  end
  wait fork;
  $display("INFO rand_cfg_rewrite: %0d rewrites over %0d transactions", rewrites, random_done);
  review_finish(20000);
endtask

// Shared reads of full-map lines
task automatic test_perf_fullmap_hits();
  logic [LINE_BITS-1:0] data;
  real best;
  real total;
  review_settle();

  // Line n is held in S by CAs n, n+1 and n+2, with no owner
  for (int index = 0; index < NUM_CA; index++) begin
    logic [LINE_W-1:0] line;
    line = line_in_set(1100 + index, 0);
    ca_read((index + 3) % NUM_CA, addr_of(line, 0), data);
    for (int step = 0; step < 3; step++) ca_read((index + step) % NUM_CA, addr_of(line, 0), data);
    ca_evict((index + 3) % NUM_CA, addr_of(line, 0));
    for (int step = 0; step < 3; step++) expect_state((index + step) % NUM_CA, line, 3'd1);
  end
  wait_idle(5000);

  // Each CA reads four of those lines that it does not hold, all at once
  best  = 0.0;
  total = 0.0;
  for (int round = 0; round < 3; round++) begin
    int unsigned reads;
    int unsigned retried_before;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    real rate;
    clear_review_logs();
    reads = read_flit_cycles.size();
    retried_before = 0;
    for (int agent = 0; agent < NUM_CA; agent++) retried_before += retry_count[agent];
    for (int agent = 0; agent < NUM_CA; agent++) begin
      for (int step = 4; step < 8; step++) begin
        fork
          automatic int reader = agent;
          automatic int target = (agent + NUM_CA - step) % NUM_CA;
          begin
            logic [LINE_BITS-1:0] value;
            ca_read(reader, addr_of(line_in_set(1100 + target, 0), 0), value);
          end
        join_none
      end
    end
    wait fork;
    first_cycle = read_flit_cycles[reads];
    last_cycle  = read_flit_cycles[reads+NUM_CA*4-1] + 1;
    for (int agent = 0; agent < NUM_CA; agent++) retried_before -= retry_count[agent];
    if (review_snoops.size() != 0) test_error("full-map hit reads caused snoops");

    // Retried reads were not accepted in the window
    rate = real'(NUM_CA * 4 + int'(retried_before)) / real'(last_cycle - first_cycle);
    $display("INFO perf_fullmap_hits: round %0d, %0d reads over %0d cycles, rate %0.3f", round, NUM_CA * 4,
             last_cycle - first_cycle, rate);
    total += rate;
    if (rate > best) best = rate;

    // Drop the extra copies
    for (int agent = 0; agent < NUM_CA; agent++) begin
      for (int step = 4; step < 8; step++) begin
        fork
          automatic int reader = agent;
          automatic int target = (agent + NUM_CA - step) % NUM_CA;
          ca_evict(reader, addr_of(line_in_set(1100 + target, 0), 0));
        join_none
      end
    end
    wait fork;
    wait_idle(5000);
  end
  $display("INFO perf_fullmap_hits: mean rate %0.3f over 3 rounds", total / 3.0);
  report_figure("fullmap_hit_accept_per_cycle", best, 1.0, 1'b1);
  review_finish(20000);
endtask

// Partition 0 must have been refused, or the case was not reached
task automatic total_retries_check(input int first, input int last, input string who);
  int unsigned total;
  total = 0;
  for (int agent = first; agent < last; agent++) total += retry_count[agent];
  $display("INFO %s saw %0d retries", who, total);
  if (total == 0) test_error($sformatf("%s was never retried, so the trackers were never exhausted", who));
endtask

// Ordering acknowledgment of a stream write waits for a slow invalidation
task automatic test_dir_stream_slow_snoop();
  logic [LINE_BITS-1:0] data;
  review_settle();
  for (int round = 0; round < 4; round++) begin
    logic [LINE_W-1:0] first_line;
    logic [LINE_W-1:0] second_line;
    longint unsigned ack_at;
    longint unsigned inv_answer_at;
    longint unsigned second_ack_at;
    int slow;
    first_line = line_in_set(1200 + round, 0);
    second_line = line_in_set(1300 + round, 0);
    slow = 3 + round;
    drop_list.push_back(first_line);
    drop_list.push_back(second_line);

    // Two sharers of the first line, one of them slow to answer
    ca_read(slow, addr_of(first_line, 0), data);
    ca_read(slow + 4, addr_of(first_line, 0), data);
    clear_review_logs();
    u_fabric.rsp_in_last[slow] = u_fabric.cycle + 400;

    // Two writes of one stream, the second sent after the first's ordering acknowledgment
    fork
      io_write(NUM_CA, addr_of(first_line, 0), 64'h5100_0000 + 64'(round << 8), '1, 7, 1'b0);
      begin
        @(posedge clk);
        io_write(NUM_CA, addr_of(second_line, 0), 64'h5200_0000 + 64'(round << 8), '1, 7, 1'b0);
      end
    join

    // The acknowledgment follows the slow CA's answer
    ack_at = 0;
    second_ack_at = 0;
    foreach (review_responses[index]) begin
      if (review_responses[index].flit.opcode == RSPO_ORDER_ACK && review_responses[index].flit.dst == NUM_CA) begin
        if (ack_at == 0) ack_at = review_responses[index].cycle;
        else if (second_ack_at == 0) second_ack_at = review_responses[index].cycle;
      end
    end
    inv_answer_at = 0;
    foreach (review_answers[index]) begin
      if (review_answers[index].flit.src == AGENT_W'(slow) && review_answers[index].flit.opcode == RSPI_SNP_ACK &&
        inv_answer_at == 0) begin
        inv_answer_at = review_answers[index].cycle;
      end
    end
    if (count_snoops_review(SNP_INV, slow, first_line) == 0) test_error("the slow sharer got no invalidation");
    if (ack_at == 0 || inv_answer_at == 0) begin
      test_error($sformatf(
                 "round %0d: ordering acknowledgment at %0d, slow answer at %0d", round, ack_at, inv_answer_at));
    end else if (ack_at <= inv_answer_at) begin
      test_error($sformatf(
                 "round %0d: ordering acknowledgment at %0d before the slow invalidation answer at %0d",
                 round,
                 ack_at,
                 inv_answer_at
                 ));
    end

    // A reader that sees the second write must also see the first
    ca_read(slow + 8, addr_of(second_line, 0), data);
    if (data[63:0] == 64'h5200_0000 + 64'(round << 8)) begin
      ca_read(slow + 9, addr_of(first_line, 0), data);
      if (data[63:0] != 64'h5100_0000 + 64'(round << 8)) test_error("stream writes seen out of order");
    end else begin
      test_error("the second stream write is not visible after its completion");
    end
    drop_lines();
    $display("INFO dir_stream_slow_snoop: round %0d acknowledged at %0d, slow answer at %0d", round, ack_at,
             inv_answer_at);
  end
  review_finish(20000);
endtask

// Ordering acknowledgment only when the write is active and every copy is gone
logic            [LINE_W-1:0] ordered_line;
logic                         ordered_watch;
int unsigned                  ordered_holders;
longint unsigned              ordered_at;

always @(posedge clk) begin
  if (rst_n && ordered_watch && rsp_out_valid && rsp_out_flit.opcode == RSPO_ORDER_ACK &&
    rsp_out_flit.dst == AGENT_W'(NUM_CA + 1)) begin
    ordered_watch = 1'b0;
    ordered_at = cycle;
    ordered_holders = 0;
    for (int agent = 0; agent < NUM_CA; agent++) begin
      if (ca_state(agent, ordered_line) != 3'd0) ordered_holders++;
    end
  end
end

task automatic test_dir_stream_cross_slice();
  logic [LINE_BITS-1:0] data;
  review_settle();
  ordered_watch = 1'b0;
  for (int round = 0; round < 4; round++) begin
    logic [LINE_W-1:0] line;
    logic [63:0] value;
    line  = line_in_set(1400 + round, 0);
    value = 64'hc055_0000 + 64'(round);
    drop_list.push_back(line);

    // Two sharers hold the line, and a third CA's read is in flight ahead of the write
    ca_read(0, addr_of(line, 0), data);
    ca_read(1, addr_of(line, 0), data);
    ca_evict(0, addr_of(line, 0));
    ca_read(2, addr_of(line, 0), data);
    clear_review_logs();
    ordered_line = line;
    ordered_holders = 0;
    ordered_watch = 1'b1;
    fork
      ca_write(3, addr_of(line, 4), 64'h3333);
      begin
        repeat (4) @(posedge clk);
        io_write(NUM_CA + 1, addr_of(line, 0), value, '1, 9, 1'b0);
      end
    join

    // At the acknowledgment no CA may still hold the old line
    if (ordered_watch) test_error($sformatf("round %0d: no ordering acknowledgment", round));
    if (ordered_holders != 0) begin
      test_error($sformatf("round %0d: %0d CAs held the line when the write was acknowledged", round, ordered_holders
                 ));
    end

    // The flag in another slice is set at once, so a later read must see the write
    ca_read(4, addr_of(line, 0), data);
    if (data[63:0] != value) begin
      test_error($sformatf(
                 "round %0d: read after the ordering acknowledgment got %h, expected %h", round, data[63:0], value));
    end
    drop_lines();
  end
  ordered_watch = 1'b0;
  review_finish(20000);
endtask

// A miss in a set whose masked ways are all kept busy by chains
// Count the trackers the hazard CAM holds on a line
function automatic int unsigned line_trackers(input logic [LINE_W-1:0] line);
  int unsigned count;
  count = 0;
  for (int index = 0; index < NUM_TRK; index++) begin
    if (u_dut.u_trk.u_cam.valid[index] && u_dut.u_trk.u_cam.line[index] == line) count++;
  end
  return count;
endfunction

task automatic test_dir_busy_way_starve();
  logic [LINE_W-1:0] hot[4];
  int unsigned worst;
  int unsigned sampled;
  int unsigned held;
  logic missed;
  review_settle();

  // Give partition 1 every CA and four ways
  for (int agent = 0; agent < NUM_CA; agent++) set_partition(agent, 1);
  reg_write(REG_WAY_MASK0 + 12'h4, 32'h000F);

  // Put the four hot lines in the four ways
  for (int index = 0; index < 4; index++) begin
    hot[index] = line_in_set(1700, index);
    ca_write(3 * index, addr_of(hot[index], 0), 64'(index));
    drop_list.push_back(hot[index]);
  end

  // Three CAs per hot line keep one unique request active and others chained
  stream_stop = 1'b0;
  for (int agent = 0; agent < 12; agent++) begin
    fork
      automatic int worker = agent;
      begin
        int unsigned count;
        count = 0;
        while (!stream_stop) begin
          ca_write(worker, addr_of(hot[worker/3], worker % 3), {16'(worker), 48'(count)});
          count++;
        end
      end
    join_none
  end
  repeat (300) @(posedge clk);

  // Check that every hot line holds an active and a chained tracker
  sampled = 0;
  held = 0;
  repeat (1000) begin
    logic all_held;
    @(posedge clk);
    all_held = 1'b1;
    for (int index = 0; index < 4; index++) begin
      if (line_trackers(hot[index]) < 2) all_held = 1'b0;
    end
    sampled++;
    if (all_held) held++;
  end
  $display("INFO dir_busy_way_starve: all four hot lines had two or more trackers in %0d of %0d cycles", held,
           sampled);
  if (held * 100 < sampled * 95) test_error("the hot lines did not keep an active and a chained request");

  // Each miss in that set must finish within 2,000 cycles
  worst  = 0;
  missed = 1'b0;
  for (int index = 0; index < 6 && !missed; index++) begin
    logic [LINE_W-1:0] line;
    longint unsigned started;
    logic done;
    line = line_in_set(1700, 4 + index);
    drop_list.push_back(line);
    started = cycle;
    done = 1'b0;
    fork
      begin
        logic [LINE_BITS-1:0] data;
        ca_read(12 + index % 4, addr_of(line, 0), data);
        done = 1'b1;
      end
    join_none
    while (!done && cycle - started < 2000) @(posedge clk);
    if (!done) begin
      test_error($sformatf("the miss of line %h did not finish within 2,000 cycles", line));
      missed = 1'b1;
      worst  = 2000;
    end else if (cycle - started > worst) begin
      worst = int'(cycle - started);
    end
    $display("INFO dir_busy_way_starve: miss %0d of line %h took %0d cycles", index, line, cycle - started);
  end
  stream_stop = 1'b1;
  wait fork;
  report_figure("busy_set_miss_worst_cycles", real'(worst), 2000.0, 1'b0);
  drop_lines();
  review_finish(20000);
endtask

// Twenty chained atomics on one line
task automatic test_dir_amo_chain_latency();
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] start_line;
  logic [63:0] start;
  logic [63:0] final_value;
  logic seen[NUM_AGENTS];
  int unsigned worst;
  longint unsigned began;
  review_settle();
  line = line_in_set(1800, 0);
  start_line = shn_sb_pkg::sb_expected(line);
  start = start_line[63:0];
  for (int index = 0; index < NUM_AGENTS; index++) seen[index] = 1'b0;
  worst = 0;
  began = cycle;

  // Each worker adds one; the old values must be exactly start to start + 19
  for (int index = 0; index < NUM_AGENTS; index++) begin
    fork
      automatic int number = index;
      begin
        logic [63:0] old_value;
        longint unsigned issued;
        issued = cycle;
        io_atomic(NUM_CA + number % NUM_IO, addr_of(line, 0), AMO_ADD, 64'd1, 64'd0, old_value);
        if (cycle - issued > worst) worst = int'(cycle - issued);
        if (old_value - start >= NUM_AGENTS || seen[old_value-start]) begin
          test_error($sformatf("atomic returned old value %0d", old_value - start));
        end else begin
          seen[old_value-start] = 1'b1;
        end
      end
    join_none
  end
  wait fork;
  $display("INFO dir_amo_chain_latency: twenty atomics took %0d cycles", cycle - began);
  io_atomic(NUM_CA, addr_of(line, 0), AMO_ADD, 64'd0, 64'd0, final_value);
  if (final_value != start + NUM_AGENTS) test_error($sformatf("counter %0d after twenty adds", final_value - start));
  report_figure("amo_chain_worst_latency_cycles", real'(worst), 2000.0, 1'b0);
  review_finish(20000);
  if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line)) test_error("memory lacks the final counter");
endtask

// ---------------------------------------------------------------------------
// Use cases

// Twenty workers increment one counter by compare-and-swap
task automatic test_uc_cas_counter();
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] start_line;
  logic [LINE_BITS-1:0] data;
  logic [63:0] start;
  logic won[NUM_AGENTS];
  int unsigned attempts;
  review_settle();
  line = line_in_set(2000, 0);

  // A CA holds the counter dirty first, so the first swap must collect it
  ca_write(5, addr_of(line, 0), 64'd1000);
  start_line = shn_sb_pkg::sb_expected(line);
  start = start_line[63:0];
  attempts = 0;
  for (int index = 0; index < NUM_AGENTS; index++) begin
    won[index] = 1'b0;
    fork
      automatic int number = index;
      begin
        logic [63:0] seen;
        logic [63:0] value;
        seen = start;
        forever begin
          io_atomic(NUM_CA + number % NUM_IO, addr_of(line, 0), AMO_CAS, seen, seen + 1, value);
          attempts++;
          if (!rst_n || attempts > 2000) break;
          if (value == seen) begin
            if (value - start >= NUM_AGENTS || won[value-start]) test_error($sformatf("two swaps won at %0d", value));
            else won[value-start] = 1'b1;
            break;
          end
          seen = value;
        end
      end
    join_none
  end
  wait fork;
  $display("INFO uc_cas_counter: %0d compare-and-swap attempts", attempts);

  // A coherent read sees the exact total
  ca_read(6, addr_of(line, 0), data);
  if (data[63:0] != start + NUM_AGENTS)
    test_error($sformatf("counter %0d, expected %0d", data[63:0], start + NUM_AGENTS));
  for (int index = 0; index < NUM_AGENTS; index++) begin
    if (!won[index]) test_error($sformatf("no swap saw the counter at %0d", start + index));
  end
  review_finish(20000);
endtask

// ---------------------------------------------------------------------------
// Corner cases

// A write-back crossing an invalidating snoop
task automatic test_cc_wb_cross_inv();
  logic [LINE_BITS-1:0] data;
  int unsigned stale;
  int unsigned written;
  review_settle();
  u_fabric.latency_max = 0;
  stale = 0;
  written = 0;
  for (int round = 0; round < 24; round++) begin
    logic [LINE_W-1:0] line;
    int offset;
    int owner;
    int taker;
    line   = line_in_set(2100 + round, 0);
    owner  = round % 8;
    taker  = 8 + round % 8;
    offset = round % 12 - 6;
    ca_write(owner, addr_of(line, 0), 64'hab00 + 64'(round));

    // Odd rounds: the owner is in O with a sharer that upgrades
    if (round % 2 == 1) ca_read(taker, addr_of(line, 0), data);
    clear_review_logs();
    fork
      begin
        if (offset > 0) repeat (offset) @(posedge clk);
        ca_evict(owner, addr_of(line, 0));
      end
      begin
        if (offset < 0) repeat (-offset) @(posedge clk);
        ca_write(taker, addr_of(line, 1), 64'hcd00 + 64'(round));
      end
    join
    foreach (review_responses[index]) begin
      if (review_responses[index].flit.opcode == RSPO_COMP_STALE && review_responses[index].flit.dst == owner)
        stale++;
    end
    if (count_snoops_review(SNP_FWD_UNIQUE, owner, line) + count_snoops_review(SNP_INV, owner, line) == 0) written++;

    // Both stores survive
    ca_read((taker + 1) % NUM_CA, addr_of(line, 0), data);
    if (data[63:0] != 64'hab00 + 64'(round) || data[127:64] != 64'hcd00 + 64'(round)) begin
      test_error($sformatf("round %0d lost a store: %h %h", round, data[63:0], data[127:64]));
    end
    drop_list.push_back(line);
    drop_lines();
  end
  $display("INFO cc_wb_cross_inv: %0d write-backs went stale, %0d wrote before the snoop", stale, written);
  if (stale == 0) test_error("no write-back crossed an invalidating snoop");
  u_fabric.latency_max = 6;
  review_finish(20000);
endtask

// A back-invalidation racing the same CA's read
task automatic test_cc_backinv_race();
  logic [LINE_BITS-1:0] data;
  int unsigned raced;
  review_settle();
  u_fabric.latency_max = 0;
  raced = 0;
  for (int round = 0; round < 8; round++) begin
    int unsigned set;
    int victim;
    int owner;
    logic [LINE_W-1:0] missing;
    logic [LINE_W-1:0] line;
    longint unsigned victim_seen;
    set = 2200 + round;
    fill_set_dirty(set);

    // Odd rounds keep the victim open longer with a slow sharer
    if (round % 2 == 1) begin
      for (int index = 0; index < SF_WAYS; index++) ca_read(8 + index % 4, addr_of(set_lines[index], 0), data);
      u_fabric.rsp_in_last[8] = u_fabric.cycle + 300;
    end
    clear_review_logs();
    missing = line_in_set(set, SF_WAYS);
    drop_list.push_back(missing);

    // The seventeenth miss makes a victim; its owner reads the line again as soon as it is invalid
    fork
      ca_read(12, addr_of(missing, 0), data);
    join_none
    line = '0;
    victim_seen = 0;
    while (victim_seen == 0) begin
      @(posedge clk);
      foreach (review_snoops[index]) begin
        if (victim_seen == 0 && review_snoops[index].flit.htid >= HTID_W'(NUM_TRK)) begin
          victim_seen = cycle;
          line = review_snoops[index].flit.line;
        end
      end
    end
    victim = -1;
    for (int index = 0; index < SF_WAYS; index++) if (set_lines[index] == line) victim = index;
    if (victim < 0) begin
      test_error($sformatf("victim line %h is not in the full set", line));
      wait fork;
      continue;
    end
    owner = victim % 8;
    while (ca_state(owner, line) != 3'd0) @(posedge clk);
    if (round % 4 < 2) begin
      ca_read(owner, addr_of(line, 0), data);
    end else begin
      ca_write(owner, addr_of(line, 7), 64'h7e57);
      ca_read(owner, addr_of(line, 0), data);
    end
    if (data[63:0] != fill_value(set, victim)) begin
      test_error($sformatf(
                 "ca%0d read its victimized line %h and got %h, expected %h",
                 owner,
                 line,
                 data[63:0],
                 fill_value(
                     set, victim
                 )
                 ));
    end
    // The re-read raced when it reached the home before the victim's memory write ended
    if (write_done_cycle.exists(line) && last_request_cycle(line) < write_done_cycle[line]) raced++;
    wait fork;
    drop_lines();
    $display("INFO cc_backinv_race: round %0d raced the victim of line %0d", round, victim);
  end
  $display("INFO cc_backinv_race: %0d of 8 re-reads reached the home before the victim's memory write ended", raced);
  if (raced == 0) test_error("no re-read raced the victim");
  u_fabric.latency_max = 6;
  review_finish(20000);

  // Every victim write was answered OKAY, so no AXI error may be counted
  begin
    logic [APB_DATA_W-1:0] axi_errors;
    reg_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * ERR_CLASS_AXI), axi_errors);
    if (axi_errors != '0) test_error($sformatf("%0d AXI errors counted with none injected", axi_errors));
  end
endtask

// An upgrade from a sharer invalidated while the upgrade is in flight
task automatic test_cc_upgrade_lost();
  logic [LINE_BITS-1:0] data;
  int with_data;
  review_settle();
  u_fabric.latency_max = 0;
  with_data = 0;
  for (int agent = 0; agent < NUM_CA; agent++) with_data += upgrades_seen[agent];
  for (int round = 0; round < 24; round++) begin
    logic [LINE_W-1:0] line;
    int offset;
    int sharer;
    int rival;
    line   = line_in_set(2300 + round, 0);
    sharer = round % 8;
    rival  = 8 + round % 8;
    offset = round % 6 - 2;

    // The sharer holds S with no owner, or S beside an owner in O
    ca_read((sharer + 1) % 8, addr_of(line, 0), data);
    ca_read(sharer, addr_of(line, 0), data);
    if (round % 2 == 0) ca_evict((sharer + 1) % 8, addr_of(line, 0));
    fork
      ca_write(sharer, addr_of(line, 3), 64'h5300 + 64'(round));
      begin
        if (offset > 0) repeat (offset) @(posedge clk);
        ca_write(rival, addr_of(line, 4), 64'h5400 + 64'(round));
      end
    join
    ca_read((rival + 1) % NUM_CA, addr_of(line, 0), data);
    if (data[3*64+:64] != 64'h5300 + 64'(round) || data[4*64+:64] != 64'h5400 + 64'(round)) begin
      test_error($sformatf("round %0d lost a store", round));
    end
    drop_list.push_back(line);
    drop_lines();
  end
  for (int agent = 0; agent < NUM_CA; agent++) with_data -= upgrades_seen[agent];
  $display("INFO cc_upgrade_lost: %0d upgrades lost their copy and got data", -with_data);
  if (with_data == 0) test_error("no upgrade lost its copy in flight");
  u_fabric.latency_max = 6;
  review_finish(20000);
endtask

// The pool runs out in mid-traffic and comes back
task automatic test_cc_pool_exhaust();
  logic [APB_DATA_W-1:0] value;
  int unsigned target;
  if (!$value$plusargs("txns=%d", target)) target = 12000;
  review_settle();
  build_pool(6, 4);
  start_random(target, 2);

  // Lower the limit in steps while the traffic runs, then open it again
  for (int step = 0; step < 6; step++) begin
    repeat (1500) @(posedge clk);
    set_pool_limit(0, step == 5 ? 1024 : 8 >> step);
    reg_read(REG_OCC_POOL0, value);
    $display("INFO cc_pool_exhaust: limit %0d, partition 0 holds %0d vectors, %0d transactions",
             step == 5 ? 1024 : 8 >> step, value[10:0], random_done);
  end
  wait fork;
  wait_idle(20000);

  // Drop every copy; a unique write then an evict ends each broadcast entry
  foreach (random_pool[index]) drop_list.push_back(random_pool[index]);
  drop_lines();
  foreach (random_pool[index]) begin
    ca_write(index % NUM_CA, addr_of(random_pool[index], 0), 64'(index));
    ca_evict(index % NUM_CA, addr_of(random_pool[index], 0));
  end
  repeat (100) @(posedge clk);
  reg_read(REG_OCC_POOL0, value);
  if (value[10:0] != 0) test_error($sformatf("%0d pool vectors held with no line cached", value[10:0]));
  reg_read(REG_OCC_SF0, value);
  if (value[15:0] != 0) test_error($sformatf("%0d filter entries valid with no line cached", value[15:0]));
  review_finish(20000);
endtask

// A partial I/O write to a line held dirty by a CA
task automatic test_cc_partial_dirty();
  logic [LINE_BITS-1:0] data;
  review_settle();
  for (int round = 0; round < 8; round++) begin
    logic [LINE_W-1:0] line;
    logic [63:0] mask;
    line = line_in_set(2400 + round, 0);
    mask = 64'hff << (8 * (3 + round % 4));
    ca_write(round, addr_of(line, 1), 64'h1100 + 64'(round));

    // Odd rounds race the owner's write-back against the partial write
    fork
      io_write(NUM_CA + round % NUM_IO, addr_of(line, 0), 64'h7700 + 64'(round << 8), mask, round, 1'b1);
      if (round % 2 == 1) ca_evict(round, addr_of(line, 0));
    join
    expect_state(round, line, 3'd0);

    // The owner's word and the written word are both there
    ca_read(8 + round, addr_of(line, 0), data);
    if (data[1*64+:64] != 64'h1100 + 64'(round))
      test_error($sformatf("round %0d lost the owner's dirty word", round));
    if (data[(3+round%4)*64+:64] != 64'h7700 + 64'(round << 8) + 64'(3 + round % 4)) begin
      test_error($sformatf("round %0d lost the partial write", round));
    end
    drop_list.push_back(line);
    drop_lines();
    if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line)) test_error("memory lacks the merged line");
  end
  review_finish(20000);
endtask

// ---------------------------------------------------------------------------
// Entry points with their cycle limits

task automatic run_dir_busy_way_fill();
  watchdog_cycles = 200000;
  test_dir_busy_way_fill();
endtask

task automatic run_dir_replay_spec_read();
  watchdog_cycles = 400000;
  test_dir_replay_spec_read();
endtask

task automatic run_dir_pool_exhaust_upgrade();
  watchdog_cycles = 200000;
  test_dir_pool_exhaust_upgrade();
endtask

task automatic run_rand_cfg_rewrite();
  watchdog_cycles = 3000000;
  test_rand_cfg_rewrite();
endtask

task automatic run_perf_fullmap_hits();
  watchdog_cycles = 200000;
  test_perf_fullmap_hits();
endtask

task automatic run_dir_stream_slow_snoop();
  watchdog_cycles = 200000;
  test_dir_stream_slow_snoop();
endtask

task automatic run_dir_stream_cross_slice();
  watchdog_cycles = 200000;
  test_dir_stream_cross_slice();
endtask

task automatic run_dir_busy_way_starve();
  watchdog_cycles = 200000;
  test_dir_busy_way_starve();
endtask

task automatic run_dir_amo_chain_latency();
  watchdog_cycles = 100000;
  test_dir_amo_chain_latency();
endtask

task automatic run_uc_cas_counter();
  watchdog_cycles = 200000;
  test_uc_cas_counter();
endtask

task automatic run_cc_wb_cross_inv();
  watchdog_cycles = 200000;
  test_cc_wb_cross_inv();
endtask

task automatic run_cc_backinv_race();
  watchdog_cycles = 300000;
  test_cc_backinv_race();
endtask

task automatic run_cc_upgrade_lost();
  watchdog_cycles = 200000;
  test_cc_upgrade_lost();
endtask

task automatic run_cc_pool_exhaust();
  watchdog_cycles = 1000000;
  test_cc_pool_exhaust();
endtask

task automatic run_cc_partial_dirty();
  watchdog_cycles = 100000;
  test_cc_partial_dirty();
endtask
