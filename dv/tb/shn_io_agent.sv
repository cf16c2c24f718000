// I/O agent model

module shn_io_agent
  import shn_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    parameter int unsigned PLACE_LIMIT = 2000
) (
    input logic               clk,
    input logic               rst_n,
    input logic [AGENT_W-1:0] agent_id,
    input int unsigned        slot_limit,

    // Commands from the test
    input  logic                    cmd_valid,
    input  logic [             3:0] cmd_op,
    input  logic [        PA_W-1:0] cmd_addr,
    input  logic [            63:0] cmd_data,
    input  logic [            63:0] cmd_aux,
    input  logic [             7:0] cmd_param,
    input  logic [             5:0] cmd_stash,
    input  logic [            31:0] cmd_tag,
    output logic                    done_valid,
    output logic [            31:0] done_tag,
    output logic                    done_ok,
    output logic [LINE_BYTES*8-1:0] done_data,

    // Agent to fabric
    output logic         req_valid,
    output req_flit_t    req_flit,
    output logic         rsp_valid,
    output rsp_in_flit_t rsp_flit,
    output logic         dat_valid,
    output dat_in_flit_t dat_flit,

    // Fabric to agent
    input logic          rsp_in_valid,
    input rsp_out_flit_t rsp_in_flit,
    input logic          dat_in_valid,
    input logic          dat_in_forwarded,
    input dat_out_flit_t dat_in_flit,

    // Request held back for the first cycle after reset
    output logic      post_reset_valid,
    output req_flit_t post_reset_flit,

    // Outstanding requests for the checker
    output logic [SLOTS-1:0]       slot_busy,
    output logic [SLOTS-1:0][31:0] slot_sequence,

    output logic [31:0] error_count
);

  localparam int unsigned LINE_BITS = LINE_BYTES * 8;

  // Commands
  localparam logic [3:0] CMD_IO_READ = 4'd5;
  localparam logic [3:0] CMD_IO_WRITE_FULL = 4'd6;
  localparam logic [3:0] CMD_IO_WRITE_PARTIAL = 4'd7;
  localparam logic [3:0] CMD_ATOMIC = 4'd8;
  localparam logic [3:0] CMD_IO_READ_AFTER_RESET = 4'd9;

  typedef struct packed {
    logic [3:0]      op;
    logic [PA_W-1:0] addr;
    logic [63:0]     data;
    logic [63:0]     aux;
    logic [7:0]      param;
    logic [5:0]      stash;
    logic [31:0]     tag;
  } command_t;

  typedef struct packed {
    logic [31:0]          tag;
    logic                 ok;
    logic [LINE_BITS-1:0] data;
  } result_t;

  // Outstanding requests, indexed by txn
  logic                          slot_valid      [      SLOTS];
  req_flit_t                     slot_request    [      SLOTS];
  logic                          slot_retried    [      SLOTS];
  int unsigned                   slot_retry_order[      SLOTS];
  logic         [           1:0] slot_beats      [      SLOTS];
  logic         [ LINE_BITS-1:0] slot_data       [      SLOTS];
  logic         [ LINE_BITS-1:0] slot_write_data [      SLOTS];
  logic         [LINE_BYTES-1:0] slot_write_mask [      SLOTS];
  logic                          slot_granted    [      SLOTS];
  logic                          slot_ordered    [      SLOTS];
  logic                          slot_completed  [      SLOTS];
  logic                          slot_done       [      SLOTS];
  logic                          slot_aborted    [      SLOTS];
  logic                          slot_error      [      SLOTS];
  int unsigned                   slot_stamp      [      SLOTS];
  int unsigned                   sequence_counter[      SLOTS];

  // Stream order: a write waits for the order ack of the one before
  logic                          stream_busy     [NUM_STREAMS];

  req_flit_t                     req_queue       [          $];
  rsp_in_flit_t                  rsp_queue       [          $];
  dat_in_flit_t                  dat_queue       [          $];
  command_t                      command_queue   [          $];
  result_t                       result_queue    [          $];

  int unsigned                   ID;
  int unsigned                   errors;
  int unsigned                   retry_counter;

  // Credit grants that overtook their retry in the fabric, by class
  int unsigned                   held_grants     [NUM_QOS];
  logic                          armed_valid;
  req_flit_t                     armed_flit;

  assign ID = int'(agent_id);
  assign error_count = errors;
  assign post_reset_valid = armed_valid;
  assign post_reset_flit = armed_flit;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_busy[slot] = slot_valid[slot];
      slot_sequence[slot] = sequence_counter[slot];
    end
  end

  function automatic void fail(input string message);
    errors++;
    $display("ERROR %0t io%0d: %s", $time, ID, message);
  endfunction

  function automatic int free_slot();
    for (int slot = 0; slot < SLOTS && slot < slot_limit; slot++) begin
      if (!slot_valid[slot]) return slot;
    end
    return -1;
  endfunction

  function automatic int open_slot(input req_flit_t flit);
    int slot;
    slot = free_slot();
    slot_valid[slot] = 1'b1;
    slot_request[slot] = flit;
    slot_request[slot].txn = TXN_W'(slot);
    slot_retried[slot] = 1'b0;
    slot_retry_order[slot] = retry_counter++;
    slot_beats[slot] = 2'b00;
    slot_data[slot] = '0;
    slot_granted[slot] = 1'b0;
    slot_ordered[slot] = 1'b0;
    slot_completed[slot] = 1'b0;
    slot_done[slot] = 1'b0;
    slot_aborted[slot] = 1'b0;
    slot_error[slot] = 1'b0;
    sequence_counter[slot]++;
    return slot;
  endfunction

  function automatic void send_response(input rsp_in_op_e op, input logic [HTID_W-1:0] htid);
    rsp_in_flit_t flit;
    flit = '0;
    flit.opcode = op;
    flit.src = AGENT_W'(ID);
    flit.htid = htid;
    rsp_queue.push_back(flit);
  endfunction

  // Send write or operand beats after the data-buffer grant
  function automatic void send_write_data(input int slot, input logic [HTID_W-1:0] htid);
    dat_in_flit_t flit;
    logic first;
    logic [PA_W-1:0] addr;
    addr  = slot_request[slot].addr;
    first = 1'($urandom_range(1, 0));
    for (int index = 0; index < 2; index++) begin
      flit = '0;
      flit.src = AGENT_W'(ID);
      flit.htid = htid;
      flit.beat = first ^ 1'(index);
      flit.kind = DATI_WRITE;
      flit.be = flit.beat ? slot_write_mask[slot][63:32] : slot_write_mask[slot][31:0];
      flit.data = flit.beat ? slot_write_data[slot][LINE_BITS-1:BEAT_W] :
          slot_write_data[slot][BEAT_W-1:0];

      // Atomics send one beat only
      if (slot_request[slot].opcode != REQ_ATOMIC || flit.beat == addr[5])
        dat_queue.push_back(flit);
    end
  endfunction

  function automatic void handle_data(input dat_out_flit_t flit, input logic forwarded);
    int slot;
    slot = int'(flit.txn);
    if (flit.dst != AGENT_W'(ID)) fail($sformatf("data for agent %0d delivered here", flit.dst));
    if (slot >= SLOTS || !slot_valid[slot] || slot_done[slot] ||
        !(slot_request[slot].opcode inside {REQ_RD_ONCE, REQ_ATOMIC})) begin
      fail($sformatf("unexpected beat txn %0d", flit.txn));
      return;
    end
    if (flit.state != ST_I) fail($sformatf("I/O data with state %0d", flit.state));
    if (flit.err) slot_error[slot] = 1'b1;
    if (slot_beats[slot][flit.beat]) fail("beat received twice");
    slot_beats[slot][flit.beat] = 1'b1;
    if (flit.beat) slot_data[slot][LINE_BITS-1:BEAT_W] = flit.data;
    else slot_data[slot][BEAT_W-1:0] = flit.data;

    // Read once: check the snapshot and acknowledge
    if (slot_request[slot].opcode == REQ_RD_ONCE && slot_beats[slot] == 2'b11) begin
      if (slot_error[slot]) fail("read once data error");
      else
        shn_sb_pkg::sb_check_read_since(slot_request[slot].addr[PA_W-1:LINE_OFFSET_W],
                                        slot_data[slot], int'(ID), slot_stamp[slot]);
      send_response(RSPI_COMP_ACK, flit.htid);
      slot_done[slot] = 1'b1;
    end

    // Atomic: the old value is the only answer
    if (slot_request[slot].opcode == REQ_ATOMIC) begin
      if (forwarded) fail("forwarded data for an atomic");
      if (flit.beat != slot_request[slot].addr[5]) fail("atomic result in the wrong beat");
      slot_done[slot] = 1'b1;
    end
  endfunction

  // Find the retried request of a class that was sent first, or -1
  function automatic int oldest_retried(input logic qos);
    int pick;
    pick = -1;
    for (int other = 0; other < SLOTS; other++) begin
      if (slot_valid[other] && slot_retried[other] && slot_request[other].qos == qos &&
          (pick < 0 || slot_retry_order[other] < slot_retry_order[pick])) begin
        pick = other;
      end
    end
    return pick;
  endfunction

  // Resend a retried request on a credit grant
  function automatic void resend(input int slot);
    req_flit_t flit;
    slot_retried[slot] = 1'b0;
    flit = slot_request[slot];
    flit.allow_retry = 1'b0;
    req_queue.push_back(flit);
  endfunction

  // Finish a write once both its order ack and its completion have arrived, in either order
  function automatic void finish_write(input int slot);
    if (slot_ordered[slot] && slot_completed[slot]) slot_done[slot] = 1'b1;
  endfunction

  function automatic void handle_response(input rsp_out_flit_t flit);
    int slot;
    int pick;
    if (flit.dst != AGENT_W'(ID))
      fail($sformatf("response for agent %0d delivered here", flit.dst));

    // A grant may overtake its retry in the fabric, so keep it for the next retry of its class
    if (flit.opcode == RSPO_CREDIT_GRANT) begin
      pick = oldest_retried(flit.qos);
      if (pick < 0) held_grants[flit.qos]++;
      else resend(pick);
      return;
    end
    slot = int'(flit.txn);
    if (slot >= SLOTS || !slot_valid[slot] || slot_done[slot] || slot_retried[slot]) begin
      fail($sformatf("unexpected %s for txn %0d", flit.opcode.name(), flit.txn));
      return;
    end
    case (flit.opcode)
      RSPO_RETRY: begin
        slot_retried[slot] = 1'b1;
        if (held_grants[flit.qos] != 0) begin
          held_grants[flit.qos]--;
          resend(oldest_retried(flit.qos));
        end
      end
      RSPO_DBUF_GRANT: begin
        if (!(slot_request[slot].opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL, REQ_ATOMIC}) ||
            slot_granted[slot]) begin
          fail("unexpected data-buffer grant");
        end else begin
          slot_granted[slot] = 1'b1;
          send_write_data(slot, flit.htid);
        end
      end

      // The order ack and the completion can arrive in either order, and the ack can arrive ahead of the grant
      RSPO_ORDER_ACK: begin
        if (!(slot_request[slot].opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL}) || slot_ordered[slot]) begin
          fail("unexpected order ack");
        end else begin
          slot_ordered[slot] = 1'b1;
          stream_busy[slot_request[slot].stream] = 1'b0;
          finish_write(slot);
        end
      end
      RSPO_WRITE_COMP: begin
        // The completion follows the memory write, which needs the beats sent after the grant
        if (!(slot_request[slot].opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL}) || slot_completed[slot] ||
            !slot_granted[slot]) begin
          fail("write completion out of order");
        end
        if (flit.err) fail("write completion with error");
        slot_completed[slot] = 1'b1;
        finish_write(slot);
      end
      default: fail($sformatf("unexpected %s", flit.opcode.name()));
    endcase
  endfunction

  task automatic clear_state();
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_valid[slot]) slot_aborted[slot] = 1'b1;
      slot_valid[slot] = 1'b0;
      slot_done[slot]  = 1'b0;
    end
    for (int stream = 0; stream < NUM_STREAMS; stream++) stream_busy[stream] = 1'b0;
    foreach (held_grants[qos]) held_grants[qos] = 0;
    req_queue.delete();
    rsp_queue.delete();
    dat_queue.delete();
  endtask

  initial begin
    errors = 0;
    retry_counter = 0;
    armed_valid = 1'b0;
    armed_flit = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      sequence_counter[slot] = 0;
      slot_aborted[slot] = 1'b0;
      slot_valid[slot] = 1'b0;
    end
    clear_state();
  end

  // Message handler
  always @(posedge clk) begin
    req_valid  <= 1'b0;
    rsp_valid  <= 1'b0;
    dat_valid  <= 1'b0;
    done_valid <= 1'b0;
    if (cmd_valid) begin
      command_queue.push_back('{op: cmd_op, addr: cmd_addr, data: cmd_data, aux: cmd_aux,
                              param: cmd_param, stash: cmd_stash, tag: cmd_tag});
    end
    if (!rst_n) begin
      // A request armed for the first cycle after reset survives the reset
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_valid[slot] && !(armed_valid && slot == int'(armed_flit.txn))) begin
          slot_aborted[slot] = 1'b1;
          slot_valid[slot]   = 1'b0;
        end
      end
      for (int stream = 0; stream < NUM_STREAMS; stream++) stream_busy[stream] = 1'b0;
      foreach (held_grants[qos]) held_grants[qos] = 0;
      req_queue.delete();
      rsp_queue.delete();
      dat_queue.delete();
    end else begin
      armed_valid = 1'b0;
      if (rsp_in_valid) handle_response(rsp_in_flit);
      if (dat_in_valid) handle_data(dat_in_flit, dat_in_forwarded);
      if (req_queue.size() != 0) begin
        req_valid <= 1'b1;
        req_flit  <= req_queue.pop_front();
      end
      if (rsp_queue.size() != 0) begin
        rsp_valid <= 1'b1;
        rsp_flit  <= rsp_queue.pop_front();
      end
      if (dat_queue.size() != 0) begin
        dat_valid <= 1'b1;
        dat_flit  <= dat_queue.pop_front();
      end
    end
    if (result_queue.size() != 0) begin
      result_t result;
      result = result_queue.pop_front();
      done_valid <= 1'b1;
      done_tag <= result.tag;
      done_ok <= result.ok;
      done_data <= result.data;
    end
  end

  // Build the request of a command
  function automatic req_flit_t build_request(input command_t command);
    req_flit_t flit;
    flit = '0;
    flit.src = AGENT_W'(ID);
    flit.qos = 1'(ID % 2);
    flit.allow_retry = 1'b1;
    case (command.op)
      CMD_IO_READ, CMD_IO_READ_AFTER_RESET: begin
        flit.opcode = REQ_RD_ONCE;
        flit.addr   = {command.addr[PA_W-1:LINE_OFFSET_W], 6'd0};
      end
      CMD_IO_WRITE_FULL: begin
        flit.opcode = REQ_WR_FULL;
        flit.addr   = {command.addr[PA_W-1:LINE_OFFSET_W], 6'd0};
        flit.stream = STREAM_W'(command.param);
      end
      CMD_IO_WRITE_PARTIAL: begin
        flit.opcode = REQ_WR_PARTIAL;
        flit.addr   = {command.addr[PA_W-1:LINE_OFFSET_W], 6'd0};
        flit.stream = STREAM_W'(command.param);
      end
      default: begin
        flit.opcode = REQ_ATOMIC;
        flit.addr = {command.addr[PA_W-1:3], 3'd0};
        flit.amo = amo_op_e'(command.param[2:0]);
      end
    endcase

    // Name a stash target, on any opcode when a test breaks the rule on purpose
    flit.stash = command.stash[5];
    flit.stash_target = command.stash[4:0];
    return flit;
  endfunction

  // Hand an atomic's old value to the scoreboard, which places it in the line's write order where that value is
  // current. The answers of two atomics of one line can reach their agents in either order, so an atomic answered
  // first may wait there for the one before it, whose answer must come within the 2,000-cycle bound on a request.
  task automatic place_atomic(input req_flit_t flit, input logic [LINE_BITS-1:0] data,
                              input logic [LINE_BITS-1:0] operands);
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] current;
    logic [63:0] swap;
    int unsigned offset;
    int unsigned id;
    line = flit.addr[PA_W-1:LINE_OFFSET_W];
    offset = int'(flit.addr[5:0]);
    swap = flit.amo == AMO_CAS ? operands[(offset+8)*8+:64] : '0;
    id = shn_sb_pkg::sb_atomic_result(line, offset, flit.amo, operands[offset*8+:64], swap, data[offset*8+:64],
                                      int'(ID));
    for (int unsigned waited = 0; shn_sb_pkg::sb_atomic_waiting(line, id); waited++) begin
      if (!rst_n) begin
        shn_sb_pkg::sb_atomic_drop(line, id);
        return;
      end
      if (waited >= PLACE_LIMIT) begin
        current = shn_sb_pkg::sb_expected(line);
        fail($sformatf(
             "atomic on line %h returned %h, held by no point of the line's order for %0d cycles (now %h)",
             line,
             data[offset*8+:64],
             PLACE_LIMIT,
             current[offset*8+:64]
             ));
        shn_sb_pkg::sb_atomic_drop(line, id);
        return;
      end
      @(posedge clk);
    end
  endtask

  // Run one command to its end
  task automatic run_command(input command_t command);
    req_flit_t flit;
    int slot;
    logic ok;
    logic [LINE_BITS-1:0] data;
    int offset;
    logic [LINE_BITS-1:0] operands;
    flit = build_request(command);
    ok   = 1'b0;
    data = '0;
    forever begin
      @(posedge clk);
      if (command.op != CMD_IO_READ_AFTER_RESET && !rst_n) continue;
      if (free_slot() < 0) continue;
      if (flit.opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL} && stream_busy[flit.stream]) continue;
      slot = open_slot(flit);
      flit.txn = TXN_W'(slot);
      slot_stamp[slot] = shn_sb_pkg::sb_stamp(flit.addr[PA_W-1:LINE_OFFSET_W]);

      // Line data: word n is the command data plus n
      for (int word = 0; word < 8; word++)
      slot_write_data[slot][word*64+:64] = command.data + 64'(word);
      slot_write_mask[slot] = '1;
      if (flit.opcode == REQ_WR_PARTIAL) slot_write_mask[slot] = command.aux;
      if (flit.opcode == REQ_ATOMIC) begin
        offset = int'(flit.addr[5:0]);
        slot_write_mask[slot] = '0;
        slot_write_data[slot] = '0;
        slot_write_data[slot][offset*8+:64] = command.data;
        slot_write_mask[slot][offset+:8] = 8'hff;
        if (flit.amo == AMO_CAS) begin
          slot_write_data[slot][(offset+8)*8+:64] = command.aux;
          slot_write_mask[slot][offset+8+:8] = 8'hff;
        end
      end
      if (flit.opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL}) stream_busy[flit.stream] = 1'b1;

      // Arm the request for the fabric's first post-reset cycle, or queue it
      if (command.op == CMD_IO_READ_AFTER_RESET) begin
        armed_flit  = flit;
        armed_valid = 1'b1;
      end else begin
        req_queue.push_back(flit);
      end
      break;
    end

    // Wait for the end
    forever begin
      @(posedge clk);
      if (slot_aborted[slot]) begin
        slot_aborted[slot] = 1'b0;
        break;
      end
      if (slot_done[slot]) begin
        ok = !slot_error[slot];
        data = slot_data[slot];
        operands = slot_write_data[slot];
        slot_valid[slot] = 1'b0;
        slot_done[slot] = 1'b0;
        break;
      end
    end
    if (ok && flit.opcode == REQ_ATOMIC) begin
      fork
        automatic req_flit_t placed_flit = flit;
        automatic logic [LINE_BITS-1:0] placed_data = data;
        automatic logic [LINE_BITS-1:0] placed_operands = operands;
        place_atomic(placed_flit, placed_data, placed_operands);
      join_none
    end
    result_queue.push_back('{tag: command.tag, ok: ok, data: data});
  endtask

  initial begin
    forever begin
      @(posedge clk);
      while (command_queue.size() != 0) begin
        automatic command_t command = command_queue.pop_front();
        fork
          run_command(command);
        join_none
      end
    end
  end

endmodule
