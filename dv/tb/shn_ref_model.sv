// Salween-HN home reference model

module shn_ref_model
  import shn_pkg::*;
  import shn_sb_pkg::*;
#(
  parameter int unsigned POOL_VECTORS = FMP_VECTORS,
  parameter int unsigned LIMIT_WINDOW = 4
) (
  input logic clk,
  input logic rst_n,

  // REQ and CRD
  input logic                  req_valid,
  input logic [REQ_FLIT_W-1:0] req_flit,
  input logic                  crd_valid,
  input logic [   AGENT_W-1:0] crd_agent,

  // RSP in and DAT in
  input logic                     rsp_in_valid,
  input logic [RSP_IN_FLIT_W-1:0] rsp_in_flit,
  input logic                     rsp_in_crd_rtn,
  input logic                     dat_in_valid,
  input logic [DAT_IN_FLIT_W-1:0] dat_in_flit,
  input logic                     dat_in_crd_rtn,

  // SNP, RSP out and DAT out
  input logic                      snp_valid,
  input logic [    SNP_FLIT_W-1:0] snp_flit,
  input logic                      snp_crd_rtn,
  input logic                      rsp_out_valid,
  input logic [RSP_OUT_FLIT_W-1:0] rsp_out_flit,
  input logic                      rsp_out_crd_rtn,
  input logic                      dat_out_valid,
  input logic [DAT_OUT_FLIT_W-1:0] dat_out_flit,
  input logic                      dat_out_crd_rtn,

  // AXI read
  input logic                  axi_arvalid,
  input logic                  axi_arready,
  input logic [  AXI_ID_W-1:0] axi_arid,
  input logic [AXI_ADDR_W-1:0] axi_araddr,
  input logic                  axi_rvalid,
  input logic                  axi_rready,
  input logic [  AXI_ID_W-1:0] axi_rid,
  input logic [           1:0] axi_rresp,
  input logic                  axi_rlast,

  // AXI write
  input logic                  axi_awvalid,
  input logic                  axi_awready,
  input logic [  AXI_ID_W-1:0] axi_awid,
  input logic [AXI_ADDR_W-1:0] axi_awaddr,
  input logic                  axi_bvalid,
  input logic                  axi_bready,
  input logic [  AXI_ID_W-1:0] axi_bid,
  input logic [           1:0] axi_bresp,

  // APB, for the pool limit writes
  input logic                  apb_psel,
  input logic                  apb_penable,
  input logic                  apb_pwrite,
  input logic [APB_ADDR_W-1:0] apb_paddr,
  input logic [APB_DATA_W-1:0] apb_pwdata,
  input logic                  apb_pready,
  input logic                  apb_pslverr,

  output logic [31:0] error_count
);

  localparam int unsigned VICTIM_HTID_BASE = NUM_TRK;
  localparam int unsigned VICTIM_HTID_LAST = NUM_TRK + NUM_VIC - 1;
  localparam ca_mask_t ALL_CA = '1;
  localparam logic [APB_ADDR_W-1:0] POOL_LIMIT_OFFSET = 12'h070;
  localparam int unsigned POOL_LIMIT_FIELD_W = 11;
  localparam int unsigned RETRY_PENDING_MAX = 255;

  // Directory entry of one line
  typedef struct {
    logic              owner_valid;
    logic [CA_W-1:0]   owner;
    ca_mask_t          sharers;
    sf_mode_e          mode;
    logic [PART_W-1:0] part;
    // Partitions the entry may belong to, one bit once the port has decided it
    logic [NUM_PARTS-1:0] parts;
    bit                flexible;
  } entry_t;

  // Request and victim life cycle
  typedef enum int {
    TS_WAITING,
    TS_RETRIED,
    TS_ADMITTED,
    TS_ACTIVE,
    TS_RELEASED,
    TS_DONE
  } txn_state_e;

  // Expected outcome classes
  typedef enum int {
    CASE_NONE,
    CASE_SHARED_FWD,
    CASE_SHARED_MEM,
    CASE_UNIQUE_FWD,
    CASE_UNIQUE_MEM,
    CASE_UPGRADE,
    CASE_WB_OWNER,
    CASE_WB_STALE,
    CASE_EVICT,
    CASE_ONCE_FWD,
    CASE_ONCE_MEM,
    CASE_WRITE,
    CASE_ATOMIC,
    CASE_VICTIM
  } case_e;

  // Outcome of a stashing write
  typedef enum int {
    SO_NONE,
    SO_TAKEN,
    SO_DECLINED,
    SO_DROPPED,
    SO_CANCELLED
  } stash_outcome_e;

  // Event buffered for a transaction not yet identified
  typedef enum int {
    EV_SNP,
    EV_RSP_IN,
    EV_DAT_IN
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    logic [DAT_IN_FLIT_W-1:0] bits;
  } event_t;

  // One transaction
  class txn_c;
    int unsigned                serial;
    bit                         victim;
    bit                         identified;
    txn_state_e                 state;
    req_flit_t                  req;
    line_t                      line;
    int                         htid;
    longint unsigned            arrival;
    longint unsigned            begun;
    case_e                      kind;
    bit                         dropped;
    bit                         unknown;
    bit                         chain_successor;

    // Pick from the request buffer, seen as the CRD pulse, and the first snoop or answer
    longint                     pick_order;
    longint unsigned            first_message;
    bit                         first_seen;

    // Write data taken from the DAT_IN beats, and its place in the line's write order
    line_data_t                 write_data;
    line_mask_t                 write_mask;
    bit                         placed;

    // Expectation
    ca_mask_t                   expect_inv;
    ca_mask_t                   expect_inv_home;
    bit                         expect_fwd;
    snp_op_e                    fwd_op;
    logic            [CA_W-1:0] fwd_target;
    bit                         sweep_allowed;

    // Entry before the lookup, kept to redo a decision made near a pool limit
    bit                         snap_valid;
    bit                         snap_exists;
    entry_t                     snap;
    int                         pool_delta         [NUM_PARTS];
    int                         total_delta;
    bit                         flipped;
    bit                         snap_ghost;
    int unsigned                data_beats;
    grant_e                     grant;
    bit                         data_from_memory;
    bit                         data_after_answers;
    bit                         expect_comp;
    grant_e                     comp_state;
    bit                         expect_comp_ack;
    bit                         expect_write;

    // Observed
    ca_mask_t                   sent_inv;
    ca_mask_t                   sent_inv_home;
    ca_mask_t                   sent_fwd;
    ca_mask_t                   answered;
    ca_mask_t                   data_answer;
    ca_mask_t                   dirty_answer;
    int unsigned                snoop_beats        [NUM_CA];
    logic            [     1:0] out_beats;
    logic            [     1:0] in_beats;
    bit                         comp_seen;
    bit                         comp_ack_seen;
    bit                         dbuf_seen;
    bit                         order_ack_seen;
    bit                         write_comp_seen;
    bit                         aw_seen;
    bit                         b_seen;
    bit                         b_error;
    event_t                     pending            [     $];

    // Stash of a write, its prediction and what the port showed
    bit                         stash_req;
    bit                         stash_refused;
    int                         stash_target;
    bit                         stash_must_drop;
    bit                         stash_may_drop;
    string                      stash_drop_reason;
    bit                         stash_offered;
    longint unsigned            stash_offer_cycle;
    // 0 while waiting, 1 take, 2 decline, 3 a wrong answer settled as a decline
    int                         stash_answer;
    int                         stash_txn;
    logic            [     1:0] stash_beats;
    grant_e                     stash_state;
    bit                         stash_ack_seen;
    stash_outcome_e             stash_outcome;
    // Most other lines of the set in flight from the take answer to the first beat
    longint unsigned            stash_take_cycle;
    int                         stash_peak_lines;
    longint unsigned            stash_peak_cycle;

    function new();
      serial = 0;
      victim = 1'b0;
      identified = 1'b0;
      state = TS_WAITING;
      htid = -1;
      kind = CASE_NONE;
      dropped = 1'b0;
      unknown = 1'b0;
      chain_successor = 1'b0;
      pick_order = -1;
      first_message = 0;
      first_seen = 1'b0;
      write_data = '0;
      write_mask = '0;
      placed = 1'b0;
      snap_valid = 1'b0;
      snap_exists = 1'b0;
      flipped = 1'b0;
      snap_ghost = 1'b0;
      total_delta = 0;
      foreach (pool_delta[part]) pool_delta[part] = 0;
      expect_inv = '0;
      expect_inv_home = '0;
      expect_fwd = 1'b0;
      sweep_allowed = 1'b0;
      data_beats = 0;
      grant = ST_I;
      data_from_memory = 1'b0;
      data_after_answers = 1'b0;
      expect_comp = 1'b0;
      comp_state = ST_I;
      expect_comp_ack = 1'b0;
      expect_write = 1'b0;
      sent_inv = '0;
      sent_inv_home = '0;
      sent_fwd = '0;
      answered = '0;
      data_answer = '0;
      dirty_answer = '0;
      foreach (snoop_beats[agent]) snoop_beats[agent] = 0;
      out_beats = '0;
      in_beats = '0;
      comp_seen = 1'b0;
      comp_ack_seen = 1'b0;
      dbuf_seen = 1'b0;
      order_ack_seen = 1'b0;
      write_comp_seen = 1'b0;
      aw_seen = 1'b0;
      b_seen = 1'b0;
      b_error = 1'b0;
      stash_req = 1'b0;
      stash_refused = 1'b0;
      stash_target = -1;
      stash_must_drop = 1'b0;
      stash_may_drop = 1'b0;
      stash_drop_reason = "";
      stash_offered = 1'b0;
      stash_offer_cycle = 0;
      stash_answer = 0;
      stash_txn = -1;
      stash_beats = '0;
      stash_state = ST_I;
      stash_ack_seen = 1'b0;
      stash_outcome = SO_NONE;
      stash_take_cycle = 0;
      stash_peak_lines = -1;
      stash_peak_cycle = 0;
    endfunction

    // Return every CA snooped so far
    function ca_mask_t sent();
      return sent_inv | sent_inv_home | sent_fwd;
    endfunction

    // Return every CA that must be snooped
    function ca_mask_t expected();
      ca_mask_t mask;
      mask = expect_inv | expect_inv_home;
      if (expect_fwd) mask[fwd_target] = 1'b1;
      return mask;
    endfunction

    // Tell whether every snoop was sent and answered
    function bit snoops_done();
      return sent() == expected() && answered == expected() && beats_done();
    endfunction

    // Tell whether every snoop data beat arrived
    function bit beats_done();
      for (int agent = 0; agent < NUM_CA; agent++) begin
        if (data_answer[agent] && snoop_beats[agent] != BEATS_PER_LINE) return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // Configuration copy
  logic [NUM_AGENTS-1:0][PART_W-1:0] agent_part;
  int unsigned pool_limit[NUM_PARTS];
  bit sweep_victims;

  // Partition map writes since reset, each with its completing cycle and the map it left
  localparam logic [APB_ADDR_W-1:0] PART_MAP_OFFSET = 12'h040;
  typedef struct {
    longint unsigned                   cycle;
    logic [NUM_AGENTS-1:0][PART_W-1:0] map;
  } map_write_t;
  logic [NUM_AGENTS-1:0][PART_W-1:0] reset_map;
  map_write_t map_writes[$];

  // Requests in each agent's request buffer in pick order, named when the CRD pulse picks them
  // Resent requests wait ahead of fresh ones, each group in arrival order. A null entry is a
  // request the model does not follow.
  typedef struct {
    txn_c            txn;
    bit              resent;
    longint unsigned arrival;
  } pick_entry_t;
  pick_entry_t pick_queue[NUM_AGENTS][$];
  longint pick_next;

  // Credits owed for requests dropped at the ingress for a broken rule
  // Such a request is never buffered, and its credit comes back in a cycle without a pick, which
  // the port does not show. While one is owed, a CRD pulse may be that return, so the picks named
  // meanwhile get no pick order.
  int unsigned drop_owed[NUM_AGENTS];

  // Cycle of each read ID's AR, and of the AR of the last completed fill of a line
  longint unsigned read_ar_cycle[logic [AXI_ID_W-1:0]];
  longint unsigned fill_ar[line_t];
  int unsigned writes_placed;
  int unsigned implicit_begins;

  // Last pool limit write of each partition
  bit limit_written[NUM_PARTS];
  longint unsigned limit_cycle[NUM_PARTS];

  // Register write in its access phase, applied at the edge that ends it
  bit write_pending;
  logic [APB_ADDR_W-1:0] write_addr;
  logic [APB_DATA_W-1:0] write_data;

  // Lines whose write data a test damaged in the data buffer
  bit buffer_error_lines[line_t];

  // Stash configuration, the outcomes counted and the stash txns that targets hold
  localparam logic [APB_ADDR_W-1:0] WAY_MASK_OFFSET = 12'h060;
  localparam logic [APB_ADDR_W-1:0] STASH_CTRL_OFFSET = 12'h0A0;
  logic [NUM_PARTS-1:0] stash_enable;
  logic [NUM_PARTS-1:0][SF_WAYS-1:0] way_mask;
  longint unsigned stash_config_cycle;
  bit stash_config_written;
  bit stash_errors_allowed;
  int unsigned stash_counts[4];
  int unsigned stash_uncertain_drops;
  int unsigned stash_writes;
  txn_c stash_keys[int unsigned];

  // Filter errors a test placed in a set, each open from its cycle until its row reads clean again
  typedef struct {
    logic [SET_W-1:0] set;
    longint unsigned  start;
    longint unsigned  finish;
    bit               open;
  } error_window_t;
  error_window_t error_windows[$];

  // Cancels by the cause that allows them, and drops that only a filter error allows
  int unsigned stash_busy_cancels;
  int unsigned stash_error_cancels;
  int unsigned stash_error_drops;

  // Directory and pool
  entry_t directory[line_t];
  entry_t ghost[line_t];
  ca_mask_t pending_inv[line_t];
  int unsigned pool_used[NUM_PARTS];
  int unsigned pool_total;

  // Transactions
  txn_c requests[int unsigned];
  txn_c by_htid[int];
  txn_c line_owner[line_t];
  txn_c writers[line_t][$];
  txn_c aw_txn[logic [AXI_ID_W-1:0]];
  txn_c open_victims[int];
  txn_c stream_acked[int][$];
  txn_c orphan_writes[line_t][$];
  bit partial_last[line_t];
  bit atomic_chain[line_t];
  int unsigned serial_next;
  txn_c deciding;

  // Memory reads
  longint unsigned last_read[line_t];
  line_t read_line_of_id[logic [AXI_ID_W-1:0]];
  bit read_error[line_t];

  // Credits
  int req_held[NUM_AGENTS];
  int rsp_in_taken;
  int dat_in_taken;
  int snp_credits;
  int rsp_out_credits;
  int dat_out_credits;
  int retried[NUM_AGENTS][NUM_QOS];
  int unsigned full_count_drops;
  int granted[NUM_AGENTS][NUM_QOS];

  // Statistics
  longint unsigned cycle;
  int unsigned reset_cycles;
  bit trace;
  int unsigned errors;
  int unsigned agent_errors;
  int unsigned announced_agent_faults;
  int unsigned transactions_checked;
  int unsigned finished_by_agent[NUM_AGENTS];
  int unsigned victims_checked;
  int unsigned case_count[int];

  assign error_count = errors;

  // Compile the large handlers as functions of their own
  // Inlined into the always block, they made one C++ function that took most of the testbench build.
  // A handler marked no_inline_task changes state outside its arguments, which is reported as IMPURE,
  // and its reads and writes are left out when the logic of a clock edge is ordered. The always block
  // reads every port and calls fail() itself, so the logic around the model is ordered as before. No
  // handler may be the only reader of a port or the only writer of a variable that an assign reads.
  // verilator lint_off IMPURE

  // Flag a home fault
  function automatic void fail(line_t line, string expected, string seen);
    errors++;
    $display("[%0t] REF MISMATCH line 0x%0h expected %s seen %s", $time, line, expected, seen);
  endfunction

  // Flag a testbench agent fault
  // A test that breaks a rule on purpose announces the fault beforehand, so that a run which stops at
  // the first error does not end there.
  function automatic void agent_fail(string message);
    if (announced_agent_faults > 0) begin
      announced_agent_faults--;
      $display("[%0t] REF AGENT RULE (announced) %s", $time, message);
      return;
    end
    errors++;
    agent_errors++;
    $display("[%0t] REF AGENT RULE %s", $time, message);
  endfunction

  // Name a transaction
  function automatic string name_of(txn_c txn);
    if (txn.victim) return $sformatf("victim htid %0d", txn.htid);
    return $sformatf("%s agent %0d txn %0d htid %0d", txn.req.opcode.name(), txn.req.src, txn.req.txn, txn.htid);
  endfunction

  // Return the request key
  function automatic int unsigned key_of(logic [AGENT_W-1:0] agent, logic [TXN_W-1:0] txn);
    return {agent, txn};
  endfunction

  // Set the partition of an agent
  function automatic void ref_set_agent_part(int agent, int part);
    map_write_t entry;

    // A map the test sets without a PART_MAP write counts from now
    if (agent_part[agent] != PART_W'(part)) begin
      entry.cycle = cycle;
      entry.map = agent_part;
      entry.map[agent] = PART_W'(part);
      map_writes.push_back(entry);
    end
    agent_part[agent] = PART_W'(part);
    stash_config_cycle = cycle;
    stash_config_written = 1'b1;
  endfunction

  // Return the partitions under which a request may have been admitted (Registers, partition map writes)
  // A request whose first snoop or answer left in cycle T or earlier was admitted under the map before
  // a write completing in T, one that arrived in T + 4 or later under the map after it.
  function automatic logic [NUM_PARTS-1:0] tracker_parts(txn_c txn);
    logic [NUM_PARTS-1:0] parts;
    int unsigned low;
    int unsigned high;
    longint unsigned first;
    first = txn.first_seen ? txn.first_message : cycle;
    low = 0;
    high = 0;
    foreach (map_writes[index]) begin
      if (map_writes[index].cycle + LIMIT_WINDOW <= txn.arrival) low = index + 1;
      if (map_writes[index].cycle < first) high = index + 1;
    end
    parts = '0;
    for (int unsigned count = low; count <= high; count++) begin
      parts[count == 0 ? reset_map[txn.req.src] : map_writes[count-1].map[txn.req.src]] = 1'b1;
    end
    return parts;
  endfunction

  // Return the lowest partition of a set
  function automatic logic [PART_W-1:0] lowest_part(logic [NUM_PARTS-1:0] parts);
    for (int part = 0; part < NUM_PARTS; part++) if (parts[part]) return PART_W'(part);
    return '0;
  endfunction

  // Note the first snoop or answer of a request
  function automatic void note_first_message(txn_c txn, longint unsigned when);
    if (txn.first_seen) return;
    txn.first_seen = 1'b1;
    txn.first_message = when;
  endfunction

  // Accept a drop or a cancel of any stash, for tests that damage the filter or its lookups
  function automatic void ref_allow_stash_errors(bit allow);
    stash_errors_allowed = allow;
  endfunction

  // Ways that a test poisoned, by set, until the poisoned-way clear
  logic [SF_WAYS-1:0] poisoned_ways[logic [SET_W-1:0]];
  int unsigned uncached_misses;

  // Note ways of a set that the test poisoned
  function automatic void ref_poison_ways(logic [SET_W-1:0] set, logic [SF_WAYS-1:0] ways);
    if (!poisoned_ways.exists(set)) poisoned_ways[set] = '0;
    poisoned_ways[set] |= ways;
  endfunction

  // Forget the poisoned ways once the poisoned-way clear has finished
  function automatic void ref_poison_cleared();
    poisoned_ways.delete();
  endfunction

  // Tell whether a miss of a partition finds every way of its mask poisoned (Poisoned way)
  function automatic bit mask_poisoned(line_t line, logic [PART_W-1:0] part);
    logic [SET_W-1:0] set;
    set = set_of(line);
    if (!poisoned_ways.exists(set) || way_mask[part] == '0) return 1'b0;
    return (way_mask[part] & ~poisoned_ways[set]) == '0;
  endfunction

  // Open a filter error window on a set, where a drop or a cancel is allowed
  function automatic void ref_filter_error_open(logic [SET_W-1:0] set);
    error_windows.push_back('{set: set, start: cycle, finish: 0, open: 1'b1});
  endfunction

  // Close the open filter error windows of a set once its row is clean
  function automatic void ref_filter_error_close(logic [SET_W-1:0] set);
    foreach (error_windows[index]) begin
      if (error_windows[index].open && error_windows[index].set == set) begin
        error_windows[index].open = 1'b0;
        error_windows[index].finish = cycle;
      end
    end
  endfunction

  // Tell whether a filter error was in the write's set at some time since it arrived
  function automatic bit filter_error_met(txn_c txn);
    foreach (error_windows[index]) begin
      if (error_windows[index].set == set_of(txn.line) &&
          (error_windows[index].open || error_windows[index].finish >= txn.arrival)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Describe the latest filter error window of the write's set
  function automatic string last_error_window(txn_c txn);
    string text;
    text = "no filter error placed in its set";
    foreach (error_windows[index]) begin
      if (error_windows[index].set == set_of(txn.line)) begin
        text = $sformatf("last filter error in its set from cycle %0d to %0d", error_windows[index].start,
                         error_windows[index].finish);
      end
    end
    return text;
  endfunction

  // Count one stash outcome and check that a write has only one
  function automatic void stash_settle(txn_c txn, stash_outcome_e outcome);
    if (txn.stash_outcome != SO_NONE) begin
      fail(txn.line, $sformatf("one stash outcome for %s", name_of(txn)), $sformatf(
           "%s after %s", outcome.name(), txn.stash_outcome.name()));
      return;
    end
    txn.stash_outcome = outcome;
    case (outcome)
      SO_TAKEN: stash_counts[STASH_TAKEN]++;
      SO_DECLINED: stash_counts[STASH_DECLINED]++;
      SO_DROPPED: stash_counts[STASH_DROPPED]++;
      default: stash_counts[STASH_CANCELLED]++;
    endcase
    if (trace) $display("[%0t] REF TRACE stash of %s %s", $time, name_of(txn), outcome.name());
  endfunction

  // Settle a stash as dropped where the home may have dropped it
  function automatic bit stash_take_drop(txn_c txn, string seen);
    if (!txn.stash_must_drop && !txn.stash_may_drop) begin
      if (!filter_error_met(txn)) begin
        fail(txn.line, $sformatf("a stash offer to ca%0d for %s", txn.stash_target, name_of(txn)),
             $sformatf("%s (arrival at cycle %0d, %s)", seen, txn.arrival, last_error_window(txn)));
        return 1'b0;
      end
      stash_error_drops++;
    end
    stash_settle(txn, SO_DROPPED);
    return 1'b1;
  endfunction

  // Predict at the lookup whether the home's checks must drop a stash
  // The write's partition is the one its tracker recorded at admission, which may be either side of a
  // partition map write, so the stash must be dropped only if it fails under every possible partition.
  function automatic void predict_stash(txn_c txn);
    /* verilator no_inline_task */
    logic [NUM_PARTS-1:0] parts;
    bit pass;
    bit fail_any;
    parts = tracker_parts(txn);
    txn.stash_must_drop = 1'b0;
    txn.stash_may_drop = stash_errors_allowed || sweep_victims;
    pass = 1'b0;
    fail_any = 1'b0;
    for (int part = 0; part < NUM_PARTS; part++) begin
      if (!parts[part]) continue;
      if (stash_enable[part] && int'(agent_part[txn.stash_target]) == part) pass = 1'b1;
      else fail_any = 1'b1;
    end
    if (!pass) begin
      txn.stash_must_drop = 1'b1;
      if (!stash_enable[lowest_part(parts)]) begin
        txn.stash_drop_reason = $sformatf("stashing off for partition %0d", lowest_part(parts));
      end else begin
        txn.stash_drop_reason = $sformatf("ca%0d in partition %0d, the write in %0d", txn.stash_target,
                                          agent_part[txn.stash_target], lowest_part(parts));
      end
    end else if (fail_any) begin
      txn.stash_may_drop = 1'b1;
    end

    // A configuration write near the lookup may be seen either way
    if (stash_config_written && stash_config_cycle + LIMIT_WINDOW >= txn.arrival) begin
      txn.stash_may_drop = 1'b1;
      if (txn.stash_must_drop) begin
        txn.stash_must_drop = 1'b0;
        txn.stash_drop_reason = {txn.stash_drop_reason, " near a configuration write"};
      end
    end
  endfunction

  // Return the partitions under which a stash that went ahead was admitted
  function automatic logic [NUM_PARTS-1:0] stash_parts(txn_c txn);
    logic [NUM_PARTS-1:0] parts;
    logic [NUM_PARTS-1:0] kept;
    parts = tracker_parts(txn);
    kept = '0;
    for (int part = 0; part < NUM_PARTS; part++) begin
      if (parts[part] && stash_enable[part] && int'(agent_part[txn.stash_target]) == part) kept[part] = 1'b1;
    end
    return kept != '0 ? kept : parts;
  endfunction

  // Check the merged line's flags once the line is final
  function automatic void predict_stash_merge(txn_c txn);
    for (int agent = 0; agent < NUM_CA; agent++) begin
      if (txn.expect_inv_home[agent] && txn.answered[agent] && !txn.data_answer[agent]) begin
        txn.stash_must_drop = 1'b1;
        txn.stash_drop_reason = $sformatf("the owner ca%0d answered without its line", agent);
      end
    end
    if (txn.req.opcode == REQ_WR_PARTIAL && txn.expect_inv_home == '0 && last_read.exists(txn.line) &&
        last_read[txn.line] >= txn.arrival && read_error.exists(txn.line) && read_error[txn.line]) begin
      txn.stash_must_drop = 1'b1;
      txn.stash_drop_reason = "the memory fill had an error";
    end
  endfunction

  // Count the other lines of a stash's set that are in flight
  function automatic int set_lines_in_flight(txn_c txn);
    logic [SET_W-1:0] set;
    bit lines[line_t];
    set = set_of(txn.line);
    foreach (requests[key]) begin
      if (requests[key] != txn && requests[key].state != TS_DONE && set_of(requests[key].line) == set &&
          requests[key].line != txn.line) begin
        lines[requests[key].line] = 1'b1;
      end
    end
    foreach (open_victims[htid]) begin
      if (set_of(open_victims[htid].line) == set && open_victims[htid].line != txn.line) lines[open_victims[htid].line] = 1'b1;
    end
    return lines.num();
  endfunction

  // Keep the busiest cycle of a taken stash's set
  function automatic void note_set_lines(txn_c txn);
    int lines;
    lines = set_lines_in_flight(txn);
    if (lines > txn.stash_peak_lines) begin
      txn.stash_peak_lines = lines;
      txn.stash_peak_cycle = cycle;
    end
  endfunction

  // Follow a taken stash's set until its first beat
  // The install lookup runs at some cycle between the take answer and the first beat, and lines of
  // the set can end before the beat shows its outcome.
  function automatic void watch_install(txn_c txn);
    if (txn.stash_answer == 1 && txn.stash_beats == '0) note_set_lines(txn);
  endfunction

  // Tell whether an install could have found every way of its mask busy
  // A filter error placed by the test in the set since the write arrived allows a cancel as well.
  function automatic bit cancel_possible(txn_c txn, output string detail);
    int unsigned ways;
    note_set_lines(txn);
    ways = $countones(way_mask[lowest_part(stash_parts(txn))]);

    // One more way may be held by a set reservation
    detail = $sformatf({"at most %0d other lines of set %0d in flight (cycle %0d) from the take answer at cycle %0d ",
                        "to the beat, %0d ways in ca%0d's mask"}, txn.stash_peak_lines, set_of(txn.line),
                       txn.stash_peak_cycle, txn.stash_take_cycle, ways, txn.stash_target);
    if (txn.stash_peak_lines + 1 >= int'(ways)) begin
      stash_busy_cancels++;
      return 1'b1;
    end
    if (filter_error_met(txn)) begin
      stash_error_cancels++;
      return 1'b1;
    end
    return stash_errors_allowed || sweep_victims;
  endfunction

  // Return the expected counts
  function automatic void ref_stash_counts(output int unsigned taken, output int unsigned declined,
                                           output int unsigned dropped, output int unsigned cancelled);
    taken = stash_counts[STASH_TAKEN];
    declined = stash_counts[STASH_DECLINED];
    dropped = stash_counts[STASH_DROPPED];
    cancelled = stash_counts[STASH_CANCELLED];
  endfunction

  // Check the stash count registers against the outcomes seen
  function automatic void ref_check_stash_counts(int unsigned taken, int unsigned declined, int unsigned dropped,
                                                 int unsigned cancelled);
    $display("REF stash counts read taken %0d declined %0d dropped %0d cancelled %0d", taken, declined, dropped,
             cancelled);
    $display("REF stash counts expected taken %0d declined %0d dropped %0d (%0d more possible) cancelled %0d",
             stash_counts[STASH_TAKEN], stash_counts[STASH_DECLINED], stash_counts[STASH_DROPPED],
             stash_uncertain_drops, stash_counts[STASH_CANCELLED]);
    if (taken != stash_counts[STASH_TAKEN])
      fail('0, $sformatf("STASH_TAKEN %0d", stash_counts[STASH_TAKEN]), $sformatf("%0d", taken));
    if (declined != stash_counts[STASH_DECLINED])
      fail('0, $sformatf("STASH_DECLINED %0d", stash_counts[STASH_DECLINED]), $sformatf("%0d", declined));
    if (dropped < stash_counts[STASH_DROPPED] || dropped > stash_counts[STASH_DROPPED] + stash_uncertain_drops)
      fail('0, $sformatf("STASH_DROPPED %0d to %0d", stash_counts[STASH_DROPPED],
                         stash_counts[STASH_DROPPED] + stash_uncertain_drops), $sformatf("%0d", dropped));
    if (cancelled != stash_counts[STASH_CANCELLED])
      fail('0, $sformatf("STASH_CANCELLED %0d", stash_counts[STASH_CANCELLED]), $sformatf("%0d", cancelled));
  endfunction

  // Take a stash offer
  function automatic void on_stash_offer(txn_c txn, snp_flit_t flit);
    /* verilator no_inline_task */
    if (!txn.stash_req || txn.victim) begin
      fail(flit.line, "SNP_STASH only for a stashing write", $sformatf("htid %0d of %s", flit.htid, name_of(txn)));
      return;
    end
    if (flit.line != txn.line) fail(txn.line, $sformatf("SNP_STASH for %s", name_of(txn)), $sformatf(
        "for line 0x%0h", flit.line));
    if (int'(flit.dst) != txn.stash_target)
      fail(txn.line, $sformatf("SNP_STASH to ca%0d", txn.stash_target), $sformatf("to %0d", flit.dst));
    if (txn.stash_offered) fail(txn.line, "one stash offer", $sformatf("second offer for %s", name_of(txn)));
    if (txn.in_beats != 2'b11 || !txn.snoops_done())
      fail(txn.line, "the offer after both write beats and every invalidation answer", name_of(txn));

    // Expect no offer before a partial write's memory fill
    // The model begins a write that snoops nothing at its RSPO_ORDER_ACK, which it takes after the SNP flit
    // of the same cycle, so a write not begun yet is left to the flag check below.
    if (txn.state inside {TS_ACTIVE, TS_RELEASED} && txn.in_beats == 2'b11 && txn.snoops_done() && !line_final(txn))
      fail(txn.line, "the offer after the memory fill of the partial write", name_of(txn));
    if (txn.aw_seen) fail(txn.line, "no memory write before the stash offer", name_of(txn));
    predict_stash_merge(txn);
    if (txn.stash_must_drop) fail(txn.line, $sformatf("the stash dropped (%s)", txn.stash_drop_reason), "SNP_STASH");
    txn.stash_offered = 1'b1;
    txn.stash_offer_cycle = cycle;
  endfunction

  // Take a stash answer of the target
  function automatic void on_stash_answer(txn_c txn, rsp_in_flit_t flit);
    /* verilator no_inline_task */
    int unsigned key;
    if (!txn.stash_req || !txn.stash_offered || txn.stash_answer != 0 || int'(flit.src) != txn.stash_target) begin
      agent_fail($sformatf("%s from %0d with no stash offer waiting (%s)", flit.opcode.name(), flit.src, name_of(txn)));
      return;
    end
    if (flit.opcode == RSPI_STASH_DECLINE) begin
      txn.stash_answer = 2;
      stash_settle(txn, SO_DECLINED);
      try_end(txn);
      return;
    end
    txn.stash_answer = 1;
    txn.stash_txn = int'(flit.txn);
    txn.stash_take_cycle = cycle;
    watch_install(txn);
    key = key_of(flit.src, flit.txn);

    // The target reserves a txn of its own and holds no request for the line
    if (requests.exists(key) && requests[key].state != TS_DONE)
      agent_fail($sformatf("ca%0d took a stash with txn %0d of its open %s", flit.src, flit.txn, name_of(requests[key])));
    if (stash_keys.exists(key)) agent_fail($sformatf("ca%0d took two stashes with txn %0d", flit.src, flit.txn));
    foreach (requests[other]) begin
      if (requests[other].req.src == flit.src && requests[other].line == txn.line && requests[other].state != TS_DONE &&
          !requests[other].dropped) begin
        agent_fail($sformatf("ca%0d took a stash of line 0x%0h while its %s was open", flit.src, txn.line,
                             name_of(requests[other])));
      end
    end
    stash_keys[key] = txn;
  endfunction

  // Take a stash beat to the target
  function automatic void on_stash_beat(txn_c txn, dat_out_flit_t flit);
    /* verilator no_inline_task */
    string detail;
    if (txn.stash_beats[flit.beat]) fail(txn.line, "each stash beat once", $sformatf("beat %0d twice", flit.beat));
    if (txn.stash_beats != '0 && flit.state != txn.stash_state) fail(txn.line, "stash beats of one state", name_of(txn));
    if (!(flit.state inside {ST_M, ST_I}))
      fail(txn.line, "stash beats in M or I", $sformatf("state %s", flit.state.name()));
    if (flit.err && !buffer_error_lines.exists(txn.line)) fail(txn.line, "stash beat err zero", name_of(txn));
    txn.stash_beats[flit.beat] = 1'b1;
    txn.stash_state = flit.state;
    if (txn.stash_beats != 2'b01 && txn.stash_beats != 2'b10) return;

    // Install in M, or cancel with the line written to memory
    if (flit.state == ST_M) begin
      if (txn.aw_seen) fail(txn.line, $sformatf("no memory write for the taken stash of %s", name_of(txn)), "an AXI write");
      remove_writer(txn);
      txn.expect_write = 1'b0;
      stash_settle(txn, SO_TAKEN);
      if (directory.exists(txn.line)) fail(txn.line, "the line invalid until the install", "a directory entry");
      make_sole_owner(txn.line, txn.stash_target, stash_parts(txn));
      publish(txn.line);
    end else begin
      if (!cancel_possible(txn, detail)) fail(txn.line, "a stash install with a free way", {"cancelled with ", detail});
      stash_settle(txn, SO_CANCELLED);
    end
  endfunction


  // Take a pool limit write from its access phase
  // The step applies it after the cycle's flits, so a request whose first snoop or answer leaves in
  // the access cycle T keeps the old limit.
  function automatic void take_pool_limit_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    /* verilator no_inline_task */
    int part;
    int unsigned limit;

    // Follow the partition map, which applies from the next admission
    if (addr == PART_MAP_OFFSET || addr == PART_MAP_OFFSET + 4) begin
      map_write_t entry;
      for (int slot = 0; slot < 16; slot++) begin
        int agent;
        agent = (addr == PART_MAP_OFFSET) ? slot : NUM_CA + slot;
        if (agent < NUM_AGENTS) agent_part[agent] = data[2*slot+:PART_W];
      end
      entry.cycle = cycle;
      entry.map = agent_part;
      map_writes.push_back(entry);
      stash_config_cycle = cycle;
      stash_config_written = 1'b1;
      return;
    end

    // Follow the stash enables, the stash count clear and the way masks
    if (addr == STASH_CTRL_OFFSET) begin
      stash_enable = data[NUM_PARTS-1:0];
      stash_config_cycle = cycle;
      stash_config_written = 1'b1;
      if (data[31]) foreach (stash_counts[index]) stash_counts[index] = 0;
      return;
    end
    if (addr >= WAY_MASK_OFFSET && addr < WAY_MASK_OFFSET + APB_ADDR_W'(4 * NUM_PARTS) && addr[1:0] == 2'b00) begin
      way_mask[(addr - WAY_MASK_OFFSET) >> 2] = data[SF_WAYS-1:0];
      return;
    end
    if (addr < POOL_LIMIT_OFFSET || addr >= POOL_LIMIT_OFFSET + APB_ADDR_W'(4 * NUM_PARTS) || addr[1:0] != 2'b00) begin
      return;
    end
    part = int'((addr - POOL_LIMIT_OFFSET) >> 2);
    limit = int'(data[POOL_LIMIT_FIELD_W-1:0]);
    pool_limit[part] = limit > POOL_VECTORS ? POOL_VECTORS : limit;
    limit_written[part] = 1'b1;
    limit_cycle[part] = cycle;
  endfunction

  // Tell whether the request being decided was in flight during a pool limit write
  // It arrived before T + 4 and begins after T, so the home may have decided it under either limit.
  function automatic bit limit_in_flight(int part);
    if (deciding == null || deciding.victim || !limit_written[part]) return 1'b0;
    return deciding.arrival < limit_cycle[part] + LIMIT_WINDOW;
  endfunction

  // Accept broadcast sweep victims on any line
  function automatic void ref_allow_sweep_victims(bit allow);
    sweep_victims = allow;
  endfunction

  // Expect err on the next write completion of a line whose buffer data a test damaged
  function automatic void ref_expect_buffer_error(line_t line);
    buffer_error_lines[line] = 1'b1;
  endfunction

  // Return the error count
  function automatic int unsigned ref_errors();
    return errors;
  endfunction

  // Count the ones of a mask
  function automatic int unsigned ones(ca_mask_t mask);
    return $countones(mask);
  endfunction

  // Return a one-hot CA mask
  function automatic ca_mask_t bit_of(int agent);
    ca_mask_t mask;
    mask = '0;
    if (agent >= 0 && agent < NUM_CA) mask[agent] = 1'b1;
    return mask;
  endfunction

  // Keep every CA to be invalidated covered until it answers
  function automatic void cover_snooped(txn_c txn);
    ca_mask_t snooped;
    snooped = txn.expect_inv | txn.expect_inv_home;
    if (txn.expect_fwd && txn.fwd_op == SNP_FWD_UNIQUE) snooped[txn.fwd_target] = 1'b1;
    if (snooped == '0) return;
    pending_inv[txn.line] = (pending_inv.exists(txn.line) ? pending_inv[txn.line] : '0) | snooped;
  endfunction

  // Publish the cover of a line and its possible owners to the filter monitor
  function automatic void publish(line_t line);
    ca_mask_t covered;
    ca_mask_t may_own;
    covered = pending_inv.exists(line) ? pending_inv[line] : '0;
    may_own = covered;
    if (directory.exists(line)) begin
      covered |= directory[line].sharers;
      if (directory[line].owner_valid) begin
        covered[directory[line].owner] = 1'b1;
        may_own[directory[line].owner] = 1'b1;
      end
      if (directory[line].mode == MODE_BCAST) covered = ALL_CA;
    end
    sb_dir_cover(line, covered, may_own);
  endfunction

  // Give back the pool vector of an entry
  function automatic void release_vector(line_t line);
    if (directory[line].mode == MODE_MAP) begin
      pool_used[directory[line].part]--;
      pool_total--;
      directory[line].mode = MODE_PTR;
    end
  endfunction

  // Drop an entry
  function automatic void invalidate_entry(line_t line);
    if (!directory.exists(line)) return;
    release_vector(line);
    directory.delete(line);
  endfunction

  // Make a CA the sole owner
  function automatic void make_sole_owner(line_t line, int agent, logic [NUM_PARTS-1:0] parts);
    if (directory.exists(line)) begin
      release_vector(line);
    end else begin
      directory[line].parts = parts;
      directory[line].part  = lowest_part(parts);
    end
    directory[line].mode = MODE_PTR;
    directory[line].flexible = 1'b0;
    directory[line].owner_valid = 1'b1;
    directory[line].owner = CA_W'(agent);
    directory[line].sharers = '0;
  endfunction

  // Add a sharer, taking a vector for the third
  // The home decides in pipeline order, which the port does not show. When the count is within
  // the number of open requests of the limit or of the pool size, the choice is kept flexible and
  // the first snoops or answers that tell the two modes apart settle it.
  function automatic void add_sharer(line_t line, int agent);
    entry_t entry;
    int unsigned slack;
    entry = directory[line];
    if (entry.mode == MODE_BCAST && !entry.flexible) return;
    entry.sharers[agent] = 1'b1;
    if (entry.mode == MODE_PTR && ones(entry.sharers) > 2) begin
      slack = requests.num();

      // An entry whose partition is not decided may be judged against the limit of any of its partitions
      for (int part = 0; part < NUM_PARTS; part++) begin
        if (!entry.parts[part]) continue;
        if (pool_limit[part] > 0 && pool_used[part] + slack >= pool_limit[part]
            && pool_used[part] < pool_limit[part] + slack) begin
          entry.flexible = 1'b1;
        end
        if (limit_in_flight(part)) entry.flexible = 1'b1;
        if ((pool_used[part] < pool_limit[part]) != (pool_used[entry.part] < pool_limit[entry.part])) begin
          entry.flexible = 1'b1;
        end
      end

      // The same holds near an empty pool, whichever partition took the other vectors
      if (pool_total + slack >= POOL_VECTORS && pool_total < POOL_VECTORS + slack) entry.flexible = 1'b1;
      if (pool_total < POOL_VECTORS && pool_used[entry.part] < pool_limit[entry.part]) begin
        entry.mode = MODE_MAP;
        pool_used[entry.part]++;
        pool_total++;
      end else begin
        entry.mode = MODE_BCAST;
      end
    end
    directory[line] = entry;
  endfunction

  // Remove a holder after an evict or write-back
  function automatic void remove_holder(line_t line, int agent);
    if (!directory.exists(line)) return;
    if (directory[line].owner_valid && directory[line].owner == CA_W'(agent)) begin
      directory[line].owner_valid = 1'b0;
    end else if (directory[line].mode != MODE_BCAST || directory[line].flexible) begin
      directory[line].sharers[agent] = 1'b0;
    end
    if (directory[line].mode == MODE_MAP && ones(directory[line].sharers) <= 2) release_vector(line);

    // Drop an entry with no holder left, a broadcast entry keeps its unknown sharers
    // A flexible entry that empties may still be broadcast at the home
    if (!directory[line].owner_valid && directory[line].sharers == '0 && directory[line].mode != MODE_BCAST) begin
      if (directory[line].flexible) begin
        ghost[line] = directory[line];
        ghost[line].mode = MODE_BCAST;
        ghost[line].flexible = 1'b0;
      end
      invalidate_entry(line);
    end
  endfunction

  // Tell whether a CA is listed
  function automatic bit listed(line_t line, int agent);
    if (!directory.exists(line)) return 1'b0;
    if (directory[line].owner_valid && directory[line].owner == CA_W'(agent)) return 1'b1;
    if (directory[line].mode == MODE_BCAST) return 1'b0;
    return directory[line].sharers[agent];
  endfunction

  // Return the CAs that may hold the line besides the owner
  function automatic ca_mask_t others(line_t line);
    if (!directory.exists(line)) return '0;
    if (directory[line].mode == MODE_BCAST) return ALL_CA;
    return directory[line].sharers;
  endfunction

  // Decide a read unique outcome
  function automatic void expect_unique(txn_c txn, int requester);
    /* verilator no_inline_task */
    entry_t entry;
    line_t  line;
    line = txn.line;
    if (!directory.exists(line)) begin
      txn.kind = CASE_UNIQUE_MEM;
      txn.data_beats = BEATS_PER_LINE;
      txn.grant = ST_E;
      txn.data_from_memory = 1'b1;
      txn.expect_comp_ack = 1'b1;
      if (mask_poisoned(line, lowest_part(tracker_parts(txn)))) begin
        txn.grant = ST_I;
        uncached_misses++;
        return;
      end
      make_sole_owner(line, requester, tracker_parts(txn));
      return;
    end
    entry = directory[line];
    if (txn.req.opcode == REQ_UPGRADE && entry.mode == MODE_BCAST && entry.owner_valid
        && entry.owner != CA_W'(requester)) begin
      // An upgrade covered only by a broadcast entry with an owner gets the owner's line from home
      txn.kind = CASE_UNIQUE_MEM;
      txn.expect_inv = ALL_CA & ~bit_of(requester) & ~bit_of(entry.owner);
      txn.expect_inv_home = bit_of(entry.owner);
      txn.data_beats = BEATS_PER_LINE;
      txn.grant = ST_M;
      txn.data_after_answers = 1'b1;
    end else if (entry.owner_valid && entry.owner != CA_W'(requester)) begin
      txn.kind = CASE_UNIQUE_FWD;
      txn.expect_fwd = 1'b1;
      txn.fwd_op = SNP_FWD_UNIQUE;
      txn.fwd_target = entry.owner;
      txn.expect_inv = others(line) & ~bit_of(requester) & ~bit_of(entry.owner);
      txn.expect_comp = 1'b1;
      txn.comp_state = ST_M;
    end else begin
      txn.kind = CASE_UNIQUE_MEM;
      txn.expect_inv = others(line) & ~bit_of(requester);
      if (entry.owner_valid) txn.expect_inv |= bit_of(entry.owner) & ~bit_of(requester);
      txn.data_beats = BEATS_PER_LINE;
      txn.grant = ST_E;
      txn.data_from_memory = 1'b1;
      txn.data_after_answers = 1'b1;
    end
    txn.expect_comp_ack = 1'b1;
    make_sole_owner(line, requester, entry.parts);
  endfunction

  // Decide the outcome of a request from the directory and apply its update
  function automatic void decide(txn_c txn);
    /* verilator no_inline_task */
    entry_t entry;
    line_t line;
    int requester;
    bit hit;
    line = txn.line;
    requester = int'(txn.req.src);
    hit = directory.exists(line);
    if (hit) entry = directory[line];
    case (txn.req.opcode)
      REQ_RD_SHARED: begin
        txn.expect_comp_ack = 1'b1;
        if (hit && entry.owner_valid) begin
          txn.kind = CASE_SHARED_FWD;
          txn.expect_fwd = 1'b1;
          txn.fwd_op = SNP_FWD_SHARED;
          txn.fwd_target = entry.owner;
          if (entry.owner == CA_W'(requester)) fail(line, "no read shared from the owner", name_of(txn));
          add_sharer(line, requester);
        end else if (hit) begin
          txn.kind = CASE_SHARED_MEM;
          txn.data_beats = BEATS_PER_LINE;
          txn.grant = ST_S;
          txn.data_from_memory = 1'b1;
          add_sharer(line, requester);
        end else if (mask_poisoned(line, lowest_part(tracker_parts(txn)))) begin
          // Serve the miss in I without an entry
          txn.kind = CASE_SHARED_MEM;
          txn.data_beats = BEATS_PER_LINE;
          txn.grant = ST_I;
          txn.data_from_memory = 1'b1;
          uncached_misses++;
        end else begin
          txn.kind = CASE_SHARED_MEM;
          txn.data_beats = BEATS_PER_LINE;
          txn.grant = ST_E;
          txn.data_from_memory = 1'b1;
          make_sole_owner(line, requester, tracker_parts(txn));
        end
      end
      REQ_RD_UNIQUE: expect_unique(txn, requester);
      REQ_UPGRADE: begin
        if (listed(line, requester)) begin
          txn.kind = CASE_UPGRADE;
          txn.expect_inv = others(line) & ~bit_of(requester);
          if (entry.owner_valid && entry.owner != CA_W'(requester)) txn.expect_inv |= bit_of(entry.owner);
          txn.expect_comp = 1'b1;
          txn.comp_state = entry.owner_valid ? ST_M : ST_E;
          txn.expect_comp_ack = 1'b1;
          make_sole_owner(line, requester, entry.parts);
        end else begin
          expect_unique(txn, requester);
        end
      end
      REQ_WRITE_BACK: begin
        if (hit && entry.owner_valid && entry.owner == CA_W'(requester)) begin
          txn.kind = CASE_WB_OWNER;
          txn.expect_write = 1'b1;
          remove_holder(line, requester);
        end else begin
          txn.kind = CASE_WB_STALE;
        end
      end
      REQ_EVICT: begin
        txn.kind = CASE_EVICT;
        txn.expect_comp = 1'b1;
        txn.comp_state = ST_I;
        remove_holder(line, requester);
      end
      REQ_RD_ONCE: begin
        txn.expect_comp_ack = 1'b1;
        if (hit && entry.owner_valid) begin
          txn.kind = CASE_ONCE_FWD;
          txn.expect_fwd = 1'b1;
          txn.fwd_op = SNP_FWD_ONCE;
          txn.fwd_target = entry.owner;
        end else begin
          txn.kind = CASE_ONCE_MEM;
          txn.data_beats = BEATS_PER_LINE;
          txn.grant = ST_I;
          txn.data_from_memory = 1'b1;
        end
      end
      REQ_WR_FULL: begin
        txn.kind = CASE_WRITE;
        txn.expect_write = 1'b1;
        txn.expect_inv = others(line);
        if (hit && entry.owner_valid) txn.expect_inv[entry.owner] = 1'b1;
        invalidate_entry(line);
      end
      REQ_WR_PARTIAL, REQ_ATOMIC: begin
        txn.kind = (txn.req.opcode == REQ_ATOMIC) ? CASE_ATOMIC : CASE_WRITE;

        // An atomic may leave its memory write to a writing successor, so its writes are
        // checked per line (see on_write_address)
        txn.expect_write = txn.req.opcode != REQ_ATOMIC;
        txn.expect_inv = others(line);
        if (hit && entry.owner_valid) begin
          txn.expect_inv_home = bit_of(entry.owner);
          txn.expect_inv &= ~bit_of(entry.owner);
        end
        if (txn.req.opcode == REQ_ATOMIC) begin
          txn.data_beats = 1;
          txn.grant = ST_I;
          txn.data_after_answers = 1'b1;
        end
        invalidate_entry(line);
      end
      default: fail(line, "a legal request", name_of(txn));
    endcase
    case_count[int'(txn.kind)]++;
  endfunction

  // Decide a victim's snoops from its entry
  function automatic void decide_victim(txn_c txn);
    /* verilator no_inline_task */
    line_t line;
    line = txn.line;
    txn.kind = CASE_VICTIM;
    txn.sweep_allowed = sweep_victims;
    if (!directory.exists(line)) begin
      if (!sweep_victims) fail(line, "a victim of a listed line", name_of(txn));
      txn.expect_inv_home = ALL_CA;
      return;
    end
    if (directory[line].mode == MODE_BCAST) begin
      txn.expect_inv_home = ALL_CA;
    end else begin
      txn.expect_inv = directory[line].sharers;
      if (directory[line].owner_valid) txn.expect_inv_home = bit_of(directory[line].owner);
    end
    invalidate_entry(line);
    case_count[int'(CASE_VICTIM)]++;
  endfunction

  // Keep the entry and the pool counts from before a decision
  function automatic void take_snapshot(txn_c txn);
    txn.snap_valid  = 1'b1;
    txn.snap_exists = directory.exists(txn.line);
    txn.snap_ghost  = !txn.snap_exists && ghost.exists(txn.line);
    if (txn.snap_exists) txn.snap = directory[txn.line];
    if (txn.snap_ghost) txn.snap = ghost[txn.line];
    if (ghost.exists(txn.line)) ghost.delete(txn.line);
    foreach (pool_used[part]) txn.pool_delta[part] = -int'(pool_used[part]);
    txn.total_delta = -int'(pool_total);
  endfunction

  function automatic void note_pool_delta(txn_c txn);
    foreach (pool_used[part]) txn.pool_delta[part] += int'(pool_used[part]);
    txn.total_delta += int'(pool_total);
  endfunction

  // Redo a decision with the other mode of a flexible entry, once
  // Returns 1 when the decision was redone.
  function automatic bit redecide(txn_c txn);
    /* verilator no_inline_task */
    entry_t entry;
    if (!txn.snap_valid || txn.flipped) return 1'b0;
    if (!txn.snap_ghost && !(txn.snap_exists && txn.snap.flexible)) return 1'b0;
    txn.flipped = 1'b1;
    foreach (pool_used[part]) pool_used[part] = int'(pool_used[part]) - txn.pool_delta[part];
    pool_total = int'(pool_total) - txn.total_delta;
    entry = txn.snap;
    if (txn.snap_ghost) begin
      // The ghost is already the broadcast alternative
    end else if (entry.mode == MODE_BCAST) begin
      if (ones(entry.sharers) > 2) begin
        entry.mode = MODE_MAP;
        pool_used[entry.part]++;
        pool_total++;
      end else begin
        entry.mode = MODE_PTR;
      end
    end else begin
      if (entry.mode == MODE_MAP) begin
        pool_used[entry.part]--;
        pool_total--;
      end
      entry.mode = MODE_BCAST;
    end
    entry.flexible = 1'b0;
    if (entry.mode == MODE_PTR && !entry.owner_valid && entry.sharers == '0) directory.delete(txn.line);
    else directory[txn.line] = entry;
    if (trace) $display("[%0t] REF TRACE redecide %s with line mode %s", $time, name_of(txn), entry.mode.name());

    // Forget the first expectations and decide again
    case_count[int'(txn.kind)]--;
    txn.expect_inv = '0;
    txn.expect_inv_home = '0;
    txn.expect_fwd = 1'b0;
    txn.data_beats = 0;
    txn.grant = ST_I;
    txn.data_from_memory = 1'b0;
    txn.data_after_answers = 1'b0;
    txn.expect_comp = 1'b0;
    txn.comp_state = ST_I;
    txn.expect_comp_ack = 1'b0;
    foreach (pool_used[part]) txn.pool_delta[part] = -int'(pool_used[part]);
    txn.total_delta = -int'(pool_total);
    deciding = txn;
    if (txn.victim) decide_victim(txn);
    else decide(txn);
    deciding = null;
    note_pool_delta(txn);
    cover_snooped(txn);
    publish(txn.line);
    return 1'b1;
  endfunction

  // Tell whether a snoop fits the expectations of a transaction
  function automatic bit snoop_fits(txn_c txn, snp_flit_t flit);
    ca_mask_t target;
    target = bit_of(flit.dst);
    case (flit.opcode)
      SNP_INV: return (txn.expect_inv & target) != '0;
      SNP_INV_HOME: return (txn.expect_inv_home & target) != '0 || txn.sweep_allowed;
      default: return txn.expect_fwd && txn.fwd_op == flit.opcode && txn.fwd_target == flit.dst[CA_W-1:0];
    endcase
  endfunction

  // Begin the admitted writes and atomics of a line that were picked ahead of a request
  // The home admits requests in the order it picks them from the request buffers, which the CRD pulses
  // show, and a write or an atomic with its data-buffer grant was admitted. One picked ahead of the
  // request is therefore ahead of it on the line, even when none of its lookup messages has left yet,
  // as for a partial write without snoops whose RSPO_ORDER_ACK waits on RSP_OUT.
  function automatic void begin_picked_ahead(txn_c txn);
    txn_c ahead[$];
    if (txn.victim || txn.unknown || txn.pick_order < 0) return;
    foreach (requests[key]) begin
      if (requests[key] != txn && requests[key].line == txn.line && requests[key].state == TS_ADMITTED &&
          requests[key].dbuf_seen && requests[key].pick_order >= 0 && requests[key].pick_order < txn.pick_order &&
          requests[key].req.opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL, REQ_ATOMIC}) begin
        int place;

        // Keep the list in pick order
        place = ahead.size();
        while (place > 0 && ahead[place-1].pick_order > requests[key].pick_order) place--;
        ahead.insert(place, requests[key]);
      end
    end
    foreach (ahead[index]) begin
      if (ahead[index].state != TS_ADMITTED) continue;
      implicit_begins++;
      if (trace) $display("[%0t] REF TRACE %s picked ahead of %s begins first", $time, name_of(ahead[index]),
                          name_of(txn));
      ahead[index].sent_inv = '0;
      ahead[index].sent_inv_home = '0;
      ahead[index].sent_fwd = '0;
      begin_txn(ahead[index]);
      try_end(ahead[index]);
    end
  endfunction

  // Check that a line is free for a new transaction
  function automatic void claim_line(txn_c txn);
    /* verilator no_inline_task */
    txn_c previous;
    txn_c closing  [$];
    begin_picked_ahead(txn);
    foreach (open_victims[htid]) begin
      if (open_victims[htid].line == txn.line && open_victims[htid] != txn) closing.push_back(open_victims[htid]);
    end
    foreach (closing[index]) close_victim(closing[index], "a later transaction on the line began");

    // A stash settled since the write's last message may already let its line go
    if (line_owner.exists(txn.line) && !line_owner[txn.line].victim &&
        line_owner[txn.line].kind inside {CASE_WRITE, CASE_ATOMIC}) begin
      try_end(line_owner[txn.line]);
    end
    if (line_owner.exists(txn.line)) begin
      previous = line_owner[txn.line];

      // A successor woken early behind a partial stashing write shows that the home dropped the stash
      if (!previous.victim && previous.stash_req && previous.stash_outcome == SO_NONE && !previous.stash_offered &&
          (previous.stash_may_drop || filter_error_met(previous)) && previous.req.opcode == REQ_WR_PARTIAL &&
          line_final(previous)) begin
        if (!previous.stash_may_drop) stash_error_drops++;
        stash_settle(previous, SO_DROPPED);
        release_line(previous);
        line_owner[txn.line] = txn;
        return;
      end
      fail(txn.line, $sformatf("%s to wait for %s", name_of(txn), name_of(previous)),
           "two transactions active on one line");
    end
    line_owner[txn.line] = txn;
  endfunction

  // Take a memory write that was seen before its transaction's first message
  function automatic void adopt_orphan_write(txn_c txn);
    txn_c orphan;
    if (!orphan_writes.exists(txn.line)) return;
    orphan = orphan_writes[txn.line].pop_front();
    if (orphan_writes[txn.line].size() == 0) orphan_writes.delete(txn.line);
    txn.aw_seen = 1'b1;
    txn.b_seen  = orphan.b_seen;
    txn.b_error = orphan.b_error;
    if (aw_txn.exists(orphan.htid) && aw_txn[orphan.htid] == orphan) aw_txn[orphan.htid] = txn;
    if (txn.b_seen) remove_writer(txn);
  endfunction

  // Stop expecting a memory write from a transaction
  function automatic void remove_writer(txn_c txn);
    if (!writers.exists(txn.line)) return;
    foreach (writers[txn.line][index]) begin
      if (writers[txn.line][index] == txn) begin
        writers[txn.line].delete(index);
        break;
      end
    end
    if (writers[txn.line].size() == 0) writers.delete(txn.line);
  endfunction

  // Check that a finished transaction got everything it was owed
  function automatic void check_complete(txn_c txn);
    logic [1:0] beats_owed;
    beats_owed = (txn.data_beats == BEATS_PER_LINE) ? 2'b11 : (txn.data_beats == 1) ? 2'b01 : 2'b00;
    if (!txn.snoops_done()) begin
      fail(txn.line, $sformatf("snoops 0x%04h all answered for %s", txn.expected(), name_of(txn)), $sformatf(
           "sent 0x%04h answered 0x%04h", txn.sent(), txn.answered));
    end
    if ($countones(txn.out_beats) != $countones(beats_owed)) begin
      fail(txn.line, $sformatf("%0d DAT_OUT beats for %s", txn.data_beats, name_of(txn)), $sformatf(
           "beats 0x%0h", txn.out_beats));
    end
    if (txn.expect_comp && !txn.comp_seen) fail(txn.line, $sformatf("RSPO_COMP for %s", name_of(txn)), "none");
    if (txn.kind == CASE_WB_OWNER && !txn.dbuf_seen) fail(txn.line, "RSPO_DBUF_GRANT", "none");
    if (txn.kind == CASE_WRITE && !txn.order_ack_seen) fail(txn.line, "RSPO_ORDER_ACK", "none");
  endfunction

  // Start a transaction at its first lookup message
  function automatic void begin_txn(txn_c txn);
    /* verilator no_inline_task */
    event_t replay[$];
    claim_line(txn);
    txn.state = TS_ACTIVE;
    txn.begun = cycle;
    txn.identified = 1'b1;
    txn.chain_successor = partial_last.exists(txn.line);
    take_snapshot(txn);
    deciding = txn;
    decide(txn);
    deciding = null;
    note_pool_delta(txn);
    if (txn.stash_req) predict_stash(txn);
    if (trace) begin
      $display("[%0t] REF TRACE begin %s as %s inv 0x%04h inv_home 0x%04h fwd %0d", $time, name_of(txn),
               txn.kind.name(), txn.expect_inv, txn.expect_inv_home, txn.expect_fwd ? int'(txn.fwd_target) : -1);
    end
    cover_snooped(txn);
    if (txn.kind inside {CASE_ATOMIC} || txn.req.opcode == REQ_WR_PARTIAL) partial_last[txn.line] = 1'b1;
    else if (partial_last.exists(txn.line)) partial_last.delete(txn.line);

    // Close a line's atomic chain once a request that is not woken early begins
    // Such a request starts after every earlier write of its line has been answered.
    if (!txn.chain_successor && txn.kind != CASE_ATOMIC && txn.req.opcode != REQ_WR_PARTIAL) begin
      atomic_chain.delete(txn.line);
    end
    // Take the writes that the chain's first atomic issued before its answer
    if (txn.kind == CASE_ATOMIC) begin
      atomic_chain[txn.line] = 1'b1;
      if (orphan_writes.exists(txn.line)) orphan_writes.delete(txn.line);
    end
    if (txn.expect_write) begin
      writers[txn.line].push_back(txn);
      adopt_orphan_write(txn);
    end
    publish(txn.line);

    // Replay what arrived before the requester was known
    replay = txn.pending;
    txn.pending.delete();
    foreach (replay[index]) begin
      case (replay[index].kind)
        EV_SNP: on_snoop(txn, snp_flit_t'(replay[index].bits[SNP_FLIT_W-1:0]));
        EV_RSP_IN: on_rsp_in(txn, rsp_in_flit_t'(replay[index].bits[RSP_IN_FLIT_W-1:0]));
        default: on_dat_in(txn, dat_in_flit_t'(replay[index].bits));
      endcase
    end
  endfunction

  // Free the line once no later transaction has to wait
  function automatic void release_line(txn_c txn);
    if (line_owner.exists(txn.line) && line_owner[txn.line] == txn) line_owner.delete(txn.line);
    if (txn.state == TS_ACTIVE) txn.state = TS_RELEASED;
  endfunction

  // Let the agent reuse the txn once it has nothing more to send or receive
  function automatic void retire_key(txn_c txn);
    int unsigned key;
    if (txn.victim) return;
    key = key_of(txn.req.src, txn.req.txn);
    if (requests.exists(key) && requests[key] == txn) requests.delete(key);
  endfunction

  // Finish a transaction
  function automatic void finish(txn_c txn);
    /* verilator no_inline_task */
    if (trace) $display("[%0t] REF TRACE end %s", $time, name_of(txn));
    check_complete(txn);
    if (txn.stash_req && txn.stash_outcome == SO_NONE) fail(txn.line, $sformatf("one stash outcome for %s", name_of(txn)), "none");
    release_line(txn);
    txn.state = TS_DONE;
    if (txn.htid >= 0 && by_htid.exists(txn.htid) && by_htid[txn.htid] == txn) by_htid.delete(txn.htid);
    retire_key(txn);
    transactions_checked++;
    if (!txn.victim && txn.req.src < NUM_AGENTS) finished_by_agent[txn.req.src]++;
  endfunction

  // Tell whether a write's line is final as seen at the ports (Requests on one line)
  // Both agent beats have arrived and every invalidated CA has answered, with its beats. A partial write
  // merges over the owner's line, over a predecessor's copy, or over the memory fill of a read sent
  // after the write arrived.
  function automatic bit line_final(txn_c txn);
    if (txn.kind != CASE_WRITE || !(txn.state inside {TS_ACTIVE, TS_RELEASED, TS_DONE})) return 1'b0;
    if (txn.in_beats != 2'b11 || !txn.snoops_done()) return 1'b0;
    if (txn.req.opcode == REQ_WR_FULL || txn.expect_inv_home != '0 || txn.chain_successor) return 1'b1;
    return fill_ar.exists(txn.line) && fill_ar[txn.line] >= txn.arrival;
  endfunction

  // Place a write in the line's write order, with the bytes of its DAT_IN beats
  // A full write writes zero in the bytes that it sent without an enable (I/O requests, Writes).
  function automatic void place_write(txn_c txn);
    line_data_t data;
    line_mask_t mask;
    data = txn.write_data;
    mask = txn.write_mask;
    if (txn.req.opcode == REQ_WR_FULL) begin
      for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        if (!mask[byte_index]) data[byte_index*8+:8] = 8'h00;
      end
      mask = '1;
    end
    sb_write(txn.line, mask, data, int'(txn.req.src));
    txn.placed = 1'b1;
    writes_placed++;
    if (trace) $display("[%0t] REF TRACE place %s in the write order of line 0x%0h", $time, name_of(txn), txn.line);
  endfunction

  // Take the last beat of a memory read, which may be the fill that makes a partial write's line final
  function automatic void on_fill(logic [AXI_ID_W-1:0] id);
    line_t line;
    line = read_line_of_id[id];
    fill_ar[line] = read_ar_cycle.exists(id) ? read_ar_cycle[id] : 0;
    if (line_owner.exists(line) && !line_owner[line].victim && line_owner[line].kind == CASE_WRITE) begin
      try_end(line_owner[line]);
    end
  endfunction

  // Check everything owed and end a transaction when its tracker would end
  function automatic void try_end(txn_c txn);
    /* verilator no_inline_task */
    bit done;
    if (txn.victim || !txn.identified || txn.state == TS_DONE) return;
    case (txn.kind)
      CASE_SHARED_FWD, CASE_ONCE_FWD: done = txn.snoops_done() && txn.comp_ack_seen;
      CASE_SHARED_MEM, CASE_ONCE_MEM, CASE_UNIQUE_MEM: done = txn.comp_ack_seen;
      CASE_UNIQUE_FWD, CASE_UPGRADE: done = txn.snoops_done() && txn.comp_seen && txn.comp_ack_seen;
      CASE_WB_OWNER: done = txn.in_beats == 2'b11 && txn.b_seen;
      CASE_WB_STALE, CASE_EVICT: done = 1'b1;
      CASE_WRITE: begin
        // Place the write once its line is final, and wake a partial write's successor then
        // The successor does not wait for RSPO_ORDER_ACK (Requests on one line), and only once the
        // stash is no longer taken.
        if (line_final(txn)) begin
          if (!txn.placed) place_write(txn);

          // Judge the merged line's flags once the line is final
          // A partial write with no owner merges over its memory fill, so a fill error is known only now.
          if (txn.stash_req && txn.stash_outcome == SO_NONE && !txn.stash_offered) predict_stash_merge(txn);
          if (txn.req.opcode == REQ_WR_PARTIAL && (!txn.stash_req || txn.stash_must_drop ||
              txn.stash_outcome inside {SO_DECLINED, SO_DROPPED, SO_CANCELLED})) begin
            release_line(txn);
          end
        end
        done = (txn.b_seen || txn.stash_outcome == SO_TAKEN) && txn.write_comp_seen;
        if (txn.stash_outcome inside {SO_TAKEN, SO_CANCELLED} && !txn.stash_ack_seen) done = 1'b0;
      end
      CASE_ATOMIC: begin
        if (txn.snoops_done() && txn.in_beats != 2'b00) release_line(txn);
        done = txn.out_beats != 2'b00;
      end
      default: done = 1'b0;
    endcase
    if (done) finish(txn);
  endfunction

  // Close a victim and check its snoops
  function automatic void close_victim(txn_c txn, string cause);
    /* verilator no_inline_task */
    bit sweep;
    sweep = txn.sweep_allowed && txn.sent_inv_home == ALL_CA && txn.sent_inv == '0;
    if (!sweep && (txn.sent_inv != txn.expect_inv || txn.sent_inv_home != txn.expect_inv_home)) begin
      fail(txn.line, $sformatf("victim snoops inv 0x%04h inv_home 0x%04h", txn.expect_inv, txn.expect_inv_home),
           $sformatf("inv 0x%04h inv_home 0x%04h (%s)", txn.sent_inv, txn.sent_inv_home, cause));
    end
    if (txn.answered != txn.sent() || !txn.beats_done()) begin
      fail(txn.line, "every victim snoop answered", $sformatf(
           "answered 0x%04h of 0x%04h (%s)", txn.answered, txn.sent(), cause));
    end
    if (txn.dirty_answer != '0 && !txn.b_seen) begin
      fail(txn.line, "the victim's dirty data written before the line is used", cause);
    end
    if (txn.dirty_answer == '0 && txn.aw_seen) fail(txn.line, "no memory write for a clean victim", cause);
    remove_writer(txn);
    if (open_victims.exists(txn.htid) && open_victims[txn.htid] == txn) open_victims.delete(txn.htid);
    if (by_htid.exists(txn.htid) && by_htid[txn.htid] == txn) by_htid.delete(txn.htid);
    if (line_owner.exists(txn.line) && line_owner[txn.line] == txn) line_owner.delete(txn.line);
    txn.state = TS_DONE;
    victims_checked++;
  endfunction

  // Check one snoop of a transaction
  function automatic void on_snoop(txn_c txn, snp_flit_t flit);
    /* verilator no_inline_task */
    ca_mask_t target;
    target = bit_of(flit.dst);
    if (!snoop_fits(txn, flit)) void'(redecide(txn));
    if (flit.line != txn.line)
      fail(txn.line, $sformatf("snoop of %s", name_of(txn)), $sformatf("snoop for line 0x%0h", flit.line));
    if ((txn.sent() & target) != '0) fail(txn.line, "one snoop per CA", $sformatf("second snoop to %0d", flit.dst));
    case (flit.opcode)
      SNP_INV: begin
        txn.sent_inv |= target;
        if ((txn.expect_inv & target) == '0) begin
          fail(txn.line, $sformatf("no SNP_INV to %0d for %s", flit.dst, name_of(txn)), "SNP_INV");
        end
      end
      SNP_INV_HOME: begin
        txn.sent_inv_home |= target;
        if ((txn.expect_inv_home & target) == '0 && !txn.sweep_allowed) begin
          fail(txn.line, $sformatf("no SNP_INV_HOME to %0d for %s", flit.dst, name_of(txn)), "SNP_INV_HOME");
        end
      end
      default: begin
        txn.sent_fwd |= target;
        if (!txn.expect_fwd || txn.fwd_op != flit.opcode || txn.fwd_target != flit.dst[CA_W-1:0]) begin
          fail(txn.line, txn.expect_fwd ? $sformatf("%s to %0d", txn.fwd_op.name(), txn.fwd_target
               ) : "no forwarding snoop", $sformatf("%s to %0d", flit.opcode.name(), flit.dst));
        end
        if (!txn.victim && (flit.fwd_agent != txn.req.src || flit.fwd_txn != txn.req.txn)) begin
          fail(txn.line, $sformatf("forward to agent %0d txn %0d", txn.req.src, txn.req.txn), $sformatf(
               "forward to agent %0d txn %0d", flit.fwd_agent, flit.fwd_txn));
        end
      end
    endcase

    // Keep an invalidated CA covered until it answers
    if (flit.opcode inside {SNP_INV, SNP_INV_HOME, SNP_FWD_UNIQUE} && flit.dst < NUM_CA) begin
      pending_inv[txn.line] = (pending_inv.exists(txn.line) ? pending_inv[txn.line] : '0) | target;
      publish(txn.line);
    end
  endfunction

  // Check one inbound response of a transaction
  function automatic void on_rsp_in(txn_c txn, rsp_in_flit_t flit);
    /* verilator no_inline_task */
    ca_mask_t source;
    source = bit_of(flit.src);

    // Stash answers and the target's acknowledgment of the stash beats
    if (flit.opcode inside {RSPI_STASH_TAKE, RSPI_STASH_DECLINE}) begin
      if (txn.victim) agent_fail($sformatf("%s from %0d for a victim", flit.opcode.name(), flit.src));
      else on_stash_answer(txn, flit);
      return;
    end

    // Settle a waiting stash as a decline on any other response of its target
    // Every invalidated CA has answered before the offer, so the target owes the write nothing else.
    if (!txn.victim && txn.stash_req && txn.stash_offered && txn.stash_answer == 0 &&
        int'(flit.src) == txn.stash_target &&
        flit.opcode inside {RSPI_SNP_ACK, RSPI_SNP_FWD, RSPI_SNP_DATA, RSPI_COMP_ACK}) begin
      agent_fail($sformatf("%s from ca%0d to the stash offer of %s", flit.opcode.name(), flit.src, name_of(txn)));
      txn.stash_answer = 3;
      stash_settle(txn, SO_DECLINED);
      try_end(txn);
      return;
    end
    if (flit.opcode == RSPI_COMP_ACK && !txn.victim && txn.stash_req && txn.stash_answer == 1 &&
        int'(flit.src) == txn.stash_target) begin
      if (txn.stash_beats != 2'b11) agent_fail($sformatf("RSPI_COMP_ACK before both stash beats of %s", name_of(txn)));
      if (txn.stash_ack_seen) agent_fail($sformatf("second stash RSPI_COMP_ACK for %s", name_of(txn)));
      txn.stash_ack_seen = 1'b1;
      if (stash_keys.exists(key_of(flit.src, TXN_W'(txn.stash_txn)))) stash_keys.delete(key_of(flit.src, TXN_W'(txn.stash_txn)));
      try_end(txn);
      return;
    end
    if (flit.opcode == RSPI_COMP_ACK) begin
      if (txn.victim || !txn.expect_comp_ack || flit.src != txn.req.src) begin
        agent_fail($sformatf("RSPI_COMP_ACK from %0d for %s", flit.src, name_of(txn)));
        return;
      end
      if (txn.comp_ack_seen) agent_fail($sformatf("second RSPI_COMP_ACK for %s", name_of(txn)));
      if (txn.data_beats != 0 && txn.out_beats != 2'b11)
        agent_fail($sformatf("RSPI_COMP_ACK before data for %s", name_of(txn)));
      if (txn.expect_comp && !txn.comp_seen)
        agent_fail($sformatf("RSPI_COMP_ACK before RSPO_COMP for %s", name_of(txn)));
      txn.comp_ack_seen = 1'b1;
      retire_key(txn);
      try_end(txn);
      return;
    end

    // Match a snoop answer
    if ((txn.sent() & source) == '0 || (txn.answered & source) != '0) begin
      agent_fail($sformatf("%s from %0d without a snoop for %s", flit.opcode.name(), flit.src, name_of(txn)));
      return;
    end
    txn.answered |= source;
    if ((txn.sent_fwd & source) != '0 && flit.opcode != RSPI_SNP_FWD) begin
      fail(txn.line, $sformatf("owner %0d able to forward for %s", flit.src, name_of(txn)), flit.opcode.name());
    end
    if ((txn.sent_inv & source) != '0 && flit.opcode != RSPI_SNP_ACK) begin
      agent_fail($sformatf("%s to SNP_INV from %0d", flit.opcode.name(), flit.src));
    end
    if ((txn.sent_inv_home & source) != '0 && !(flit.opcode inside {RSPI_SNP_ACK, RSPI_SNP_DATA})) begin
      agent_fail($sformatf("%s to SNP_INV_HOME from %0d", flit.opcode.name(), flit.src));
    end
    if (flit.opcode != RSPI_SNP_DATA && flit.src < NUM_CA && txn.snoop_beats[flit.src] != 0) begin
      agent_fail($sformatf("snoop beats from %0d followed by %s", flit.src, flit.opcode.name()));
    end
    if (flit.opcode == RSPI_SNP_DATA) begin
      txn.data_answer |= source;
      if (flit.dirty) txn.dirty_answer |= source;
    end

    // Uncover a CA once it has answered an invalidation
    if (pending_inv.exists(txn.line) && (pending_inv[txn.line] & source) != '0) begin
      pending_inv[txn.line] &= ~source;
      if (pending_inv[txn.line] == '0) pending_inv.delete(txn.line);
      publish(txn.line);
    end
    try_end(txn);
  endfunction

  // Check one inbound data beat of a transaction
  function automatic void on_dat_in(txn_c txn, dat_in_flit_t flit);
    /* verilator no_inline_task */
    int agent;
    agent = int'(flit.src);
    if (flit.kind == DATI_SNOOP) begin
      if (agent >= NUM_CA || (txn.sent_inv_home & bit_of(agent)) == '0) begin
        agent_fail($sformatf("snoop data from %0d without SNP_INV_HOME for %s", agent, name_of(txn)));
        return;
      end
      if ((txn.answered & bit_of(agent)) != '0 && (txn.data_answer & bit_of(agent)) == '0) begin
        agent_fail($sformatf("snoop beat from %0d after an answer without data", agent));
        return;
      end
      if (txn.snoop_beats[agent] == BEATS_PER_LINE) begin
        agent_fail($sformatf("third snoop beat from %0d", agent));
        return;
      end
      txn.snoop_beats[agent]++;
    end else begin
      if (txn.victim || flit.src != txn.req.src || !txn.dbuf_seen) begin
        agent_fail($sformatf("write beat from %0d without a grant for %s", agent, name_of(txn)));
        return;
      end
      if (txn.in_beats[flit.beat]) agent_fail($sformatf("write beat %0d sent twice for %s", flit.beat, name_of(txn)));
      txn.in_beats[flit.beat] = 1'b1;
      txn.write_data[flit.beat*BEAT_W+:BEAT_W] = flit.data;
      txn.write_mask[flit.beat*BEAT_BYTES+:BEAT_BYTES] = flit.be;
      if (txn.kind == CASE_WB_OWNER && txn.in_beats == 2'b11) retire_key(txn);
      if (txn.req.opcode == REQ_ATOMIC && flit.beat != txn.req.addr[5]) begin
        agent_fail($sformatf("atomic operand in beat %0d for %s", flit.beat, name_of(txn)));
      end
      if ((txn.req.opcode inside {REQ_WRITE_BACK, REQ_WR_FULL}) && flit.be != '1) begin
        agent_fail($sformatf("partial byte enables on a full write for %s", name_of(txn)));
      end
    end
    if (!txn.victim) try_end(txn);
  endfunction

  // Accept a request
  function automatic void on_request(req_flit_t flit);
    /* verilator no_inline_task */
    txn_c txn;
    int unsigned key;
    bit is_ca;
    line_t line;
    int place;
    bit malformed;
    is_ca = flit.src < NUM_CA;
    line  = flit.addr[PA_W-1:LINE_OFFSET_W];
    key   = key_of(flit.src, flit.txn);
    if (flit.src >= NUM_AGENTS) begin
      agent_fail($sformatf("request from agent %0d", flit.src));
      return;
    end

    // Drop a request sent without a credit, which gets no credit back
    if (req_held[flit.src] >= REQ_CREDITS) begin
      agent_fail($sformatf("agent %0d sent a request without a credit", flit.src));
      return;
    end
    req_held[flit.src]++;

    // Find a request the ingress drops for a broken rule
    malformed = !(flit.opcode inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE, REQ_WRITE_BACK, REQ_EVICT,
                                      REQ_RD_ONCE, REQ_WR_FULL, REQ_WR_PARTIAL, REQ_ATOMIC});
    if (is_ca && (flit.opcode inside {REQ_RD_ONCE, REQ_WR_FULL, REQ_WR_PARTIAL})) malformed = 1'b1;
    if (!is_ca && (flit.opcode inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE, REQ_WRITE_BACK, REQ_EVICT})) begin
      malformed = 1'b1;
    end
    if (flit.opcode == REQ_ATOMIC) begin
      if (flit.amo == 3'd7 || flit.addr[2:0] != '0 || (flit.amo == AMO_CAS && flit.addr[3] != 1'b0)) begin
        malformed = 1'b1;
      end
    end else if (flit.addr[LINE_OFFSET_W-1:0] != '0) begin
      malformed = 1'b1;
    end

    // Queue a resent request behind the agent's earlier resent ones, ahead of its fresh ones
    place = -1;
    if (malformed) begin
      drop_owed[flit.src]++;
    end else begin
      place = pick_queue[flit.src].size();
      if (!flit.allow_retry) begin
        place = 0;
        while (place < pick_queue[flit.src].size() && pick_queue[flit.src][place].resent) place++;
      end
      pick_queue[flit.src].insert(place, '{txn: null, resent: !flit.allow_retry, arrival: cycle});
    end

    // Resend of a retried request
    if (!flit.allow_retry && !malformed) begin
      if (!requests.exists(key) || requests[key].state != TS_RETRIED) begin
        agent_fail($sformatf("agent %0d txn %0d resent without a retry", flit.src, flit.txn));
        return;
      end
      if (granted[flit.src][flit.qos] == 0) begin
        agent_fail($sformatf("agent %0d resent class %0d without a grant", flit.src, flit.qos));
        requests[key].dropped = 1'b1;
        return;
      end
      // The agent resends the oldest retried request of the class first
      foreach (requests[other]) begin
        if (requests[other].state == TS_RETRIED && requests[other].req.src == flit.src &&
            requests[other].req.qos == flit.qos && requests[other].serial < requests[key].serial) begin
          agent_fail($sformatf("agent %0d resent txn %0d ahead of its older retried txn %0d of class %0d", flit.src,
                               flit.txn, requests[other].req.txn, flit.qos));
        end
      end
      granted[flit.src][flit.qos]--;
      retried[flit.src][flit.qos]--;
      requests[key].state = TS_WAITING;
      requests[key].req   = flit;
      requests[key].pick_order = -1;
      pick_queue[flit.src][place].txn = requests[key];

      // A resent request arrives again, and register windows count from this arrival
      requests[key].arrival = cycle;
      return;
    end

    // A fresh request refused while its class's pending retry count is full is dropped (code 11)
    if (retried[flit.src][flit.qos] >= RETRY_PENDING_MAX) begin
      full_count_drops++;
      $display("[%0t] REF request of agent %0d txn %0d class %0d meets a full pending retry count and is dropped",
               $time, flit.src, flit.txn, flit.qos);
      return;
    end

    // A target holds its stash txn until both stash beats have arrived
    if (stash_keys.exists(key)) begin
      agent_fail($sformatf("agent %0d reused txn %0d of the stash of %s", flit.src, flit.txn, name_of(stash_keys[key])));
    end

    // New request
    // The agent may reuse a txn once it has sent RSPI_COMP_ACK or its write-back data, and the new
    // request can reach the home first, so a transaction that only waits for those lets go of the txn.
    if (requests.exists(key) && requests[key].state == TS_ACTIVE && !requests[key].comp_ack_seen
        && requests[key].kind inside {CASE_SHARED_FWD, CASE_SHARED_MEM, CASE_UNIQUE_FWD,
                                      CASE_UNIQUE_MEM, CASE_UPGRADE, CASE_ONCE_FWD, CASE_ONCE_MEM,
                                      CASE_WB_OWNER}) begin
      requests.delete(key);
    end
    if (requests.exists(key)) begin
      agent_fail($sformatf(
                 "agent %0d reused txn %0d of %s in state %s (%s)",
                 flit.src,
                 flit.txn,
                 name_of(
                     requests[key]
                 ),
                 requests[key].state.name(),
                 requests[key].kind.name()
                 ));
      requests.delete(key);
    end
    txn = new();
    txn.serial = serial_next++;
    txn.req = flit;
    txn.line = line;
    txn.arrival = cycle;
    requests[key] = txn;
    if (place >= 0) pick_queue[flit.src][place].txn = txn;

    // Mark a request the home must drop
    txn.dropped = malformed;
    if (txn.dropped) $display("[%0t] REF request %s is malformed and must be dropped", $time, name_of(txn));

    // Note a stash target, or a stash field that the home must refuse
    if (flit.stash) begin
      if (flit.opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL} && flit.stash_target < NUM_CA) begin
        txn.stash_req = 1'b1;
        txn.stash_target = int'(flit.stash_target);
      end else begin
        txn.stash_refused = 1'b1;
      end
      if (txn.dropped) begin
        stash_uncertain_drops++;
        txn.stash_req = 1'b0;
        txn.stash_refused = 1'b0;
      end
      if (txn.stash_req) stash_writes++;
    end
  endfunction

  // Find the request a home message answers
  function automatic txn_c request_of(logic [AGENT_W-1:0] agent, logic [TXN_W-1:0] txn_id, string what);
    int unsigned key;
    key = key_of(agent, txn_id);
    if (!requests.exists(key)) begin
      fail('0, $sformatf("a request of agent %0d txn %0d", agent, txn_id), what);
      return null;
    end
    if (requests[key].dropped) fail(requests[key].line, "no answer to a dropped request", what);
    return requests[key];
  endfunction

  // Bind a home transaction ID to a request, merging what was seen for it
  function automatic bit bind_htid(txn_c txn, int htid, string what);
    /* verilator no_inline_task */
    txn_c early;
    if (htid >= int'(VICTIM_HTID_BASE)) begin
      fail(txn.line, "a tracker htid", $sformatf("htid %0d in %s", htid, what));
      return 1'b0;
    end
    if (txn.htid >= 0) begin
      if (txn.htid != htid)
        fail(txn.line, $sformatf("htid %0d for %s", txn.htid, name_of(txn)), $sformatf("htid %0d in %s", htid, what));
      return 1'b1;
    end
    if (txn.state == TS_RETRIED) fail(txn.line, "no answer before the resend", what);
    if (by_htid.exists(htid)) begin
      early = by_htid[htid];
      if (!early.unknown) begin
        fail(txn.line, $sformatf("htid %0d free", htid), $sformatf("in use by %s, then %s", name_of(early), what));
        return 1'b0;
      end
      if (early.line != txn.line)
        fail(txn.line, "snoops of the request's line", $sformatf("htid %0d snooped line 0x%0h", htid, early.line));
      note_first_message(txn, early.begun);
      txn.pending = early.pending;
      txn.sent_inv = early.sent_inv;
      txn.sent_inv_home = early.sent_inv_home;
      txn.sent_fwd = early.sent_fwd;
      if (line_owner.exists(early.line) && line_owner[early.line] == early) line_owner.delete(early.line);
    end
    note_first_message(txn, cycle);
    txn.htid = htid;
    by_htid[htid] = txn;

    // A refused stash field is counted once the request is admitted
    if (txn.stash_refused) stash_counts[STASH_DROPPED]++;
    return 1'b1;
  endfunction

  // Start a request at a lookup message unless it is already running
  function automatic void ensure_begun(txn_c txn);
    if (txn.state inside {TS_WAITING, TS_ADMITTED}) begin
      txn.sent_inv = '0;
      txn.sent_inv_home = '0;
      txn.sent_fwd = '0;
      begin_txn(txn);
    end
  endfunction

  // Handle a snoop
  function automatic void on_snoop_flit(snp_flit_t flit);
    /* verilator no_inline_task */
    txn_c txn;
    event_t buffered;
    int htid;
    htid = int'(flit.htid);
    if (flit.dst >= NUM_CA) fail(flit.line, "a snoop to a CA", $sformatf("snoop to agent %0d", flit.dst));
    if (!(flit.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE, SNP_INV, SNP_INV_HOME, SNP_STASH})) begin
      fail(flit.line, "a defined snoop opcode", $sformatf("opcode %0d", flit.opcode));
      return;
    end
    if (!(flit.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE}) &&
        (flit.fwd_agent != '0 || flit.fwd_txn != '0)) begin
      fail(flit.line, "zero forwarding fields", $sformatf(
           "%s with fwd %0d/%0d", flit.opcode.name(), flit.fwd_agent, flit.fwd_txn));
    end

    // Stash offers name their write by htid
    if (flit.opcode == SNP_STASH) begin
      if (!by_htid.exists(htid) || by_htid[htid].unknown || by_htid[htid].victim) begin
        fail(flit.line, "SNP_STASH for an open stashing write", $sformatf("htid %0d", htid));
      end else begin
        on_stash_offer(by_htid[htid], flit);
      end
      return;
    end

    // Victim snoops
    if (htid >= int'(VICTIM_HTID_BASE)) begin
      if (htid > int'(VICTIM_HTID_LAST)) fail(flit.line, "victim htid 128 to 143", $sformatf("htid %0d", htid));
      if (flit.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE}) begin
        fail(flit.line, "no forwarding snoop from a victim", flit.opcode.name());
      end
      if (open_victims.exists(htid) && open_victims[htid].line != flit.line) begin
        close_victim(open_victims[htid], "its htid was reused");
      end
      if (!open_victims.exists(htid)) begin
        txn = new();
        txn.victim = 1'b1;
        txn.identified = 1'b1;
        txn.line = flit.line;
        txn.htid = htid;
        txn.begun = cycle;
        claim_line(txn);
        txn.state = TS_ACTIVE;

        // A victim shows that an emptied flexible entry stayed broadcast at the home
        if (!directory.exists(txn.line) && ghost.exists(txn.line)) begin
          directory[txn.line] = ghost[txn.line];
          ghost.delete(txn.line);
        end
        take_snapshot(txn);
        decide_victim(txn);
        note_pool_delta(txn);
        cover_snooped(txn);
        open_victims[htid] = txn;
        by_htid[htid] = txn;
        writers[txn.line].push_back(txn);
        publish(txn.line);
      end
      txn = open_victims[htid];
      on_snoop(txn, flit);
      if (line_owner.exists(txn.line) && line_owner[txn.line] == txn) line_owner.delete(txn.line);
      return;
    end

    // Forwarding snoops name the requester
    if (flit.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE}) begin
      txn = request_of(flit.fwd_agent, flit.fwd_txn, flit.opcode.name());
      if (txn == null) return;
      if (!bind_htid(txn, htid, flit.opcode.name())) return;
      ensure_begun(txn);
      on_snoop(txn, flit);
      return;
    end

    // Other snoops belong to a known transaction or wait for it to be named
    if (by_htid.exists(htid)) begin
      txn = by_htid[htid];
      if (!txn.unknown) begin
        ensure_begun(txn);
        on_snoop(txn, flit);
        return;
      end
    end else begin
      txn = new();
      txn.unknown = 1'b1;
      txn.line = flit.line;
      txn.htid = htid;
      txn.begun = cycle;
      txn.state = TS_ACTIVE;
      claim_line(txn);
      by_htid[htid] = txn;
    end
    txn.sent_inv |= (flit.opcode == SNP_INV) ? bit_of(flit.dst) : '0;
    txn.sent_inv_home |= (flit.opcode == SNP_INV_HOME) ? bit_of(flit.dst) : '0;
    buffered.kind = EV_SNP;
    buffered.bits = DAT_IN_FLIT_W'(flit);
    txn.pending.push_back(buffered);
    pending_inv[flit.line] = (pending_inv.exists(flit.line) ? pending_inv[flit.line] : '0) | bit_of(flit.dst);
    publish(flit.line);
  endfunction

  // Handle an outbound response
  function automatic void on_rsp_out(rsp_out_flit_t flit);
    /* verilator no_inline_task */
    txn_c  txn;
    string what;
    what = flit.opcode.name();
    if (!(flit.opcode inside {RSPO_COMP, RSPO_COMP_STALE, RSPO_DBUF_GRANT, RSPO_ORDER_ACK, RSPO_WRITE_COMP,
                              RSPO_RETRY, RSPO_CREDIT_GRANT})) begin
      fail('0, "a defined response opcode", $sformatf("opcode %0d", flit.opcode));
      return;
    end
    if (flit.opcode != RSPO_COMP && flit.state != ST_I)
      fail('0, "state zero", $sformatf("%s state %0d", what, flit.state));
    if (!(flit.opcode inside {RSPO_RETRY, RSPO_CREDIT_GRANT}) && flit.qos) fail('0, "qos zero", what);
    if (flit.opcode != RSPO_WRITE_COMP && flit.err) fail('0, "err zero", what);

    // Credit grant
    if (flit.opcode == RSPO_CREDIT_GRANT) begin
      if (flit.txn != '0 || flit.htid != '0) fail('0, "txn and htid zero", "RSPO_CREDIT_GRANT");
      if (flit.dst >= NUM_AGENTS || retried[flit.dst][flit.qos] <= granted[flit.dst][flit.qos]) begin
        fail('0, "a grant only to an agent with a retried request of the class", $sformatf(
             "grant to %0d class %0d", flit.dst, flit.qos));
        return;
      end
      granted[flit.dst][flit.qos]++;
      return;
    end
    txn = request_of(flit.dst, flit.txn, what);
    if (txn == null) return;

    // Retry
    if (flit.opcode == RSPO_RETRY) begin
      if (flit.htid != '0) fail(txn.line, "htid zero", "RSPO_RETRY");
      if (txn.state != TS_WAITING) fail(txn.line, $sformatf("no retry of %s after admission", name_of(txn)), what);
      if (!txn.req.allow_retry) fail(txn.line, $sformatf("%s admitted after its grant", name_of(txn)), what);
      if (flit.qos != txn.req.qos)
        fail(txn.line, $sformatf("retry class %0d", txn.req.qos), $sformatf("class %0d", flit.qos));
      txn.state = TS_RETRIED;
      retried[txn.req.src][txn.req.qos]++;
      return;
    end

    // Admission grant of a write or an atomic
    if (flit.opcode == RSPO_DBUF_GRANT && txn.req.opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL, REQ_ATOMIC}) begin
      if (txn.dbuf_seen) fail(txn.line, "one data-buffer grant", $sformatf("second grant for %s", name_of(txn)));
      if (txn.state != TS_WAITING) fail(txn.line, "a grant at admission", name_of(txn));
      void'(bind_htid(txn, int'(flit.htid), what));
      txn.dbuf_seen = 1'b1;
      txn.state = TS_ADMITTED;
      return;
    end

    if (!bind_htid(txn, int'(flit.htid), what)) return;
    if (flit.opcode inside {RSPO_COMP, RSPO_COMP_STALE, RSPO_DBUF_GRANT, RSPO_ORDER_ACK}) ensure_begun(txn);
    if (txn.state inside {TS_WAITING, TS_ADMITTED, TS_RETRIED}) begin
      fail(txn.line, $sformatf("%s after the lookup of %s", what, name_of(txn)), "before any lookup message");
      return;
    end
    case (flit.opcode)
      RSPO_COMP: begin
        if (!txn.comp_seen && (!txn.expect_comp || flit.state != txn.comp_state
                               || (txn.kind != CASE_EVICT && !txn.snoops_done()))) begin
          void'(redecide(txn));
        end
        if (!txn.expect_comp || txn.comp_seen) begin
          fail(txn.line, $sformatf("no RSPO_COMP for %s (%s)", name_of(txn), txn.kind.name()), what);
        end else begin
          if (flit.state != txn.comp_state)
            fail(txn.line, $sformatf("RSPO_COMP state %s", txn.comp_state.name()), $sformatf(
                 "state %s", flit.state.name()));
          if (txn.kind != CASE_EVICT && !txn.snoops_done()) begin
            fail(txn.line, "RSPO_COMP after every snoop answer", $sformatf(
                 "sent 0x%04h answered 0x%04h of 0x%04h", txn.sent(), txn.answered, txn.expected()));
          end
        end
        txn.comp_seen = 1'b1;
      end
      RSPO_COMP_STALE: begin
        if (txn.kind != CASE_WB_STALE)
          fail(txn.line, $sformatf("%s answer for %s", txn.kind.name(), name_of(txn)), what);
      end
      RSPO_DBUF_GRANT: begin
        if (txn.kind != CASE_WB_OWNER)
          fail(txn.line, $sformatf("%s answer for %s", txn.kind.name(), name_of(txn)), what);
        if (txn.dbuf_seen) fail(txn.line, "one data-buffer grant", what);
        txn.dbuf_seen = 1'b1;
      end
      RSPO_ORDER_ACK: begin
        if (!txn.order_ack_seen && !txn.snoops_done()) void'(redecide(txn));
        if (txn.kind != CASE_WRITE || txn.order_ack_seen)
          fail(txn.line, $sformatf("no ORDER_ACK for %s", name_of(txn)), what);
        if (!txn.snoops_done())
          fail(txn.line, "RSPO_ORDER_ACK after every invalidation answer", $sformatf(
               "answered 0x%04h of 0x%04h", txn.answered, txn.expected()));
        if (txn.stash_offered && txn.stash_offer_cycle != cycle)
          fail(txn.line, "SNP_STASH after RSPO_ORDER_ACK", name_of(txn));
        txn.order_ack_seen = 1'b1;
        stream_acked[txn.req.stream].push_back(txn);
      end
      default: begin
        if (txn.kind != CASE_WRITE || txn.write_comp_seen)
          fail(txn.line, $sformatf("no WRITE_COMP for %s", name_of(txn)), what);

        // A stash ends before the write completes
        if (txn.stash_req && txn.stash_outcome == SO_NONE) begin
          if (txn.stash_offered) fail(txn.line, "RSPO_WRITE_COMP after the stash answer and beats", name_of(txn));
          else void'(stash_take_drop(txn, "RSPO_WRITE_COMP without one"));
        end
        if (txn.stash_outcome inside {SO_TAKEN, SO_CANCELLED} && !txn.stash_ack_seen)
          fail(txn.line, "RSPO_WRITE_COMP after the target's RSPI_COMP_ACK", name_of(txn));
        if (!txn.order_ack_seen || (!txn.b_seen && txn.stash_outcome != SO_TAKEN))
          fail(txn.line, "RSPO_WRITE_COMP after ORDER_ACK and the AXI B", name_of(txn));
        if (flit.err != (txn.b_error || buffer_error_lines.exists(txn.line)))
          fail(txn.line, $sformatf("WRITE_COMP err %0d", txn.b_error || buffer_error_lines.exists(txn.line)),
               $sformatf("err %0d", flit.err));
        if (buffer_error_lines.exists(txn.line)) buffer_error_lines.delete(txn.line);
        if (stream_acked[txn.req.stream].size() == 0 || stream_acked[txn.req.stream][0] != txn) begin
          fail(txn.line, $sformatf("WRITE_COMP in stream %0d order", txn.req.stream), name_of(txn));
          foreach (stream_acked[txn.req.stream][index]) begin
            if (stream_acked[txn.req.stream][index] == txn) stream_acked[txn.req.stream].delete(index);
          end
        end else begin
          void'(stream_acked[txn.req.stream].pop_front());
        end
        txn.write_comp_seen = 1'b1;
      end
    endcase
    try_end(txn);
  endfunction

  // Handle an outbound data beat
  function automatic void on_dat_out(dat_out_flit_t flit);
    /* verilator no_inline_task */
    txn_c txn;

    // Stash beats carry the write's htid and the target's txn
    if (by_htid.exists(int'(flit.htid))) begin
      txn = by_htid[int'(flit.htid)];
      if (!txn.victim && !txn.unknown && txn.stash_req && txn.stash_answer == 1 && int'(flit.dst) == txn.stash_target &&
          int'(flit.txn) == txn.stash_txn) begin
        on_stash_beat(txn, flit);
        try_end(txn);
        return;
      end
      if (!txn.victim && !txn.unknown && txn.stash_req && txn.stash_answer >= 2 && int'(flit.dst) == txn.stash_target) begin
        fail(txn.line, $sformatf("no stash beats after the decline of %s", name_of(txn)),
             $sformatf("beat %0d txn %0d state %s", flit.beat, flit.txn, flit.state.name()));
        return;
      end
    end
    txn = request_of(flit.dst, flit.txn, "DAT_OUT");
    if (txn == null) return;
    if (!bind_htid(txn, int'(flit.htid), "DAT_OUT")) return;
    ensure_begun(txn);
    if (txn.out_beats == '0 && (txn.data_beats == 0 || flit.state != txn.grant
                                || (txn.data_after_answers && !txn.snoops_done()))) begin
      void'(redecide(txn));
    end
    if (txn.data_beats == 0) begin
      fail(txn.line, $sformatf("no data from home for %s (%s)", name_of(txn), txn.kind.name()), "DAT_OUT");
      return;
    end
    if (txn.out_beats[flit.beat]) fail(txn.line, "each beat once", $sformatf("beat %0d twice", flit.beat));
    txn.out_beats[flit.beat] = 1'b1;
    if (flit.state != txn.grant)
      fail(txn.line, $sformatf("state %s for %s", txn.grant.name(), name_of(txn)), $sformatf(
           "state %s", flit.state.name()));
    if (txn.data_after_answers && !txn.snoops_done()) begin
      fail(txn.line, $sformatf("data after every snoop answer for %s", name_of(txn)), $sformatf(
           "answered 0x%04h of 0x%04h", txn.answered, txn.expected()));
    end

    // Check the atomic's beat layout
    if (txn.kind == CASE_ATOMIC) begin
      retire_key(txn);
      if (flit.beat != txn.req.addr[5])
        fail(txn.line, $sformatf("atomic beat %0d", txn.req.addr[5]), $sformatf("beat %0d", flit.beat));
      for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
        if ((byte_index < txn.req.addr[4:0] || byte_index >= txn.req.addr[4:0] + 8) &&
            flit.data[byte_index*8+:8] != 8'h00) begin
          fail(txn.line, "zero outside the atomic's doubleword", $sformatf("byte %0d nonzero", byte_index));
          break;
        end
      end
    end

    // Check that memory data was read from memory, with its error
    if (txn.data_from_memory && !txn.chain_successor) begin
      if (!last_read.exists(txn.line) || last_read[txn.line] < txn.arrival) begin
        fail(txn.line, $sformatf("an AXI read of the line for %s", name_of(txn)), "DAT_OUT without one");
      end else if (flit.err != (read_error.exists(txn.line) && read_error[txn.line])) begin
        fail(txn.line, "DAT_OUT err equal to the AXI read error", $sformatf("err %0d", flit.err));
      end
    end
    try_end(txn);
  endfunction

  // Handle an AXI write address
  function automatic void on_write_address(logic [AXI_ID_W-1:0] id, line_t line);
    /* verilator no_inline_task */
    txn_c txn;
    txn = null;
    if (writers.exists(line)) begin
      foreach (writers[line][index]) begin
        if (!writers[line][index].aw_seen && !(writers[line][index].victim &&
                                               writers[line][index].dirty_answer == '0)) begin
          txn = writers[line][index];
          break;
        end
      end
    end
    if (txn == null) begin
      // Flag a write of a line that a taken stash still holds
      // Its tracker has stopped expecting a write at the beats, so the write would otherwise wait as an
      // orphan and be charged to the line's next writer.
      if (line_owner.exists(line) && !line_owner[line].victim && line_owner[line].stash_req &&
          line_owner[line].stash_outcome == SO_TAKEN) begin
        fail(line, $sformatf("no memory write for the taken stash of %s", name_of(line_owner[line])),
             "an AXI write after the stash beats");
      end
      txn = new();
      txn.unknown = 1'b1;
      txn.line = line;
      txn.htid = int'(id);
      txn.aw_seen = 1'b1;
      aw_txn[id] = txn;

      // Take a write of an open atomic chain without naming its atomic
      // The last atomic of a chain always writes, and the tests read the final value back.
      if (atomic_chain.exists(line)) return;
      orphan_writes[line].push_back(txn);
      return;
    end
    txn.aw_seen = 1'b1;
    aw_txn[id]  = txn;

    // A stashing write writes memory only once its stash is dropped, declined or cancelled
    if (txn.stash_req && txn.stash_outcome == SO_NONE) begin
      if (!txn.stash_offered) void'(stash_take_drop(txn, "an AXI write without one"));
      else if (txn.stash_answer == 0) fail(line, "no memory write before the stash answer", name_of(txn));
    end
  endfunction

  // Handle an AXI write response
  function automatic void on_write_response(logic [AXI_ID_W-1:0] id, logic [1:0] resp);
    /* verilator no_inline_task */
    txn_c txn;
    if (!aw_txn.exists(id)) return;
    txn = aw_txn[id];
    aw_txn.delete(id);
    txn.b_seen  = 1'b1;
    txn.b_error = resp[1];
    if (txn.unknown) return;
    remove_writer(txn);
    try_end(txn);
  endfunction

  // Route an inbound response
  function automatic void on_rsp_in_flit(rsp_in_flit_t flit);
    /* verilator no_inline_task */
    event_t buffered;
    if (!by_htid.exists(int'(flit.htid))) begin
      agent_fail($sformatf("%s from %0d for idle htid %0d", flit.opcode.name(), flit.src, flit.htid));
      return;
    end
    if (by_htid[int'(flit.htid)].unknown) begin
      buffered.kind = EV_RSP_IN;
      buffered.bits = DAT_IN_FLIT_W'(flit);
      by_htid[int'(flit.htid)].pending.push_back(buffered);
      if (pending_inv.exists(by_htid[int'(flit.htid)].line)) begin
        pending_inv[by_htid[int'(flit.htid)].line] &= ~bit_of(flit.src);
        publish(by_htid[int'(flit.htid)].line);
      end
      return;
    end
    on_rsp_in(by_htid[int'(flit.htid)], flit);
  endfunction

  // Route an inbound data beat
  function automatic void on_dat_in_flit(dat_in_flit_t flit);
    /* verilator no_inline_task */
    event_t buffered;
    if (!by_htid.exists(int'(flit.htid))) begin
      agent_fail($sformatf("DAT_IN from %0d for idle htid %0d", flit.src, flit.htid));
      return;
    end
    if (by_htid[int'(flit.htid)].unknown) begin
      buffered.kind = EV_DAT_IN;
      buffered.bits = flit;
      by_htid[int'(flit.htid)].pending.push_back(buffered);
      return;
    end
    on_dat_in(by_htid[int'(flit.htid)], flit);
  endfunction

  // Print this cycle's flits
  function automatic void show_flits();
    req_flit_t req;
    snp_flit_t snp;
    rsp_in_flit_t rsp_in;
    dat_in_flit_t dat_in;
    rsp_out_flit_t rsp_out;
    dat_out_flit_t dat_out;
    req = req_flit_t'(req_flit);
    snp = snp_flit_t'(snp_flit);
    rsp_in = rsp_in_flit_t'(rsp_in_flit);
    dat_in = dat_in_flit_t'(dat_in_flit);
    rsp_out = rsp_out_flit_t'(rsp_out_flit);
    dat_out = dat_out_flit_t'(dat_out_flit);
    if (req_valid) begin
      $display("[%0t] REF TRACE REQ %s src %0d txn %0d line 0x%0h qos %0d retry %0d stash %0d/%0d", $time,
               req.opcode.name(), req.src, req.txn, req.addr[PA_W-1:LINE_OFFSET_W], req.qos, req.allow_retry,
               req.stash, req.stash_target);
    end
    if (rsp_in_valid) begin
      $display("[%0t] REF TRACE RSP_IN %s src %0d htid %0d txn %0d dirty %0d", $time, rsp_in.opcode.name(),
               rsp_in.src, rsp_in.htid, rsp_in.txn, rsp_in.dirty);
    end
    if (dat_in_valid) begin
      $display("[%0t] REF TRACE DAT_IN src %0d htid %0d beat %0d kind %0d", $time, dat_in.src, dat_in.htid,
               dat_in.beat, dat_in.kind);
    end
    if (snp_valid) begin
      $display("[%0t] REF TRACE SNP %s dst %0d htid %0d line 0x%0h fwd %0d/%0d", $time, snp.opcode.name(), snp.dst,
               snp.htid, snp.line, snp.fwd_agent, snp.fwd_txn);
    end
    if (rsp_out_valid) begin
      $display("[%0t] REF TRACE RSP_OUT %s dst %0d txn %0d htid %0d state %0d qos %0d", $time, rsp_out.opcode.name(),
               rsp_out.dst, rsp_out.txn, rsp_out.htid, rsp_out.state, rsp_out.qos);
    end
    if (dat_out_valid) begin
      $display("[%0t] REF TRACE DAT_OUT dst %0d txn %0d htid %0d beat %0d state %0d", $time, dat_out.dst, dat_out.txn,
               dat_out.htid, dat_out.beat, dat_out.state);
    end
    if (axi_arvalid && axi_arready)
      $display("[%0t] REF TRACE AR id %0d line 0x%0h", $time, axi_arid, axi_araddr[PA_W-1:6]);
    if (axi_awvalid && axi_awready)
      $display("[%0t] REF TRACE AW id %0d line 0x%0h", $time, axi_awid, axi_awaddr[PA_W-1:6]);
    if (axi_bvalid && axi_bready) $display("[%0t] REF TRACE B id %0d", $time, axi_bid);
  endfunction

  // Check every open transaction once traffic has drained
  function automatic void ref_check_idle();
    txn_c closing[$];
    foreach (open_victims[htid]) closing.push_back(open_victims[htid]);
    foreach (closing[index]) close_victim(closing[index], "end of test");
    foreach (orphan_writes[line]) fail(line, "every memory write owned by a transaction", "an orphan AXI write");
    foreach (requests[key]) begin
      if (requests[key].dropped) continue;
      fail(requests[key].line, "every transaction ended", $sformatf(
           "%s open in state %s (%s)", name_of(requests[key]), requests[key].state.name(), requests[key].kind.name()));
    end
    foreach (by_htid[htid]) begin
      if (by_htid[htid].unknown) begin
        fail(by_htid[htid].line, "every snoop named by its request", $sformatf("htid %0d never named", htid));
      end else if (!by_htid[htid].victim && by_htid[htid].state != TS_DONE && !requests.exists(
              key_of(by_htid[htid].req.src, by_htid[htid].req.txn)
          )) begin
        fail(by_htid[htid].line, "every transaction ended", $sformatf(
             "%s waits for %s",
             name_of(
                 by_htid[htid]
             ),
             by_htid[htid].b_seen ? "its last message" : "its AXI write response"
             ));
      end
    end
  endfunction

  // Tell whether entries of undecided partitions can make up what is left of each partition's count
  // Each entry takes one of the partitions in its set, so by Hall's rule the counts fit when they add up
  // and, for every group of partitions, the entries that may take one of the group are enough for it.
  function automatic bit counts_fit(int left[NUM_PARTS], int unsigned groups[logic [NUM_PARTS-1:0]]);
    int unsigned total;
    int needed;
    int unsigned able;
    total = 0;
    foreach (groups[parts]) total += groups[parts];
    needed = 0;
    foreach (left[part]) begin
      if (left[part] < 0) return 1'b0;
      needed += left[part];
    end
    if (needed != int'(total)) return 1'b0;
    for (int subset = 1; subset < (1 << NUM_PARTS); subset++) begin
      needed = 0;
      able = 0;
      for (int part = 0; part < NUM_PARTS; part++) if (subset[part]) needed += left[part];
      foreach (groups[parts]) if ((parts & NUM_PARTS'(subset)) != '0) able += groups[parts];
      if (needed > int'(able)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Check OCC_SF and OCC_POOL counts read at a quiet point against the directory
  // An entry whose partition the port has not decided counts in any partition it may belong to. Its
  // vector, if it has one, counts in the same partition, so the full-map entries must make up the pool
  // counts and the other entries the rest.
  function automatic bit ref_occupancy_fits(int unsigned entries[NUM_PARTS], int unsigned vectors[NUM_PARTS],
                                            output string detail);
    int entry_left[NUM_PARTS];
    int vector_left[NUM_PARTS];
    int unsigned map_groups[logic [NUM_PARTS-1:0]];
    int unsigned other_groups[logic [NUM_PARTS-1:0]];
    int unsigned undecided;
    foreach (entry_left[part]) begin
      entry_left[part] = int'(entries[part]);
      vector_left[part] = int'(vectors[part]);
    end
    undecided = 0;
    foreach (directory[line]) begin
      logic [NUM_PARTS-1:0] parts;
      bit map;
      parts = directory[line].parts;
      map = directory[line].mode == MODE_MAP;
      if ($countones(parts) <= 1) begin
        entry_left[directory[line].part]--;
        if (map) vector_left[directory[line].part]--;
      end else begin
        undecided++;
        if (map) map_groups[parts] = (map_groups.exists(parts) ? map_groups[parts] : 0) + 1;
        else other_groups[parts] = (other_groups.exists(parts) ? other_groups[parts] : 0) + 1;
      end
    end
    foreach (entry_left[part]) entry_left[part] -= vector_left[part];
    detail = $sformatf("%0d entries, %0d of them in a partition not yet decided", directory.num(), undecided);
    foreach (directory[line]) begin
      if ($countones(directory[line].parts) > 1) begin
        detail = {detail, $sformatf(", line 0x%0h in 0x%0h", line, directory[line].parts)};
      end
    end
    return counts_fit(vector_left, map_groups) && counts_fit(entry_left, other_groups);
  endfunction

  // Print the totals
  function automatic void ref_report();
    $display("REF transactions %0d victims %0d errors %0d (agent rule %0d) open %0d", transactions_checked,
             victims_checked, errors, agent_errors, requests.size());
    $display("REF writes placed at their final line %0d, writes and atomics begun ahead of a later pick %0d",
             writes_placed, implicit_begins);
    $display("REF stashing writes %0d: taken %0d declined %0d dropped %0d cancelled %0d", stash_writes,
             stash_counts[STASH_TAKEN], stash_counts[STASH_DECLINED], stash_counts[STASH_DROPPED],
             stash_counts[STASH_CANCELLED]);
    $display("REF stash cancels with every way possibly busy %0d, with only a filter error %0d, drops with only a filter error %0d",
             stash_busy_cancels, stash_error_cancels, stash_error_drops);
    foreach (case_count[kind]) begin
      case_e named;
      named = case_e'(kind);
      $display("REF   %s %0d", named.name(), case_count[kind]);
    end
  endfunction

  // Forget everything at reset
  function automatic void clear_state();
    agent_part = '0;
    foreach (pool_limit[part]) pool_limit[part] = POOL_VECTORS;
    foreach (limit_written[part]) limit_written[part] = 1'b0;
    foreach (limit_cycle[part]) limit_cycle[part] = 0;
    deciding = null;
    write_pending = 1'b0;
    foreach (pool_used[part]) pool_used[part] = 0;
    pool_total = 0;
    foreach (directory[line]) sb_dir_cover(line, '0);
    foreach (pending_inv[line]) sb_dir_cover(line, '0);
    directory.delete();
    ghost.delete();
    pending_inv.delete();
    requests.delete();
    by_htid.delete();
    line_owner.delete();
    writers.delete();
    aw_txn.delete();
    open_victims.delete();
    stream_acked.delete();
    orphan_writes.delete();
    partial_last.delete();
    atomic_chain.delete();
    last_read.delete();
    read_line_of_id.delete();
    read_error.delete();
    buffer_error_lines.delete();
    poisoned_ways.delete();
    stash_enable = '0;
    way_mask = '1;
    stash_config_cycle = 0;
    stash_config_written = 1'b0;
    foreach (stash_counts[index]) stash_counts[index] = 0;
    stash_uncertain_drops = 0;
    stash_keys.delete();
    error_windows.delete();
    foreach (req_held[agent]) req_held[agent] = 0;
    foreach (pick_queue[agent]) pick_queue[agent].delete();
    foreach (drop_owed[agent]) drop_owed[agent] = 0;
    pick_next = 0;
    reset_map = '0;
    map_writes.delete();
    read_ar_cycle.delete();
    fill_ar.delete();
    foreach (retried[agent, qos]) retried[agent][qos] = 0;
    full_count_drops = 0;
    foreach (granted[agent, qos]) granted[agent][qos] = 0;
    rsp_in_taken = 0;
    dat_in_taken = 0;
    snp_credits = SNP_CREDITS;
    rsp_out_credits = RSP_OUT_CREDITS;
    dat_out_credits = DAT_OUT_CREDITS;
  endfunction

  initial begin
    sweep_victims = 1'b0;
    stash_errors_allowed = 1'b0;
    uncached_misses = 0;
    stash_writes = 0;
    stash_busy_cancels = 0;
    stash_error_cancels = 0;
    writes_placed = 0;
    implicit_begins = 0;
    stash_error_drops = 0;
    announced_agent_faults = 0;
    reset_cycles = 0;
    trace = $test$plusargs("ref_trace");
    foreach (finished_by_agent[agent]) finished_by_agent[agent] = 0;
    clear_state();
  end

  // Take a register write between clock edges, where the APB master's signals have settled
  always @(negedge clk) begin
    if (rst_n && apb_psel && apb_penable && apb_pwrite && apb_pready && !apb_pslverr) begin
      write_pending = 1'b1;
      write_addr = apb_paddr;
      write_data = apb_pwdata;
    end
  end

  // Step the model once per cycle
  always @(posedge clk) begin
    snp_flit_t snp;
    cycle++;
    if (!rst_n) begin

      // Check the outputs once a reset edge has passed, since the first edge only starts the reset
      if (reset_cycles > 0 && (snp_valid || rsp_out_valid || dat_out_valid || crd_valid || rsp_in_crd_rtn ||
                               dat_in_crd_rtn)) begin
        fail('0, "no flit and no credit return in reset", "an output asserted");
      end
      reset_cycles++;
      clear_state();
    end else begin
      reset_cycles = 0;

      // Print the flits when tracing
      if (trace) show_flits();

      // Take inbound answers before requests, since an agent may reuse a txn in the cycle it sends the last answer
      if (rsp_in_valid) begin
        rsp_in_taken++;
        if (rsp_in_taken > int'(RSP_IN_CREDITS)) agent_fail("RSP_IN flit without a credit");
        on_rsp_in_flit(rsp_in_flit_t'(rsp_in_flit));
      end
      if (dat_in_valid) begin
        dat_in_taken++;
        if (dat_in_taken > int'(DAT_IN_CREDITS)) agent_fail("DAT_IN flit without a credit");
        on_dat_in_flit(dat_in_flit_t'(dat_in_flit));
      end
      if (req_valid) on_request(req_flit_t'(req_flit));

      // Follow memory
      if (axi_rvalid && axi_rready && axi_rresp[1] && read_line_of_id.exists(axi_rid)) begin
        read_error[read_line_of_id[axi_rid]] = 1'b1;
      end
      if (axi_rvalid && axi_rready && axi_rlast && read_line_of_id.exists(axi_rid)) on_fill(axi_rid);
      if (axi_bvalid && axi_bready) on_write_response(axi_bid, axi_bresp);
      if (axi_arvalid && axi_arready) begin
        last_read[axi_araddr[PA_W-1:LINE_OFFSET_W]] = cycle;
        read_error[axi_araddr[PA_W-1:LINE_OFFSET_W]] = 1'b0;
        read_line_of_id[axi_arid] = axi_araddr[PA_W-1:LINE_OFFSET_W];
        read_ar_cycle[axi_arid] = cycle;
      end
      if (axi_awvalid && axi_awready) on_write_address(axi_awid, axi_awaddr[PA_W-1:LINE_OFFSET_W]);

      // Check outbound flits against the home's credits
      if (snp_valid) begin
        snp = snp_flit_t'(snp_flit);
        snp_credits--;
        if (snp_credits < 0) fail(snp.line, "an SNP credit", "snoop sent without one");
        if (snp_credits < 1 && !(snp.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE})) begin
          fail(snp.line, "the last SNP credit kept for forwarding snoops", snp.opcode.name());
        end
        on_snoop_flit(snp);
      end
      if (rsp_out_valid) begin
        rsp_out_credits--;
        if (rsp_out_credits < 0) fail('0, "an RSP_OUT credit", "response sent without one");
        on_rsp_out(rsp_out_flit_t'(rsp_out_flit));
      end
      if (dat_out_valid) begin
        dat_out_credits--;
        if (dat_out_credits < 0) fail('0, "a DAT_OUT credit", "data sent without one");
        on_dat_out(dat_out_flit_t'(dat_out_flit));
      end

      // Count credit returns
      if (snp_crd_rtn) snp_credits++;
      if (rsp_out_crd_rtn) rsp_out_credits++;
      if (dat_out_crd_rtn) dat_out_credits++;
      if (snp_credits > int'(SNP_CREDITS) || rsp_out_credits > int'(RSP_OUT_CREDITS) ||
          dat_out_credits > int'(DAT_OUT_CREDITS)) begin
        agent_fail("the fabric returned more outbound credits than were used");
        snp_credits = (snp_credits > int'(SNP_CREDITS)) ? SNP_CREDITS : snp_credits;
        rsp_out_credits = (rsp_out_credits > int'(RSP_OUT_CREDITS)) ? RSP_OUT_CREDITS : rsp_out_credits;
        dat_out_credits = (dat_out_credits > int'(DAT_OUT_CREDITS)) ? DAT_OUT_CREDITS : dat_out_credits;
      end
      if (rsp_in_crd_rtn) begin
        rsp_in_taken--;
        if (rsp_in_taken < 0) fail('0, "RSP_IN credits returned only for taken flits", "an extra return");
      end
      if (dat_in_crd_rtn) begin
        dat_in_taken--;
        if (dat_in_taken < 0) fail('0, "DAT_IN credits returned only for taken beats", "an extra return");
      end

      // Follow the sets of taken stashes
      foreach (stash_keys[key]) watch_install(stash_keys[key]);

      // Apply a register write after this cycle's decisions
      if (write_pending) take_pool_limit_write(write_addr, write_data);
      write_pending = 1'b0;
      if (crd_valid) begin
        if (crd_agent >= NUM_AGENTS || req_held[crd_agent] == 0) begin
          fail('0, "a request credit only for a request taken", $sformatf("CRD to agent %0d", crd_agent));
        end else begin
          req_held[crd_agent]--;

          // The CRD pulse follows the pick of the agent's head by one cycle
          // A request is picked at the earliest in the cycle after it arrived, so the head was the
          // first request in pick order that arrived two cycles or more before this pulse.
          begin
            int head;
            head = 0;
            while (head < pick_queue[crd_agent].size() && pick_queue[crd_agent][head].arrival + 2 > cycle) head++;
            if (head < pick_queue[crd_agent].size()) begin
              txn_c picked;
              picked = pick_queue[crd_agent][head].txn;
              pick_queue[crd_agent].delete(head);
              if (picked != null) picked.pick_order = (drop_owed[crd_agent] != 0) ? -1 : pick_next;
              pick_next++;
            end else if (drop_owed[crd_agent] != 0) begin
              drop_owed[crd_agent]--;
            end else begin
              fail('0, "a request credit for a request picked", $sformatf("CRD to agent %0d with none picked", crd_agent));
            end
          end
        end
      end
    end
  end

endmodule
