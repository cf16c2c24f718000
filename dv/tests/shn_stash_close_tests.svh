// Stash beat and fill error tests

localparam int unsigned CLOSE_BEAT_SET = 1990;
localparam int unsigned CLOSE_FILL_SET = 2000;

// The target answers its offer this late, so the test damages the buffer line before the beats are read
localparam int unsigned CLOSE_ANSWER_DELAY = 200;

localparam logic [1:0] CLOSE_SLVERR = 2'b10;
localparam logic [1:0] CLOSE_DECERR = 2'b11;
localparam int CLOSE_TARGET = 3;

// ---------------------------------------------------------------------------
// Uncorrectable data-buffer error in a stash beat

// The CA model's stash beat counts of the target
function automatic int unsigned close_error_beats();
  return g_ca[CLOSE_TARGET].u_agent.model.stash_error_beats;
endfunction

function automatic int unsigned close_error_installs();
  return g_ca[CLOSE_TARGET].u_agent.model.stash_error_installs;
endfunction

// One stashing write whose buffer line loses a word after the offer and before the beats
// Expected (Stashing writes, the paragraph on a data-buffer error in a stash beat, and Errors, code 6):
// the damaged beat alone has err, the target takes the line in M and acknowledges, memory is not
// written, STASH_TAKEN counts it, RSPO_WRITE_COMP has err, and one code 6 event is logged.
task automatic close_beat_round(input string what, input int writer, input logic [LINE_W-1:0] line,
                                input logic partial, input logic [63:0] value, input int unsigned beat,
                                input int unsigned word, input int reader);
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  logic [LINE_BITS-1:0] sent;
  logic [LINE_BITS-1:0] data;
  logic [63:0] mask;
  logic [1:0] halves;
  rsp_in_flit_t answer;
  rsp_in_flit_t ack;
  longint admitted;
  longint order_at;
  longint comp_at;
  longint offer_at;
  longint answer_at;
  longint ack_at;
  longint flip_at;
  int unsigned io_before;
  int unsigned beats_before;
  int unsigned installs_before;
  int htid;
  int beats;

  // Prepare the target, the registers and the records
  mask = partial ? STASH_WORD3_MASK : '1;
  stash_policy(CLOSE_TARGET, STASH_FORCE_TAKE);
  ca_stash_answer_delay[CLOSE_TARGET] = CLOSE_ANSWER_DELAY;
  expected = stash_after_write(line, value, mask);
  memory_before = u_mem.read_line(line);
  clear_error_state();
  snapshot_err_counts();
  stash_snapshot_counts();
  stash_clear_logs();
  io_before = io_errors(writer);
  beats_before = close_error_beats();
  installs_before = close_error_installs();
  flip_at = -1;

  // Send the write, and damage two bits of one word of its buffer line once it is offered
  fork
    stash_io_write(writer, line, value, mask, 12, partial, CLOSE_TARGET);
    begin
      int admitted_htid;
      stash_wait_admitted(writer, line, admitted_htid);
      stash_wait_offer(line, offer_at);
      repeat (4) @(posedge clk);
      u_ref.ref_expect_buffer_error(line);
      dbuf_flip_word(admitted_htid, beat, word, expected[beat*BEAT_W+word*DBUF_WORD_W+:DBUF_WORD_W], '{5, 40});
      flip_at = longint'(cycle);
    end
  join
  repeat (50) @(posedge clk);
  ca_stash_answer_delay[CLOSE_TARGET] = 0;

  // Find the write's messages
  htid = stash_write_htid(writer, line, admitted);
  if (htid < 0) begin
    test_error($sformatf("%s: write of line %h was not admitted", what, line));
    return;
  end
  order_at = stash_response_cycle(RSPO_ORDER_ACK, writer, htid, admitted);
  comp_at = stash_response_cycle(RSPO_WRITE_COMP, writer, htid, admitted);
  if (order_at < 0 || comp_at < 0) begin
    test_error($sformatf("%s: order ack at %0d, completion at %0d", what, order_at, comp_at));
    return;
  end
  if (!stash_response_err(RSPO_WRITE_COMP, writer, htid, admitted)) begin
    test_error($sformatf("%s: RSPO_WRITE_COMP has err clear after a damaged stash beat", what));
  end
  excuse_io_fault(writer, io_before, what);

  // One offer after the order ack, taken
  offer_at = stash_offer_cycle(line, admitted);
  if (stash_offer_count(line, admitted, comp_at) != 1 || offer_at < order_at) begin
    test_error($sformatf("%s: %0d SNP_STASH, the first at %0d, order ack at %0d", what,
                         stash_offer_count(line, admitted, comp_at), offer_at, order_at));
  end
  answer_at = stash_answer_cycle(CLOSE_TARGET, htid, RSPI_STASH_TAKE, RSPI_STASH_DECLINE, offer_at, answer);
  if (answer_at < 0 || answer.opcode != RSPI_STASH_TAKE) begin
    test_error($sformatf("%s: ca%0d did not take the offer", what, CLOSE_TARGET));
    return;
  end
  if (flip_at < 0 || flip_at >= answer_at) begin
    test_error($sformatf("%s: the buffer word was damaged at %0d, not before the take at %0d, so the case was not set up",
                         what, flip_at, answer_at));
  end

  // Two beats in M, err on the damaged beat alone, the clean beat's data intact
  beats = 0;
  halves = '0;
  sent = '0;
  foreach (stash_beats[index]) begin
    dat_out_flit_t flit;
    flit = stash_beats[index].flit;
    if (flit.dst != AGENT_W'(CLOSE_TARGET) || int'(flit.htid) != htid || longint'(stash_beats[index].cycle) < admitted ||
        longint'(stash_beats[index].cycle) > comp_at) begin
      continue;
    end
    beats++;
    halves[flit.beat] = 1'b1;
    sent[flit.beat*BEAT_W+:BEAT_W] = flit.data;
    if (flit.txn != answer.txn || flit.state != ST_M) begin
      test_error($sformatf("%s: stash beat %0d txn %0d state %0d, expected txn %0d in M", what, flit.beat, flit.txn,
                           flit.state, answer.txn));
    end
    if (flit.err != (int'(flit.beat) == int'(beat))) begin
      test_error($sformatf("%s: stash beat %0d has err %0d, the damaged beat is %0d", what, flit.beat, flit.err, beat));
    end
    if (int'(flit.beat) != int'(beat) && flit.data != expected[flit.beat*BEAT_W+:BEAT_W]) begin
      test_error($sformatf("%s: clean stash beat %0d data %h, expected %h", what, flit.beat, flit.data,
                           expected[flit.beat*BEAT_W+:BEAT_W]));
    end
  end
  if (beats != 2 || halves != 2'b11) begin
    test_error($sformatf("%s: %0d stash beats (halves %b), expected each half once", what, beats, halves));
  end
  ack_at = stash_answer_cycle(CLOSE_TARGET, htid, RSPI_COMP_ACK, RSPI_COMP_ACK, answer_at + 1, ack);
  if (ack_at < 0 || ack_at > comp_at) begin
    test_error($sformatf("%s: completion at %0d without ca%0d's acknowledgment (at %0d)", what, comp_at, CLOSE_TARGET,
                         ack_at));
  end

  // Memory keeps its old line
  if (stash_memory_count(stash_writes, line, order_at, cycle) != 0) begin
    test_error($sformatf("%s: taken line %h was written to memory", what, line));
  end
  if (u_mem.read_line(line) != memory_before) test_error($sformatf("%s: memory of taken line %h changed", what, line));

  // Counts, log and interrupt
  stash_expect_counts(what, 1, 0, 0, 0);
  expect_error_log(what, ERR_CODE_DBUF_DBE, -1, -1, -1, 1'b0, '0);
  expect_log_source(what, '{ERR_SOURCE_DBUF});
  expect_count_growth(ERR_CLASS_DBUF_DOUBLE, 1, 1, what);
  expect_irq(what, IRQ_DBUF_DBE_BIT, 1'b1);

  // The target holds the line as sent in M
  if (close_error_beats() != beats_before + 1 || close_error_installs() != installs_before + 1) begin
    test_error($sformatf("%s: ca%0d saw %0d flagged beats and %0d flagged installs, expected one each", what, CLOSE_TARGET,
                         close_error_beats() - beats_before, close_error_installs() - installs_before));
  end
  expect_state(CLOSE_TARGET, line, 3'd3);
  ca_read(CLOSE_TARGET, addr_of(line, 0), data);
  if (data != sent) test_error($sformatf("%s: ca%0d holds %h, the beats carried %h", what, CLOSE_TARGET, data, sent));

  // Another CA reads the target's line, and the write-back brings it to memory
  ca_read(reader, addr_of(line, 0), data);
  if (data != sent) test_error($sformatf("%s: ca%0d read %h, the target holds %h", what, reader, data, sent));
  drop_list.push_back(line);
  drop_lines();
  repeat (200) @(posedge clk);
  if (u_mem.read_line(line) != sent) begin
    test_error($sformatf("%s: memory %h after the write-back, the target held %h", what, u_mem.read_line(line), sent));
  end
  clear_error_state();
  $display("INFO %s: line %h htid %0d, order ack %0d, offer %0d, damaged at %0d, take %0d, completion %0d", what, line,
           htid, order_at, offer_at, flip_at, answer_at, comp_at);
endtask

task automatic test_stash_beat_err();
  review_settle();
  stash_enable(4'b0001);
  close_beat_round("stash_beat_err full write, beat 0", NUM_CA, line_in_set(CLOSE_BEAT_SET, 0), 1'b0,
                   64'h5b00_0000_0000_0000, 0, 1, 6);
  close_beat_round("stash_beat_err partial write, beat 1", NUM_CA + 1, line_in_set(CLOSE_BEAT_SET + 1, 0), 1'b1,
                   64'h5b00_0000_0000_0100, 1, 2, 7);
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_beat_err");
endtask

// ---------------------------------------------------------------------------
// Memory fill with an error response under a stashing partial write

// One stashing partial write of a line that no CA holds, whose memory read answers resp
// Expected for an error response (Stashing writes, the checks of a stash: the merged line is flagged by
// a memory read error; Errors, code 7; Agent rules, a partial write that completes as after a failed
// memory read gets RSPO_WRITE_COMP with err): no SNP_STASH, STASH_DROPPED counts it, the line is written
// to memory once with the agent's bytes, and one code 7 event is logged with the line.
task automatic close_fill_round(input string what, input int writer, input logic [LINE_W-1:0] line,
                                input logic [1:0] resp, input logic [63:0] value, input int reader);
  logic [LINE_BITS-1:0] expected;
  logic [LINE_BITS-1:0] memory_before;
  logic [LINE_BITS-1:0] data;
  int unsigned io_before;
  int reads;
  logic flagged;
  flagged = resp != 2'b00;
  stash_policy(CLOSE_TARGET, STASH_FORCE_TAKE);
  expected = stash_after_write(line, value, STASH_WORD3_MASK);
  memory_before = u_mem.read_line(line);
  clear_error_state();
  snapshot_err_counts();
  stash_snapshot_counts();
  stash_clear_logs();
  io_before = io_errors(writer);
  if (flagged) begin
    u_mem.set_read_error(line, resp);
    u_ref.ref_expect_buffer_error(line);
  end

  // Send the write and let its memory write end
  stash_io_write(writer, line, value, STASH_WORD3_MASK, 13, 1'b1, CLOSE_TARGET);
  repeat (50) @(posedge clk);
  u_mem.clear_read_error(line);
  reads = stash_memory_count(stash_reads, line, 0, cycle);
  if (reads == 0) test_error($sformatf("%s: the partial write of line %h read no memory", what, line));
  stash_check_outcome(what, writer, line, CLOSE_TARGET, flagged ? OUTCOME_DROP : OUTCOME_TAKE, expected, memory_before,
                      flagged);

  // A clean fill is taken; a flagged one is dropped, logged and written to memory with the agent's bytes
  if (!flagged) begin
    stash_expect_counts(what, 1, 0, 0, 0);
    stash_expect_line(what, CLOSE_TARGET, line, 3'd3, expected);
  end else begin
    stash_expect_counts(what, 0, 0, 1, 0);
    excuse_io_fault(writer, io_before, what);
    expect_state(CLOSE_TARGET, line, 3'd0);
    data = u_mem.read_line(line);
    if (data[3*64+:64] != value + 64'd3) begin
      test_error($sformatf("%s: memory word 3 reads %h, expected the written %h", what, data[3*64+:64],
                           value + 64'd3));
    end
    expect_error_log(what, ERR_CODE_AXI_READ, -1, -1, -1, 1'b1, line);
    expect_log_source(what, '{ERR_SOURCE_MEMORY});
    expect_count_growth(ERR_CLASS_AXI, reads, reads, what);
    expect_irq(what, IRQ_AXI_ERR_BIT, 1'b1);

    // The bytes the agent did not write are not defined, so the scoreboard takes memory's line
    shn_sb_pkg::sb_set_line(line, u_mem.read_line(line));
  end

  // A later reader finds the line as the outcome left it
  ca_read(reader, addr_of(line, 0), data);
  if (data[3*64+:64] != value + 64'd3) begin
    test_error($sformatf("%s: ca%0d read word 3 as %h, expected %h", what, reader, data[3*64+:64], value + 64'd3));
  end
  drop_list.push_back(line);
  drop_lines();
  clear_error_state();
endtask

task automatic test_stash_fill_err();
  review_settle();
  stash_enable(4'b0001);
  close_fill_round("stash_fill_err SLVERR", NUM_CA, line_in_set(CLOSE_FILL_SET, 0), CLOSE_SLVERR,
                   64'h5f00_0000_0000_0000, 6);
  close_fill_round("stash_fill_err DECERR", NUM_CA + 2, line_in_set(CLOSE_FILL_SET + 1, 0), CLOSE_DECERR,
                   64'h5f00_0000_0000_0100, 7);
  close_fill_round("stash_fill_err clean fill", NUM_CA, line_in_set(CLOSE_FILL_SET + 2, 0), 2'b00,
                   64'h5f00_0000_0000_0200, 6);
  review_finish(20000);
  stash_check_counts();
  check_occupancy("stash_fill_err");
endtask

// ---------------------------------------------------------------------------
// Entry points with their cycle limits

task automatic run_stash_close_test(input string name);
  case (name)
    "stash_beat_err": begin
      watchdog_cycles = 60000;
      fork
        test_stash_beat_err();
      join
    end
    "stash_fill_err": begin
      watchdog_cycles = 60000;
      fork
        test_stash_fill_err();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
