// Stash races: order ack, take rates, target evicts and reset phases

localparam int unsigned RACE_ORDER_SET = 1800;
localparam int unsigned RACE_EVICT_SET = 1820;
localparam int unsigned RACE_RESET_SET = 1840;
localparam int unsigned RACE_TARGET = 3;
localparam int unsigned RACE_SETTLE = 200;

// ---------------------------------------------------------------------------
// Take rates given per CA in the random runs

logic rand_stash_rates_given;

initial rand_stash_rates_given = 1'b0;

// Apply +stash_take to the CA models; a list that does not parse fails the run
task automatic rand_stash_take_rates();
  int entries;
  entries = ca_stash_rates_from_plusarg();
  if (entries < 0) begin
    test_error("rand_sharing: +stash_take must be a list of percentages from 0 to 100, separated by commas");
    return;
  end
  if (entries == 0) return;
  rand_stash_rates_given = 1'b1;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    $display("INFO rand_sharing: ca%0d takes %0d%% of its stash offers", agent, ca_stash_take_percent[agent]);
  end
endtask

// Check each target's stashes against its take rate
// A CA that never takes must never get stash beats, and one that always takes declines only while the
// agent rules make it, so it must see installs.
task automatic rand_stash_check_rates();
  if (!rand_stash_rates_given) return;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    int unsigned rate;
    int unsigned offered;
    int unsigned installed;
    int unsigned declined;
    rate = ca_stash_take_percent[agent];
    offered = 0;
    installed = 0;
    declined = 0;
    foreach (stash_records[index]) begin
      if (stash_records[index].target != agent) continue;
      if (stash_records[index].offer_cycle != 0) offered++;
      if (stash_records[index].outcome inside {STASH_SEEN_TAKEN, STASH_SEEN_CANCELLED}) installed++;
      if (stash_records[index].outcome == STASH_SEEN_DECLINED) declined++;
    end
    $display("INFO rand_sharing: ca%0d at %0d%%: %0d offers, %0d taken or cancelled, %0d declined, model %0d takes",
             agent, rate, offered, installed, declined, ca_stash_takes[agent]);
    if (offered == 0) begin
      test_error($sformatf("rand_sharing: no stash was offered to ca%0d", agent));
    end else if (rate == 0 && (installed != 0 || ca_stash_takes[agent] != 0)) begin
      test_error($sformatf("rand_sharing: ca%0d never takes, yet took %0d offers and got beats for %0d stashes", agent,
                           ca_stash_takes[agent], installed));
    end else if (rate == 100 && installed == 0) begin
      test_error($sformatf("rand_sharing: ca%0d always takes, yet no stash was installed in it", agent));
    end else if (rate > 0 && rate < 100 && (installed == 0 || declined == 0)) begin
      test_error($sformatf("rand_sharing: ca%0d takes at %0d%%, yet %0d stashes were installed and %0d declined", agent,
                           rate, installed, declined));
    end
  end
endtask

// ---------------------------------------------------------------------------
// The order ack of a stashing write against the same write without a stash

typedef enum int {
  ACK_PLAIN,
  ACK_STASH_OFF,
  ACK_TAKE,
  ACK_DECLINE,
  ACK_PLAIN_AGAIN
} ack_variant_e;

localparam int unsigned ORDER_ACK_CASES = 5;
localparam int unsigned ORDER_ACK_VARIANTS = 5;
localparam int unsigned ORDER_ACK_STREAM = 6;
localparam int ORDER_ACK_OWNER = 7;

function automatic string order_ack_case_name(input int unsigned index);
  case (index)
    0: return "full write, line invalid";
    1: return "full write, line shared by the target and two CAs";
    2: return "partial write, line dirty in another CA";
    3: return "full write, line exclusive in the target";
    default: return "partial write, line invalid";
  endcase
endfunction

