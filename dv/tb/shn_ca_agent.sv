// Caching agent model

module shn_ca_agent
  import shn_pkg::*;
  import shn_ca_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned SLOTS   = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic [AGENT_W-1:0] agent_id,

    // Depth and class set by the test
    input int unsigned       entry_limit,
    input int unsigned       slot_limit,
    input logic        [1:0] class_select,

    // Stash policy and answer delays set by the test
    input int unsigned stash_take_percent,
    input int          stash_mode,
    input int unsigned snoop_answer_delay,
    input int unsigned stash_answer_delay,
    input int unsigned stash_txn_low,

    // Wrong stash answers forced by the test, and the cycles to the second message of one
    input int          stash_fault,
    input int unsigned stash_fault_delay,

    // Commands from the test
    input  logic                    cmd_valid,
    input  logic [             3:0] cmd_op,
    input  logic [        PA_W-1:0] cmd_addr,
    input  logic [            63:0] cmd_data,
    input  logic [            31:0] cmd_tag,
    output logic                    done_valid,
    output logic [            31:0] done_tag,
    output logic                    done_ok,
    output logic [LINE_BYTES*8-1:0] done_data,

    // Agent to fabric
    output logic          req_valid,
    output req_flit_t     req_flit,
    output logic          rsp_valid,
    output rsp_in_flit_t  rsp_flit,
    output logic          dat_valid,
    output dat_in_flit_t  dat_flit,
    output logic          fwd_valid,
    output dat_out_flit_t fwd_flit,

    // Fabric to agent
    input logic          snp_in_valid,
    input snp_flit_t     snp_in_flit,
    input logic          rsp_in_valid,
    input rsp_out_flit_t rsp_in_flit,
    input logic          dat_in_valid,
    input logic          dat_in_forwarded,
    input dat_out_flit_t dat_in_flit,

    // Request held back for the first cycle after reset
    output logic      post_reset_valid,
    output req_flit_t post_reset_flit,

    // Copies for the checker: cache entries, then eviction buffers
    output logic [ENTRIES+SLOTS-1:0]             copy_valid,
    output logic [ENTRIES+SLOTS-1:0][LINE_W-1:0] copy_line,
    output logic [ENTRIES+SLOTS-1:0][       2:0] copy_state,
    output logic [ENTRIES+SLOTS-1:0]             copy_stashed,

    // Stashes taken and waiting for their beats
    output logic [STASH_SLOTS-1:0]             stash_busy,
    output logic [STASH_SLOTS-1:0][LINE_W-1:0] stash_busy_line,
    output logic [31:0]                        stash_takes,
    output logic [31:0]                        stash_declines,
    output logic [31:0]                        stash_installs,
    output logic [31:0]                        stash_cancels,

    // Outstanding requests for the checker
    output logic [SLOTS-1:0]       slot_busy,
    output logic [SLOTS-1:0][31:0] slot_sequence,

    output logic [31:0] error_count,
    output logic [31:0] load_count,
    output logic [31:0] store_count
);

  typedef struct packed {
    logic [3:0]      op;
    logic [PA_W-1:0] addr;
    logic [63:0]     data;
    logic [31:0]     tag;
  } command_t;

  typedef struct packed {
    logic [31:0]          tag;
    logic                 ok;
    logic [LINE_BITS-1:0] data;
  } result_t;

  // Cache and request state, one object per agent
  shn_ca_cache #(
      .ENTRIES(ENTRIES),
      .SLOTS  (SLOTS)
  ) model = new();

  // Responses held back by the test, as if still in the fabric
  logic                          hold_responses;
  rsp_out_flit_t                 held_responses     [$];
  int unsigned                   upgrades_with_data;
  int unsigned                   uncached_fills;
  int unsigned                   stores_not_done;

  // Commands waiting to start and results waiting to return
  command_t                      command_queue      [$];
  result_t                       result_queue       [$];

  // Copy the inputs the model reads
  function automatic void sync_inputs();
    model.ID = int'(agent_id);
    model.rst_n = rst_n;
    model.entry_limit = entry_limit;
    model.note_limit();
    model.slot_limit = slot_limit;
    model.class_select = class_select;
    model.stash_take_percent = stash_take_percent;
    model.stash_mode = stash_mode;
    model.snoop_answer_delay = snoop_answer_delay;
    model.stash_answer_delay = stash_answer_delay;
    model.stash_txn_low = stash_txn_low;
    model.stash_fault = stash_fault;
    model.stash_fault_delay = stash_fault_delay;
  endfunction

  // Export copies and counts after every change of the model
  function automatic void export_state();
    model.export_copies(copy_valid, copy_line, copy_state, copy_stashed, slot_busy, slot_sequence, stash_busy,
                        stash_busy_line);
    stash_takes = model.stash_takes;
    stash_declines = model.stash_declines;
    stash_installs = model.stash_installs;
    stash_cancels = model.stash_cancels;
    error_count = model.errors;
    load_count = model.loads;
    store_count = model.stores;
    post_reset_valid = model.armed_valid;
    post_reset_flit = model.armed_flit;
    held_responses = model.held_responses;
    upgrades_with_data = model.upgrades_with_data;
    uncached_fills = model.uncached_fills;
    stores_not_done = model.stores_not_done;
  endfunction

  initial begin
    hold_responses = 1'b0;
    export_state();
  end

  // Message handler
  always @(posedge clk) begin
    req_valid  <= 1'b0;
    rsp_valid  <= 1'b0;
    dat_valid  <= 1'b0;
    fwd_valid  <= 1'b0;
    done_valid <= 1'b0;
    if (cmd_valid)
      command_queue.push_back('{op: cmd_op, addr: cmd_addr, data: cmd_data, tag: cmd_tag});
    if (result_queue.size() != 0) begin
      result_t result;
      result = result_queue.pop_front();
      done_valid <= 1'b1;
      done_tag <= result.tag;
      done_ok <= result.ok;
      done_data <= result.data;
    end
    sync_inputs();
    if (!rst_n) begin
      model.clear_state();
    end else begin
      model.armed_valid = 1'b0;
      model.armed_slot  = -1;
      model.now++;
      if (snp_in_valid) model.handle_snoop(snp_in_flit);
      model.release_late();

      // Keep held responses in arrival order, releasing one per cycle
      if (!hold_responses && model.held_responses.size() != 0)
        model.handle_response(model.held_responses.pop_front());
      if (rsp_in_valid) begin
        if (hold_responses || model.held_responses.size() != 0) model.hold_response(rsp_in_flit);
        else model.handle_response(rsp_in_flit);
      end
      if (dat_in_valid) model.handle_data(dat_in_flit, dat_in_forwarded);

      // Drain one flit per channel
      if (model.req_queue.size() != 0) begin
        req_valid <= 1'b1;
        req_flit  <= model.req_queue.pop_front();
      end
      if (model.rsp_queue.size() != 0) begin
        rsp_valid <= 1'b1;
        rsp_flit  <= model.rsp_queue.pop_front();
      end
      if (model.dat_queue.size() != 0) begin
        dat_valid <= 1'b1;
        dat_flit  <= model.dat_queue.pop_front();
      end
      if (model.fwd_queue.size() != 0) begin
        fwd_valid <= 1'b1;
        fwd_flit  <= model.fwd_queue.pop_front();
      end
    end
    export_state();
  end

  // Send a response that no snoop asked for
  function automatic void send_stray_response(input rsp_in_op_e op, input logic [HTID_W-1:0] htid,
                                              input logic [TXN_W-1:0] txn);
    model.send_stray_response(op, htid, txn);
  endfunction

  // Wait for a slot to finish; returns 0 when reset aborted it
  task automatic wait_slot(input int slot, output logic ok);
    logic finished_ok;
    forever begin
      @(posedge clk);
      if (model.slot_finished(slot, finished_ok)) begin
        export_state();
        ok = finished_ok;
        return;
      end
    end
  endtask

  // Free finished eviction slots that nobody waits for
  always @(posedge clk) begin
    if (rst_n) begin
      model.free_finished_evictions();
      export_state();
    end
  end

  // Load, store or evict one line
  task automatic access (input command_t command, output logic ok,
                         output logic [LINE_BITS-1:0] data);
    int entry;
    int slot;
    step_e step;
    logic step_ok;
    logic [LINE_BITS-1:0] step_data;
    ok   = 1'b0;
    data = '0;
    step = STEP_RETRY;

    // Try once a cycle until a request is sent or the command ends
    while (step == STEP_RETRY) begin
      @(posedge clk);
      if (!rst_n && command.op != CMD_READ_AFTER_RESET) return;
      sync_inputs();
      if (command.op == CMD_READ_AFTER_RESET) begin
        entry = 0;
        slot  = model.arm_read(command.addr[PA_W-1:LINE_OFFSET_W]);
        step  = STEP_WAIT_FILL;
      end else begin
        step = model.try_access(command.op, command.addr, command.data, slot, entry, step_ok,
                                step_data);
      end
      export_state();
    end
    if (step == STEP_DONE) begin
      ok   = step_ok;
      data = step_data;
      return;
    end

    // Wait for the request
    wait_slot(slot, ok);
    if (ok && step == STEP_WAIT_FILL) data = model.entry_data[entry];
  endtask

  task automatic run_command(input command_t command);
    logic ok;
    logic [LINE_BITS-1:0] data;
    access (command, ok, data);
    result_queue.push_back('{tag: command.tag, ok: ok, data: data});
  endtask

  // Start every command as it arrives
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
