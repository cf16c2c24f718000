// Caching agent cache and request state

package shn_ca_pkg;
  import shn_pkg::*;

  localparam int unsigned LINE_BITS = LINE_BYTES * 8;

  // Cache states, O added to the granted states
  localparam logic [2:0] CS_I = 3'd0;
  localparam logic [2:0] CS_S = 3'd1;
  localparam logic [2:0] CS_E = 3'd2;
  localparam logic [2:0] CS_M = 3'd3;
  localparam logic [2:0] CS_O = 3'd4;
  localparam logic [2:0] CS_STASH = 3'd5;

  // Stash policy
  localparam int STASH_BY_RATE = 0;
  localparam int STASH_FORCE_TAKE = 1;
  localparam int STASH_FORCE_DECLINE = 2;
  localparam int unsigned STASH_SLOTS = 16;

  // Wrong answers to SNP_STASH that a test can force on a target
  localparam int STASH_FAULT_NONE = 0;
  localparam int STASH_FAULT_SNP_ACK = 1;
  localparam int STASH_FAULT_SNP_DATA = 2;
  localparam int STASH_FAULT_COMP_ACK = 3;
  localparam int STASH_FAULT_TAKE_TWICE = 4;
  localparam int STASH_FAULT_LATE_TAKE = 5;

  // Commands
  localparam logic [3:0] CMD_READ = 4'd1;
  localparam logic [3:0] CMD_WRITE = 4'd2;
  localparam logic [3:0] CMD_EVICT = 4'd3;
  localparam logic [3:0] CMD_READ_AFTER_RESET = 4'd10;

  // Outcome of one attempt at a command
  typedef enum int {
    STEP_RETRY,
    STEP_DONE,
    STEP_WAIT_EVICT,
    STEP_WAIT_FILL
  } step_e;

  // One agent's cache, outstanding requests and output queues. The agent module keeps one object
  // and calls it from its processes, so that the code is generated once for all agents instead of
  // once per instance.
  class shn_ca_cache #(
      int unsigned ENTRIES = 4,
      int unsigned SLOTS   = 8
  );

    // Inputs, copied in by the agent before each call
    int unsigned                   ID;
    logic                          rst_n;
    int unsigned                   entry_limit;
    int unsigned                   entry_reach;
    int unsigned                   slot_limit;
    logic          [          1:0] class_select;
    int unsigned                   stash_take_percent;
    int                            stash_mode;
    int unsigned                   snoop_answer_delay;
    int unsigned                   stash_answer_delay;
    int unsigned                   stash_txn_low;
    int                            stash_fault;
    int unsigned                   stash_fault_delay;
    longint unsigned               now;
    int unsigned                   answer_delay;

    // Cache entries
    logic                          entry_valid        [ENTRIES];
    logic          [   LINE_W-1:0] entry_line         [ENTRIES];
    logic          [          2:0] entry_state        [ENTRIES];
    logic          [LINE_BITS-1:0] entry_data         [ENTRIES];
    logic                          entry_pending      [ENTRIES];
    logic                          entry_stashed      [ENTRIES];

    // Outstanding requests, indexed by txn
    logic                          slot_valid         [  SLOTS];
    req_op_e                       slot_op            [  SLOTS];
    logic          [   LINE_W-1:0] slot_line          [  SLOTS];
    int                            slot_entry         [  SLOTS];
    logic                          slot_qos           [  SLOTS];
    logic                          slot_retried       [  SLOTS];
    logic          [          1:0] slot_beats         [  SLOTS];
    logic                          slot_forwarded     [  SLOTS];
    grant_e                        slot_data_state    [  SLOTS];
    logic          [LINE_BITS-1:0] slot_data          [  SLOTS];
    logic                          slot_comp          [  SLOTS];
    grant_e                        slot_comp_state    [  SLOTS];
    logic          [   HTID_W-1:0] slot_htid          [  SLOTS];
    logic                          slot_copy_lost     [  SLOTS];
    logic                          slot_store         [  SLOTS];
    logic          [          2:0] slot_store_word    [  SLOTS];
    logic          [         63:0] slot_store_data    [  SLOTS];
    logic                          slot_done          [  SLOTS];
    logic                          slot_aborted       [  SLOTS];
    int unsigned                   slot_retry_order   [  SLOTS];

    // Eviction buffer, one per slot
    logic          [          2:0] evict_state        [  SLOTS];
    logic          [LINE_BITS-1:0] evict_data         [  SLOTS];
    logic                          evict_answered     [  SLOTS];

    // Stashes taken and waiting for their beats
    logic                          stash_valid        [STASH_SLOTS];
    logic          [   LINE_W-1:0] stash_line         [STASH_SLOTS];
    logic          [    TXN_W-1:0] stash_txn          [STASH_SLOTS];
    logic          [   HTID_W-1:0] stash_htid         [STASH_SLOTS];
    int                            stash_entry        [STASH_SLOTS];
    logic          [          1:0] stash_beats        [STASH_SLOTS];
    grant_e                        stash_state        [STASH_SLOTS];
    logic          [LINE_BITS-1:0] stash_data         [STASH_SLOTS];
    logic          [          1:0] stash_errors       [STASH_SLOTS];
    int unsigned                   stash_offers;
    int unsigned                   stash_takes;
    int unsigned                   stash_declines;
    int unsigned                   stash_installs;
    int unsigned                   stash_cancels;
    int unsigned                   stash_error_beats;
    int unsigned                   stash_error_installs;

    // Answers held back by the answer delays, each with the cycle it leaves
    rsp_in_flit_t                  late_rsp           [      $];
    longint unsigned               late_rsp_due       [      $];
    dat_in_flit_t                  late_dat           [      $];
    longint unsigned               late_dat_due       [      $];

    // Responses held back by the test, as if still in the fabric
    rsp_out_flit_t                 held_responses     [      $];

    // Output queues, one flit per cycle each
    req_flit_t                     req_queue          [      $];
    rsp_in_flit_t                  rsp_queue          [      $];
    dat_in_flit_t                  dat_queue          [      $];
    dat_out_flit_t                 fwd_queue          [      $];

    int unsigned                   errors;
    int unsigned                   loads;
    int unsigned                   stores;
    int unsigned                   retry_counter;
    int unsigned                   sequence_counter   [  SLOTS];
    int                            armed_slot;
    logic                          armed_valid;
    req_flit_t                     armed_flit;
    int unsigned                   upgrades_with_data;
    int unsigned                   uncached_fills;
    int unsigned                   stores_not_done;
    int unsigned                   held_grants        [      2];

    // Raw mode: the test drives this agent's requests and takes every answer itself
    logic                          raw_mode;
    rsp_out_flit_t                 raw_responses      [      $];
    dat_out_flit_t                 raw_data           [      $];

    // Entries exported on the next export, the whole cache once after construction
    int unsigned                   export_span;

    function new();
      errors = 0;
      loads = 0;
      stores = 0;
      retry_counter = 0;
      armed_slot = -1;
      upgrades_with_data = 0;
      uncached_fills = 0;
      stores_not_done = 0;
      armed_valid = 1'b0;
      armed_flit = '0;
      entry_reach = 1;
      export_span = ENTRIES;
      raw_mode = 1'b0;
      stash_take_percent = 50;
      stash_mode = STASH_BY_RATE;
      snoop_answer_delay = 0;
      stash_answer_delay = 0;
      stash_txn_low = SLOTS;
      stash_fault = STASH_FAULT_NONE;
      stash_fault_delay = 0;
      now = 0;
      stash_offers = 0;
      stash_takes = 0;
      stash_declines = 0;
      stash_installs = 0;
      stash_cancels = 0;
      stash_error_beats = 0;
      stash_error_installs = 0;
      for (int index = 0; index < ENTRIES; index++) begin
        entry_valid[index]   = 1'b0;
        entry_state[index]   = CS_I;
        entry_pending[index] = 1'b0;
        entry_stashed[index] = 1'b0;
      end
      for (int index = 0; index < STASH_SLOTS; index++) stash_valid[index] = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        sequence_counter[slot] = 0;
        slot_aborted[slot] = 1'b0;
        slot_valid[slot] = 1'b0;
      end
      clear_state();
    endfunction

    function void fail(input string message);
      errors++;
      $display("ERROR %0t ca%0d: %s", $time, ID, message);
    endfunction

    function string state_name(input logic [2:0] state);
      case (state)
        CS_I: return "I";
        CS_S: return "S";
        CS_E: return "E";
        CS_M: return "M";
        CS_O: return "O";
        CS_STASH: return "stash";
        default: return "?";
      endcase
    endfunction

    // Find helpers
    // Only entries below the largest depth set so far can be valid
    function void note_limit();
      if (entry_limit > entry_reach) entry_reach = entry_limit > ENTRIES ? ENTRIES : entry_limit;
    endfunction

    function int find_entry(input logic [LINE_W-1:0] line);
      for (int index = 0; index < ENTRIES && index < entry_reach; index++) begin
        if (entry_valid[index] && entry_line[index] == line) return index;
      end
      return -1;
    endfunction

    function int find_eviction(input logic [LINE_W-1:0] line);
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_valid[slot] && slot_line[slot] == line &&
            (slot_op[slot] == REQ_WRITE_BACK || slot_op[slot] == REQ_EVICT)) begin
          return slot;
        end
      end
      return -1;
    endfunction

    function logic line_busy(input logic [LINE_W-1:0] line);
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_valid[slot] && slot_line[slot] == line) return 1'b1;
      end
      return stash_of_line(line) >= 0;
    endfunction

    // Stash helpers
    function int stash_of_line(input logic [LINE_W-1:0] line);
      for (int index = 0; index < STASH_SLOTS; index++) begin
        if (stash_valid[index] && stash_line[index] == line) return index;
      end
      return -1;
    endfunction

    function int stash_of_txn(input logic [TXN_W-1:0] txn);
      for (int index = 0; index < STASH_SLOTS; index++) begin
        if (stash_valid[index] && stash_txn[index] == txn) return index;
      end
      return -1;
    endfunction

    // Tell whether a txn is held by a request or a stash
    function logic txn_in_use(input int txn);
      if (txn < SLOTS && slot_valid[txn]) return 1'b1;
      return stash_of_txn(TXN_W'(txn)) >= 0;
    endfunction

    function int free_slot();
      for (int slot = 0; slot < SLOTS && slot < slot_limit; slot++) begin
        if (!slot_valid[slot] && stash_of_txn(TXN_W'(slot)) < 0) return slot;
      end
      return -1;
    endfunction

    function int free_slot_count();
      int count;
      count = 0;
      for (int slot = 0; slot < SLOTS && slot < slot_limit; slot++) begin
        if (!slot_valid[slot] && stash_of_txn(TXN_W'(slot)) < 0) count++;
      end
      return count;
    endfunction

    // Send a request for a slot
    function void send_request(input int slot, input logic allow_retry);
      req_flit_t flit;
      flit = '0;
      flit.opcode = slot_op[slot];
      flit.src = AGENT_W'(ID);
      flit.txn = TXN_W'(slot);
      flit.addr = {slot_line[slot], 6'd0};
      flit.qos = slot_qos[slot];
      flit.allow_retry = allow_retry;
      if (slot == armed_slot && !rst_n) begin
        armed_flit  = flit;
        armed_valid = 1'b1;
      end else begin
        req_queue.push_back(flit);
      end
    endfunction

    function int open_slot(input req_op_e op, input logic [LINE_W-1:0] line,
                                     input int entry);
      int slot;
      slot = free_slot();
      slot_valid[slot] = 1'b1;
      slot_op[slot] = op;
      slot_line[slot] = line;
      slot_entry[slot] = entry;
      slot_qos[slot] = class_select[1] ? class_select[0] : 1'(ID % 2);
      slot_retried[slot] = 1'b0;
      slot_beats[slot] = 2'b00;
      slot_forwarded[slot] = 1'b0;
      slot_data_state[slot] = ST_I;
      slot_data[slot] = '0;
      slot_comp[slot] = 1'b0;
      slot_comp_state[slot] = ST_I;
      slot_htid[slot] = '0;
      slot_copy_lost[slot] = 1'b0;
      slot_store[slot] = 1'b0;
      slot_done[slot] = 1'b0;
      slot_aborted[slot] = 1'b0;
      evict_state[slot] = CS_I;
      evict_answered[slot] = 1'b0;
      sequence_counter[slot]++;
      slot_retry_order[slot] = retry_counter++;
      send_request(slot, 1'b1);
      return slot;
    endfunction

    // Move a line to an eviction buffer and report it
    function int start_eviction(input int entry);
      int slot;
      req_op_e op;
      op = (entry_state[entry] == CS_M || entry_state[entry] == CS_O) ? REQ_WRITE_BACK : REQ_EVICT;
      slot = open_slot(op, entry_line[entry], -1);
      evict_state[slot] = entry_state[entry];
      evict_data[slot] = entry_data[entry];
      shn_sb_pkg::sb_ca_holds(int'(ID), entry_line[entry], 1'b0);
      entry_valid[entry] = 1'b0;
      entry_state[entry] = CS_I;
      entry_stashed[entry] = 1'b0;
      return slot;
    endfunction

    // Pick an entry for a new line, evicting if needed; -1 when none is free
    function int claim_entry(input logic [LINE_W-1:0] line);
      int candidates[$];
      int pick;
      for (int index = 0; index < ENTRIES && index < entry_limit; index++) begin
        if (!entry_valid[index]) return index;
      end
      for (int index = 0; index < ENTRIES && index < entry_limit; index++) begin
        if (!entry_pending[index] && !line_busy(entry_line[index])) candidates.push_back(index);
      end
      if (candidates.size() == 0 || free_slot_count() < 2) return -1;
      pick = candidates[$urandom_range(candidates.size()-1, 0)];
      void'(start_eviction(pick));
      return pick;
    endfunction

    // Send a line as two beats in random order
    function void send_forward(input snp_flit_t snoop, input logic [LINE_BITS-1:0] data,
                                         input grant_e state);
      dat_out_flit_t flit;
      logic first;
      first = 1'($urandom_range(1, 0));
      for (int index = 0; index < 2; index++) begin
        flit = '0;
        flit.dst = snoop.fwd_agent;
        flit.txn = snoop.fwd_txn;
        flit.htid = snoop.htid;
        flit.beat = first ^ 1'(index);
        flit.state = state;
        flit.data = flit.beat ? data[LINE_BITS-1:BEAT_W] : data[BEAT_W-1:0];
        fwd_queue.push_back(flit);
      end
    endfunction

    function void send_home_data(input logic [HTID_W-1:0] htid, input dat_in_kind_e kind,
                                           input logic dirty, input logic [LINE_BITS-1:0] data);
      dat_in_flit_t flit;
      logic first;
      first = 1'($urandom_range(1, 0));
      for (int index = 0; index < 2; index++) begin
        flit = '0;
        flit.src = AGENT_W'(ID);
        flit.htid = htid;
        flit.beat = first ^ 1'(index);
        flit.kind = kind;
        flit.dirty = (kind == DATI_SNOOP) ? dirty : 1'b0;
        flit.be = '1;
        flit.data = flit.beat ? data[LINE_BITS-1:BEAT_W] : data[BEAT_W-1:0];
        if (answer_delay != 0) begin
          late_dat.push_back(flit);
          late_dat_due.push_back(now + answer_delay);
        end else begin
          dat_queue.push_back(flit);
        end
      end
    endfunction

    function void send_response(input rsp_in_op_e op, input logic [HTID_W-1:0] htid,
                                          input logic dirty);
      rsp_in_flit_t flit;
      flit = '0;
      flit.opcode = op;
      flit.src = AGENT_W'(ID);
      flit.htid = htid;
      flit.dirty = dirty;
      if (answer_delay != 0) begin
        late_rsp.push_back(flit);
        late_rsp_due.push_back(now + answer_delay);
      end else begin
        rsp_queue.push_back(flit);
      end
    endfunction

    // Move delayed answers that are due to the output queues, keeping their order
    function void release_late();
      while (late_rsp.size() != 0 && late_rsp_due[0] <= now) begin
        rsp_queue.push_back(late_rsp.pop_front());
        void'(late_rsp_due.pop_front());
      end
      while (late_dat.size() != 0 && late_dat_due[0] <= now) begin
        dat_queue.push_back(late_dat.pop_front());
        void'(late_dat_due.pop_front());
      end
    endfunction

    // Queue a response or a beat to leave at a cycle, behind every one due no later
    function void send_late_response(input rsp_in_flit_t flit, input longint unsigned due);
      int place;
      place = late_rsp.size();
      while (place > 0 && late_rsp_due[place-1] > due) place--;
      late_rsp.insert(place, flit);
      late_rsp_due.insert(place, due);
    endfunction

    function void send_late_beat(input dat_in_flit_t flit, input longint unsigned due);
      int place;
      place = late_dat.size();
      while (place > 0 && late_dat_due[place-1] > due) place--;
      late_dat.insert(place, flit);
      late_dat_due.insert(place, due);
    endfunction

    // Send a response that no snoop asked for, as a test that breaks the port rules wants
    function void send_stray_response(input rsp_in_op_e op, input logic [HTID_W-1:0] htid,
                                      input logic [TXN_W-1:0] txn);
      rsp_in_flit_t flit;
      flit = '0;
      flit.opcode = op;
      flit.src = AGENT_W'(ID);
      flit.htid = htid;
      flit.txn = txn;
      rsp_queue.push_back(flit);
    endfunction

    // Answer a stash offer with a response other than a take or decline
    // Snoop beats after RSPI_SNP_DATA carry a pattern of the offer line, so that a beat the home
    // merged would show in memory.
    function void send_wrong_answer(input snp_flit_t snoop);
      rsp_in_flit_t flit;
      dat_in_flit_t beat;
      longint unsigned due;
      flit = '0;
      flit.src = AGENT_W'(ID);
      flit.htid = snoop.htid;
      case (stash_fault)
        STASH_FAULT_SNP_ACK: flit.opcode = RSPI_SNP_ACK;
        STASH_FAULT_SNP_DATA: begin
          flit.opcode = RSPI_SNP_DATA;
          flit.dirty = 1'b1;
        end
        default: flit.opcode = RSPI_COMP_ACK;
      endcase
      due = now + stash_answer_delay;
      send_late_response(flit, due);
      if (stash_fault == STASH_FAULT_SNP_DATA) begin
        for (int index = 0; index < 2; index++) begin
          beat = '0;
          beat.src = AGENT_W'(ID);
          beat.htid = snoop.htid;
          beat.beat = 1'(index);
          beat.kind = DATI_SNOOP;
          beat.dirty = 1'b1;
          beat.be = '1;
          beat.data = {(BEAT_W / 64) {64'h5bad_da7a_0000_0000 | 64'(snoop.line)}};
          send_late_beat(beat, due + stash_fault_delay + longint'(index));
        end
      end
    endfunction

    // Pick a txn for a stash that no request or stash of this agent holds, or -1
    function int pick_stash_txn();
      int candidates[$];
      int low;
      low = stash_txn_low > 255 ? 255 : int'(stash_txn_low);
      for (int txn = low; txn < 256; txn++) begin
        if (!txn_in_use(txn)) candidates.push_back(txn);
        if (candidates.size() >= 8) break;
      end
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(candidates.size()-1, 0)];
    endfunction

    // Answer a stash offer at once, without waiting for any request of this agent
    function void handle_stash_offer(input snp_flit_t snoop);
      int entry;
      int index;
      int txn;
      logic take;
      rsp_in_flit_t flit;
      stash_offers++;
      entry = find_entry(snoop.line);
      if (entry >= 0 && entry_state[entry] != CS_I) begin
        fail($sformatf("stash offer htid %0d for line %h held in %s", snoop.htid, snoop.line,
                       state_name(entry_state[entry])));
      end
      if (snoop.fwd_agent != '0 || snoop.fwd_txn != '0)
        fail($sformatf("stash offer htid %0d with forwarding fields", snoop.htid));

      // Break the answer rule when the test asks, the line staying I
      if (stash_fault inside {STASH_FAULT_SNP_ACK, STASH_FAULT_SNP_DATA, STASH_FAULT_COMP_ACK}) begin
        send_wrong_answer(snoop);
        return;
      end

      // Decline while a request, an eviction or a stash of the line is outstanding
      case (stash_mode)
        STASH_FORCE_TAKE: take = 1'b1;
        STASH_FORCE_DECLINE: take = 1'b0;
        default: take = $urandom_range(99, 0) < stash_take_percent;
      endcase
      if (stash_fault == STASH_FAULT_TAKE_TWICE) take = 1'b1;
      if (stash_fault == STASH_FAULT_LATE_TAKE) take = 1'b0;
      if (line_busy(snoop.line)) take = 1'b0;

      // Reserve a txn, a stash slot and a cache entry, else decline
      index = -1;
      txn = -1;
      if (take) begin
        for (int other = 0; other < STASH_SLOTS; other++) begin
          if (!stash_valid[other]) begin
            index = other;
            break;
          end
        end
        txn = pick_stash_txn();
        if (index < 0 || txn < 0) take = 1'b0;
      end
      if (take) begin
        entry = -1;
        for (int other = 0; other < ENTRIES && other < entry_limit; other++) begin
          if (!entry_valid[other]) begin
            entry = other;
            break;
          end
        end
        if (entry < 0) entry = claim_entry(snoop.line);
        if (entry < 0) take = 1'b0;
      end
      flit = '0;
      flit.src = AGENT_W'(ID);
      flit.htid = snoop.htid;
      if (take) begin
        entry_valid[entry] = 1'b1;
        entry_line[entry] = snoop.line;
        entry_state[entry] = CS_I;
        entry_pending[entry] = 1'b1;
        entry_stashed[entry] = 1'b0;
        stash_valid[index] = 1'b1;
        stash_line[index] = snoop.line;
        stash_txn[index] = TXN_W'(txn);
        stash_htid[index] = snoop.htid;
        stash_entry[index] = entry;
        stash_beats[index] = 2'b00;
        stash_state[index] = ST_I;
        stash_data[index] = '0;
        stash_errors[index] = 2'b00;
        flit.opcode = RSPI_STASH_TAKE;
        flit.txn = TXN_W'(txn);
        stash_takes++;
      end else begin
        flit.opcode = RSPI_STASH_DECLINE;
        stash_declines++;
      end
      if (stash_answer_delay != 0) begin
        late_rsp.push_back(flit);
        late_rsp_due.push_back(now + stash_answer_delay);
      end else begin
        rsp_queue.push_back(flit);
      end

      // Repeat the take, or follow the decline with a take whose txn nothing reserves
      if (stash_fault == STASH_FAULT_TAKE_TWICE && take) begin
        send_late_response(flit, now + stash_answer_delay + stash_fault_delay);
      end
      if (stash_fault == STASH_FAULT_LATE_TAKE) begin
        txn = pick_stash_txn();
        flit.opcode = RSPI_STASH_TAKE;
        flit.txn = TXN_W'(txn < 0 ? 255 : txn);
        send_late_response(flit, now + stash_answer_delay + stash_fault_delay);
      end
    endfunction

    // Take one stash beat; after both, install in M or drop after a cancel
    // A beat with err still installs the line in M. Only the clean beats are checked, and the line as
    // held becomes the line's value, because the flagged bytes have none.
    function void handle_stash_beat(input int index, input dat_out_flit_t flit, input logic forwarded);
      int entry;
      logic [LINE_BITS-1:0] checked;
      logic [LINE_BITS-1:0] expected;
      entry = stash_entry[index];
      if (forwarded) fail($sformatf("stash beat txn %0d forwarded by an agent", flit.txn));
      if (flit.htid != stash_htid[index])
        fail($sformatf("stash beat txn %0d htid %0d, offer htid %0d", flit.txn, flit.htid, stash_htid[index]));
      if (stash_beats[index][flit.beat]) fail($sformatf("stash beat %0d twice, txn %0d", flit.beat, flit.txn));
      if (stash_beats[index] != 2'b00 && stash_state[index] != flit.state) fail("stash beats with two states");
      if (!(flit.state inside {ST_M, ST_I})) fail($sformatf("stash beat with state %0d", flit.state));
      if (flit.err) begin
        stash_error_beats++;
        $display("INFO %0t ca%0d: stash beat %0d of line %h with err", $time, ID, flit.beat, stash_line[index]);
      end
      stash_beats[index][flit.beat] = 1'b1;
      stash_errors[index][flit.beat] = flit.err;
      stash_state[index] = flit.state;
      if (flit.beat) stash_data[index][LINE_BITS-1:BEAT_W] = flit.data;
      else stash_data[index][BEAT_W-1:0] = flit.data;
      if (stash_beats[index] != 2'b11) return;

      // Install the line in M, or leave it I
      if (stash_state[index] == ST_M) begin
        checked  = stash_data[index];
        expected = shn_sb_pkg::sb_expected(stash_line[index]);
        if (stash_errors[index][0]) checked[BEAT_W-1:0] = expected[BEAT_W-1:0];
        if (stash_errors[index][1]) checked[LINE_BITS-1:BEAT_W] = expected[LINE_BITS-1:BEAT_W];
        shn_sb_pkg::sb_check_read(stash_line[index], checked, int'(ID));
        loads++;

        // Hold the flagged data as the line's value
        if (stash_errors[index] != 2'b00) begin
          shn_sb_pkg::sb_set_line(stash_line[index], stash_data[index]);
          stash_error_installs++;
        end
        entry_valid[entry] = 1'b1;
        entry_line[entry] = stash_line[index];
        entry_state[entry] = CS_M;
        entry_data[entry] = stash_data[index];
        entry_pending[entry] = 1'b0;
        entry_stashed[entry] = 1'b1;
        shn_sb_pkg::sb_ca_holds(int'(ID), stash_line[index], 1'b1);
        stash_installs++;
      end else begin
        entry_valid[entry] = 1'b0;
        entry_state[entry] = CS_I;
        entry_pending[entry] = 1'b0;
        entry_stashed[entry] = 1'b0;
        stash_cancels++;
      end
      stash_valid[index] = 1'b0;
      flit_ack(stash_htid[index]);
    endfunction

    function void flit_ack(input logic [HTID_W-1:0] htid);
      rsp_in_flit_t flit;
      flit = '0;
      flit.opcode = RSPI_COMP_ACK;
      flit.src = AGENT_W'(ID);
      flit.htid = htid;
      rsp_queue.push_back(flit);
    endfunction

    // Answer a snoop from a state; returns the new state
    function logic [2:0] answer_snoop(input snp_flit_t snoop, input logic [2:0] state,
                                                input logic [LINE_BITS-1:0] data,
                                                input logic evict_buffer);
      logic owner;
      logic forward;
      grant_e grant;
      logic [2:0] next;
      owner = state == CS_M || state == CS_E || state == CS_O;
      forward = 1'b0;
      grant = ST_I;
      next = state;
      case (snoop.opcode)
        SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE: begin
          if (!owner) begin
            fail($sformatf(
                 "forwarding snoop %0d for line %h in %s", snoop.opcode, snoop.line, state_name(state)
                 ));
            send_response(RSPI_SNP_ACK, snoop.htid, 1'b0);
          end else begin
            if (snoop.fwd_agent >= NUM_AGENTS)
              fail($sformatf("snoop forwards to %0d", snoop.fwd_agent));
            forward = 1'b1;
            if (snoop.opcode == SNP_FWD_SHARED) begin
              grant = ST_S;
              next  = CS_O;
            end else if (snoop.opcode == SNP_FWD_UNIQUE) begin
              grant = ST_M;
              next  = CS_I;
            end
          end
        end
        SNP_INV: begin
          send_response(RSPI_SNP_ACK, snoop.htid, 1'b0);
          next = CS_I;
        end
        SNP_INV_HOME: begin
          // The buffer of an Evict left S or E, so its line is never newer than memory, also in O
          if (owner) begin
            send_response(RSPI_SNP_DATA, snoop.htid, state != CS_E && !evict_buffer);
            send_home_data(snoop.htid, DATI_SNOOP, state != CS_E && !evict_buffer, data);
          end else begin
            send_response(RSPI_SNP_ACK, snoop.htid, 1'b0);
          end
          next = CS_I;
        end
        default: fail($sformatf("reserved snoop opcode %0d", snoop.opcode));
      endcase

      // Forward the line, then answer the home
      if (forward) begin
        send_forward(snoop, data, grant);
        send_response(RSPI_SNP_FWD, snoop.htid, 1'b0);
      end
      return next;
    endfunction

    function void handle_snoop(input snp_flit_t snoop);
      int entry;
      int slot;
      logic [2:0] state;
      logic [2:0] next;
      logic [LINE_BITS-1:0] data;
      if (snoop.dst != AGENT_W'(ID)) fail($sformatf("snoop for agent %0d delivered here", snoop.dst));
      if (snoop.opcode == SNP_STASH) begin
        handle_stash_offer(snoop);
        return;
      end
      if (stash_of_line(snoop.line) >= 0)
        fail($sformatf("%s for line %h while its stash is taken", snoop.opcode.name(), snoop.line));
      entry = find_entry(snoop.line);
      slot  = find_eviction(snoop.line);

      // Answer from the cache entry, the eviction buffer, or as I
      if (entry >= 0 && entry_state[entry] != CS_I) begin
        state = entry_state[entry];
        data  = entry_data[entry];
      end else if (slot >= 0 && evict_state[slot] != CS_I) begin
        entry = -1;
        state = evict_state[slot];
        data  = evict_data[slot];
      end else begin
        entry = -1;
        slot  = -1;
        state = CS_I;
        data  = '0;
      end
      answer_delay = snoop_answer_delay;
      next = answer_snoop(snoop, state, data, slot >= 0 && slot_op[slot] == REQ_EVICT);
      answer_delay = 0;

      // Record the new state
      if (entry >= 0) begin
        entry_state[entry] = next;
        if (next == CS_I) begin
          entry_stashed[entry] = 1'b0;
          shn_sb_pkg::sb_ca_holds(int'(ID), snoop.line, 1'b0);
          if (entry_pending[entry]) begin
            for (int other = 0; other < SLOTS; other++) begin
              if (slot_valid[other] && slot_line[other] == snoop.line) slot_copy_lost[other] = 1'b1;
            end
          end else begin
            entry_valid[entry] = 1'b0;
          end
        end
      end else if (slot >= 0) begin
        evict_state[slot] = next;
      end
    endfunction

    // Finish a read, upgrade or write; install and perform the load or store
    function void finish_access(input int slot);
      int entry;
      grant_e grant;
      logic [LINE_BITS-1:0] data;
      logic [63:0] mask;
      entry = slot_entry[slot];
      grant = slot_beats[slot] == 2'b11 ? slot_data_state[slot] : slot_comp_state[slot];
      if (slot_forwarded[slot] && slot_comp[slot]) grant = slot_comp_state[slot];
      if (slot_beats[slot] == 2'b11) begin
        data = slot_data[slot];
        shn_sb_pkg::sb_check_read(slot_line[slot], data, int'(ID));
        loads++;
      end else begin
        data = entry_data[entry];
      end

      // Install the line
      entry_valid[entry] = 1'b1;
      entry_line[entry] = slot_line[slot];
      entry_data[entry] = data;
      entry_pending[entry] = 1'b0;
      entry_stashed[entry] = 1'b0;
      case (grant)
        ST_S: entry_state[entry] = CS_S;
        ST_E: entry_state[entry] = CS_E;
        ST_M: entry_state[entry] = CS_M;
        default: begin
          // Use home data in I once and keep no copy, so a store is not performed and is counted
          if (slot_beats[slot] != 2'b11 || slot_forwarded[slot]) begin
            fail($sformatf("line %h granted I for %s", slot_line[slot], slot_op[slot].name()));
          end
          uncached_fills++;
          if (slot_store[slot]) stores_not_done++;
          entry_valid[entry] = 1'b0;
          entry_state[entry] = CS_I;
        end
      endcase
      if (entry_valid[entry]) shn_sb_pkg::sb_ca_holds(int'(ID), slot_line[slot], 1'b1);

      // Store under E or M
      if (slot_store[slot] && entry_valid[entry]) begin
        if (entry_state[entry] != CS_E && entry_state[entry] != CS_M) begin
          fail($sformatf(
               "store to line %h granted %s", slot_line[slot], state_name(entry_state[entry])));
        end else begin
          entry_state[entry] = CS_M;
          entry_data[entry][slot_store_word[slot]*64+:64] = slot_store_data[slot];
          mask = 64'hff << (slot_store_word[slot] * 8);
          shn_sb_pkg::sb_write(slot_line[slot], mask, entry_data[entry], int'(ID));
          stores++;
        end
      end
      send_response(RSPI_COMP_ACK, slot_htid[slot], 1'b0);
      slot_done[slot] = 1'b1;
    endfunction

    // Decide whether a read, upgrade or write slot has all it is owed
    function void check_complete(input int slot);
      logic data_done;
      logic ready;
      data_done = slot_beats[slot] == 2'b11;
      ready = 1'b0;
      case (slot_op[slot])
        REQ_RD_SHARED: ready = data_done;
        REQ_RD_UNIQUE: ready = data_done && (!slot_forwarded[slot] || slot_comp[slot]);
        REQ_UPGRADE: begin
          ready = (data_done && (!slot_forwarded[slot] || slot_comp[slot])) ||
              (slot_comp[slot] && slot_beats[slot] == 2'b00 && !slot_copy_lost[slot]);
        end
        default: ;
      endcase
      if (ready) finish_access(slot);
    endfunction

    function void handle_data(input dat_out_flit_t flit, input logic forwarded);
      int slot;
      if (raw_mode) begin
        raw_data.push_back(flit);
        return;
      end
      slot = int'(flit.txn);
      if (flit.dst != AGENT_W'(ID)) fail($sformatf("data for agent %0d delivered here", flit.dst));
      if (stash_of_txn(flit.txn) >= 0) begin
        handle_stash_beat(stash_of_txn(flit.txn), flit, forwarded);
        return;
      end
      if (slot >= SLOTS || !slot_valid[slot] || slot_done[slot] ||
          !(slot_op[slot] inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE})) begin
        fail($sformatf(
             "unexpected %s beat txn %0d htid %0d",
             forwarded ? "forwarded" : "home",
             flit.txn,
             flit.htid
             ));
        return;
      end
      if (slot_beats[slot][flit.beat]) fail($sformatf("beat %0d twice, txn %0d", flit.beat, slot));
      if (slot_beats[slot] != 2'b00 && slot_forwarded[slot] != forwarded)
        fail("beats from two sources");
      if (slot_beats[slot] != 2'b00 && slot_data_state[slot] != flit.state)
        fail("beats with two states");
      if (flit.err) fail($sformatf("data error on line %h", slot_line[slot]));
      if (slot_op[slot] == REQ_UPGRADE && slot_beats[slot] == 2'b00) upgrades_with_data++;
      if (slot_op[slot] == REQ_UPGRADE && !slot_copy_lost[slot] && forwarded) begin
        fail($sformatf("upgrade of line %h got data with its copy held", slot_line[slot]));
      end
      if (forwarded) begin
        if (slot_op[slot] == REQ_RD_SHARED && flit.state != ST_S) fail("forwarded shared data not S");
        if (slot_op[slot] != REQ_RD_SHARED && flit.state != ST_M) fail("forwarded unique data not M");
      end else begin
        if (slot_op[slot] == REQ_RD_SHARED && !(flit.state inside {ST_S, ST_E, ST_I}))
          fail($sformatf("shared read granted %0d", flit.state));
        if (slot_op[slot] != REQ_RD_SHARED && !(flit.state inside {ST_E, ST_M, ST_I}))
          fail($sformatf("unique read granted %0d", flit.state));
      end
      slot_beats[slot][flit.beat] = 1'b1;
      slot_forwarded[slot] = forwarded;
      slot_data_state[slot] = flit.state;
      slot_htid[slot] = flit.htid;
      if (flit.beat) slot_data[slot][LINE_BITS-1:BEAT_W] = flit.data;
      else slot_data[slot][BEAT_W-1:0] = flit.data;
      check_complete(slot);
    endfunction

    // Find the retried request of a class that was sent first, or -1
    function int oldest_retried(input logic qos);
      int pick;
      pick = -1;
      for (int other = 0; other < SLOTS; other++) begin
        if (slot_valid[other] && slot_retried[other] && slot_qos[other] == qos &&
            (pick < 0 || slot_retry_order[other] < slot_retry_order[pick])) begin
          pick = other;
        end
      end
      return pick;
    endfunction

    function void handle_response(input rsp_out_flit_t flit);
      int slot;
      int pick;
      if (flit.dst != AGENT_W'(ID))
        fail($sformatf("response for agent %0d delivered here", flit.dst));
      if (raw_mode) begin
        raw_responses.push_back(flit);
        return;
      end

      // Credit grant: resend the retried request of its class that was sent first
      if (flit.opcode == RSPO_CREDIT_GRANT) begin
        pick = oldest_retried(flit.qos);
        // A grant may overtake its retry in the fabric; keep it for the next retry of the class
        if (pick < 0) begin
          held_grants[flit.qos]++;
        end else begin
          slot_retried[pick] = 1'b0;
          send_request(pick, 1'b0);
        end
        return;
      end

      slot = int'(flit.txn);
      if (slot >= SLOTS || !slot_valid[slot] || slot_done[slot] || slot_retried[slot]) begin
        fail($sformatf("unexpected %s for txn %0d", flit.opcode.name(), flit.txn));
        return;
      end
      case (flit.opcode)
        RSPO_RETRY: begin
          if (flit.qos != slot_qos[slot]) fail("retry with another class");
          slot_retried[slot] = 1'b1;

          // Resend at once on a grant that arrived first
          if (held_grants[flit.qos] != 0) begin
            held_grants[flit.qos]--;
            pick = oldest_retried(flit.qos);
            slot_retried[pick] = 1'b0;
            send_request(pick, 1'b0);
          end
        end
        RSPO_COMP: begin
          if (slot_op[slot] == REQ_EVICT) begin
            if (flit.state != ST_I) fail("evict completed with a state");
            slot_done[slot] = 1'b1;
          end else if (slot_op[slot] inside {REQ_RD_UNIQUE, REQ_UPGRADE} && !slot_comp[slot]) begin
            if (!(flit.state inside {ST_E, ST_M}))
              fail($sformatf("completion state %0d", flit.state));
            if (slot_op[slot] == REQ_RD_UNIQUE && flit.state != ST_M)
              fail("read unique completion not M");
            if (slot_beats[slot] != 2'b00 && !slot_forwarded[slot])
              fail("completion after home data");
            slot_comp[slot] = 1'b1;
            slot_comp_state[slot] = flit.state;
            if (slot_beats[slot] == 2'b00) slot_htid[slot] = flit.htid;
            check_complete(slot);
          end else begin
            fail($sformatf("completion for %s", slot_op[slot].name()));
          end
        end
        RSPO_COMP_STALE: begin
          if (slot_op[slot] != REQ_WRITE_BACK) fail("stale completion for a non-write-back");
          else if (evict_state[slot] == CS_M || evict_state[slot] == CS_O)
            fail($sformatf(
                 "stale completion while holding line %h in %s",
                 slot_line[slot],
                 state_name(
                     evict_state[slot]
                 )
                 ));
          slot_done[slot] = 1'b1;
        end
        RSPO_DBUF_GRANT: begin
          if (slot_op[slot] != REQ_WRITE_BACK) begin
            fail($sformatf("data grant for %s", slot_op[slot].name()));
          end else begin
            if (!(evict_state[slot] inside {CS_M, CS_O}))
              fail($sformatf(
                   "data grant for line %h held in %s", slot_line[slot], state_name(evict_state[slot])
                   ));
            send_home_data(flit.htid, DATI_WRITE, 1'b0, evict_data[slot]);
            slot_done[slot] = 1'b1;
          end
        end
        default: fail($sformatf("unexpected %s", flit.opcode.name()));
      endcase
    endfunction

    // Hold a response back; the home has already ended an Evict whose completion is held
    function void hold_response(input rsp_out_flit_t flit);
      int slot;
      slot = int'(flit.txn);
      if (flit.opcode == RSPO_COMP && slot < SLOTS && slot_valid[slot] && slot_op[slot] == REQ_EVICT) begin
        evict_answered[slot] = 1'b1;
      end
      held_responses.push_back(flit);
    endfunction

    // Reset clears the cache and fails waiting commands
    function void clear_state();
      raw_responses.delete();
      raw_data.delete();
      for (int index = 0; index < ENTRIES && index < entry_reach; index++) begin
        if (armed_slot >= 0 && slot_entry[armed_slot] == index) continue;
        if (entry_valid[index] && entry_state[index] != CS_I) begin
          shn_sb_pkg::sb_ca_holds(int'(ID), entry_line[index], 1'b0);
        end
        entry_valid[index]   = 1'b0;
        entry_state[index]   = CS_I;
        entry_pending[index] = 1'b0;
        entry_stashed[index] = 1'b0;
      end
      for (int index = 0; index < STASH_SLOTS; index++) stash_valid[index] = 1'b0;
      late_rsp.delete();
      late_rsp_due.delete();
      late_dat.delete();
      late_dat_due.delete();
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot == armed_slot) continue;
        if (slot_valid[slot]) slot_aborted[slot] = 1'b1;
        slot_valid[slot] = 1'b0;
        slot_done[slot] = 1'b0;
        evict_state[slot] = CS_I;
        evict_answered[slot] = 1'b0;
      end
      held_grants[0] = 0;
      held_grants[1] = 0;
      held_responses.delete();
      req_queue.delete();
      rsp_queue.delete();
      dat_queue.delete();
      fwd_queue.delete();
    endfunction

    // Free finished eviction slots that nobody waits for
    function void free_finished_evictions();
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_valid[slot] && slot_done[slot] && slot_entry[slot] < 0 &&
            (slot_op[slot] == REQ_WRITE_BACK || slot_op[slot] == REQ_EVICT)) begin
          slot_valid[slot] = 1'b0;
          slot_done[slot]  = 1'b0;
        end
      end
    endfunction

    // Copies for the checker: cache entries, then eviction buffers
    // Entries past the reach keep the invalid copies of the first export
    function void export_copies(inout logic [ENTRIES+SLOTS-1:0] valid,
                                inout logic [ENTRIES+SLOTS-1:0][LINE_W-1:0] line,
                                inout logic [ENTRIES+SLOTS-1:0][2:0] state,
                                inout logic [ENTRIES+SLOTS-1:0] stashed,
                                output logic [SLOTS-1:0] busy,
                                output logic [SLOTS-1:0][31:0] sequence_number,
                                output logic [STASH_SLOTS-1:0] stash_busy,
                                output logic [STASH_SLOTS-1:0][LINE_W-1:0] stash_busy_line);
      for (int index = 0; index < ENTRIES && index < export_span; index++) begin
        valid[index] = entry_valid[index] && entry_state[index] != CS_I;
        line[index]  = entry_line[index];
        state[index] = entry_state[index];
        stashed[index] = entry_valid[index] && entry_state[index] != CS_I && entry_stashed[index];
      end
      for (int index = 0; index < STASH_SLOTS; index++) begin
        stash_busy[index] = stash_valid[index];
        stash_busy_line[index] = stash_line[index];
      end
      export_span = entry_reach;
      for (int slot = 0; slot < SLOTS; slot++) begin
        valid[ENTRIES+slot] = slot_valid[slot] && !slot_done[slot] && evict_state[slot] != CS_I &&
            !evict_answered[slot] && (slot_op[slot] == REQ_WRITE_BACK || slot_op[slot] == REQ_EVICT);
        line[ENTRIES+slot] = slot_line[slot];
        state[ENTRIES+slot] = evict_state[slot];
        stashed[ENTRIES+slot] = 1'b0;
        busy[slot] = slot_valid[slot];
        sequence_number[slot] = sequence_counter[slot];
      end
    endfunction

    // End the wait for a slot; ok is 0 when reset aborted it
    function bit slot_finished(input int slot, output logic ok);
      ok = 1'b0;
      if (slot_aborted[slot]) begin
        slot_aborted[slot] = 1'b0;
        return 1'b1;
      end
      if (slot_valid[slot] && slot_done[slot]) begin
        slot_valid[slot] = 1'b0;
        slot_done[slot] = 1'b0;
        ok = 1'b1;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Arm a read while in reset, sent in the first cycle after it
    function int arm_read(input logic [LINE_W-1:0] line);
      int entry;
      int slot;
      entry = 0;
      armed_slot = 0;
      slot_valid[0] = 1'b0;
      entry_valid[entry] = 1'b1;
      entry_line[entry] = line;
      entry_state[entry] = CS_I;
      entry_pending[entry] = 1'b1;
      slot_entry[0] = entry;
      slot = open_slot(REQ_RD_SHARED, line, entry);
      slot_entry[slot] = entry;
      slot_store[slot] = 1'b0;
      return slot;
    endfunction

    // Try a load, store or evict once; a request sent returns the slot and entry to wait for
    function step_e try_access(input logic [3:0] op, input logic [PA_W-1:0] addr,
                               input logic [63:0] value, output int slot, output int entry,
                               output logic ok, output logic [LINE_BITS-1:0] data);
      logic [LINE_W-1:0] line;
      line  = addr[PA_W-1:LINE_OFFSET_W];
      slot  = -1;
      entry = -1;
      ok    = 1'b0;
      data  = '0;
      if (line_busy(line)) return STEP_RETRY;
      entry = find_entry(line);

      // Evict
      if (op == CMD_EVICT) begin
        if (entry < 0 || entry_state[entry] == CS_I) begin
          ok = 1'b1;
          return STEP_DONE;
        end
        if (free_slot() < 0) return STEP_RETRY;
        slot = start_eviction(entry);
        slot_entry[slot] = 0;
        return STEP_WAIT_EVICT;
      end

      // Hit
      if (entry >= 0 && entry_state[entry] != CS_I) begin
        if (op == CMD_READ) begin
          data = entry_data[entry];
          shn_sb_pkg::sb_check_read(line, data, int'(ID));
          loads++;
          ok = 1'b1;
          return STEP_DONE;
        end
        if (entry_state[entry] == CS_E || entry_state[entry] == CS_M) begin
          entry_state[entry] = CS_M;
          entry_data[entry][addr[5:3]*64+:64] = value;
          shn_sb_pkg::sb_write(line, 64'hff << (addr[5:3] * 8), entry_data[entry], int'(ID));
          stores++;
          data = entry_data[entry];
          ok   = 1'b1;
          return STEP_DONE;
        end

        // Upgrade from S or O
        if (free_slot() < 0) return STEP_RETRY;
        entry_pending[entry] = 1'b1;
        slot = open_slot(REQ_UPGRADE, line, entry);
      end else begin
        // Miss
        if (free_slot() < 0) return STEP_RETRY;
        entry = claim_entry(line);
        if (entry < 0 || free_slot() < 0) return STEP_RETRY;
        entry_valid[entry] = 1'b1;
        entry_line[entry] = line;
        entry_state[entry] = CS_I;
        entry_pending[entry] = 1'b1;
        slot = open_slot(op == CMD_WRITE ? REQ_RD_UNIQUE : REQ_RD_SHARED, line, entry);
      end
      slot_store[slot] = op == CMD_WRITE;
      slot_store_word[slot] = addr[5:3];
      slot_store_data[slot] = value;
      return STEP_WAIT_FILL;
    endfunction

  endclass

endpackage
