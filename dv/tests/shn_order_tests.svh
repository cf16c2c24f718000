// Stray data, answer order and register window tests

localparam int unsigned ORDER_WRITER_HOLD = 400;
localparam int unsigned ORDER_ANSWER_DELAY = 200;
localparam int unsigned ORDER_ACK_DELAY = 60;
localparam int unsigned ORDER_WAIT_LIMIT = 2000;
localparam int unsigned ORDER_APPLY_CYCLES = 4;
localparam logic [BEAT_W-1:0] ORDER_GARBAGE = {8{32'hbad5_b0a7}};
localparam logic [63:0] ORDER_WORD1_MASK = 64'h0000_0000_0000_ff00;
localparam logic [HTID_W-1:0] ORDER_IDLE_HTID = 8'd77;
localparam int unsigned ERR_LOG_SOURCE_LSB = 24;
localparam int unsigned ERR_LOG_OVERFLOW_BIT = 30;
localparam int unsigned ERR_SOURCE_POOL = 4;
localparam int unsigned ERR_SOURCE_DBUF = 6;
localparam int unsigned ERR_SOURCE_MEMORY = 7;

// Sets of each test
localparam int unsigned BEAT_SET = 1440;
localparam int unsigned VICTIM_ORDER_SET = 1450;
localparam int unsigned VICTIM_WRITE_SET = 1460;
localparam int unsigned FIELD_SET = 1470;
localparam int unsigned POOL_WINDOW_SET = 1300;
localparam int unsigned POOL_WINDOW_LINES = 32;
localparam int unsigned POOL_WINDOW_LEAD = 14;
localparam int unsigned WAY_WINDOW_SET = 1800;
localparam int unsigned WAY_WINDOW_EARLY = 8;
localparam int unsigned WAY_WINDOW_SPREAD = 48;
localparam int unsigned WAY_WINDOW_LATE = 8;
localparam int unsigned WAY_WINDOW_LEAD = 24;
localparam logic [APB_DATA_W-1:0] WAY_WINDOW_OLD_MASK = 32'h00FF;
localparam logic [APB_DATA_W-1:0] WAY_WINDOW_NEW_MASK = 32'hFF00;
localparam int unsigned WAY_WINDOW_OLD_WAY = 0;
localparam int unsigned WAY_WINDOW_NEW_WAY = 8;
localparam int unsigned TRK_WINDOW_SET = 1200;
localparam int unsigned TRK_WINDOW_HOLDERS = 12;
localparam int unsigned TRK_WINDOW_HELD = 4;
localparam int unsigned TRK_WINDOW_SPREAD = 24;
localparam int unsigned TRK_WINDOW_HOLD = 900;
localparam int unsigned TRK_WINDOW_MIN = 100;

typedef enum int {
  WINDOW_OLD,
  WINDOW_EITHER,
  WINDOW_NEW
} window_e;

// ---------------------------------------------------------------------------
// Port records

typedef struct packed {
  longint unsigned       cycle;
  logic [APB_ADDR_W-1:0] addr;
  logic [APB_DATA_W-1:0] data;
} order_apb_write_t;

// One request of an agent on a line: its fresh arrival, its last arrival (a resend counts) and the
// first snoop or answer after each
typedef struct {
  longint fresh_arrival;
  longint fresh_first;
  bit     fresh_retried;
  longint arrival;
  longint first_message;
} order_request_t;

typedef logic [LINE_W+AGENT_W-1:0] order_key_t;

order_apb_write_t order_apb_writes[$];
order_request_t order_requests[order_key_t];
order_key_t order_key_of_txn[logic [AGENT_W+TXN_W-1:0]];
int unsigned order_beats[int unsigned];
longint order_last_beat[int unsigned];

function automatic order_key_t order_key(input logic [LINE_W-1:0] line, input int agent);
  return {line, AGENT_W'(agent)};
endfunction

function automatic int unsigned beat_key(input int agent, input int htid);
  return (agent << HTID_W) | htid;
endfunction

// Note a snoop or answer of a request
function automatic void order_note(input logic [AGENT_W-1:0] agent, input logic [TXN_W-1:0] txn, input logic retry);
  order_key_t key;
  if (!order_key_of_txn.exists({agent, txn})) return;
  key = order_key_of_txn[{agent, txn}];
  if (!order_requests.exists(key)) return;
  if (order_requests[key].first_message < 0) order_requests[key].first_message = longint'(cycle);
  if (order_requests[key].fresh_first < 0) begin
    order_requests[key].fresh_first   = longint'(cycle);
    order_requests[key].fresh_retried = retry;
  end
endfunction

// Take register writes between clock edges, where the APB master's signals have settled. The cycle
// read there is the number of the edge that ends the access phase, as the posedge monitors count.
always @(negedge clk) begin
  if (rst_n && apb_psel && apb_penable && apb_pwrite && apb_pready && !apb_pslverr) begin
    order_apb_writes.push_back('{cycle: cycle, addr: apb_paddr, data: apb_pwdata});
  end
end

always @(posedge clk) begin
  if (rst_n) begin
    if (req_valid && req_flit.src < NUM_AGENTS) begin
      order_key_t key;
      key = order_key(req_flit.addr[PA_W-1:LINE_OFFSET_W], int'(req_flit.src));
      order_key_of_txn[{req_flit.src, req_flit.txn}] = key;
      if (req_flit.allow_retry) begin
        order_requests[key] = '{
            fresh_arrival: longint'(cycle),
            fresh_first: -1,
            fresh_retried: 1'b0,
            arrival: longint'(cycle),
            first_message: -1
        };
      end else if (order_requests.exists(key)) begin
        order_requests[key].arrival = longint'(cycle);
        order_requests[key].first_message = -1;
      end
    end
    if (rsp_out_valid && rsp_out_flit.opcode != RSPO_CREDIT_GRANT) begin
      order_note(rsp_out_flit.dst, rsp_out_flit.txn, rsp_out_flit.opcode == RSPO_RETRY);
    end
    if (dat_out_valid) order_note(dat_out_flit.dst, dat_out_flit.txn, 1'b0);
    if (snp_valid && snp_flit.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE}) begin
      order_note(snp_flit.fwd_agent, snp_flit.fwd_txn, 1'b0);
    end
    if (dat_in_valid && dat_in_flit.kind == DATI_SNOOP) begin
      order_beats[beat_key(int'(dat_in_flit.src), int'(dat_in_flit.htid))]++;
      order_last_beat[beat_key(int'(dat_in_flit.src), int'(dat_in_flit.htid))] = longint'(cycle);
    end
  end
end

// Snoop beats seen from an agent with an htid
function automatic int unsigned beats_from(input int agent, input int htid);
  return order_beats.exists(beat_key(agent, htid)) ? order_beats[beat_key(agent, htid)] : 0;
endfunction

// Access cycle of the last register write to an offset, or -1
function automatic longint write_cycle_of(input logic [APB_ADDR_W-1:0] addr);
  for (int index = order_apb_writes.size() - 1; index >= 0; index--) begin
    if (order_apb_writes[index].addr == addr) return longint'(order_apb_writes[index].cycle);
  end
  return -1;
endfunction

// Which value a request may be decided under, from the Registers section: the new value from
// arrival T + 4, the old one when the first snoop or answer left by cycle T, else either
function automatic window_e window_of(input longint arrival, input longint first_message, input longint written);
  if (arrival >= written + ORDER_APPLY_CYCLES) return WINDOW_NEW;
  if (first_message >= 0 && first_message <= written) return WINDOW_OLD;
  return WINDOW_EITHER;
endfunction

// ---------------------------------------------------------------------------
// Helpers

// Send one DAT_IN beat through the fabric, which takes a credit for it
task automatic send_extra_beat(input int agent, input int htid, input dat_in_kind_e kind, input logic beat,
                               input logic dirty);
  dat_in_flit_t flit;
  flit = '0;
  flit.src = AGENT_W'(agent);
  flit.htid = HTID_W'(htid);
  flit.beat = beat;
  flit.kind = kind;
  flit.dirty = dirty;
  flit.be = '1;
  flit.data = ORDER_GARBAGE;
  u_fabric.dat_in_queue[agent].push_back('{due: u_fabric.cycle, flit: flit});
  $display("INFO extra %s beat %0d from agent %0d with htid %0d at cycle %0d", kind.name(), beat, agent, htid, cycle);
endtask

// Wait for the data-buffer grant of an agent; htid is -1 when none came
task automatic wait_dbuf_grant(input int agent, output int htid);
  int unsigned waited;
  htid   = -1;
  waited = 0;
  while (htid < 0 && waited < ORDER_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
    foreach (err_responses[index]) begin
      if (err_responses[index].flit.opcode == RSPO_DBUF_GRANT && err_responses[index].flit.dst == AGENT_W'(agent)) begin
        htid = int'(err_responses[index].flit.htid);
      end
    end
  end
  if (htid < 0) test_error($sformatf("agent %0d got no data-buffer grant", agent));
endtask

// Wait until an agent's two snoop beats with an htid have reached the home
task automatic wait_snoop_beats(input int agent, input int htid, input string what);
  int unsigned waited;
  waited = 0;
  while (beats_from(agent, htid) < BEATS_PER_LINE && waited < ORDER_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (beats_from(agent, htid) < BEATS_PER_LINE) test_error($sformatf("%s: ca%0d sent no snoop data for htid %0d", what, agent, htid));
endtask

// Check the source field of the logged error against the units the Error sources table allows
task automatic expect_log_source(input string what, input int unsigned sources[$]);
  logic [APB_DATA_W-1:0] info;
  int unsigned source;
  logic allowed;
  reg_read(REG_ERR_LOG_INFO, info);
  source  = int'(info[ERR_LOG_SOURCE_LSB+:3]);
  allowed = 1'b0;
  foreach (sources[index]) if (sources[index] == source) allowed = 1'b1;
  if (!allowed) test_error($sformatf("%s: error log source %0d is not a unit that reports this code", what, source));
endtask

task automatic expect_log_overflow(input string what, input logic overflow);
  logic [APB_DATA_W-1:0] info;
  reg_read(REG_ERR_LOG_INFO, info);
  if (info[ERR_LOG_OVERFLOW_BIT] != overflow) test_error($sformatf("%s: OVERFLOW is %0d, expected %0d", what,
                                                                  info[ERR_LOG_OVERFLOW_BIT], overflow));
endtask

// Every DAT_IN credit is back at the fabric
task automatic expect_dat_in_credits(input string what);
  repeat (50) @(posedge clk);
  if (u_fabric.dat_in_credits != DAT_IN_CREDITS) begin
    test_error($sformatf("%s: the fabric holds %0d of %0d DAT_IN credits", what, u_fabric.dat_in_credits,
                         DAT_IN_CREDITS));
  end
endtask

// Clear the log and take the counts before a case
task automatic order_case_start();
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();
  order_beats.delete();
  order_last_beat.delete();
endtask

// ---------------------------------------------------------------------------
// Snoop beats that no snoop owes (Errors, unexpected DAT_IN: dropped, credit returned, no line and
// no atomic operand changed, also when the tracker is active)

// A partial write over a line held in M, with the writer's beats held back. Once the owner's beats
// are in, the extra beats are sent: from extra_agent with this job's htid, and first with old_htid
// when that is not negative.
task automatic beat_partial_round(input string what, input int owner, input int writer, input int set,
                                  input int extra_agent, input int old_htid, output int htid, output int sent);
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] owner_line;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] data;
  logic [63:0] value;
  logic ok;
  line  = line_in_set(set, 0);
  value = 64'h5b00_0000 | 64'(set) << 8;
  ca_write(owner, addr_of(line, 3), {16'hbeef, 16'(set), 32'(owner)});
  expect_state(owner, line, 3'd3);
  owner_line = shn_sb_pkg::sb_expected(line);
  order_case_start();
  htid = -1;
  sent = 0;
  $display("INFO %s: agent %0d writes word 1 of line %h held in M by ca%0d", what, writer, line, owner);
  u_fabric.dat_in_last[writer] = u_fabric.cycle + ORDER_WRITER_HOLD;
  fork
    agent_run(writer, CMD_IO_WRITE_PARTIAL, addr_of(line, 0), value, ORDER_WORD1_MASK, 8'(writer), ok, data);
    begin
      wait_dbuf_grant(writer, htid);
      if (htid >= 0) begin
        wait_snoop_beats(owner, htid, what);
        repeat (20) @(posedge clk);
        if (old_htid >= 0) begin
          send_extra_beat(extra_agent, old_htid, DATI_SNOOP, 1'b0, 1'b1);
          send_extra_beat(extra_agent, old_htid, DATI_SNOOP, 1'b1, 1'b1);
          sent += 2;
        end
        if (old_htid != htid) begin
          send_extra_beat(extra_agent, htid, DATI_SNOOP, 1'b0, 1'b1);
          send_extra_beat(extra_agent, htid, DATI_SNOOP, 1'b1, 1'b1);
          sent += 2;
        end
        repeat (40) @(posedge clk);
        if (u_fabric.dat_in_queue[writer].size() == 0) begin
          test_error($sformatf("%s: the writer's beats left before the extra beats were in, so the case was not set up", what));
        end
      end
    end
  join
  if (!ok) test_error($sformatf("%s: the partial write did not complete", what));

  // Memory holds the owner's line with the writer's word and nothing of the extra beats
  repeat (200) @(posedge clk);
  expected = owner_line;
  expected[64+:64] = value + 64'd1;
  data = u_mem.read_line(line);
  for (int word = 0; word < LINE_BITS / 64; word++) begin
    if (data[word*64+:64] != expected[word*64+:64]) begin
      test_error($sformatf("%s: memory word %0d of line %h is %h, expected %h", what, word, line, data[word*64+:64],
                           expected[word*64+:64]));
    end
  end

  // A later read sees the same line
  ca_read(owner, addr_of(line, 0), data);
  if (data != expected) test_error($sformatf("%s: a later read of line %h differs from the merged line", what, line));
endtask

// Check the log and counts after extra beats from one agent
task automatic expect_extra_beats_logged(input string what, input int agent, input int unsigned sent,
                                         input int unsigned ref_before);
  repeat (60) @(posedge clk);
  expect_error_log(what, ERR_CODE_BAD_DATA, agent, -1, -1, 1'b0, '0);
  expect_log_source(what, '{0, 1, 5});
  expect_count_growth(ERR_CLASS_PROTOCOL, sent, sent, what);
  expect_irq(what, IRQ_PROTOCOL_BIT, 1'b1);
  excuse_ref_faults(ref_before, sent, what);
endtask

task automatic test_err_snoop_beat_extra();
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] owner_line;
  logic [LINE_BITS-1:0] data;
  logic [63:0] old_value;
  logic [63:0] owner_value;
  int first_htid;
  int htid;
  int sent;
  int unsigned ref_before;
  logic ok;
  review_settle();

  // A beat sent twice while the write that owes nothing more is still active
  ref_before = u_ref.agent_errors;
  beat_partial_round("beat sent twice", 2, NUM_CA, BEAT_SET, 2, -1, first_htid, sent);
  expect_extra_beats_logged("beat sent twice", 2, sent, ref_before);
  expect_dat_in_credits("beat sent twice");

  // Beats of that ended job, while a later write is active
  ref_before = u_ref.agent_errors;
  beat_partial_round("beats of an ended job", 3, NUM_CA + 1, BEAT_SET + 1, 2, first_htid, htid, sent);
  $display("INFO beats of an ended job: ended job htid %0d, active write htid %0d", first_htid, htid);
  expect_extra_beats_logged("beats of an ended job", 2, sent, ref_before);
  expect_dat_in_credits("beats of an ended job");

  // A beat sent twice while an atomic waits for its operand
  line = line_in_set(BEAT_SET + 2, 0);
  owner_value = 64'h0a70_0000_0000_1000;
  ca_write(4, addr_of(line, 2), owner_value);
  owner_line = shn_sb_pkg::sb_expected(line);
  order_case_start();
  ref_before = u_ref.agent_errors;
  u_fabric.dat_in_last[NUM_CA + 2] = u_fabric.cycle + ORDER_WRITER_HOLD;
  htid = -1;
  fork
    agent_run(NUM_CA + 2, CMD_ATOMIC, addr_of(line, 2), 64'd5, '0, 8'(AMO_ADD), ok, data);
    begin
      wait_dbuf_grant(NUM_CA + 2, htid);
      if (htid >= 0) begin
        wait_snoop_beats(4, htid, "atomic operand");
        repeat (20) @(posedge clk);
        send_extra_beat(4, htid, DATI_SNOOP, 1'b0, 1'b1);
        send_extra_beat(4, htid, DATI_SNOOP, 1'b1, 1'b1);
        repeat (40) @(posedge clk);
        if (u_fabric.dat_in_queue[NUM_CA+2].size() == 0) test_error("atomic operand: the operand left before the extra beats");
      end
    end
  join
  old_value = data[2*64+:64];
  if (!ok) test_error("atomic operand: the atomic did not complete");
  if (old_value != owner_value) test_error($sformatf("atomic operand: old value %h, expected the owner's %h", old_value, owner_value));
  expect_extra_beats_logged("atomic operand", 4, 2, ref_before);
  repeat (200) @(posedge clk);
  owner_line[2*64+:64] = owner_value + 64'd5;
  if (u_mem.read_line(line) != owner_line) test_error("atomic operand: memory differs from the owner's line with the sum");
  ca_read(5, addr_of(line, 0), data);
  if (data != owner_line) test_error("atomic operand: a later read differs from the owner's line with the sum");
  expect_dat_in_credits("atomic operand");
  review_finish(20000);
  check_occupancy("err_snoop_beat_extra");
endtask

// ---------------------------------------------------------------------------
// Broadcast victims whose answers arrive in unusual orders (Home actions, after the table: the home
// writes the dirty answer's line and discards clean data, whichever order the answers arrive in)

// Make a broadcast entry at a pool limit of zero: ca0 owns the line in O, three CAs share it.
// Without an owner ca0 then writes the line back, which leaves a broadcast entry with no owner.
task automatic make_broadcast(input logic [LINE_W-1:0] line, input logic [63:0] value, input logic keep_owner);
  logic [LINE_BITS-1:0] data;
  ca_write(0, addr_of(line, 1), value);
  for (int agent = 1; agent <= 3; agent++) ca_read(agent, addr_of(line, 0), data);
  expect_state(0, line, 3'd4);
  if (!keep_owner) ca_evict(0, addr_of(line, 0));
endtask

// Miss in the set with a one-way mask, which makes the line a victim, and wait for its end
task automatic run_victim(input string what, input logic [LINE_W-1:0] line, input int reader,
                          input int garbage_agent);
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] trigger;
  int unsigned waited;
  int htid;
  trigger = line_in_set(set_of(line), 1);
  fork
    ca_read(reader, addr_of(trigger, 0), data);
    if (garbage_agent >= 0) begin
      htid = -1;
      waited = 0;
      while (htid < 0 && waited < ORDER_WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
        foreach (review_snoops[index]) begin
          if (review_snoops[index].flit.line == line && review_snoops[index].flit.htid >= HTID_W'(NUM_TRK) &&
              review_snoops[index].flit.dst == AGENT_W'(garbage_agent)) begin
            htid = int'(review_snoops[index].flit.htid);
          end
        end
      end
      if (htid < 0) test_error($sformatf("%s: no victim snoop reached ca%0d", what, garbage_agent));
      else begin
        send_extra_beat(garbage_agent, htid, DATI_SNOOP, 1'b0, 1'b1);
        send_extra_beat(garbage_agent, htid, DATI_SNOOP, 1'b1, 1'b1);
      end
    end
  join
  wait_victims_free(what);
  repeat (100) @(posedge clk);
  expect_broadcast_victim(line, what);
  for (int agent = 0; agent < NUM_CA; agent++) expect_state(agent, line, 3'd0);
endtask

// Cycle of a CA's answer to a victim of a line, or -1
function automatic longint victim_answer_of(input int agent, input logic [LINE_W-1:0] line, output rsp_in_op_e opcode);
  int htid;
  htid = -1;
  opcode = RSPI_SNP_ACK;
  foreach (review_snoops[index]) begin
    if (review_snoops[index].flit.line == line && review_snoops[index].flit.htid >= HTID_W'(NUM_TRK)) begin
      htid = int'(review_snoops[index].flit.htid);
    end
  end
  if (htid < 0) return -1;
  foreach (review_answers[index]) begin
    if (review_answers[index].flit.src == AGENT_W'(agent) && review_answers[index].flit.htid == HTID_W'(htid)) begin
      opcode = review_answers[index].flit.opcode;
      return longint'(review_answers[index].cycle);
    end
  end
  return -1;
endfunction

// Latest victim answer of any CA but one
function automatic longint others_last_answer(input int agent, input logic [LINE_W-1:0] line);
  longint last;
  longint seen;
  rsp_in_op_e opcode;
  last = -1;
  for (int other = 0; other < NUM_CA; other++) begin
    if (other == agent) continue;
    seen = victim_answer_of(other, line, opcode);
    if (seen < 0) return -1;
    if (seen > last) last = seen;
  end
  return last;
endfunction

task automatic expect_memory_line(input string what, input logic [LINE_W-1:0] line);
  if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line)) begin
    test_error($sformatf("%s: memory line %h is %0d writes old", what, line,
                         shn_sb_pkg::version_age(line, u_mem.read_line(line))));
  end
endtask

task automatic test_victim_answer_order();
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] data;
  rsp_in_op_e opcode;
  longint owner_answer;
  longint owner_beat;
  longint written;
  int unsigned ref_before;
  review_settle();
  reg_write(REG_WAY_MASK0, 32'h0001);
  set_pool_limit(0, 0);

  // Every clean acknowledgment arrives before the owner's dirty answer and beats
  line = line_in_set(VICTIM_ORDER_SET, 0);
  make_broadcast(line, 64'h0de1_a7ed_0000_0001, 1'b1);
  order_case_start();
  u_fabric.rsp_in_last[0] = u_fabric.cycle + ORDER_ANSWER_DELAY;
  u_fabric.dat_in_last[0] = u_fabric.cycle + ORDER_ANSWER_DELAY;
  run_victim("acknowledgments first", line, 9, -1);
  owner_answer = victim_answer_of(0, line, opcode);
  if (opcode != RSPI_SNP_DATA || owner_answer <= others_last_answer(0, line)) begin
    test_error("acknowledgments first: ca0's dirty answer was not the last one, so the case was not set up");
  end
  expect_memory_line("acknowledgments first", line);

  // The owner's beats arrive ahead of its RSPI_SNP_DATA
  line = line_in_set(VICTIM_ORDER_SET + 1, 0);
  make_broadcast(line, 64'h0de1_a7ed_0000_0002, 1'b1);
  order_case_start();
  u_fabric.rsp_in_last[0] = u_fabric.cycle + ORDER_ANSWER_DELAY;
  run_victim("beats ahead of their answer", line, 9, -1);
  owner_answer = victim_answer_of(0, line, opcode);
  owner_beat = -1;
  foreach (order_last_beat[key]) if ((key >> HTID_W) == 0) owner_beat = order_last_beat[key];
  if (opcode != RSPI_SNP_DATA || owner_beat < 0 || owner_beat >= owner_answer) begin
    test_error($sformatf("beats ahead of their answer: ca0's last beat at %0d, its answer at %0d, so the case was not set up",
                         owner_beat, owner_answer));
  end
  expect_memory_line("beats ahead of their answer", line);

  // A clean CA sends dirty-marked beats and then RSPI_SNP_ACK, before the owner's dirty answer
  line = line_in_set(VICTIM_ORDER_SET + 2, 0);
  make_broadcast(line, 64'h0de1_a7ed_0000_0003, 1'b1);
  order_case_start();
  ref_before = u_ref.agent_errors;
  u_fabric.rsp_in_last[5] = u_fabric.cycle + ORDER_ACK_DELAY;
  u_fabric.rsp_in_last[0] = u_fabric.cycle + ORDER_ANSWER_DELAY;
  u_fabric.dat_in_last[0] = u_fabric.cycle + ORDER_ANSWER_DELAY;
  run_victim("beats followed by an acknowledgment", line, 9, 5);
  if (victim_answer_of(5, line, opcode) < 0 || opcode != RSPI_SNP_ACK) test_error("beats followed by an acknowledgment: ca5 did not acknowledge");
  expect_memory_line("beats followed by an acknowledgment", line);
  expect_error_log("beats followed by an acknowledgment", ERR_CODE_BAD_DATA, 5, -1, -1, 1'b0, '0);
  expect_count_growth(ERR_CLASS_PROTOCOL, 2, 2, "beats followed by an acknowledgment");
  excuse_ref_faults(ref_before, 1, "beats followed by an acknowledgment");
  expect_dat_in_credits("beats followed by an acknowledgment");

  // The same with no owner: nothing may be written to memory
  line = line_in_set(VICTIM_ORDER_SET + 3, 0);
  make_broadcast(line, 64'h0de1_a7ed_0000_0004, 1'b0);
  repeat (100) @(posedge clk);
  written = write_done_cycle.exists(line) ? longint'(write_done_cycle[line]) : -1;
  if (written < 0) test_error("no owner: the owner's write-back was not seen in memory");
  expect_memory_line("no owner, before the victim", line);
  order_case_start();
  ref_before = u_ref.agent_errors;
  u_fabric.rsp_in_last[5] = u_fabric.cycle + ORDER_ACK_DELAY;
  run_victim("beats and an acknowledgment, no owner", line, 9, 5);
  if (write_done_cycle[line] != written) test_error("no owner: the victim wrote memory with no dirty answer");
  expect_memory_line("beats and an acknowledgment, no owner", line);
  expect_error_log("beats and an acknowledgment, no owner", ERR_CODE_BAD_DATA, 5, -1, -1, 1'b0, '0);
  expect_count_growth(ERR_CLASS_PROTOCOL, 2, 2, "beats and an acknowledgment, no owner");
  excuse_ref_faults(ref_before, 1, "beats and an acknowledgment, no owner");
  expect_dat_in_credits("beats and an acknowledgment, no owner");

  // Later reads of every line see memory's line
  for (int index = 0; index < 4; index++) begin
    ca_read(10 + index, addr_of(line_in_set(VICTIM_ORDER_SET + index, 0), 0), data);
  end
  reg_write(REG_WAY_MASK0, 32'hFFFF);
  set_pool_limit(0, FMP_VECTORS);
  review_finish(20000);
  check_occupancy("victim_answer_order");
endtask

// ca1 evicts a line it holds in E, and its eviction buffer forwards the line to ca2 before the
// Evict is looked up. The Evict's completion is held, so the buffer still holds the line in O when
// ca2 writes it and three readers make the entry broadcast. A victim of the line then gets clean
// data from ca1's buffer first and ca2's dirty data last (Home actions, after the table).
task automatic test_victim_clean_data_first();
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] data;
  rsp_in_op_e opcode;
  longint clean_at;
  longint dirty_at;
  int unsigned waited;
  review_settle();
  reg_write(REG_WAY_MASK0, 32'h0001);
  set_pool_limit(0, 0);
  line = line_in_set(VICTIM_ORDER_SET + 4, 0);
  ca_read(1, addr_of(line, 0), data);
  expect_state(1, line, 3'd2);

  // Hold ca1's Evict in the fabric and read the line from ca2 meanwhile
  g_ca[1].u_agent.hold_responses = 1'b1;
  u_fabric.req_last[1] = u_fabric.cycle + ORDER_ANSWER_DELAY;
  fork
    ca_evict(1, addr_of(line, 0));
  join_none
  repeat (10) @(posedge clk);
  ca_read(2, addr_of(line, 0), data);
  waited = 0;
  while (g_ca[1].u_agent.held_responses.size() == 0 && waited < ORDER_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (g_ca[1].u_agent.held_responses.size() == 0) test_error("clean data first: the Evict of ca1 was never completed");

  // ca2 writes, and three readers make the entry broadcast with ca2 as dirty owner
  ca_write(2, addr_of(line, 1), 64'hc1ea_0000_0000_0005);
  for (int agent = 3; agent <= 5; agent++) ca_read(agent, addr_of(line, 0), data);
  expect_state(2, line, 3'd4);

  // The victim: ca2's answer and beats wait, ca1 answers from its buffer at once
  order_case_start();
  u_fabric.rsp_in_last[2] = u_fabric.cycle + ORDER_ANSWER_DELAY;
  u_fabric.dat_in_last[2] = u_fabric.cycle + ORDER_ANSWER_DELAY;
  fork
    run_victim("clean data first", line, 9, -1);
    begin
      waited = 0;
      while (victim_answer_of(1, line, opcode) < 0 && waited < ORDER_WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      g_ca[1].u_agent.hold_responses = 1'b0;
    end
  join
  wait fork;

  // The case happened: ca1's clean data reached the home before ca2's dirty answer
  clean_at = victim_answer_of(1, line, opcode);
  if (opcode != RSPI_SNP_DATA) test_error("clean data first: ca1 answered the victim without data");
  dirty_at = victim_answer_of(2, line, opcode);
  if (opcode != RSPI_SNP_DATA) test_error("clean data first: ca2 answered the victim without data");
  $display("INFO clean data first: ca1 answered at %0d, ca2 at %0d", clean_at, dirty_at);
  if (clean_at < 0 || dirty_at <= clean_at) test_error("clean data first: ca1's answer was not ahead of ca2's, so the case was not set up");
  expect_memory_line("clean data first", line);
  ca_read(6, addr_of(line, 0), data);
  if (data[64+:64] != 64'hc1ea_0000_0000_0005) test_error("clean data first: a later read lost ca2's write");
  reg_write(REG_WAY_MASK0, 32'hFFFF);
  set_pool_limit(0, FMP_VECTORS);
  review_finish(20000);
  check_occupancy("victim_clean_data_first");
endtask

// ---------------------------------------------------------------------------
// AXI write errors (Errors: code 8, only logged; Registers: the log holds the line of a failed
// burst reported by the memory master, a burst counts once)

task automatic write_error_case(input string what, input logic [LINE_W-1:0] line, input int writer,
                                input logic victim);
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] dirty_line;
  logic [LINE_BITS-1:0] memory_before;
  ca_write(writer, addr_of(line, 2), 64'h5e77_e770_0000_0000 | 64'(set_of(line)));
  dirty_line = shn_sb_pkg::sb_expected(line);
  memory_before = u_mem.read_line(line);
  order_case_start();
  u_mem.set_error(line, 2'b10);
  if (victim) begin
    ca_read(writer + 1, addr_of(line_in_set(set_of(line), 1), 0), data);
    wait_victims_free(what);
    if (count_victim_snoops(line, writer) != 1) test_error($sformatf("%s: line %h was not made a victim", what, line));
  end else begin
    ca_evict(writer, addr_of(line, 0));
  end
  repeat (200) @(posedge clk);
  u_mem.clear_error(line);

  // The refused write left memory as it was, so the line's last write is lost
  if (u_mem.read_line(line) != memory_before || memory_before == dirty_line) begin
    test_error($sformatf("%s: the memory model did not refuse the write", what));
  end
  shn_sb_pkg::sb_set_line(line, u_mem.read_line(line));

  // One event, logged with its line by the memory master
  expect_error_log(what, ERR_CODE_AXI_WRITE, -1, -1, -1, 1'b1, line);
  expect_log_source(what, '{ERR_SOURCE_MEMORY});
  expect_log_overflow(what, 1'b0);
  expect_count_growth(ERR_CLASS_AXI, 1, 1, what);
  expect_irq(what, IRQ_AXI_ERR_BIT, 1'b1);

  // A later read sees memory's line
  ca_read(writer + 2, addr_of(line, 0), data);
endtask

task automatic test_err_victim_write();
  review_settle();
  reg_write(REG_WAY_MASK0, 32'h0001);
  write_error_case("victim write-back", line_in_set(VICTIM_WRITE_SET, 0), 0, 1'b1);
  write_error_case("write-back", line_in_set(VICTIM_WRITE_SET + 1, 0), 4, 1'b0);
  reg_write(REG_WAY_MASK0, 32'hFFFF);
  clear_error_state();
  review_finish(20000);
  check_occupancy("err_victim_write");
endtask

// ---------------------------------------------------------------------------
// Error log fields (Registers, after the error count table: AGENT names the agent of a protocol
// error's flit, LINE is zero for codes 5, 6, 13 and 14, SOURCE as in the Error sources table).
// SET and WAY are specified for codes 1 to 4 only, so they are not checked here.

task automatic test_err_log_fields();
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] info;
  longint comp_at;
  longint owner_at;
  int unsigned ref_before;
  int htid;
  int unsigned waited;
  review_settle();

  // Code 13 and 14 inside an active unique read: a second acknowledgment from an answered sharer,
  // then a write beat for the tracker from its own requester
  line = line_in_set(FIELD_SET, 0);
  ca_read(5, addr_of(line, 0), data);
  ca_read(6, addr_of(line, 0), data);
  expect_state(5, line, 3'd4);
  order_case_start();
  ref_before = u_ref.agent_errors;
  u_fabric.rsp_in_last[5] = u_fabric.cycle + ORDER_ANSWER_DELAY;
  fork
    ca_write(8, addr_of(line, 1), 64'hf1e1_d500_0000_0008);
    begin
      htid = -1;
      waited = 0;
      while (htid < 0 && waited < ORDER_WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
        foreach (review_answers[index]) begin
          if (review_answers[index].flit.src == AGENT_W'(6) && review_answers[index].flit.opcode == RSPI_SNP_ACK &&
              review_answers[index].flit.htid < HTID_W'(NUM_TRK)) begin
            htid = int'(review_answers[index].flit.htid);
          end
        end
      end
      if (htid < 0) test_error("second acknowledgment: ca6 never acknowledged");
      else begin
        if (owner_answer_cycle(5) >= 0) test_error("second acknowledgment: ca5 answered first, so the case was not set up");
        send_raw_response(6, RSPI_SNP_ACK, HTID_W'(htid));
        repeat (20) @(posedge clk);
        send_extra_beat(8, htid, DATI_WRITE, 1'b0, 1'b0);
      end
    end
  join
  repeat (60) @(posedge clk);
  expect_error_log("second acknowledgment", ERR_CODE_BAD_RESPONSE, 6, -1, -1, 1'b0, '0);
  expect_log_source("second acknowledgment", '{0, 1, 5});
  expect_log_overflow("second acknowledgment", 1'b1);
  expect_count_growth(ERR_CLASS_PROTOCOL, 2, 2, "second acknowledgment and write beat");
  excuse_ref_faults(ref_before, 2, "second acknowledgment and write beat");

  // The completion waited for the owner's real answer
  comp_at = -1;
  foreach (review_responses[index]) begin
    if (review_responses[index].flit.opcode == RSPO_COMP && review_responses[index].flit.dst == AGENT_W'(8)) begin
      comp_at = longint'(review_responses[index].cycle);
    end
  end
  owner_at = owner_answer_cycle(5);
  if (comp_at < 0 || owner_at < 0 || comp_at <= owner_at) begin
    test_error($sformatf("second acknowledgment: RSPO_COMP at %0d, the owner's answer at %0d", comp_at, owner_at));
  end
  ca_read(9, addr_of(line, 0), data);
  if (data[64+:64] != 64'hf1e1_d500_0000_0008) test_error("second acknowledgment: a later read lost the write");

  // Code 14 alone: a snoop beat for an idle tracker
  order_case_start();
  ref_before = u_ref.agent_errors;
  send_extra_beat(11, ORDER_IDLE_HTID, DATI_SNOOP, 1'b1, 1'b0);
  repeat (60) @(posedge clk);
  expect_error_log("beat for an idle tracker", ERR_CODE_BAD_DATA, 11, -1, -1, 1'b0, '0);
  expect_log_source("beat for an idle tracker", '{0, 1, 5});
  expect_log_overflow("beat for an idle tracker", 1'b0);
  expect_count_growth(ERR_CLASS_PROTOCOL, 1, 1, "beat for an idle tracker");
  excuse_ref_faults(ref_before, 1, "beat for an idle tracker");
  expect_dat_in_credits("err_log_fields");

  // Code 5, reported by the pool
  test_dir_fmp_dbe();
  expect_error_log("pool double-bit error", ERR_CODE_FMP_DBE, -1, -1, -1, 1'b0, '0);
  expect_log_source("pool double-bit error", '{ERR_SOURCE_POOL});

  // Code 6, reported by the data buffer
  test_dir_dbuf_dbe();
  expect_error_log("data buffer double-bit error", ERR_CODE_DBUF_DBE, -1, -1, -1, 1'b0, '0);
  expect_log_source("data buffer double-bit error", '{ERR_SOURCE_DBUF});
  reg_read(REG_ERR_LOG_INFO, info);
  $display("INFO err_log_fields: last ERR_LOG_INFO %h", info);
  review_finish(20000);
  check_occupancy("err_log_fields");
endtask

// ---------------------------------------------------------------------------
// Register writes that meet requests in flight (Registers, after the register tables)

// Check one request against the window of a write and count it by class
task automatic window_check(input string what, input logic [LINE_W-1:0] line, input int agent, input longint written,
                            input logic fresh, input logic old_ok, input logic new_ok, inout int unsigned counts[3]);
  order_key_t key;
  window_e window;
  longint arrival;
  longint first_message;
  string decided;
  key = order_key(line, agent);
  if (!order_requests.exists(key)) begin
    test_error($sformatf("%s: no request of ca%0d for line %h was seen", what, agent, line));
    return;
  end
  arrival = fresh ? order_requests[key].fresh_arrival : order_requests[key].arrival;
  first_message = fresh ? order_requests[key].fresh_first : order_requests[key].first_message;
  window = window_of(arrival, first_message, written);
  counts[int'(window)]++;
  decided = "neither value";
  if (old_ok) decided = "the old value";
  if (new_ok) decided = "the new value";
  if ((window == WINDOW_OLD && !old_ok) || (window == WINDOW_NEW && !new_ok) || (!old_ok && !new_ok)) begin
    test_error($sformatf("%s: ca%0d line %h arrived at %0d, first answer at %0d, write at %0d, decided under %s", what,
                         agent, line, arrival, first_message, written, decided));
  end
endtask

task automatic window_report(input string what, input int unsigned counts[3], input int unsigned least_new,
                             input int unsigned least_either);
  $display("INFO %s: %0d requests decided before the write, %0d in flight, %0d after the window", what,
           counts[WINDOW_OLD], counts[WINDOW_EITHER], counts[WINDOW_NEW]);
  if (counts[WINDOW_NEW] < least_new || counts[WINDOW_EITHER] < least_either) begin
    test_error($sformatf("%s: the requests did not cover the window (at least %0d after it and %0d in flight wanted)",
                         what, least_new, least_either));
  end
endtask

// Misses in empty sets take the lowest way of the mask, so way 0 shows the old mask and way 8 the new
task automatic test_cfg_way_mask_window();
  int unsigned counts[3];
  int unsigned total;
  longint written;
  review_settle();
  foreach (counts[index]) counts[index] = 0;
  total = WAY_WINDOW_EARLY + WAY_WINDOW_SPREAD + WAY_WINDOW_LATE;
  reg_write(REG_WAY_MASK0, WAY_WINDOW_OLD_MASK);

  // Early misses end before the write
  for (int index = 0; index < WAY_WINDOW_EARLY; index++) begin
    fork
      automatic int reader = index % NUM_CA;
      automatic logic [LINE_W-1:0] line = line_in_set(WAY_WINDOW_SET + index, 0);
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(reader, addr_of(line, 0), value);
      end
    join_none
  end
  wait fork;

  // One miss a cycle around the write
  for (int index = WAY_WINDOW_EARLY; index < WAY_WINDOW_EARLY + WAY_WINDOW_SPREAD; index++) begin
    fork
      automatic int reader = index % NUM_CA;
      automatic int unsigned delay = index - WAY_WINDOW_EARLY;
      automatic logic [LINE_W-1:0] line = line_in_set(WAY_WINDOW_SET + index, 0);
      begin
        logic [LINE_BITS-1:0] value;
        repeat (delay) @(posedge clk);
        ca_read(reader, addr_of(line, 0), value);
      end
    join_none
  end
  repeat (WAY_WINDOW_LEAD) @(posedge clk);
  reg_write(REG_WAY_MASK0, WAY_WINDOW_NEW_MASK);
  written = write_cycle_of(REG_WAY_MASK0);
  $display("INFO cfg_way_mask_window: WAY_MASK0 written in cycle %0d", written);
  wait fork;

  // Late misses
  for (int index = total - WAY_WINDOW_LATE; index < total; index++) begin
    fork
      automatic int reader = index % NUM_CA;
      automatic logic [LINE_W-1:0] line = line_in_set(WAY_WINDOW_SET + index, 0);
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(reader, addr_of(line, 0), value);
      end
    join_none
  end
  wait fork;
  repeat (50) @(posedge clk);

  // Each line sits in the way its window allows, and no line was evicted
  for (int index = 0; index < total; index++) begin
    logic [LINE_W-1:0] line;
    int way;
    line = line_in_set(WAY_WINDOW_SET + index, 0);
    way  = sf_way_of(line);
    window_check("cfg_way_mask_window", line, index % NUM_CA, written, 1'b0, way == WAY_WINDOW_OLD_WAY,
                 way == WAY_WINDOW_NEW_WAY, counts);
    expect_state(index % NUM_CA, line, 3'd2);
    if (count_victim_snoops(line, -1) != 0) test_error($sformatf("cfg_way_mask_window: line %h was evicted", line));
  end
  window_report("cfg_way_mask_window", counts, WAY_WINDOW_LATE, 1);
  reg_write(REG_WAY_MASK0, 32'hFFFF);
  review_finish(20000);
  check_occupancy("cfg_way_mask_window");
endtask

// Partition 0 holds about 60 trackers whose acknowledgments are held back. At TRK_MIN1 0 its fresh
// requests are admitted, at 100 they must be retried (127 - 60 free is below 100 + 8 owed).
task automatic test_cfg_trk_min_window();
  logic [APB_DATA_W-1:0] occupancy;
  int unsigned counts[3];
  int unsigned partition_one[3];
  longint written;
  review_settle();
  foreach (counts[index]) counts[index] = 0;
  foreach (partition_one[index]) partition_one[index] = 0;
  for (int agent = TRK_WINDOW_HOLDERS; agent < NUM_CA; agent++) set_partition(agent, 1);

  // Partition 0 takes trackers and keeps them until its acknowledgments are let go
  for (int agent = 0; agent < TRK_WINDOW_HOLDERS; agent++) u_fabric.rsp_in_last[agent] = u_fabric.cycle + TRK_WINDOW_HOLD;
  for (int agent = 0; agent < TRK_WINDOW_HOLDERS; agent++) begin
    for (int index = 0; index < TRK_WINDOW_HELD; index++) begin
      fork
        automatic int reader = agent;
        automatic logic [LINE_W-1:0] line = line_in_set(TRK_WINDOW_SET + 8 * agent + index, 0);
        begin
          logic [LINE_BITS-1:0] value;
          ca_read(reader, addr_of(line, 0), value);
        end
      join_none
    end
  end
  repeat (300) @(posedge clk);
  reg_read(REG_OCC_TRK0, occupancy);
  $display("INFO cfg_trk_min_window: partition 0 holds %0d trackers before the write", occupancy[7:0]);
  if (occupancy[7:0] < TRK_WINDOW_HOLDERS * TRK_WINDOW_HELD) test_error("partition 0 holds fewer trackers than sent");

  // Fresh requests of partition 0 one a cycle around the write, then one more each after it
  for (int step = 0; step < TRK_WINDOW_SPREAD; step++) begin
    fork
      automatic int reader = step % TRK_WINDOW_HOLDERS;
      automatic int unsigned delay = step;
      automatic logic [LINE_W-1:0] line = line_in_set(TRK_WINDOW_SET + 8 * reader + TRK_WINDOW_HELD + step / TRK_WINDOW_HOLDERS, 0);
      begin
        logic [LINE_BITS-1:0] value;
        repeat (delay) @(posedge clk);
        ca_read(reader, addr_of(line, 0), value);
      end
    join_none
  end
  repeat (TRK_WINDOW_SPREAD / 2) @(posedge clk);
  reg_write(REG_TRK_MIN0 + 12'h4, TRK_WINDOW_MIN);
  written = write_cycle_of(REG_TRK_MIN0 + 12'h4);
  $display("INFO cfg_trk_min_window: TRK_MIN1 written in cycle %0d", written);
  repeat (TRK_WINDOW_SPREAD) @(posedge clk);
  for (int agent = 0; agent < NUM_CA; agent++) begin
    fork
      automatic int reader = agent;
      automatic logic [LINE_W-1:0] line = line_in_set(TRK_WINDOW_SET + 8 * reader + 7, 0);
      begin
        logic [LINE_BITS-1:0] value;
        ca_read(reader, addr_of(line, 0), value);
      end
    join_none
  end

  // Everything ends once the held acknowledgments go
  wait fork;

  // Partition 0 under the old minimum is admitted, under the new one retried; partition 1 is admitted
  for (int agent = 0; agent < TRK_WINDOW_HOLDERS; agent++) begin
    for (int index = 0; index < TRK_WINDOW_HELD; index++) begin
      logic retried;
      logic [LINE_W-1:0] line;
      line = line_in_set(TRK_WINDOW_SET + 8 * agent + index, 0);
      retried = order_requests.exists(order_key(line, agent)) && order_requests[order_key(line, agent)].fresh_retried;
      window_check("cfg_trk_min_window", line, agent, written, 1'b1, !retried, retried, counts);
    end
  end
  for (int step = 0; step < TRK_WINDOW_SPREAD; step++) begin
    int reader;
    logic retried;
    logic [LINE_W-1:0] line;
    reader = step % TRK_WINDOW_HOLDERS;
    line = line_in_set(TRK_WINDOW_SET + 8 * reader + TRK_WINDOW_HELD + step / TRK_WINDOW_HOLDERS, 0);
    retried = order_requests.exists(order_key(line, reader)) && order_requests[order_key(line, reader)].fresh_retried;
    window_check("cfg_trk_min_window", line, reader, written, 1'b1, !retried, retried, counts);
  end
  for (int agent = 0; agent < NUM_CA; agent++) begin
    logic retried;
    logic [LINE_W-1:0] line;
    line = line_in_set(TRK_WINDOW_SET + 8 * agent + 7, 0);
    retried = order_requests.exists(order_key(line, agent)) && order_requests[order_key(line, agent)].fresh_retried;
    if (agent < TRK_WINDOW_HOLDERS) window_check("cfg_trk_min_window", line, agent, written, 1'b1, !retried, retried, counts);
    else window_check("cfg_trk_min_window, partition 1", line, agent, written, 1'b1, !retried, !retried, partition_one);
  end
  window_report("cfg_trk_min_window", counts, TRK_WINDOW_HOLDERS, 1);
  reg_write(REG_TRK_MIN0 + 12'h4, 32'h0);
  review_finish(20000);
  check_occupancy("cfg_trk_min_window");
endtask

// Lines with an owner and two sharers get a third sharer around a POOL_LIMIT0 write from 1,024 to 0.
// The owner's upgrade then shows the mode: SNP_INV to the three sharers, or to every other CA.
task automatic test_cfg_pool_limit_window();
  logic [APB_DATA_W-1:0] value;
  int unsigned counts[3];
  longint written;
  review_settle();
  foreach (counts[index]) counts[index] = 0;

  // Owner and two sharers on each line
  for (int index = 0; index < POOL_WINDOW_LINES; index++) begin
    fork
      automatic int group = index % 4;
      automatic logic [LINE_W-1:0] line = line_in_set(POOL_WINDOW_SET + index, 0);
      begin
        logic [LINE_BITS-1:0] data;
        ca_write(group, addr_of(line, 0), 64'h900_0000 | 64'(index));
        ca_read(4 + group, addr_of(line, 0), data);
        ca_read(8 + group, addr_of(line, 0), data);
      end
    join_none
  end
  wait fork;
  reg_read(REG_OCC_POOL0, value);
  if (value != 0) test_error($sformatf("cfg_pool_limit_window: %0d vectors held before the third sharers", value));

  // Third sharers one every cycle around the write
  for (int index = 0; index < POOL_WINDOW_LINES; index++) begin
    fork
      automatic int reader = 12 + index % 4;
      automatic int unsigned delay = index;
      automatic logic [LINE_W-1:0] line = line_in_set(POOL_WINDOW_SET + index, 0);
      begin
        logic [LINE_BITS-1:0] data;
        repeat (delay) @(posedge clk);
        ca_read(reader, addr_of(line, 0), data);
      end
    join_none
  end
  repeat (POOL_WINDOW_LEAD) @(posedge clk);
  set_pool_limit(0, 0);
  written = write_cycle_of(REG_POOL_LIMIT0);
  $display("INFO cfg_pool_limit_window: POOL_LIMIT0 written in cycle %0d", written);
  wait fork;
  reg_read(REG_OCC_POOL0, value);
  $display("INFO cfg_pool_limit_window: %0d of %0d lines took a vector", value, POOL_WINDOW_LINES);

  // Each owner upgrades its lines
  clear_review_logs();
  for (int group = 0; group < 4; group++) begin
    fork
      automatic int owner = group;
      for (int index = owner; index < POOL_WINDOW_LINES; index += 4) begin
        ca_write(owner, addr_of(line_in_set(POOL_WINDOW_SET + index, 0), 1), 64'h900_1000 | 64'(index));
      end
    join_none
  end
  wait fork;
  for (int index = 0; index < POOL_WINDOW_LINES; index++) begin
    logic [LINE_W-1:0] line;
    int group;
    int outside;
    line = line_in_set(POOL_WINDOW_SET + index, 0);
    group = index % 4;
    outside = 0;
    for (int agent = 0; agent < NUM_CA; agent++) begin
      if (agent % 4 != group) outside += count_snoops_review(SNP_INV, agent, line);
    end
    if (outside != 0 && outside != NUM_CA - 4) begin
      test_error($sformatf("cfg_pool_limit_window: the upgrade of line %h invalidated %0d CAs that never held it", line,
                           outside));
    end
    window_check("cfg_pool_limit_window", line, 12 + group, written, 1'b0, outside == 0, outside == NUM_CA - 4, counts);
  end
  window_report("cfg_pool_limit_window", counts, 4, 1);
  set_pool_limit(0, FMP_VECTORS);
  review_finish(20000);
  check_occupancy("cfg_pool_limit_window");
endtask

// ---------------------------------------------------------------------------
// Entry points with their cycle limits

task automatic run_order_test(input string name);
  case (name)
    "err_snoop_beat_extra": begin
      watchdog_cycles = 100000;
      fork
        test_err_snoop_beat_extra();
      join
    end
    "victim_answer_order": begin
      watchdog_cycles = 100000;
      fork
        test_victim_answer_order();
      join
    end
    "victim_clean_data_first": begin
      watchdog_cycles = 100000;
      fork
        test_victim_clean_data_first();
      join
    end
    "err_victim_write": begin
      watchdog_cycles = 100000;
      fork
        test_err_victim_write();
      join
    end
    "err_log_fields": begin
      watchdog_cycles = 200000;
      fork
        test_err_log_fields();
      join
    end
    "cfg_way_mask_window": begin
      watchdog_cycles = 100000;
      fork
        test_cfg_way_mask_window();
      join
    end
    "cfg_trk_min_window": begin
      watchdog_cycles = 100000;
      fork
        test_cfg_trk_min_window();
      join
    end
    "cfg_pool_limit_window": begin
      watchdog_cycles = 100000;
      fork
        test_cfg_pool_limit_window();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
