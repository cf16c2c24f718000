// Set reservation order tests

localparam int unsigned RESV_SET = 1760;
localparam int unsigned RESV_PART = 1;
localparam int unsigned RESV_WAY = 5;
localparam int unsigned RESV_WORKERS = 4;
localparam int unsigned RESV_FIRST_REQUESTER = 4;
localparam int unsigned RESV_REQUESTERS = NUM_CA - RESV_FIRST_REQUESTER;
localparam int unsigned RESV_MISSES = 32;
localparam int unsigned RESV_OUTSTANDING = 5;
localparam int unsigned RESV_ORDER_GAP = 48;
localparam int unsigned RESV_GAP_JITTER = 40;
localparam int unsigned RESV_LOOKUP_MARGIN = 24;
localparam int unsigned RESV_SERVICE_CYCLES = 200;

// Port record of one request on a watched line
typedef struct packed {
  logic [LINE_W-1:0]  line;
  logic [AGENT_W-1:0] src;
  logic [TXN_W-1:0]   txn;
  logic               answered;
  logic [HTID_W-1:0]  htid;
  logic               retried;
  longint unsigned    flit_cycle;
  longint unsigned    data_cycle;
  longint unsigned    ack_cycle;
} resv_record_t;

resv_record_t resv_records[$];
logic resv_watch[logic [LINE_W-1:0]];
logic resv_log_on;
int unsigned resv_outstanding;

initial begin
  resv_log_on = 1'b0;
  resv_outstanding = 0;
end

// Open record of a requester's transaction, newest first, or -1
function automatic int resv_open_record(input logic [AGENT_W-1:0] src, input logic [TXN_W-1:0] txn);
  for (int index = resv_records.size() - 1; index >= 0; index--) begin
    if (resv_records[index].src == src && resv_records[index].txn == txn && resv_records[index].ack_cycle == 0) begin
      return index;
    end
  end
  return -1;
endfunction

// Note a home answer to a watched request
function automatic void resv_note_answer(input logic [AGENT_W-1:0] dst, input logic [TXN_W-1:0] txn,
                                         input logic [HTID_W-1:0] htid, input logic data);
  int index;
  index = resv_open_record(dst, txn);
  if (index < 0) return;
  if (!resv_records[index].answered) begin
    resv_records[index].answered = 1'b1;
    resv_records[index].htid = htid;
  end
  if (data && resv_records[index].data_cycle == 0) resv_records[index].data_cycle = cycle;
endfunction