// Bring a line to the state of a case; every variant of a case starts from here
task automatic order_ack_prepare(input int unsigned index, input logic [LINE_W-1:0] line);
  logic [LINE_BITS-1:0] data;
  case (index)
    1: begin
      ca_read(RACE_TARGET, addr_of(line, 0), data);
      ca_read(9, addr_of(line, 0), data);
      ca_read(12, addr_of(line, 0), data);
    end
    2: ca_write(ORDER_ACK_OWNER, addr_of(line, 1), 64'h6100_0000 | 64'(line[7:0]));
    3: ca_read(RACE_TARGET, addr_of(line, 0), data);
    default: ;
  endcase
  repeat (RACE_SETTLE) @(posedge clk);
endtask

// Run one variant of a case and return the cycles from the write's acceptance to its RSPO_ORDER_ACK
task automatic order_ack_run(input int unsigned index, input ack_variant_e variant, input logic [LINE_W-1:0] line,
                             output longint latency);
  string what;
  logic partial;
  logic [63:0] mask;
  logic [63:0] value;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  longint accepted;
  longint admitted;
  longint order_at;
  int htid;
  what = $sformatf("stash_order_ack %s, %s", order_ack_case_name(index), variant.name());
  partial = index inside {2, 4};
  mask = partial ? STASH_WORD3_MASK : '1;
  value = 64'h6200_0000 | (64'(index) << 8) | 64'(variant);
  latency = -1;
  order_ack_prepare(index, line);
  stash_enable(variant == ACK_STASH_OFF ? 4'b0000 : 4'b0001);
  stash_policy(RACE_TARGET, variant == ACK_DECLINE ? STASH_FORCE_DECLINE : STASH_FORCE_TAKE);
  memory_before = u_mem.read_line(line);
  expected = stash_after_write(line, value, mask);
  stash_snapshot_counts();
  stash_clear_logs();
  if (variant inside {ACK_PLAIN, ACK_PLAIN_AGAIN}) begin
    io_write(NUM_CA, addr_of(line, 0), value, mask, ORDER_ACK_STREAM, partial);
  end else begin
    stash_io_write(NUM_CA, line, value, mask, ORDER_ACK_STREAM, partial, RACE_TARGET);
  end
  repeat (50) @(posedge clk);

  // Cycles from acceptance at the port to the order ack
  accepted = stash_request_cycle(NUM_CA, partial ? REQ_WR_PARTIAL : REQ_WR_FULL, line, 0);
  htid = stash_write_htid(NUM_CA, line, admitted);
  order_at = htid < 0 ? -1 : stash_response_cycle(RSPO_ORDER_ACK, NUM_CA, htid, admitted);
  if (accepted < 0 || order_at < 0) begin
    test_error($sformatf("%s: write accepted at %0d, order ack at %0d", what, accepted, order_at));
  end else begin
    latency = order_at - accepted;
  end
  $display("INFO %s: accepted %0d, admitted %0d, order ack %0d, %0d cycles", what, accepted, admitted, order_at,
           latency);

  // The stash itself still runs as specified
  case (variant)
    ACK_STASH_OFF: begin
      stash_check_outcome(what, NUM_CA, line, RACE_TARGET, OUTCOME_DROP, expected, memory_before, 1'b0);
      stash_expect_counts(what, 0, 0, 1, 0);
    end
    ACK_TAKE: begin
      stash_check_outcome(what, NUM_CA, line, RACE_TARGET, OUTCOME_TAKE, expected, memory_before, 1'b0);
      stash_expect_counts(what, 1, 0, 0, 0);
      stash_expect_line(what, RACE_TARGET, line, 3'd3, expected);
    end
    ACK_DECLINE: begin
      stash_check_outcome(what, NUM_CA, line, RACE_TARGET, OUTCOME_DECLINE, expected, memory_before, 1'b0);
      stash_expect_counts(what, 0, 1, 0, 0);
    end
    default: stash_expect_counts(what, 0, 0, 0, 0);
  endcase

  // Leave the line invalid everywhere for the next variant
  drop_list.push_back(line);
  drop_lines();
  repeat (RACE_SETTLE) @(posedge clk);
endtask

// Every variant of a case runs on one line from one state, one write at a time, so that no other write's
// stash shares the pipeline with the write measured. The plain write runs first and last, and the two must
// match, or the runs are not repeatable and the comparison means nothing.
task automatic test_stash_order_ack();
  longint latency[ORDER_ACK_CASES][ORDER_ACK_VARIANTS];
  review_settle();
  for (int unsigned index = 0; index < ORDER_ACK_CASES; index++) begin
    logic [LINE_W-1:0] line;
    line = line_in_set(RACE_ORDER_SET + index, 0);
    for (int variant = 0; variant < ORDER_ACK_VARIANTS; variant++) begin
      order_ack_run(index, ack_variant_e'(variant), line, latency[index][variant]);
    end
    $display("INFO stash_order_ack %s: plain %0d, stash off %0d, taken %0d, declined %0d, plain again %0d cycles",
             order_ack_case_name(index), latency[index][ACK_PLAIN], latency[index][ACK_STASH_OFF],
             latency[index][ACK_TAKE], latency[index][ACK_DECLINE], latency[index][ACK_PLAIN_AGAIN]);
    if (latency[index][ACK_PLAIN] < 0 || latency[index][ACK_PLAIN] != latency[index][ACK_PLAIN_AGAIN]) begin
      test_error($sformatf("setup: stash_order_ack %s: the plain write took %0d and then %0d cycles",
                           order_ack_case_name(index), latency[index][ACK_PLAIN], latency[index][ACK_PLAIN_AGAIN]));
      continue;
    end
    for (int variant = ACK_STASH_OFF; variant <= ACK_DECLINE; variant++) begin
      ack_variant_e kind;
      kind = ack_variant_e'(variant);
      if (latency[index][variant] < 0 || latency[index][variant] > latency[index][ACK_PLAIN]) begin
        test_error($sformatf("stash_order_ack %s: RSPO_ORDER_ACK %0d cycles after acceptance with the stash %s, %0d without",
                             order_ack_case_name(index), latency[index][variant], kind.name(),
                             latency[index][ACK_PLAIN]));
      end
    end
  end
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_order_ack");
endtask

// ---------------------------------------------------------------------------
// The target's own evict of the line against a stashing write

// The target's REQ_EVICT of a line and the answer to it at the port; cycles are -1 when not seen
task automatic race_evict_answer(input logic [LINE_W-1:0] line, output longint sent_at, output longint answer_at,
                                 output rsp_out_op_e answer);
  logic [TXN_W-1:0] txn;
  sent_at = stash_request_cycle(RACE_TARGET, REQ_EVICT, line, 0);
  answer_at = -1;
  answer = RSPO_COMP;
  if (sent_at < 0) return;
  foreach (stash_requests[index]) begin
    if (longint'(stash_requests[index].cycle) == sent_at && stash_requests[index].flit.src == AGENT_W'(RACE_TARGET)) begin
      txn = stash_requests[index].flit.txn;
    end
  end
  foreach (stash_responses[index]) begin
    if (answer_at < 0 && longint'(stash_responses[index].cycle) > sent_at &&
        stash_responses[index].flit.dst == AGENT_W'(RACE_TARGET) && stash_responses[index].flit.txn == txn &&
        stash_responses[index].flit.opcode inside {RSPO_COMP, RSPO_COMP_STALE}) begin
      answer_at = longint'(stash_responses[index].cycle);
      answer = stash_responses[index].flit.opcode;
    end
  end
endtask

// Wait until the target's REQ_EVICT of a line has reached the port
task automatic race_wait_evict(input logic [LINE_W-1:0] line);
  for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
    if (stash_request_cycle(RACE_TARGET, REQ_EVICT, line, 0) >= 0) return;
    @(posedge clk);
  end
  test_error($sformatf("setup: no REQ_EVICT of line %h from ca%0d", line, RACE_TARGET));
endtask

// An evict admitted ahead of the write is served first, so the write finds the target unlisted. When its
// RSPO_COMP is still on its way at the offer, the target declines, as its evict is outstanding.
task automatic race_evict_first(input logic hold_answer);
  string what;
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  longint sent_at;
  longint answer_at;
  longint admitted;
  longint order_at;
  longint offer_at;
  longint hold_until;
  rsp_out_op_e answer;
  int htid;
  what = hold_answer ? "stash_target_evict first, answer held" : "stash_target_evict first";
  line = line_in_set(RACE_EVICT_SET + (hold_answer ? 1 : 0), 0);
  ca_read(RACE_TARGET, addr_of(line, 0), data);
  expect_state(RACE_TARGET, line, 3'd2);
  memory_before = u_mem.read_line(line);
  expected = stash_io_line(64'h6300_0000 | 64'(hold_answer));
  stash_snapshot_counts();
  stash_clear_logs();
  fork
    begin
      hold_until = longint'(u_fabric.cycle) + 150;
      if (hold_answer) u_fabric.rsp_out_last[RACE_TARGET] = hold_until;
      ca_evict(RACE_TARGET, addr_of(line, 0));
    end
    begin
      race_wait_evict(line);
      repeat (4) @(posedge clk);
      stash_io_write(NUM_CA, line, 64'h6300_0000 | 64'(hold_answer), '1, 12, 1'b0, RACE_TARGET);
    end
  join
  repeat (50) @(posedge clk);
  race_evict_answer(line, sent_at, answer_at, answer);
  htid = stash_write_htid(NUM_CA, line, admitted);
  order_at = htid < 0 ? -1 : stash_response_cycle(RSPO_ORDER_ACK, NUM_CA, htid, admitted);
  offer_at = stash_offer_cycle(line, 0);
  $display("INFO %s: evict %0d answered %s at %0d, write admitted %0d, order ack %0d, offer %0d", what, sent_at,
           answer.name(), answer_at, admitted, order_at, offer_at);
  if (sent_at < 0 || admitted < 0 || sent_at >= admitted) begin
    test_error($sformatf("setup: %s: evict at %0d, write admitted at %0d", what, sent_at, admitted));
  end
  if (answer_at < 0 || answer != RSPO_COMP || order_at < 0 || answer_at >= order_at) begin
    test_error($sformatf("%s: evict answered %s at %0d, expected RSPO_COMP ahead of the order ack at %0d", what,
                         answer.name(), answer_at, order_at));
  end
  if (stash_snoop_count(SNP_INV, RACE_TARGET, line, 0, cycle) != 0 ||
      stash_snoop_count(SNP_INV_HOME, RACE_TARGET, line, 0, cycle) != 0) begin
    test_error($sformatf("%s: the write snooped ca%0d after its evict was served", what, RACE_TARGET));
  end
  if (hold_answer && (offer_at < 0 || offer_at + 8 >= hold_until)) begin
    test_error($sformatf("setup: %s: the offer at %0d reached the target after its evict's answer", what, offer_at));
  end
  stash_check_outcome(what, NUM_CA, line, RACE_TARGET, hold_answer ? OUTCOME_DECLINE : OUTCOME_TAKE, expected,
                      memory_before, 1'b0);
  stash_expect_counts(what, hold_answer ? 0 : 1, hold_answer ? 1 : 0, 0, 0);
  if (hold_answer) expect_state(RACE_TARGET, line, 3'd0);
  else stash_expect_line(what, RACE_TARGET, line, 3'd3, expected);
  drop_list.push_back(line);
  drop_lines();
endtask

// An evict sent after the write's admission waits behind the write, the write invalidates the target's
// eviction buffer, and the target declines while its evict is outstanding. The evict is then answered
// RSPO_COMP for a CA that is no longer listed.
task automatic race_evict_later();
  string what;
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  longint sent_at;
  longint answer_at;
  longint admitted;
  longint offer_at;
  longint comp_at;
  rsp_out_op_e answer;
  int htid;
  what = "stash_target_evict later";
  line = line_in_set(RACE_EVICT_SET + 2, 0);
  ca_read(RACE_TARGET, addr_of(line, 0), data);
  expect_state(RACE_TARGET, line, 3'd2);
  memory_before = u_mem.read_line(line);
  expected = stash_io_line(64'h6400_0000);
  stash_snapshot_counts();
  stash_clear_logs();

  // Slow the target's snoops, so that its evict leaves before the write's invalidation reaches it
  u_fabric.snp_last[RACE_TARGET] = u_fabric.cycle + 100;
  fork
    stash_io_write(NUM_CA, line, 64'h6400_0000, '1, 12, 1'b0, RACE_TARGET);
    begin
      stash_wait_admitted(NUM_CA, line, htid);
      ca_evict(RACE_TARGET, addr_of(line, 0));
    end
  join
  repeat (50) @(posedge clk);
  race_evict_answer(line, sent_at, answer_at, answer);
  htid = stash_write_htid(NUM_CA, line, admitted);
  offer_at = stash_offer_cycle(line, admitted);
  comp_at = htid < 0 ? -1 : stash_response_cycle(RSPO_WRITE_COMP, NUM_CA, htid, admitted);
  $display("INFO %s: write admitted %0d, evict %0d, offer %0d, write completion %0d, evict answered %s at %0d", what,
           admitted, sent_at, offer_at, comp_at, answer.name(), answer_at);
  if (sent_at < 0 || sent_at <= admitted || offer_at < 0 || sent_at >= offer_at) begin
    test_error($sformatf("setup: %s: evict at %0d, not between the admission at %0d and the offer at %0d", what,
                         sent_at, admitted, offer_at));
  end
  if (stash_snoop_count(SNP_INV, RACE_TARGET, line, admitted, cycle) != 1) begin
    test_error($sformatf("%s: %0d SNP_INV to ca%0d, expected the write's one", what,
                         stash_snoop_count(SNP_INV, RACE_TARGET, line, admitted, cycle), RACE_TARGET));
  end
  if (answer_at < 0 || answer != RSPO_COMP || comp_at < 0 || answer_at <= comp_at) begin
    test_error($sformatf("%s: evict answered %s at %0d, expected RSPO_COMP after the write's completion at %0d", what,
                         answer.name(), answer_at, comp_at));
  end
  stash_check_outcome(what, NUM_CA, line, RACE_TARGET, OUTCOME_DECLINE, expected, memory_before, 1'b0);
  stash_expect_counts(what, 0, 1, 0, 0);
  expect_state(RACE_TARGET, line, 3'd0);
  drop_list.push_back(line);
  drop_lines();
endtask

// Once installed the line is in M, so the target gives it up with a write-back. While the taken write
// waits for an older write of its stream, that write-back waits behind it and then finds the target owner.
task automatic race_installed_write_back();
  string what;
  logic [LINE_W-1:0] older;
  logic [LINE_W-1:0] line;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  longint admitted;
  longint older_admitted;
  longint comp_at;
  longint older_comp_at;
  longint wb_at;
  longint grant_at;
  int htid;
  int older_htid;
  what = "stash_target_evict installed";
  older = line_in_set(RACE_EVICT_SET + 3, 0);
  line = line_in_set(RACE_EVICT_SET + 4, 0);
  memory_before = u_mem.read_line(line);
  expected = stash_io_line(64'h6500_0000);
  stash_snapshot_counts();
  stash_clear_logs();
  fork
    io_write(NUM_CA, addr_of(older, 0), 64'h6500_1000, '1, 13, 1'b0);

    // Hold the older write's AXI response
    begin
      logic held;
      held = 1'b0;
      for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT && !held; waited++) begin
        @(negedge clk);
        foreach (u_mem.write_resps[index]) begin
          if (u_mem.write_resps[index].line == older) begin
            u_mem.write_resps[index].due = u_mem.cycle + 400;
            held = 1'b1;
          end
        end
      end
      if (!held) test_error($sformatf("setup: %s: no memory write of line %h to hold", what, older));
    end

    // The stashing write follows in the same stream
    begin
      stash_wait_responses(RSPO_ORDER_ACK, NUM_CA, 1);
      stash_io_write(NUM_CA, line, 64'h6500_0000, '1, 13, 1'b0, RACE_TARGET);
    end

    // Write the installed line back while the write waits
    begin
      for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT && !ca_holds_stashed(RACE_TARGET, line); waited++) begin
        @(posedge clk);
      end
      if (!ca_holds_stashed(RACE_TARGET, line)) test_error($sformatf("setup: %s: the stash was not installed", what));
      else ca_evict(RACE_TARGET, addr_of(line, 0));
    end
  join
  repeat (100) @(posedge clk);
  htid = stash_write_htid(NUM_CA, line, admitted);
  older_htid = stash_write_htid(NUM_CA, older, older_admitted);
  comp_at = htid < 0 ? -1 : stash_response_cycle(RSPO_WRITE_COMP, NUM_CA, htid, admitted);
  older_comp_at = older_htid < 0 ? -1 : stash_response_cycle(RSPO_WRITE_COMP, NUM_CA, older_htid, older_admitted);
  wb_at = stash_request_cycle(RACE_TARGET, REQ_WRITE_BACK, line, 0);
  grant_at = -1;
  foreach (stash_responses[index]) begin
    if (grant_at < 0 && wb_at >= 0 && longint'(stash_responses[index].cycle) > wb_at &&
        stash_responses[index].flit.dst == AGENT_W'(RACE_TARGET) &&
        stash_responses[index].flit.opcode inside {RSPO_DBUF_GRANT, RSPO_COMP_STALE}) begin
      grant_at = longint'(stash_responses[index].cycle);
      if (stash_responses[index].flit.opcode != RSPO_DBUF_GRANT) begin
        test_error($sformatf("%s: the target's write-back was answered stale", what));
      end
    end
  end
  $display("INFO %s: older completion %0d, stash admitted %0d, write-back %0d, stash completion %0d, grant %0d", what,
           older_comp_at, admitted, wb_at, comp_at, grant_at);
  if (wb_at < 0 || comp_at < 0 || wb_at >= comp_at) begin
    test_error($sformatf("setup: %s: write-back at %0d, not ahead of the write's completion at %0d", what, wb_at,
                         comp_at));
  end
  if (older_comp_at < 0 || comp_at <= older_comp_at) begin
    test_error($sformatf("%s: the stashing write completed at %0d, the older write of its stream at %0d", what,
                         comp_at, older_comp_at));
  end
  if (grant_at < 0 || grant_at <= comp_at) begin
    test_error($sformatf("%s: the write-back was granted at %0d, not after the write's end at %0d", what, grant_at,
                         comp_at));
  end
  stash_check_outcome(what, NUM_CA, line, RACE_TARGET, OUTCOME_TAKE, expected, memory_before, 1'b0);
  stash_expect_counts(what, 1, 0, 0, 0);
  expect_state(RACE_TARGET, line, 3'd0);
  if (u_mem.read_line(line) != expected) begin
    test_error($sformatf("%s: memory %h after the write-back, expected the stashed line %h", what, u_mem.read_line(line),
                         expected));
  end
endtask

task automatic test_stash_target_evict();
  review_settle();
  stash_enable(4'b0001);
  stash_policy(RACE_TARGET, STASH_FORCE_TAKE);
  race_evict_first(1'b0);
  race_evict_first(1'b1);
  race_evict_later();
  race_installed_write_back();
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_target_evict");
endtask

// ---------------------------------------------------------------------------
// Reset at each phase of a taken stash

typedef enum int {
  PHASE_INSTALL,
  PHASE_BEATS,
  PHASE_ACK
} reset_phase_e;

// Wait for a given agent answer of a tracker at the port
task automatic race_wait_answer(input int src, input int htid, input rsp_in_op_e op, output longint at);
  rsp_in_flit_t flit;
  at = -1;
  for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
    at = stash_answer_cycle(src, htid, op, op, 0, flit);
    if (at >= 0) return;
    @(posedge clk);
  end
  test_error($sformatf("setup: no %s from ca%0d for htid %0d", op.name(), src, htid));
endtask

// A taken stash is cut by reset in one phase, and a stashing write arrives in the first cycle after reset.
// Stashing is off after reset, so that write is dropped unless software enables its partition during the
// initialization, which every phase but the install one does.
task automatic race_reset_phase(input reset_phase_e phase);
  string what;
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] next_line;
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  logic [APB_DATA_W-1:0] value;
  logic enable_after;
  longint take_at;
  longint released;
  longint reset_at;
  longint admitted;
  int beats_before;
  int acks_before;
  int htid;
  int next_htid;
  what = $sformatf("stash_reset_phases %s", phase.name());
  line = line_in_set(RACE_RESET_SET + 2 * int'(phase), 0);
  next_line = line_in_set(RACE_RESET_SET + 2 * int'(phase) + 1, 0);
  enable_after = phase != PHASE_INSTALL;
  stash_enable(4'b0001);
  stash_policy(RACE_TARGET, STASH_FORCE_TAKE);
  stash_clear_logs();
  fork
    begin
      logic ok;
      logic [LINE_BITS-1:0] data;
      requests_run_stash(NUM_CA, CMD_IO_WRITE_FULL, addr_of(line, 0), 64'h6600_0000 | 64'(phase), '1, 8'd15,
                         RACE_TARGET, ok, data);
    end
  join_none

  // Reach the phase
  stash_wait_admitted(NUM_CA, line, htid);
  race_wait_answer(RACE_TARGET, htid, RSPI_STASH_TAKE, take_at);
  case (phase)
    PHASE_INSTALL: repeat (3) @(posedge clk);
    PHASE_BEATS: begin
      for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
        @(posedge clk);
        if (dat_out_valid && dat_out_flit.dst == AGENT_W'(RACE_TARGET) && int'(dat_out_flit.htid) == htid) break;
      end
    end
    default: begin
      u_fabric.rsp_in_last[RACE_TARGET] = u_fabric.cycle + 300;
      for (int unsigned waited = 0; waited < STASH_WAIT_LIMIT; waited++) begin
        if (stash_beat_count(RACE_TARGET, htid, take_at, cycle) >= 2) break;
        @(posedge clk);
      end
      repeat (4) @(posedge clk);
    end
  endcase

  // Reset, with a stashing write armed for the first cycle after it
  strict_reset = 1'b1;
  aborts_expected = 1'b1;
  rst_n <= 1'b0;
  reset_at = longint'(cycle) + 1;
  @(posedge clk);
  beats_before = stash_beat_count(RACE_TARGET, htid, take_at, reset_at);
  acks_before = 0;
  foreach (stash_answers[index]) begin
    if (stash_answers[index].flit.opcode == RSPI_COMP_ACK && stash_answers[index].flit.src == AGENT_W'(RACE_TARGET) &&
        int'(stash_answers[index].flit.htid) == htid) begin
      acks_before++;
    end
  end
  $display("INFO %s: write htid %0d taken at %0d, reset at %0d after %0d stash beats and %0d acknowledgments", what,
           htid, take_at, reset_at, beats_before, acks_before);
  if (beats_before != (phase == PHASE_INSTALL ? 0 : phase == PHASE_BEATS ? 1 : 2) || acks_before != 0) begin
    test_error($sformatf("setup: %s: reset after %0d stash beats and %0d acknowledgments", what, beats_before,
                         acks_before));
  end
  repeat (4) @(posedge clk);
  memory_before = u_mem.read_line(next_line);
  expected = stash_io_line(64'h6610_0000 | 64'(phase));
  fork
    begin
      logic written;
      stash_io_write_after_reset(next_line, 64'h6610_0000 | 64'(phase), 16, RACE_TARGET, written);
      if (!written) test_error($sformatf("%s: the write of the first cycle after reset did not complete", what));
    end
  join_none
  repeat (10) @(posedge clk);
  reset_ending = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  released = longint'(cycle) + 1;
  #1 reset_ending = 1'b0;
  repeat (2) @(posedge clk);
  if (stash_request_cycle(NUM_CA + 1, REQ_WR_FULL, next_line, 0) != released) begin
    test_error($sformatf("setup: %s: the write reached the home at %0d, not in the first cycle after reset (%0d)", what,
                         stash_request_cycle(NUM_CA + 1, REQ_WR_FULL, next_line, 0), released));
  end

  // Registers at their reset values, then stashing enabled during the initialization where the phase asks
  reg_read(REG_STASH_CTRL, value);
  if (value != 0) test_error($sformatf("%s: STASH_CTRL reads %h after reset", what, value));
  stash_snapshot_counts();
  for (int index = 0; index < STASH_COUNTS; index++) begin
    if (stash_counts_before[index] != 0) begin
      test_error($sformatf("%s: %s reads %0d after reset", what, stash_count_name(index), stash_counts_before[index]));
    end
  end
  if (enable_after) stash_enable(4'b0001);
  else stash_enable_shadow = 4'b0000;
  wait fork;
  aborts_expected = 1'b0;
  shn_sb_pkg::sb_set_line(line, u_mem.read_line(line));
  repeat (50) @(posedge clk);

  // Nothing more of the stash cut by reset
  next_htid = stash_write_htid(NUM_CA + 1, next_line, admitted);
  if (stash_offer_count(line, released, cycle) != 0) test_error($sformatf("%s: the cut stash was offered again", what));
  foreach (stash_responses[index]) begin
    if (longint'(stash_responses[index].cycle) >= released && stash_responses[index].flit.dst == AGENT_W'(NUM_CA)) begin
      rsp_out_op_e opcode;
      opcode = stash_responses[index].flit.opcode;
      test_error($sformatf("%s: %s to the cut write's agent after reset", what, opcode.name()));
    end
  end
  foreach (stash_beats[index]) begin
    if (longint'(stash_beats[index].cycle) >= released &&
        (stash_beats[index].flit.dst != AGENT_W'(RACE_TARGET) || int'(stash_beats[index].flit.htid) != next_htid)) begin
      test_error($sformatf("%s: DAT_OUT beat to agent %0d htid %0d after reset, not of the new write", what,
                           stash_beats[index].flit.dst, stash_beats[index].flit.htid));
    end
  end

  // The write of the first cycle after reset
  stash_check_outcome(what, NUM_CA + 1, next_line, RACE_TARGET, enable_after ? OUTCOME_TAKE : OUTCOME_DROP, expected,
                      memory_before, 1'b0);
  stash_expect_counts(what, enable_after ? 1 : 0, 0, enable_after ? 0 : 1, 0);
  if (enable_after) stash_expect_line(what, RACE_TARGET, next_line, 3'd3, expected);
  else expect_state(RACE_TARGET, next_line, 3'd0);
  strict_reset = 1'b0;
  drop_list.push_back(next_line);
  drop_lines();
  repeat (RACE_SETTLE) @(posedge clk);
endtask

task automatic test_stash_reset_phases();
  review_settle();
  race_reset_phase(PHASE_INSTALL);
  race_reset_phase(PHASE_BEATS);
  race_reset_phase(PHASE_ACK);
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_reset_phases");
endtask

// ---------------------------------------------------------------------------
// Entry points with their cycle limits

task automatic run_stash_race_test(input string name);
  case (name)
    "stash_order_ack": begin
      watchdog_cycles = 150000;
      fork
        test_stash_order_ack();
      join
    end
    "stash_target_evict": begin
      watchdog_cycles = 60000;
      fork
        test_stash_target_evict();
      join
    end
    "stash_reset_phases": begin
      watchdog_cycles = 60000;
      fork
        test_stash_reset_phases();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
