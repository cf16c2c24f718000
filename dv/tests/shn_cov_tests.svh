// Snoop credit, victim buffer, retry aging and set reservation tests

localparam int unsigned CREDIT_SHARED_FIRST_SET = 1800;
localparam int unsigned CREDIT_SHARED_LINES = 4;
localparam int unsigned CREDIT_OWNED_FIRST_SET = 1810;
localparam int unsigned CREDIT_OWNED_LINES = 8;
localparam int unsigned CREDIT_FIRST_OWNER = 8;
localparam int unsigned CREDIT_FIRST_READER = 4;
localparam int unsigned CREDIT_SLOW_DELAY = 300;
localparam int unsigned CREDIT_READ_GAP = 20;

localparam int unsigned FULL_A_SET = 1840;
localparam int unsigned FULL_C_SET = 1841;
localparam int unsigned FULL_D_SET = 1842;
localparam int unsigned FULL_B_FIRST_SET = 1850;
localparam int unsigned FULL_B_SETS = 16;
localparam int unsigned FULL_FIRST_HOLDER = 8;
localparam int unsigned FULL_FIRST_REQUESTER = 12;
localparam int unsigned FULL_HOLD_CYCLES = 800;

localparam int unsigned AGED_LIMIT = 8;
localparam int unsigned AGED_WEIGHT0 = 15;
localparam int unsigned AGED_WEIGHT1 = 1;

localparam int unsigned RESERVE_FIRST_SET = 1880;
localparam int unsigned RESERVE_SETS = 2;
localparam int unsigned RESERVE_HOLD_CYCLES = 600;

// ---------------------------------------------------------------------------
// Snoop credits at the port

int credit_in_use;
int unsigned credit_kept_breaks;
int unsigned credit_full_cycles;
int unsigned credit_forwards_on_last;
int unsigned credit_multicast_sent;
int unsigned credit_forwards_sent;

initial begin
  credit_in_use = 0;
  credit_kept_breaks = 0;
  credit_full_cycles = 0;
  credit_forwards_on_last = 0;
  credit_multicast_sent = 0;
  credit_forwards_sent = 0;
end

