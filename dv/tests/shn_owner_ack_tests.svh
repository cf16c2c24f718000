// Owner acknowledgments without data

localparam int unsigned OWNER_ACK_WAIT = 4000;

// Turn the next tracker SNP_INV_HOME of a line to one CA into SNP_INV
// The CA model then answers RSPI_SNP_ACK from M and drops its copy, which is the
// answer the Snoop answers of a CA section forbids to an owner.
task automatic turn_owner_snoop(input int owner, input logic [LINE_W-1:0] line, output int htid);
  int unsigned waited;
  htid = -1;
  waited = 0;
  while (htid < 0 && waited < OWNER_ACK_WAIT) begin
    @(negedge clk);
    waited++;
    foreach (u_fabric.snp_queue[owner][index]) begin
      if (u_fabric.snp_queue[owner][index].flit.opcode == SNP_INV_HOME &&
          u_fabric.snp_queue[owner][index].flit.line == line &&
          u_fabric.snp_queue[owner][index].flit.htid < HTID_W'(NUM_TRK)) begin
        u_fabric.snp_queue[owner][index].flit.opcode = SNP_INV;
        htid = int'(u_fabric.snp_queue[owner][index].flit.htid);
        $display("INFO SNP_INV_HOME htid %0d to ca%0d turned into SNP_INV at cycle %0d", htid, owner, cycle);
        break;
      end
    end
  end
  if (htid < 0) test_error($sformatf("no tracker SNP_INV_HOME of line %h reached ca%0d", line, owner));
endtask

// Check the log, count and interrupt of one acknowledgment from the owner
task automatic expect_owner_ack_logged(input string what, input int owner);
  repeat (60) @(posedge clk);
  expect_error_log(what, ERR_CODE_BAD_RESPONSE, owner, -1, -1, 1'b0, '0);
  expect_count_growth(ERR_CLASS_PROTOCOL, 1, 1, what);
  expect_irq(what, IRQ_PROTOCOL_BIT, 1'b1);
endtask

// Make a CA the owner of a line in M, then arm the error state
task automatic owner_ack_setup(input int owner, input logic [LINE_W-1:0] line, input logic [63:0] value);
  ca_write(owner, addr_of(line, 1), value);
  expect_state(owner, line, 3'd3);
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();
endtask

// Partial write whose owner acknowledges SNP_INV_HOME
task automatic owner_ack_partial(input int owner, input logic [LINE_W-1:0] line);
  logic ok;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] memory_line;
  int unsigned io_before;
  int flagged;
  int htid;
  $display("INFO partial write: ca%0d owns line %h in M", owner, line);
  owner_ack_setup(owner, line, 64'h0a11_0000_0000_0001);
  io_before = io_errors(NUM_CA);
  u_ref.ref_expect_buffer_error(line);

  // Send the write and turn the owner's snoop
  fork
    agent_run(NUM_CA, CMD_IO_WRITE_PARTIAL, addr_of(line, 0), 64'h0000_0000_0000_7700,
              64'h0000_0000_0000_ff00, 8'd1, ok, data);
    turn_owner_snoop(owner, line, htid);
  join
  $display("INFO partial write: completed at cycle %0d", cycle);

  // Completion flagged with err
  flagged = 0;
  foreach (err_responses[index]) begin
    if (err_responses[index].flit.opcode == RSPO_WRITE_COMP && err_responses[index].flit.dst == NUM_CA) begin
      if (err_responses[index].flit.err) flagged++;
      else test_error("partial write: RSPO_WRITE_COMP without err after the owner's acknowledgment");
    end
  end
  if (flagged != 1) test_error($sformatf("partial write: %0d flagged RSPO_WRITE_COMP, expected one", flagged));
  else excuse_io_fault(NUM_CA, io_before, "partial write");

  // Agent's bytes in memory, the rest undefined
  // The I/O model sends word n of a line as the command data plus n, and the mask enables word 1.
  repeat (200) @(posedge clk);
  memory_line = u_mem.read_line(line);
  if (memory_line[127:64] != 64'h0000_0000_0000_7701) begin
    test_error($sformatf("partial write: memory word 1 reads %h, expected the written 7701", memory_line[127:64]));
  end
  shn_sb_pkg::sb_set_line(line, memory_line);
  expect_state(owner, line, 3'd0);
  expect_owner_ack_logged("partial write", owner);
endtask

// Atomic whose owner acknowledges SNP_INV_HOME
task automatic owner_ack_atomic(input int owner, input logic [LINE_W-1:0] line);
  logic ok;
  logic [LINE_BITS-1:0] data;
  int unsigned io_before;
  int htid;
  $display("INFO atomic: ca%0d owns line %h in M", owner, line);
  owner_ack_setup(owner, line, 64'h0a11_0000_0000_0002);
  io_before = io_errors(NUM_CA + 1);

  // Send the atomic and turn the owner's snoop
  fork
    agent_run(NUM_CA + 1, CMD_ATOMIC, addr_of(line, 2), 64'd5, '0, 8'(AMO_ADD), ok, data);
    turn_owner_snoop(owner, line, htid);
  join
  $display("INFO atomic: completed at cycle %0d", cycle);

  // Old value flagged with err
  if (ok) test_error("atomic: the old value came back without err after the owner's acknowledgment");
  if (io_errors(NUM_CA + 1) != io_before) test_error("atomic: the agent flagged a fault");

  // Undefined line taken from memory
  repeat (200) @(posedge clk);
  shn_sb_pkg::sb_set_line(line, u_mem.read_line(line));
  expect_state(owner, line, 3'd0);
  expect_owner_ack_logged("atomic", owner);
endtask

task automatic test_err_owner_ack();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  review_settle();

  // Partial write, then a read of the line
  line = line_in_set(1700, 0);
  owner_ack_partial(3, line);
  ca_read(6, addr_of(line, 0), data);

  // Atomic, then a read of the line
  line = line_in_set(1701, 0);
  owner_ack_atomic(5, line);
  ca_read(7, addr_of(line, 0), data);

  review_finish(20000);
  check_occupancy("err_owner_ack");
endtask

// Leave a known line in the lowest free tracker's data-buffer slot
// With every tracker idle, the next request takes the same tracker and so finds this line
// in its slot.
localparam logic [63:0] OWNER_ACK_STAIN = 64'h5a5a_c3c3_0000_0100;

task automatic owner_ack_stain(input int agent, input logic [LINE_W-1:0] line);
  io_write(agent, addr_of(line, 0), OWNER_ACK_STAIN, '1, 0, 1'b0);
  repeat (300) @(posedge clk);
  $display("INFO stain line %h written by agent %0d at cycle %0d", line, agent, cycle);
endtask

// Partial write whose owner acknowledges, behind a stained slot
task automatic owner_ack_slot_partial(input int owner, input logic [LINE_W-1:0] line,
                                      input logic [LINE_W-1:0] stain_line);
  logic ok;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] memory_line;
  int unsigned io_before;
  int htid;
  $display("INFO slot partial write: ca%0d owns line %h in M", owner, line);
  owner_ack_setup(owner, line, 64'h0a11_0000_0000_0003);
  owner_ack_stain(NUM_CA, stain_line);
  io_before = io_errors(NUM_CA);
  u_ref.ref_expect_buffer_error(line);

  // Send the write and turn the owner's snoop
  fork
    agent_run(NUM_CA, CMD_IO_WRITE_PARTIAL, addr_of(line, 0), 64'h0000_0000_0000_7700,
              64'h0000_0000_0000_ff00, 8'd1, ok, data);
    turn_owner_snoop(owner, line, htid);
  join
  $display("INFO slot partial write: htid %0d completed at cycle %0d", htid, cycle);
  excuse_io_fault(NUM_CA, io_before, "slot partial write");

  // Agent's bytes in memory, every other byte zero
  repeat (200) @(posedge clk);
  memory_line = u_mem.read_line(line);
  for (int word = 0; word < 8; word++) begin
    if (word == 1) begin
      if (memory_line[word*64+:64] != 64'h0000_0000_0000_7701) begin
        test_error($sformatf("slot partial write: memory word 1 reads %h, expected the written 7701",
                             memory_line[word*64+:64]));
      end
    end else if (memory_line[word*64+:64] != '0) begin
      test_error($sformatf("slot partial write: memory word %0d reads %h, expected zero for a byte not sent",
                           word, memory_line[word*64+:64]));
    end
  end
  shn_sb_pkg::sb_set_line(line, memory_line);
  expect_state(owner, line, 3'd0);
  expect_owner_ack_logged("slot partial write", owner);
endtask

// Atomic whose owner acknowledges, behind a stained slot
task automatic owner_ack_slot_atomic(input int owner, input logic [LINE_W-1:0] line,
                                     input logic [LINE_W-1:0] stain_line);
  logic ok;
  logic [LINE_BITS-1:0] data;
  int unsigned io_before;
  int htid;
  $display("INFO slot atomic: ca%0d owns line %h in M", owner, line);
  owner_ack_setup(owner, line, 64'h0a11_0000_0000_0004);
  owner_ack_stain(NUM_CA + 1, stain_line);
  io_before = io_errors(NUM_CA + 1);

  // Send the atomic and turn the owner's snoop
  fork
    agent_run(NUM_CA + 1, CMD_ATOMIC, addr_of(line, 2), 64'd5, '0, 8'(AMO_ADD), ok, data);
    turn_owner_snoop(owner, line, htid);
  join
  $display("INFO slot atomic: htid %0d completed at cycle %0d", htid, cycle);

  // Flagged beat of zeros
  if (ok) test_error("slot atomic: the old value came back without err after the owner's acknowledgment");
  if (io_errors(NUM_CA + 1) != io_before) test_error("slot atomic: the agent flagged a fault");
  if (data[BEAT_W-1:0] != '0) begin
    test_error($sformatf("slot atomic: the flagged beat carries %h, expected zero", data[BEAT_W-1:0]));
  end

  repeat (200) @(posedge clk);
  shn_sb_pkg::sb_set_line(line, u_mem.read_line(line));
  expect_state(owner, line, 3'd0);
  expect_owner_ack_logged("slot atomic", owner);
endtask

task automatic test_err_owner_ack_slot();
  review_settle();
  owner_ack_slot_partial(3, line_in_set(1704, 0), line_in_set(1705, 0));
  owner_ack_slot_atomic(5, line_in_set(1706, 0), line_in_set(1707, 0));
  review_finish(20000);
  check_occupancy("err_owner_ack_slot");
endtask