// Watch requests, answers and acknowledgments of the watched lines
always @(posedge clk) begin
  if (rst_n && resv_log_on) begin
    if (req_valid && req_flit.allow_retry && req_flit.opcode inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE} &&
        resv_watch.exists(
            req_flit.addr[PA_W-1:LINE_OFFSET_W]
        )) begin
      resv_records.push_back('{line: req_flit.addr[PA_W-1:LINE_OFFSET_W], src: req_flit.src, txn: req_flit.txn,
                             answered: 1'b0, htid: '0, retried: 1'b0, flit_cycle: cycle, data_cycle: 0,
                             ack_cycle: 0});
    end
    if (dat_out_valid) resv_note_answer(dat_out_flit.dst, dat_out_flit.txn, dat_out_flit.htid, 1'b1);
    if (rsp_out_valid && rsp_out_flit.opcode == RSPO_RETRY) begin
      int index;
      index = resv_open_record(rsp_out_flit.dst, rsp_out_flit.txn);
      if (index >= 0) resv_records[index].retried = 1'b1;
    end else if (rsp_out_valid && rsp_out_flit.opcode != RSPO_CREDIT_GRANT) begin
      resv_note_answer(rsp_out_flit.dst, rsp_out_flit.txn, rsp_out_flit.htid, 1'b0);
    end
    if (rsp_in_valid && rsp_in_flit.opcode == RSPI_COMP_ACK) begin
      foreach (resv_records[index]) begin
        if (resv_records[index].src == rsp_in_flit.src && resv_records[index].answered &&
            resv_records[index].htid == rsp_in_flit.htid && resv_records[index].ack_cycle == 0) begin
          resv_records[index].ack_cycle = cycle;
          break;
        end
      end
    end
  end
end

// Record of the request for a line, or -1
function automatic int resv_line_record(input logic [LINE_W-1:0] line);
  foreach (resv_records[index]) begin
    if (resv_records[index].line == line) return index;
  end
  return -1;
endfunction

// Records still waiting for their acknowledgment
function automatic int unsigned resv_open_count();
  int unsigned open;
  open = 0;
  foreach (resv_records[index]) begin
    if (resv_records[index].ack_cycle == 0) open++;
  end
  return open;
endfunction

// Two or more hot requests open, one of them sent at least the order gap ago
function automatic logic resv_hot_busy(input logic [LINE_W-1:0] hot);
  int unsigned open;
  logic old;
  open = 0;
  old  = 1'b0;
  foreach (resv_records[index]) begin
    if (resv_records[index].line == hot && resv_records[index].ack_cycle == 0) begin
      open++;
      if (resv_records[index].flit_cycle + RESV_ORDER_GAP <= cycle) old = 1'b1;
    end
  end
  return open >= 2 && old;
endfunction

// Oldest miss first under a set reservation
//
// Partition 1 gets a single way, so every miss of the set needs that way. A hot line in it is written by four
// CAs, so its chain keeps the way busy. Miss A of a fresh line is sent while that chain is active and is
// refused, and the writers stop. Miss B and a stream of younger misses of fresh lines follow, at most five
// outstanding, each sent 48 to 88 cycles after the one before.
//
// The mask has one way because with two or more a younger miss may take a way other than the reserved one once
// it goes idle, which the rule allows, so only a single way makes the order of every miss visible at the ports.
//
// What the ports must show (Set reservation, and Filter entry for busy ways):
// - Order. Let X be sent before Y, at least 48 cycles apart, so X is admitted and looked up first (round-robin
//   among at most 19 other agents). If X takes the way at its first lookup, Y can take it only after X's chain
//   ends. If X is refused, the set is reserved for the oldest refused lookup, and no younger miss takes the
//   reserved way or reserves before X has taken it. With one way, this holds for every pair, so the misses get
//   their first data beat in the order they were sent. A design that gives a freed reservation to the first
//   all-busy lookup to arrive lets a younger miss through first.
// - Bound. Let E be the last RSPI_COMP_ACK of the reads and writes of the set's lines that were sent before Y,
//   or within 48 cycles after it. At E the way's chain has ended and Y is the oldest refused lookup, so Y holds the
//   reservation, is replayed and takes the way. Y's first beat then follows within the memory read latency of
//   120 cycles plus 80 for the replay, the lookup, the AXI handshakes under 20% stalls and two DAT_OUT beats,
//   200 cycles after E.
// - Evictions. A line is taken as a victim only when idle, so each miss's line is evicted after its
//   acknowledgment, by the next miss, and the victim snoops of the missed lines follow their sending order.
task automatic test_dir_resv_oldest();
  logic [LINE_W-1:0] hot;
  logic [LINE_W-1:0] misses[RESV_MISSES];
  int unsigned refused;
  int unsigned order_faults;
  int unsigned bound_faults;
  int unsigned worst_over;
  longint unsigned victim_previous;
  int victim_last;
  review_settle();
  resv_records.delete();
  resv_watch.delete();

  // Give partition 1 every CA and a single way
  for (int agent = 0; agent < NUM_CA; agent++) set_partition(agent, RESV_PART);
  reg_write(REG_WAY_MASK0 + APB_ADDR_W'(4 * RESV_PART), 32'(1) << RESV_WAY);

  // Put the hot line in the way
  hot = line_in_set(RESV_SET, 0);
  ca_write(0, addr_of(hot, 0), 64'h7e50_0000);
  drop_list.push_back(hot);
  resv_watch[hot] = 1'b1;
  for (int index = 0; index < RESV_MISSES; index++) begin
    misses[index] = line_in_set(RESV_SET, 1 + index);
    resv_watch[misses[index]] = 1'b1;
    drop_list.push_back(misses[index]);
  end
  clear_review_logs();
  resv_log_on = 1'b1;

  // Keep the hot line's chain busy
  stream_stop = 1'b0;
  for (int agent = 0; agent < RESV_WORKERS; agent++) begin
    fork
      automatic int worker = agent;
      begin
        int unsigned count;
        count = 0;
        while (!stream_stop) begin
          ca_write(worker, addr_of(hot, worker), {16'h7e51, 16'(worker), 32'(count)});
          count++;
        end
      end
    join_none
  end
  repeat (300) @(posedge clk);

  // Send miss A while a hot request older than the gap is open
  while (!resv_hot_busy(hot)) @(posedge clk);
  $display("INFO dir_resv_oldest: sending miss A at cycle %0d", cycle);
  for (int index = 0; index < RESV_MISSES; index++) begin
    longint unsigned send_at;
    int record;

    // Wait for a free requester slot and for the order gap after the previous flit
    while (resv_outstanding >= RESV_OUTSTANDING) @(posedge clk);
    if (index > 0) begin
      record = resv_line_record(misses[index-1]);
      while (record < 0) begin
        @(posedge clk);
        record = resv_line_record(misses[index-1]);
      end
      send_at = resv_records[record].flit_cycle + RESV_ORDER_GAP + $urandom_range(RESV_GAP_JITTER, 0);
      while (cycle < send_at) @(posedge clk);
    end
    resv_outstanding++;
    fork
      automatic int miss = index;
      automatic int requester = RESV_FIRST_REQUESTER + index % RESV_REQUESTERS;
      begin
        logic [LINE_BITS-1:0] data;
        ca_read(requester, addr_of(misses[miss], 0), data);
        resv_outstanding--;
      end
    join_none

    // Stop the hot writers once A is sent, so every hot request is older than B
    if (index == 0) stream_stop = 1'b1;
  end
  wait fork;

  // Let the last acknowledgments reach the port
  begin
    int unsigned waited;
    waited = 0;
    while (resv_open_count() != 0 && waited < 500) begin
      @(posedge clk);
      waited++;
    end
  end
  resv_log_on = 1'b0;

  // Miss A must have been refused, so a hot request sent before it must still be open at its lookup
  begin
    int   record;
    logic covered;
    record  = resv_line_record(misses[0]);
    covered = 1'b0;
    foreach (resv_records[index]) begin
      if (resv_records[index].line == hot && resv_records[index].flit_cycle + RESV_LOOKUP_MARGIN <=
          resv_records[record].flit_cycle && resv_records[index].ack_cycle >=
          resv_records[record].flit_cycle + RESV_LOOKUP_MARGIN) begin
        covered = 1'b1;
      end
    end
    if (!covered) test_error("miss A found the hot line idle, so it was not refused");
  end

  // Check every record is complete and none was retried
  foreach (resv_records[index]) begin
    if (resv_records[index].retried) begin
      test_error($sformatf(
                 "request of ca%0d for line %h was retried, so its order is not known",
                 resv_records[index].src,
                 resv_records[index].line
                 ));
    end
    if (resv_records[index].ack_cycle == 0) begin
      test_error($sformatf(
                 "request of ca%0d for line %h sent at %0d has no RSPI_COMP_ACK at the port",
                 resv_records[index].src,
                 resv_records[index].line,
                 resv_records[index].flit_cycle
                 ));
    end
  end

  // Check the order of the first beats
  order_faults = 0;
  refused = 0;
  for (int older = 0; older < RESV_MISSES; older++) begin
    resv_record_t first;
    first = resv_records[resv_line_record(misses[older])];
    if (first.data_cycle == 0) begin
      test_error($sformatf("miss %0d of line %h got no data beat", older, misses[older]));
      continue;
    end
    for (int younger = older + 1; younger < RESV_MISSES; younger++) begin
      resv_record_t second;
      second = resv_records[resv_line_record(misses[younger])];
      if (second.data_cycle != 0 && second.data_cycle < first.data_cycle) begin
        order_faults++;
        if (order_faults <= 8) begin
          test_error($sformatf(
                     "miss %0d (ca%0d, sent %0d) got data at %0d, before older miss %0d (ca%0d, sent %0d, data %0d)",
                     younger,
                     second.src,
                     second.flit_cycle,
                     second.data_cycle,
                     older,
                     first.src,
                     first.flit_cycle,
                     first.data_cycle
                     ));
        end
      end
    end
  end

  // Check the bound after the last older request ended
  bound_faults = 0;
  worst_over   = 0;
  for (int index = 0; index < RESV_MISSES; index++) begin
    resv_record_t mine;
    longint unsigned last_end;
    logic open_older;
    mine = resv_records[resv_line_record(misses[index])];
    last_end = 0;
    open_older = 1'b0;
    foreach (resv_records[other]) begin
      if (resv_records[other].line != misses[index] &&
          resv_records[other].flit_cycle < mine.flit_cycle + RESV_ORDER_GAP) begin
        if (resv_records[other].ack_cycle > last_end) last_end = resv_records[other].ack_cycle;
        if (resv_records[other].flit_cycle + RESV_LOOKUP_MARGIN <= mine.flit_cycle &&
            resv_records[other].ack_cycle >= mine.flit_cycle + RESV_LOOKUP_MARGIN) begin
          open_older = 1'b1;
        end
      end
    end
    // Count misses sent behind an open older request, which the home must refuse
    if (open_older) refused++;
    $display("INFO dir_resv_oldest: miss %0d ca%0d sent %0d data %0d ack %0d, older requests ended %0d%s", index,
             mine.src, mine.flit_cycle, mine.data_cycle, mine.ack_cycle, last_end, open_older ? ", refused" : "");
    if (mine.data_cycle > last_end + RESV_SERVICE_CYCLES) begin
      bound_faults++;
      if (int'(mine.data_cycle - last_end) > worst_over) worst_over = int'(mine.data_cycle - last_end);
      if (bound_faults <= 8) begin
        test_error($sformatf(
                   "miss %0d got data %0d cycles after the last older request ended, limit %0d",
                   index,
                   mine.data_cycle - last_end,
                   RESV_SERVICE_CYCLES
                   ));
      end
    end
  end
  $display("INFO dir_resv_oldest: %0d of %0d misses refused, %0d order faults, %0d over the bound (worst %0d)",
           refused, RESV_MISSES, order_faults, bound_faults, worst_over);
  if (refused < RESV_MISSES - 1) test_error("too few misses were sent behind an open older request");

  // Check the victim snoops of the missed lines follow the sending order
  victim_previous = 0;
  victim_last = -1;
  for (int index = 0; index < RESV_MISSES; index++) begin
    longint victim;
    victim = first_victim_cycle(misses[index]);
    if (victim < 0) continue;
    if (longint'(resv_records[resv_line_record(misses[index])].ack_cycle) > victim) begin
      test_error($sformatf(
                 "line %h of miss %0d was evicted at %0d, before its acknowledgment", misses[index], index, victim));
    end
    if (longint'(victim_previous) > victim) begin
      test_error($sformatf(
                 "line %h of miss %0d was evicted at %0d, before the line of miss %0d",
                 misses[index],
                 index,
                 victim,
                 victim_last
                 ));
    end
    victim_previous = longint'(victim);
    victim_last = index;
  end
  for (int index = 0; index < RESV_MISSES - 1; index++) begin
    if (first_victim_cycle(misses[index]) < 0) begin
      test_error($sformatf(
                 "line %h of miss %0d was never evicted, though a later miss needed its way", misses[index], index));
    end
  end

  drop_lines();
  wait_victims_free("dir_resv_oldest");
  review_finish(20000);
  check_occupancy("dir_resv_oldest");
endtask

task automatic run_dir_resv_oldest();
  watchdog_cycles = 200000;
  test_dir_resv_oldest();
endtask