// Count the credits in use, where a credit returned in the same cycle counts as back
always @(posedge clk) begin
  if (!rst_n) begin
    credit_in_use = 0;
  end else begin
    if (snp_valid) begin
      int held;
      held = credit_in_use - (snp_crd_rtn ? 1 : 0);
      if (snp_flit.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE}) begin
        credit_forwards_sent++;
        if (held == int'(SNP_CREDITS) - 1) credit_forwards_on_last++;
      end else begin
        credit_multicast_sent++;
        if (held >= int'(SNP_CREDITS) - 1) begin
          credit_kept_breaks++;
          if (credit_kept_breaks <= 4)
            $display("INFO snp_credit_kept: %s to ca%0d sent with %0d of %0d credits in use", snp_flit.opcode.name(),
                     snp_flit.dst, held, SNP_CREDITS);
        end
      end
    end
    credit_in_use = credit_in_use + (snp_valid ? 1 : 0) - (snp_crd_rtn ? 1 : 0);
    if (credit_in_use == int'(SNP_CREDITS)) credit_full_cycles++;
  end
end

// Multicast invalidations and forwarding snoops meet while the fabric returns SNP credits late
task automatic test_snp_credit_kept();
  logic [LINE_W-1:0] shared_lines[$];
  logic [LINE_W-1:0] owned_lines[$];
  int unsigned normal_delay;
  review_settle();
  fair_deep_agents();

  // Share each line with every CA
  for (int index = 0; index < CREDIT_SHARED_LINES; index++) begin
    shared_lines.push_back(line_in_set(CREDIT_SHARED_FIRST_SET + index, 0));
  end
  for (int agent = 0; agent < NUM_CA; agent++) begin
    fork
      automatic int reader = agent;
      begin
        foreach (shared_lines[index]) begin
          logic [LINE_BITS-1:0] value;
          ca_read(reader, addr_of(shared_lines[index], 0), value);
        end
      end
    join_none
  end
  wait fork;

  // Make each owned line dirty in one CA
  for (int index = 0; index < CREDIT_OWNED_LINES; index++) begin
    owned_lines.push_back(line_in_set(CREDIT_OWNED_FIRST_SET + index, 0));
  end
  for (int index = 0; index < CREDIT_OWNED_LINES; index++) begin
    fork
      automatic int owner = CREDIT_FIRST_OWNER + index;
      automatic logic [LINE_W-1:0] line = owned_lines[index];
      ca_write(owner, addr_of(line, 3), {16'hd0e5, 16'(owner), 32'(line)});
    join_none
  end
  wait fork;
  repeat (100) @(posedge clk);
  $display("INFO snp_credit_kept: %0d lines shared by every CA, %0d lines dirty, cycle %0d", shared_lines.size(),
           owned_lines.size(), cycle);

  // Return SNP credits late from here on
  normal_delay = u_fabric.credit_delay_max;
  u_fabric.credit_delay_max = CREDIT_SLOW_DELAY;
  credit_kept_breaks = 0;
  credit_full_cycles = 0;
  credit_forwards_on_last = 0;
  credit_multicast_sent = 0;
  credit_forwards_sent = 0;

  // Write every shared line, each write invalidating fifteen sharers
  for (int index = 0; index < CREDIT_SHARED_LINES; index++) begin
    fork
      automatic int writer = index;
      automatic logic [LINE_W-1:0] line = shared_lines[index];
      ca_write(writer, addr_of(line, 1), {16'hc0de, 16'(writer), 32'(line)});
    join_none
  end

  // Read the owned lines once the invalidations hold the credits
  repeat (CREDIT_READ_GAP) @(posedge clk);
  for (int index = 0; index < CREDIT_OWNED_LINES; index++) begin
    fork
      automatic int reader = CREDIT_FIRST_READER + index / 2;
      automatic logic [LINE_W-1:0] line = owned_lines[index];
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(reader, addr_of(line, 3), value);
      end
    join_none
  end
  wait fork;
  u_fabric.credit_delay_max = normal_delay;
  $display("INFO snp_credit_kept: %0d multicast and %0d forwarding snoops, %0d cycles with every credit in use, %0d forwarding snoops on the kept credit",
           credit_multicast_sent, credit_forwards_sent, credit_full_cycles, credit_forwards_on_last);

  // Stimulus checks: every credit was in use and a forwarding snoop took the kept one
  if (credit_full_cycles == 0) test_error("the snoops never held every SNP credit");
  if (credit_forwards_on_last == 0) test_error("no forwarding snoop was sent on the kept credit");

  // No multicast snoop took the credit kept for forwarding snoops
  if (credit_kept_breaks != 0) begin
    test_error($sformatf("%0d multicast snoops sent with %0d or more SNP credits in use", credit_kept_breaks,
                         SNP_CREDITS - 1));
  end

  // Every writer holds its line alone
  for (int index = 0; index < CREDIT_SHARED_LINES; index++) begin
    for (int agent = 0; agent < NUM_CA; agent++) begin
      expect_state(agent, shared_lines[index], agent == index ? 3'd3 : 3'd0);
    end
  end
  review_finish(20000);
  check_occupancy("snp_credit_kept");
endtask

// ---------------------------------------------------------------------------
// Victim buffer full

// Every partition makes victims while their holders answer late, so that all 16 entries are in use
task automatic test_victim_buffer_full();
  logic [APB_DATA_W-1:0] status;
  logic [LINE_W-1:0] kept_sets[3];
  int kept_holders[3];
  int kept_requesters[3];
  int unsigned b_victims;
  int unsigned kept_victims;
  int unsigned waited;
  logic full_seen;
  longint unsigned hold_start;
  review_settle();

  // A is CAs 0 to 3, B is CAs 8 to 15, C is CAs 4 and 5, D is CAs 6 and 7, one way each
  for (int agent = 4; agent < 6; agent++) set_partition(agent, 2);
  for (int agent = 6; agent < 8; agent++) set_partition(agent, 3);
  for (int agent = 8; agent < NUM_CA; agent++) set_partition(agent, 1);
  for (int part = 0; part < NUM_PARTS; part++) begin
    reg_write(REG_WAY_MASK0 + APB_ADDR_W'(4 * part), 32'(1) << part);
  end
  kept_sets = '{FULL_A_SET, FULL_C_SET, FULL_D_SET};
  kept_holders = '{0, 4, 6};
  kept_requesters = '{1, 5, 7};

  // Holders take their partition's way of each set
  for (int index = 0; index < 3; index++) begin
    fork
      automatic int holder = kept_holders[index];
      automatic logic [LINE_W-1:0] line = line_in_set(kept_sets[index], 0);
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(holder, addr_of(line, 0), value);
      end
    join_none
  end
  for (int index = 0; index < FULL_B_SETS; index++) begin
    fork
      automatic int holder = FULL_FIRST_HOLDER + index / 4;
      automatic logic [LINE_W-1:0] line = line_in_set(FULL_B_FIRST_SET + index, 0);
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(holder, addr_of(line, 0), value);
      end
    join_none
  end
  wait fork;
  repeat (50) @(posedge clk);

  // Hold back the holders' answers so that the victims stay open
  clear_review_logs();
  hold_start = u_fabric.cycle;
  for (int index = 0; index < 3; index++) begin
    u_fabric.rsp_in_last[kept_holders[index]] = hold_start + FULL_HOLD_CYCLES;
    u_fabric.dat_in_last[kept_holders[index]] = hold_start + FULL_HOLD_CYCLES;
  end
  for (int holder = FULL_FIRST_HOLDER; holder < FULL_FIRST_REQUESTER; holder++) begin
    u_fabric.rsp_in_last[holder] = hold_start + FULL_HOLD_CYCLES;
    u_fabric.dat_in_last[holder] = hold_start + FULL_HOLD_CYCLES;
  end

  // B misses in all its sets, then A, C and D miss once each
  for (int index = 0; index < FULL_B_SETS; index++) begin
    fork
      automatic int requester = FULL_FIRST_REQUESTER + index / 4;
      automatic logic [LINE_W-1:0] line = line_in_set(FULL_B_FIRST_SET + index, 1);
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(requester, addr_of(line, 0), value);
      end
    join_none
  end
  repeat (100) @(posedge clk);
  for (int index = 0; index < 3; index++) begin
    fork
      automatic int requester = kept_requesters[index];
      automatic logic [LINE_W-1:0] line = line_in_set(kept_sets[index], 1);
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(requester, addr_of(line, 0), value);
      end
    join_none
  end

  // Poll VIC_FREE while the answers are held
  full_seen = 1'b0;
  waited = 0;
  while (!full_seen && waited < FULL_HOLD_CYCLES / 2) begin
    reg_read(REG_STATUS, status);
    if (status[STATUS_VIC_FREE_LSB+:VIC_W+1] == '0) full_seen = 1'b1;
    repeat (10) @(posedge clk);
    waited += 10;
  end
  b_victims = 0;
  for (int index = 0; index < FULL_B_SETS; index++) begin
    if (count_victim_snoops(line_in_set(FULL_B_FIRST_SET + index, 0), -1) != 0) b_victims++;
  end
  kept_victims = 0;
  for (int index = 0; index < 3; index++) begin
    if (count_victim_snoops(line_in_set(kept_sets[index], 0), kept_holders[index]) != 0) kept_victims++;
  end
  $display("INFO victim_buffer_full: B holds %0d victims, A, C and D %0d, VIC_FREE %0d, cycle %0d", b_victims,
           kept_victims, status[STATUS_VIC_FREE_LSB+:VIC_W+1], cycle);

  // Stimulus check: no held answer has come back yet
  if (first_victim_answer(0, NUM_CA) >= 0) test_error("a holder answered a victim snoop while its answers were held");

  // B fills what it may take, each other partition takes its kept entry, and none is left
  if (b_victims != NUM_VIC - (NUM_PARTS - 1)) begin
    test_error($sformatf("B holds %0d victims, expected %0d", b_victims, NUM_VIC - (NUM_PARTS - 1)));
  end
  if (kept_victims != NUM_PARTS - 1) begin
    test_error($sformatf("%0d of partitions A, C and D got a victim entry, expected all three", kept_victims));
  end
  if (!full_seen) test_error("VIC_FREE never read zero with every victim entry in use");
  wait fork;

  // Every miss got its line, and every victim ended
  for (int index = 0; index < 3; index++) begin
    expect_state(kept_holders[index], line_in_set(kept_sets[index], 0), 3'd0);
    expect_state(kept_requesters[index], line_in_set(kept_sets[index], 1), 3'd2);
  end
  for (int index = 0; index < FULL_B_SETS; index++) begin
    expect_state(FULL_FIRST_HOLDER + index / 4, line_in_set(FULL_B_FIRST_SET + index, 0), 3'd0);
    expect_state(FULL_FIRST_REQUESTER + index / 4, line_in_set(FULL_B_FIRST_SET + index, 1), 3'd2);
  end
  wait_victims_free("victim_buffer_full, end");
  review_finish(20000);
  check_occupancy("victim_buffer_full");
endtask

// ---------------------------------------------------------------------------
// Retry aging

// A short aging limit makes FIFO heads age during a retry storm
task automatic test_retry_aged_head();
  logic [APB_DATA_W-1:0] value;
  logic [APB_DATA_W-1:0] setting;
  int unsigned worst;
  int unsigned limit;
  int unsigned weight0;
  int unsigned weight1;
  if (!$value$plusargs("aged_limit=%d", limit)) limit = AGED_LIMIT;
  if (!$value$plusargs("aged_weight0=%d", weight0)) weight0 = AGED_WEIGHT0;
  if (!$value$plusargs("aged_weight1=%d", weight1)) weight1 = AGED_WEIGHT1;
  review_settle();

  // Favor class 0 so that class 1 heads wait
  setting = {6'd0, 10'(limit), 8'd0, 4'(weight1), 4'(weight0)};
  reg_write(REG_QOS_CTRL, setting);
  reg_read(REG_QOS_CTRL, value);
  if (value != setting) test_error($sformatf("QOS_CTRL reads %h after a write of %h", value, setting));
  $display("INFO retry_aged_head: QOS_CTRL %h, aging limit %0d, weights %0d and %0d", value, limit, weight0,
           weight1);
  test_retry_storm();

  // Report the wait from retry to grant
  worst = 0;
  for (int agent = 0; agent < NUM_AGENTS; agent++) begin
    foreach (fair_matched_waits[agent][index]) begin
      if (fair_matched_waits[agent][index] > worst) worst = fair_matched_waits[agent][index];
    end
  end
  $display("INFO retry_aged_head: worst wait from retry to grant %0d cycles", worst);
  check_occupancy("retry_aged_head");
endtask

// ---------------------------------------------------------------------------
// Set reservation

// Two sets with one masked way each find that way busy, so that the second set's lookup replays while
// the first set's reservation is held
task automatic test_set_reserve_second();
  longint unsigned hold_start;
  review_settle();
  reg_write(REG_WAY_MASK0, 32'h0001);

  // Holders take way 0 of each set
  for (int index = 0; index < RESERVE_SETS; index++) begin
    fork
      automatic int holder = 3 * index;
      automatic logic [LINE_W-1:0] line = line_in_set(RESERVE_FIRST_SET + index, 0);
      ca_write(holder, addr_of(line, 0), {16'h5e70, 16'(holder), 32'(line)});
    join_none
  end
  wait fork;
  repeat (50) @(posedge clk);

  // Hold the answers of the holders and first requesters so that the way stays busy
  hold_start = u_fabric.cycle;
  for (int index = 0; index < RESERVE_SETS; index++) begin
    for (int agent = 3 * index; agent < 3 * index + 2; agent++) begin
      u_fabric.rsp_in_last[agent] = hold_start + RESERVE_HOLD_CYCLES;
      u_fabric.dat_in_last[agent] = hold_start + RESERVE_HOLD_CYCLES;
    end
  end

  // A first miss takes the way, a second finds it busy
  for (int index = 0; index < RESERVE_SETS; index++) begin
    fork
      automatic int requester = 3 * index + 1;
      automatic logic [LINE_W-1:0] line = line_in_set(RESERVE_FIRST_SET + index, 1);
      ca_write(requester, addr_of(line, 1), {16'h5e71, 16'(requester), 32'(line)});
    join_none
  end
  repeat (50) @(posedge clk);
  for (int index = 0; index < RESERVE_SETS; index++) begin
    fork
      automatic int requester = 3 * index + 2;
      automatic logic [LINE_W-1:0] line = line_in_set(RESERVE_FIRST_SET + index, 2);
      ca_write(requester, addr_of(line, 2), {16'h5e72, 16'(requester), 32'(line)});
    join_none
    repeat (10) @(posedge clk);
  end
  wait fork;
  $display("INFO set_reserve_second: every miss done at cycle %0d, answers held until fabric cycle %0d", cycle,
           hold_start + RESERVE_HOLD_CYCLES);

  // The last miss of each set holds its line alone, the earlier lines were evicted
  for (int index = 0; index < RESERVE_SETS; index++) begin
    for (int line_index = 0; line_index < 3; line_index++) begin
      expect_state(3 * index + line_index, line_in_set(RESERVE_FIRST_SET + index, line_index),
                   line_index == 2 ? 3'd3 : 3'd0);
    end
  end
  wait_victims_free("set_reserve_second");
  review_finish(20000);
  check_occupancy("set_reserve_second");
endtask

// ---------------------------------------------------------------------------
// Filter bank read and written in one cycle

// Count the cycles in which HP1 reads a bank while its write port writes a row
longint unsigned bank_read_writes;

initial bank_read_writes = 0;

always @(posedge clk) begin
  if (rst_n) begin
    if (u_dut.u_sf.g_bank[0].u_bank.read && u_dut.u_sf.g_bank[0].u_bank.write) bank_read_writes++;
    if (u_dut.u_sf.g_bank[1].u_bank.read && u_dut.u_sf.g_bank[1].u_bank.write) bank_read_writes++;
    if (u_dut.u_sf.g_bank[2].u_bank.read && u_dut.u_sf.g_bank[2].u_bank.write) bank_read_writes++;
    if (u_dut.u_sf.g_bank[3].u_bank.read && u_dut.u_sf.g_bank[3].u_bank.write) bank_read_writes++;
  end
end

task automatic run_cov_test(input string name);
  case (name)
    "snp_credit_kept": begin
      watchdog_cycles = 200000;
      fork
        test_snp_credit_kept();
      join
    end
    "victim_buffer_full": begin
      watchdog_cycles = 200000;
      fork
        test_victim_buffer_full();
      join
    end
    "retry_aged_head": begin
      watchdog_cycles = 200000;
      fork
        test_retry_aged_head();
      join
    end
    "set_reserve_second": begin
      watchdog_cycles = 200000;
      fork
        test_set_reserve_second();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
