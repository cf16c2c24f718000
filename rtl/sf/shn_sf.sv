// Snoop filter home pipeline

module shn_sf
  import shn_pkg::*;
  import shn_sf_pkg::*;
#(
    parameter int unsigned SETS = SF_SETS
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the way masks, the partition map and the stash enables are read from the record
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           shn_look_if.sf                    look,
           shn_busy_if.sf                    busy,
           shn_act_if.sf                     act,
           shn_snpjob_if.sf                  snpjob,
           shn_vic_if.sf                     vic,
           shn_mrd_if.sf                     mrd,
           shn_fmp_if.sf                     fmp,
    output logic            [SF_EVENT_W-1:0] err_events,
    output err_event_t                       err_context,

    // Maintenance commands and status
    input  maint_t     maint,
    output sf_status_t status
);

  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned ROWS = SETS / SF_BANKS;
  localparam int unsigned ROW_INDEX_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TAG_DATA_W = 1 + PART_W + LINE_W - SET_BITS;
  localparam int unsigned TAG_CODE_W = secded_code_w(TAG_DATA_W);
  localparam int unsigned WAY_CODE_W = TAG_CODE_W + SF_STATE_CODE_W;
  localparam int unsigned ROW_CODE_W = SF_WAYS * WAY_CODE_W + PLRU_W + TAG_CODE_W + SF_STATE_CODE_W;

  // Stage registers
  logic                                          hp2_valid;
  sf_lookup_t                                    hp2;
  logic                                          hp3_valid;
  sf_lookup_t                                    hp3;
  sf_row_t                                       hp3_row_reg;
  logic       [     SF_WAYS-1:0]                 hp3_trk_busy;
  logic                                          hp4_valid;
  sf_lookup_t                                    hp4;
  sf_row_t                                       hp4_row;

  // HP3 results held for HP4
  logic                                          hp4_hit;
  logic       [       WAY_W-1:0]                 hp4_hit_way;
  logic                                          hp4_own_error;
  logic                                          hp4_any_poison;
  logic                                          hp4_error_valid;
  logic       [       WAY_W-1:0]                 hp4_error_way;
  logic                                          hp4_need_alloc;
  logic                                          hp4_no_candidate;
  logic                                          hp4_mask_poisoned;
  logic                                          hp4_evicts;
  logic                                          hp4_target_valid;
  logic       [       WAY_W-1:0]                 hp4_target_way;
  logic       [      PLRU_W-1:0]                 hp4_touched_plru;
  logic                                          hp4_pool_read;
  logic       [     SF_WAYS-1:0]                 hp4_busy;
  logic                                          hp4_reserve_valid;
  logic                                          hp4_resv_seen;
  logic       [       WAY_W-1:0]                 hp4_reserve_way;
  logic                                          hp4_row_error;
  logic                                          hp3_row_lost;
  logic       [     SF_WAYS-1:0]                 hp3_lost_ways;
  logic                                          hp4_stash_allowed;

  // Set reservation
  logic                                          resv_valid;
  logic       [       TRK_W-1:0]                 resv_trk;
  logic       [       SET_W-1:0]                 resv_set;
  logic       [       WAY_W-1:0]                 resv_way;
  logic                                          resv_line_valid;
  logic       [      LINE_W-1:0]                 resv_line;
  logic                                          resv_take;
  logic                                          resv_end;
  logic                                          match_reserve_valid;
  logic       [       WAY_W-1:0]                 match_reserve_way;
  logic                                          reserve_line_valid;
  logic       [SF_TAG_MAX_W-1:0]                 reserve_tag;

  // Lookups refused the reservation, oldest first
  logic                                          queue_lookup;
  logic                                          queue_refused;
  logic                                          queue_holder;
  logic       [     NUM_TRK-1:0]                 queue_valid;
  logic       [     NUM_TRK-1:0][     TRK_W-1:0] queue_trk;
  logic       [     NUM_TRK-1:0]                 queue_match;
  logic       [     NUM_TRK-1:0]                 queue_behind;
  logic       [     NUM_TRK-1:0]                 queue_tail;
  logic                                          queued;
  logic                                          queue_turn;
  logic                                          queue_push;
  logic                                          queue_remove;

  // Way records of the last two HP4 lookups
  logic                                          record_now;
  logic                                          record_prev_valid;
  logic       [       SET_W-1:0]                 record_prev_set;
  logic       [       WAY_W-1:0]                 record_prev_way;

  // Maintenance walker
  logic                                          walk_valid;
  logic       [             1:0]                 walk_kind;
  logic       [       SET_W-1:0]                 walk_set;
  logic                                          walk_urgent;
  logic                                          walk_again;
  logic                                          look_ready_base;
  logic                                          look_take;
  logic                                          maint_take;
  logic                                          hp3_corrected;
  logic                                          hp4_corrected;
  logic                                          hp3_xor_lost;
  logic                                          hp4_xor_lost;
  logic                                          pick_flush_valid;
  logic       [       WAY_W-1:0]                 pick_flush_way;
  logic                                          pick_flush_pending;
  logic       [     SF_WAYS-1:0]                 pick_clear_mask;
  logic                                          pick_poison_found;
  logic                                          hp4_flush_valid;
  logic                                          hp4_flush_pending;
  logic       [     SF_WAYS-1:0]                 hp4_clear_mask;
  logic                                          hp4_poison_found;
  logic                                          hp3_maint;
  logic                                          hp4_maint;
  logic       [       WAY_W-1:0]                 pool_way;
  logic                                          decode_error;
  logic                                          decode_way_in_error;
  logic       [       WAY_W-1:0]                 decode_error_way;

  // Input register
  logic                                          look_accept;
  logic                                          in_valid;
  look_t                                         in_look;
  logic                                          in_ahead;
  logic                                          in_ahead_sweep;
  logic       [       VIC_W-1:0]                 in_ahead_vic;

  // HP1
  logic                                          init_active;
  logic       [ ROW_INDEX_W-1:0]                 init_index;
  logic                                          hp1_valid;
  logic       [       SET_W-1:0]                 hp1_set;
  logic       [SF_TAG_MAX_W-1:0]                 hp1_tag;
  sf_lookup_t                                    hp1;
  logic       [    SF_BANKS-1:0]                 bank_conflict;

  // HP2
  logic       [    SF_BANKS-1:0][ROW_CODE_W-1:0] bank_code;
  logic       [    SF_BANKS-1:0]                 bank_search_hit;
  sf_row_t                                       bank_search_row       [SF_BANKS];
  logic       [  ROW_CODE_W-1:0]                 hp2_code;
  sf_row_t                                       hp2_decoded;
  sf_row_t                                       hp2_row;
  logic                                          hp2_bypass;
  logic                                          decode_corrected;
  logic                                          decode_state_lost;
  logic                                          decode_tag_rebuilt;
  logic                                          decode_tag_poisoned;
  logic                                          decode_xor_lost;

  // HP3
  sf_row_t                                       hp3_row;
  logic       [     SF_WAYS-1:0]                 record_busy;
  logic                                          update_same_set;
  logic       [     SF_WAYS-1:0]                 update_freed;
  logic       [     SF_WAYS-1:0]                 update_written;
  logic                                          update_writes;
  logic                                          update_touch;
  logic                                          match_hit;
  logic       [       WAY_W-1:0]                 match_hit_way;
  logic                                          match_own_error;
  logic                                          match_any_poison;
  logic                                          match_error_valid;
  logic       [       WAY_W-1:0]                 match_error_way;
  logic                                          match_need_alloc;
  logic                                          match_no_candidate;
  logic                                          match_mask_poisoned;
  logic                                          match_evicts;
  logic                                          match_target_valid;
  logic       [       WAY_W-1:0]                 match_target_way;
  logic       [      PLRU_W-1:0]                 match_touched_plru;
  logic       [     SF_WAYS-1:0]                 match_busy;
  logic       [     SF_WAYS-1:0]                 match_busy_early;
  logic       [     SF_WAYS-1:0]                 match_poison;
  logic       [     SF_WAYS-1:0]                 match_lost;
  logic                                          match_target_map;
  logic       [ FMP_INDEX_W-1:0]                 match_target_index;
  logic                                          pick_flush_map;
  logic       [ FMP_INDEX_W-1:0]                 pick_flush_index;
  logic                                          stash_allowed;

  // HP4
  sf_state_t                                     hit_state;
  logic                                          hit_state_lost;
  logic                                          hit_state_known;
  logic       [      PART_W-1:0]                 hit_part;
  sf_state_t                                     target_state;
  logic       [SF_TAG_MAX_W-1:0]                 target_tag;
  logic       [      PART_W-1:0]                 target_part;
  sf_state_t                                     error_state;
  logic                                          error_state_lost;
  logic                                          error_state_known;
  logic       [SF_TAG_MAX_W-1:0]                 error_tag;
  logic       [      PART_W-1:0]                 error_part;
  logic                                          pool_err;
  act_kind_e                                     decide_kind;
  grant_e                                        decide_grant;
  logic                                          decide_fwd_unique;
  logic                                          decide_memory_data;
  logic                                          decide_snooped;
  logic       [      NUM_CA-1:0]                 decide_inv_mask;
  logic       [      NUM_CA-1:0]                 decide_home_mask;
  logic                                          decide_fwd_valid;
  snp_op_e                                       decide_fwd_op;
  logic       [        CA_W-1:0]                 decide_fwd_target;
  logic                                          decide_entry_valid;
  sf_state_t                                     decide_entry_state;
  logic                                          decide_touch;
  logic                                          decide_want_alloc;
  logic                                          decide_vector_write;
  logic       [      NUM_CA-1:0]                 decide_vector_data;
  logic                                          decide_vector_release;
  logic                                          speculative;
  logic                                          replay;
  replay_e                                       replay_cause;
  logic       [       VIC_W-1:0]                 replay_vic;
  logic                                          proceed;
  logic                                          uncached;
  logic                                          install_cancel;
  logic                                          cancel;
  logic                                          stash_go;
  logic                                          victim_alloc;
  victim_t                                       victim;
  logic                                          victim_own;
  logic                                          error_victim;
  logic                                          write_row;
  logic       [     SF_WAYS-1:0]                 row_freed;
  logic       [     SF_WAYS-1:0]                 row_written;
  logic                                          row_touch;
  sf_row_t                                       early_row;
  sf_row_t                                       new_row;
  logic                                          release_valid;
  logic       [ FMP_INDEX_W-1:0]                 release_index;
  logic       [      PART_W-1:0]                 release_part;
  logic       [      NUM_CA-1:0]                 target_sharers;
  logic                                          target_broadcast;
  logic                                          mark_in;
  logic                                          mark_hp1;
  logic                                          mark_hp2;
  logic                                          mark_hp3;
  logic                                          mark_sweep;

  // Speculative read opcodes
  function automatic logic speculates(input req_op_e opcode);
    return opcode == REQ_RD_SHARED || opcode == REQ_RD_UNIQUE || opcode == REQ_UPGRADE
        || opcode == REQ_RD_ONCE || opcode == REQ_WR_PARTIAL || opcode == REQ_ATOMIC;
  endfunction

  // Init walker
  shn_sf_init #(
      .ROWS(ROWS)
  ) u_init (
      .clk   (clk),
      .rst_n (rst_n),
      .active(init_active),
      .index (init_index)
  );

  // Maintenance walker
  shn_sf_walk #(
      .SETS(SETS)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush_start   (maint.flush_start),
      .clear_start   (maint.poison_clear_start),
      .scrub_enable  (maint.scrub_enable),
      .scrub_interval(maint.scrub_interval),
      .init_done     (!init_active && fmp.ready),
      .op_valid      (walk_valid),
      .op_kind       (walk_kind),
      .op_set        (walk_set),
      .op_urgent     (walk_urgent),
      .op_take       (maint_take),
      .result_valid  (hp4_valid && hp4_maint),
      .result_again  (walk_again),
      .flush_busy    (status.flush_busy),
      .flush_done    (status.flush_done),
      .scrub_busy    (status.scrub_busy),
      .clear_busy    (status.poison_clear_busy),
      .clear_done    (status.poison_clear_done)
  );

  // Accept a lookup into the input register
  // After a long wait the walker holds lookups back for one cycle, which leaves HP1 free for it.
  assign look.ready = !init_active && fmp.ready && !walk_urgent;
  assign look_accept = look.valid && look.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= look_accept;
    end
  end

  always_ff @(posedge clk) begin
    in_look        <= look.look;
    in_ahead       <= mark_in;
    in_ahead_sweep <= mark_in && mark_sweep;
    in_ahead_vic   <= vic.next_vic;
  end

  // Select the HP1 operation
  // The registered lookup always reads its bank. A maintenance operation takes a slot that no
  // lookup uses.
  assign look_ready_base = !init_active && fmp.ready;
  assign look_take = in_valid;
  assign maint_take = walk_valid && look_ready_base && !look_take;
  assign hp1_valid = look_take || maint_take;

  assign hp1_set = maint_take ? walk_set
                 : SET_W'(SET_BITS'(in_look.line) ^ SET_BITS'(in_look.line >> SET_BITS));
  assign hp1_tag = SF_TAG_MAX_W'(in_look.line >> SET_BITS);

  always_comb begin
    hp1             = '0;
    hp1.look        = in_look;
    hp1.set         = hp1_set;
    hp1.tag         = hp1_tag;
    hp1.ahead       = in_ahead || mark_hp1;
    hp1.ahead_sweep = in_ahead_sweep || (mark_hp1 && mark_sweep);
    hp1.ahead_vic   = in_ahead ? in_ahead_vic : vic.next_vic;
    if (maint_take) begin
      hp1.maint       = maint_kind_e'(walk_kind);
      hp1.look        = '0;
      hp1.ahead       = 1'b0;
      hp1.ahead_sweep = 1'b0;
    end
  end

  // Banks
  for (genvar bank = 0; bank < SF_BANKS; bank++) begin : g_bank
    shn_sf_bank #(
        .SETS(SETS)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .read        (hp1_valid && hp1_set[BANK_W-1:0] == BANK_W'(bank)),
        .read_index  (hp1_set[BANK_W+:ROW_INDEX_W]),
        .read_code   (bank_code[bank]),
        .init_write  (init_active),
        .init_index  (init_index),
        .push        (hp4_valid && write_row && hp4.set[BANK_W-1:0] == BANK_W'(bank)),
        .push_index  (hp4.set[BANK_W+:ROW_INDEX_W]),
        .push_row    (new_row),
        .search_index(hp2.set[BANK_W+:ROW_INDEX_W]),
        .search_hit  (bank_search_hit[bank]),
        .search_row  (bank_search_row[bank]),
        .conflict    (bank_conflict[bank])
    );
  end

  // Advance HP1 to HP2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hp2_valid <= 1'b0;
    end else begin
      hp2_valid <= hp1_valid;
    end
  end

  always_ff @(posedge clk) begin
    hp2 <= hp1;
  end

  // Decode the bank row
  assign hp2_code = bank_code[hp2.set[BANK_W-1:0]];

  shn_sf_row_dec #(
      .SETS(SETS)
  ) u_dec (
      .code        (hp2_code),
      .row         (hp2_decoded),
      .corrected   (decode_corrected),
      .state_lost  (decode_state_lost),
      .tag_rebuilt (decode_tag_rebuilt),
      .tag_poisoned(decode_tag_poisoned),
      .xor_lost    (decode_xor_lost),
      .way_in_error(decode_way_in_error),
      .error_way   (decode_error_way)
  );

  // Take the newest copy of the row
  // An update of the same set in HP4 or a bank's write register is newer than the bank read.
  always_comb begin
    hp2_bypass = 1'b1;
    if (hp4_valid && write_row && hp4.set == hp2.set) begin
      hp2_row = new_row;
    end else if (bank_search_hit[hp2.set[BANK_W-1:0]]) begin
      hp2_row = bank_search_row[hp2.set[BANK_W-1:0]];
    end else begin
      hp2_row    = hp2_decoded;
      hp2_bypass = 1'b0;
    end
  end

  // Issue the speculative read unless the line waits in the data buffer
  assign mrd.issue      = hp2_valid && hp2.maint == MAINT_NONE && speculates(hp2.look.opcode)
                       && !hp2.look.buffered && !hp2.look.install;
  assign mrd.issue_trk  = hp2.look.trk;
  assign mrd.issue_line = hp2.look.line;

  // Ask the tracker records for busy ways
  assign busy.query_set = hp2.set;

  // Advance HP2 to HP3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hp3_valid <= 1'b0;
    end else begin
      hp3_valid <= hp2_valid;
    end
  end

  always_ff @(posedge clk) begin
    hp3             <= hp2;
    hp3.ahead       <= hp2.ahead || mark_hp2;
    hp3.ahead_sweep <= hp2.ahead_sweep || (mark_hp2 && mark_sweep);
    hp3_row_reg     <= hp2_row;
    hp3_trk_busy    <= busy.busy;
    if (!hp2.ahead) begin
      hp3.ahead_vic <= vic.next_vic;
    end
  end

  // Carry the correction to a scrub
  always_ff @(posedge clk) begin
    hp3_corrected <= !hp2_bypass && decode_corrected;
    hp3_row_lost  <= !hp2_bypass && (decode_state_lost || decode_tag_rebuilt || decode_tag_poisoned);
    hp3_xor_lost  <= !hp2_bypass && decode_xor_lost;
  end

  // Take the HP4 update of the same set
  // Only HP4 itself takes the whole new row. The way choice below works on the row as read and
  // takes the update as per-way masks, which keeps the HP4 decision off the compare and the walk.
  assign update_same_set = hp4_valid && hp4.set == hp3.set;
  assign hp3_row         = (update_same_set && write_row) ? new_row : hp3_row_reg;
  assign update_freed    = update_same_set ? row_freed : '0;
  assign update_written  = update_same_set ? row_written : '0;
  assign update_touch    = update_same_set && row_touch;
  assign update_writes   = update_same_set && write_row;

  // Keep the lost words that the HP4 update leaves in the row
  // A row write of the set frees or rewrites its own ways and recomputes the tag XOR word, so
  // the decode flags of the older copy no longer count once HP4 writes the row.
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      hp3_lost_ways[way] = (hp3_row_reg.way[way].tag_lost || hp3_row_reg.way[way].state_lost)
                        && !update_freed[way] && !update_written[way];
    end
  end

  // Mark ways recorded by the previous HP4 but not yet by the trackers
  // The way that HP4 records in this cycle is a written way of the update.
  always_comb begin
    record_busy = hp3_trk_busy;
    if (record_prev_valid && record_prev_set == hp3.set) begin
      record_busy[record_prev_way] = 1'b1;
    end
  end

  assign hp3_maint = hp3.maint != MAINT_NONE;

  shn_sf_match u_match (
      .row         (hp3_row_reg),
      .lookup      (!hp3_maint),
      .tag         (hp3.tag),
      .opcode      (hp3.look.opcode),
      .way_mask    (cfg.way_mask[hp3.look.part]),
      .busy_in     (record_busy),
      .reserved_here(resv_valid && resv_set == hp3.set),
      .reserver    (resv_valid && resv_trk == hp3.look.trk && !hp3.look.install),
      .reserved_way(resv_way),
      .hp1_same_set(look_take && hp1_set == hp3.set),
      .hp1_tag     (hp1_tag),
      .hp2_same_set(hp2_valid && hp2.maint == MAINT_NONE && hp2.set == hp3.set),
      .hp2_tag     (hp2.tag),
      .freed       (update_freed),
      .written     (update_written),
      .update_way  (hp4_target_way),
      .touch       (update_touch),
      .touched_in  (hp4_touched_plru),
      .hit         (match_hit),
      .hit_way     (match_hit_way),
      .own_error   (match_own_error),
      .any_poison  (match_any_poison),
      .error_valid (match_error_valid),
      .error_way   (match_error_way),
      .need_alloc  (match_need_alloc),
      .no_candidate(match_no_candidate),
      .mask_poisoned(match_mask_poisoned),
      .evicts      (match_evicts),
      .target_valid(match_target_valid),
      .target_way  (match_target_way),
      .target_map  (match_target_map),
      .target_index(match_target_index),
      .touched_plru(match_touched_plru),
      .busy        (match_busy),
      .busy_early  (match_busy_early),
      .poison      (match_poison),
      .lost        (match_lost),
      .reserve_valid(match_reserve_valid),
      .reserve_way (match_reserve_way)
  );

  // Choose the way of a maintenance operation
  shn_sf_maint_pick #(
      .SETS(SETS)
  ) u_pick (
      .row          (hp3_row_reg),
      .set          (hp3.set),
      .base         (maint.flush_base),
      .limit        (maint.flush_limit),
      .busy_early   (match_busy_early),
      .busy         (match_busy),
      .poison       (match_poison),
      .lost         (match_lost),
      .freed        (update_freed),
      .written      (update_written),
      .update_way   (hp4_target_way),
      .flush_valid  (pick_flush_valid),
      .flush_way    (pick_flush_way),
      .flush_map    (pick_flush_map),
      .flush_index  (pick_flush_index),
      .flush_pending(pick_flush_pending),
      .clear_mask   (pick_clear_mask),
      .poison_found (pick_poison_found)
  );

  // Read the pool vector of the hit way, the victim or the flushed way
  assign pool_way = hp3_maint ? pick_flush_way : match_target_way;
  assign fmp.read = hp3_valid
                 && (hp3_maint ? hp3.maint == MAINT_FLUSH && pick_flush_valid && pick_flush_map
                               : match_target_valid && (match_hit || match_evicts)
                                 && match_target_map);
  assign fmp.read_index = hp3_maint ? pick_flush_index : match_target_index;

  // Check the stash of a write against the registers
  // The row and set checks come from the way classes in HP4, which keeps this off the compare.
  assign stash_allowed = hp3.look.stash && !hp3.look.stash_blocked && !hp3.look.install
                      && (hp3.look.opcode == REQ_WR_FULL || hp3.look.opcode == REQ_WR_PARTIAL)
                      && cfg.stash_enable[hp3.look.part]
                      && cfg.agent_part[hp3.look.stash_target] == hp3.look.part;

  // Advance HP3 to HP4
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hp4_valid         <= 1'b0;
      record_prev_valid <= 1'b0;
    end else begin
      hp4_valid         <= hp3_valid;
      record_prev_valid <= record_now;
    end
  end

  always_ff @(posedge clk) begin
    hp4              <= hp3;
    hp4.ahead        <= hp3.ahead || mark_hp3;
    hp4.ahead_sweep  <= hp3.ahead_sweep || (mark_hp3 && mark_sweep);
    hp4_row          <= hp3_row;
    hp4_hit          <= match_hit;
    hp4_hit_way      <= match_hit_way;
    hp4_own_error    <= match_own_error;
    hp4_any_poison   <= match_any_poison && !hp3_maint;
    hp4_error_valid  <= match_error_valid;
    hp4_error_way    <= match_error_way;
    hp4_need_alloc   <= match_need_alloc;
    hp4_no_candidate <= match_no_candidate;
    hp4_mask_poisoned <= match_mask_poisoned;
    hp4_evicts       <= match_evicts;
    hp4_target_valid <= match_target_valid;
    hp4_target_way   <= pool_way;
    hp4_touched_plru <= match_touched_plru;
    hp4_pool_read    <= fmp.read;
    hp4_busy         <= match_busy;
    hp4_reserve_valid <= match_reserve_valid;
    hp4_resv_seen    <= resv_valid;
    hp4_reserve_way  <= match_reserve_way;
    // Count a word rebuilt or lost in an invalid way too, which the match leaves out
    hp4_row_error    <= hp3_lost_ways != '0 || (hp3_row_lost && !update_writes);
    hp4_stash_allowed <= stash_allowed;
    record_prev_set  <= hp4.set;
    record_prev_way  <= hp4_target_way;
    if (!hp3.ahead) begin
      hp4.ahead_vic <= vic.next_vic;
    end
  end

  // Carry the maintenance choice
  always_ff @(posedge clk) begin
    hp4_corrected     <= hp3_corrected;
    hp4_xor_lost      <= hp3_xor_lost && !update_writes;
    hp4_flush_valid   <= hp3.maint == MAINT_FLUSH && pick_flush_valid;
    hp4_flush_pending <= pick_flush_pending;
    hp4_clear_mask    <= pick_clear_mask;
    hp4_poison_found  <= pick_poison_found;
  end

  // Select the entries HP4 works on
  assign hp4_maint        = hp4.maint != MAINT_NONE;
  assign target_part      = hp4_row.way[hp4_target_way].tag_word.part;
  assign hit_state        = hp4_row.way[hp4_hit_way].state;
  assign hit_state_lost   = hp4_row.way[hp4_hit_way].state_lost;
  assign hit_state_known  = !hit_state_lost || hp4_row.way[hp4_hit_way].state_rebuilt;
  assign hit_part         = hp4_row.way[hp4_hit_way].tag_word.part;
  assign target_state     = hp4_row.way[hp4_target_way].state;
  assign target_tag       = hp4_row.way[hp4_target_way].tag_word.tag;
  assign error_state      = hp4_row.way[hp4_error_way].state;
  assign error_state_lost = hp4_row.way[hp4_error_way].state_lost;
  assign error_state_known = !error_state_lost || hp4_row.way[hp4_error_way].state_rebuilt;
  assign error_tag        = hp4_row.way[hp4_error_way].tag_word.tag;
  assign error_part       = hp4_row.way[hp4_error_way].tag_word.part;
  assign pool_err         = hp4_pool_read && fmp.read_err;

  shn_sf_decide u_decide (
      .opcode        (hp4.look.opcode),
      .agent         (hp4.look.agent),
      .part          (hp4.look.part),
      .install       (hp4.look.install),
      .hit           (hp4_hit),
      .state         (hit_state),
      .vector        (fmp.read_vector),
      .pool_err      (pool_err),
      .alloc_ok      (fmp.alloc_ok),
      .alloc_index   (fmp.alloc_index),
      .kind          (decide_kind),
      .grant         (decide_grant),
      .fwd_unique    (decide_fwd_unique),
      .memory_data   (decide_memory_data),
      .snooped       (decide_snooped),
      .inv_mask      (decide_inv_mask),
      .home_mask     (decide_home_mask),
      .fwd_valid     (decide_fwd_valid),
      .fwd_op        (decide_fwd_op),
      .fwd_target    (decide_fwd_target),
      .entry_valid   (decide_entry_valid),
      .entry_state   (decide_entry_state),
      .touch         (decide_touch),
      .want_alloc    (decide_want_alloc),
      .vector_write  (decide_vector_write),
      .vector_data   (decide_vector_data),
      .vector_release(decide_vector_release)
  );

  // List the holders of the evicted entry
  always_comb begin
    target_sharers   = '0;
    target_broadcast = target_state.mode == MODE_BCAST;
    if (target_state.mode == MODE_PTR) begin
      for (int unsigned pointer = 0; pointer < 2; pointer++) begin
        if (target_state.payload[pointer*(CA_W+1)+CA_W]) begin
          target_sharers[target_state.payload[pointer*(CA_W+1)+:CA_W]] = 1'b1;
        end
      end
    end else if (target_state.mode == MODE_MAP) begin
      target_sharers   = fmp.read_vector;
      target_broadcast = pool_err;
    end
    if (target_state.owner.valid) begin
      target_sharers[target_state.owner.ca] = 1'b0;
    end
  end

  // Cancel an install that finds no way or an error
  // Younger writes of the same stream can hold every way while they wait for this one, so an
  // install never waits on busy ways and never takes the set reservation.
  assign install_cancel = hp4.look.install
                       && (hp4_hit || hp4_row_error || hp4_any_poison || hp4_no_candidate);

  // Resolve the lookup
  // Order: replay behind a victim, install cancel, own-line error, poisoned-set sweep, another
  // way's error, then the normal transition with its replay causes.
  always_comb begin
    replay           = 1'b1;
    replay_cause     = RPL_NO_VICTIM;
    replay_vic       = vic.next_vic;
    proceed          = 1'b0;
    uncached         = 1'b0;
    cancel           = 1'b0;
    victim_alloc     = 1'b0;
    victim_own       = 1'b0;
    error_victim     = 1'b0;
    write_row        = 1'b0;
    row_freed        = '0;
    row_written      = '0;
    row_touch        = 1'b0;
    release_valid    = 1'b0;
    release_index    = target_state.payload[FMP_INDEX_W-1:0];
    release_part     = target_state.part;

    victim           = '0;
    victim.vic       = vic.next_vic;
    victim.line      = line_of(target_tag, hp4.set, SET_BITS);
    victim.part      = hp4.look.part;
    victim.holders   = target_sharers;
    victim.owner     = target_state.owner;
    victim.broadcast = target_broadcast;

    walk_again       = 1'b0;

    if (hp4.ahead) begin
      replay_cause = RPL_VICTIM_AHEAD;
      replay_vic   = hp4.ahead_vic;
    end else if (install_cancel) begin
      replay    = 1'b0;
      cancel    = 1'b1;
      write_row = 1'b1;
    end else if (hp4_own_error) begin
      victim.line      = hp4.look.line;
      victim.part      = hit_part;
      victim.holders   = '0;
      victim.owner     = hit_state_lost ? '0 : hit_state.owner;
      victim.broadcast = 1'b1;
      if (vic.avail[hit_part]) begin
        replay_cause               = RPL_VICTIM_AHEAD;
        victim_alloc               = 1'b1;
        victim_own                 = 1'b1;
        error_victim               = 1'b1;
        write_row                  = 1'b1;
        row_freed[hp4_hit_way]     = 1'b1;
        release_valid              = hit_state_known && hit_state.mode == MODE_MAP;
        release_index              = hit_state.payload[FMP_INDEX_W-1:0];
        release_part               = hit_state.part;
      end
    end else if (!hp4_hit && hp4_any_poison && !hp4.look.swept) begin
      // Record a newly poisoned way, so the replay does not log it again
      write_row        = hp4_poison_found;
      victim.line      = hp4.look.line;
      victim.holders   = '0;
      victim.owner     = '0;
      victim.broadcast = 1'b1;
      if (vic.avail[hp4.look.part]) begin
        replay_cause = RPL_VICTIM_AHEAD;
        victim_alloc = 1'b1;
        victim_own   = 1'b1;
      end
    end else if (hp4_error_valid) begin
      victim.line      = line_of(error_tag, hp4.set, SET_BITS);
      victim.part      = error_part;
      victim.holders   = '0;
      victim.owner     = error_state_lost ? '0 : error_state.owner;
      victim.broadcast = 1'b1;
      walk_again       = 1'b1;
      if (vic.avail[error_part]) begin
        victim_alloc                 = 1'b1;
        error_victim                 = 1'b1;
        write_row                    = 1'b1;
        row_freed[hp4_error_way]     = 1'b1;
        release_valid                = error_state_known && error_state.mode == MODE_MAP;
        release_index                = error_state.payload[FMP_INDEX_W-1:0];
        release_part                 = error_state.part;
      end
    end else if (hp4_maint) begin
      case (hp4.maint)

        // Evict one idle in-range way through the victim buffer
        MAINT_FLUSH: begin
          walk_again  = hp4_flush_valid || hp4_flush_pending;
          victim.part = target_part;
          if (hp4_flush_valid && vic.avail[target_part]) begin
            victim_alloc                  = 1'b1;
            write_row                     = 1'b1;
            row_freed[hp4_target_way]     = 1'b1;
            release_valid                 = target_state.mode == MODE_MAP;
          end
        end

        // Return idle poisoned ways to invalid
        MAINT_CLEAR: begin
          write_row = hp4_clear_mask != '0;
          row_freed = hp4_clear_mask;
        end

        // Write back a corrected row, a newly poisoned way or a lost XOR word
        default: begin
          write_row = hp4_corrected || hp4_poison_found || hp4_xor_lost;
        end
      endcase
    end else if (hp4_need_alloc && hp4_mask_poisoned) begin
      // Serve the swept miss from memory in I, because no masked way can take it
      // Only the poisoned-way clear returns a poisoned way, so a replay would wait on software.
      replay    = 1'b0;
      proceed   = 1'b1;
      uncached  = 1'b1;
      write_row = 1'b1;
    end else if (hp4_need_alloc && hp4_no_candidate) begin
      replay_cause = RPL_ALL_BUSY;
    end else if (hp4_need_alloc && hp4_evicts && !vic.avail[hp4.look.part]) begin
      replay_cause = RPL_NO_VICTIM;
    end else begin
      replay    = 1'b0;
      proceed   = 1'b1;
      write_row = 1'b1;

      // Evict the way a new entry takes
      if (hp4_need_alloc && hp4_evicts) begin
        victim_alloc  = 1'b1;
        release_valid = target_state.mode == MODE_MAP;
      end else if (decide_vector_release) begin
        release_valid = 1'b1;
      end

      // Write the entry and its age
      if (hp4_target_valid) begin
        row_written[hp4_target_way] = decide_entry_valid;
        row_freed[hp4_target_way]   = !decide_entry_valid;
      end
      row_touch = decide_touch;
    end

    // Replay lookups of the victim's line behind it
    mark_in = victim_alloc && hp4_valid && look_accept && look.look.line == victim.line;
    mark_hp1 = victim_alloc && hp4_valid && look_take && in_look.line == victim.line;
    mark_hp2 = victim_alloc && hp4_valid && hp2_valid && hp2.maint == MAINT_NONE
            && hp2.look.line == victim.line;
    mark_hp3 = victim_alloc && hp4_valid && hp3_valid && !hp3_maint && hp3.look.line == victim.line;
    victim.behind_lookup = victim_own || mark_in || mark_hp1 || mark_hp2 || mark_hp3;

    // Mark error and sweep victims, which refuse the stash of a lookup behind them
    mark_sweep = victim_own || error_victim;
  end

  // Apply the way updates
  always_comb begin
    early_row = hp4_row;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      if (row_freed[way]) begin
        early_row.way[way] = '0;
      end else if (row_written[way]) begin
        early_row.way[way].tag_word.valid = 1'b1;
        early_row.way[way].tag_word.part  = hp4_hit ? hit_part : hp4.look.part;
        early_row.way[way].tag_word.tag   = hp4.tag;
        early_row.way[way].tag_lost       = 1'b0;
        early_row.way[way].state_lost     = 1'b0;
        early_row.way[way].state_rebuilt  = 1'b0;
      end
    end
    if (row_touch) begin
      early_row.plru = hp4_touched_plru;
    end
  end

  // Add the new state word
  // The state waits for the pool vector. A written poisoned way is no longer new.
  always_comb begin
    new_row = early_row;
    if (proceed && hp4_target_valid && decide_entry_valid) begin
      new_row.way[hp4_target_way].state = decide_entry_state;
    end
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      new_row.way[way].poison_new   = 1'b0;
      new_row.way[way].poison_empty = 1'b0;
    end
  end

  // Reserve the set for the oldest lookup that finds every masked way busy
  // One reservation is held for the whole home. A younger lookup of any set that replays for
  // the same cause waits behind it and cannot take the reserved way.
  assign reserve_line_valid = hp4_row.way[hp4_reserve_way].tag_word.valid;
  assign reserve_tag = hp4_row.way[hp4_reserve_way].tag_word.tag;
  assign queue_lookup = hp4_valid && !hp4_maint && !hp4.look.install;
  assign queue_refused = queue_lookup && replay && replay_cause == RPL_ALL_BUSY
                      && hp4_reserve_valid;
  assign queue_holder = resv_valid && resv_trk == hp4.look.trk;
  assign resv_take = queue_refused && !resv_valid && queue_turn;
  assign resv_end = hp4_valid && !hp4_maint && resv_valid && resv_trk == hp4.look.trk && !replay
                 && !hp4.look.install;

  // Find the lookup's place in the refusal order
  // The queue is kept packed from entry 0, which holds the oldest refused lookup. A lookup takes
  // a freed reservation only from the head, or when no refused lookup waits.
  always_comb begin
    for (int unsigned entry = 0; entry < NUM_TRK; entry++) begin
      queue_match[entry] = queue_valid[entry] && queue_trk[entry] == hp4.look.trk;
    end
  end

  // Mark the matching entry and every entry behind it
  // The prefix OR takes log2(NUM_TRK) levels, where a borrow chain would take NUM_TRK.
  always_comb begin
    queue_behind = queue_match;
    for (int unsigned step = 1; step < NUM_TRK; step = step * 2) begin
      queue_behind = queue_behind | (queue_behind << step);
    end
  end

  assign queue_tail = ~queue_valid & {queue_valid[NUM_TRK-2:0], 1'b1};
  assign queued = queue_match != '0;
  assign queue_turn = !queue_valid[0] || queue_match[0];

  // Queue a refused lookup once, and drop it when it reserves or no longer waits
  // A lookup that replays for another cause keeps its place. One that finds no way to reserve
  // gives it up, so that it cannot hold back the lookups behind it.
  assign queue_push = queue_refused && !resv_take && !queued && !queue_holder;
  assign queue_remove = queued && (resv_take
                                   || (queue_lookup && (!replay || (replay_cause == RPL_ALL_BUSY
                                                                    && !hp4_reserve_valid))));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid <= '0;
    end else if (queue_push) begin
      queue_valid <= queue_valid | queue_tail;
    end else if (queue_remove) begin
      queue_valid <= {1'b0, queue_valid[NUM_TRK-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < NUM_TRK - 1; entry++) begin
      if (queue_push && queue_tail[entry]) begin
        queue_trk[entry] <= hp4.look.trk;
      end else if (queue_remove && queue_behind[entry]) begin
        queue_trk[entry] <= queue_trk[entry+1];
      end
    end
    if (queue_push && queue_tail[NUM_TRK-1]) begin
      queue_trk[NUM_TRK-1] <= hp4.look.trk;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resv_valid   <= 1'b0;
      busy.resv_release <= 1'b0;
    end else begin
      resv_valid   <= resv_take || (resv_valid && !resv_end);
      busy.resv_release <= resv_end;
    end
  end

  always_ff @(posedge clk) begin
    if (resv_take) begin
      resv_trk        <= hp4.look.trk;
      resv_set        <= hp4.set;
      resv_way        <= hp4_reserve_way;
      resv_line_valid <= reserve_line_valid;
      resv_line       <= line_of(reserve_tag, hp4.set, SET_BITS);
    end
  end

  assign busy.resv_valid = resv_valid && resv_line_valid;
  assign busy.resv_line  = resv_line;

  assign speculative = speculates(hp4.look.opcode) && !hp4.look.install;
  assign record_now  = hp4_valid && proceed && hp4_target_valid && decide_entry_valid;

  // Let a write's stash go ahead on a clean row
  assign stash_go = hp4_stash_allowed && proceed && !hp4_row_error && !hp4_any_poison;

  // Send the action
  always_comb begin
    act.valid            = hp4_valid && !hp4_maint;
    act.act              = '0;
    act.act.trk          = hp4.look.trk;
    act.act.kind         = replay ? ACT_REPLAY : cancel ? ACT_CANCEL : decide_kind;
    act.act.replay       = replay_cause;
    act.act.replay_vic   = replay_vic;
    act.act.replay_sweep = hp4.ahead ? hp4.ahead_sweep : victim_own;
    act.act.grant        = (replay || cancel || uncached) ? ST_I : decide_grant;
    act.act.snooped      = proceed && decide_snooped;
    act.act.fwd_unique   = proceed && decide_fwd_unique;
    act.act.stash_go     = stash_go;
    act.act.record_valid = proceed && hp4_target_valid && decide_entry_valid;
    act.act.set          = hp4.set;
    act.act.way          = hp4_target_way;
  end

  // Send the snoop job
  always_comb begin
    snpjob.valid          = hp4_valid && proceed && decide_snooped;
    snpjob.job            = '0;
    snpjob.job.htid       = HTID_W'(hp4.look.trk);
    snpjob.job.line       = hp4.look.line;
    snpjob.job.part       = hp4.look.part;
    snpjob.job.inv_mask   = decide_inv_mask;
    snpjob.job.home_mask  = decide_home_mask;
    snpjob.job.fwd_valid  = decide_fwd_valid;
    snpjob.job.fwd_op     = decide_fwd_op;
    snpjob.job.fwd_target = decide_fwd_target;
    snpjob.job.req_agent  = hp4.look.agent;
    snpjob.job.req_txn    = hp4.look.txn;
  end

  // Create the victim
  assign vic.alloc         = hp4_valid && victim_alloc;
  assign vic.victim        = victim;

  // Cancel an unneeded speculative read
  assign mrd.cancel        = hp4_valid && speculative && (replay || !decide_memory_data);
  assign mrd.cancel_trk    = hp4.look.trk;

  // Update the pool
  assign fmp.alloc         = hp4_valid && proceed && decide_want_alloc;
  assign fmp.alloc_part    = hit_state.part;
  assign fmp.write         = hp4_valid && proceed && decide_vector_write;
  assign fmp.write_index   = decide_entry_state.payload[FMP_INDEX_W-1:0];
  assign fmp.write_vector  = decide_vector_data;
  assign fmp.release_valid = hp4_valid && release_valid;
  assign fmp.release_index = release_index;
  assign fmp.release_part  = release_part;

  // Count entries and poisoned ways
  shn_sf_count u_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (hp4_valid && write_row),
      .old_row     (hp4_row),
      .new_row     (new_row),
      .occupancy   (status.occupancy),
      .poison_count(status.poison_count)
  );

  assign status.init_done = !init_active && fmp.ready;

  // Name the set, way and line of a row error
  // An error in an XOR word alone leaves no way in error, so it names way 0 and line zero.
  assign decode_error = hp2_valid && !hp2_bypass
                     && (decode_corrected || decode_state_lost || decode_tag_rebuilt
                         || decode_tag_poisoned);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_context <= '0;
    end else if (decode_error) begin
      err_context     <= '0;
      err_context.set <= hp2.set;
      err_context.way <= decode_error_way;
      if (decode_way_in_error && !hp2_decoded.way[decode_error_way].poison_new) begin
        err_context.line <=
            line_of(hp2_decoded.way[decode_error_way].tag_word.tag, hp2.set, SET_BITS);
      end
    end
  end

  // Report errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_events <= '0;
    end else begin
      err_events                        <= '0;
      err_events[SF_EVENT_CORRECTED]    <= hp2_valid && !hp2_bypass && decode_corrected;
      err_events[SF_EVENT_STATE_LOST]   <= hp2_valid && !hp2_bypass && decode_state_lost;
      err_events[SF_EVENT_TAG_REBUILT]  <= hp2_valid && !hp2_bypass && decode_tag_rebuilt;
      err_events[SF_EVENT_TAG_POISONED] <= hp2_valid && !hp2_bypass && decode_tag_poisoned;
      err_events[SF_EVENT_POOL_ERROR]   <= hp4_valid && proceed && pool_err;
      err_events[SF_EVENT_ERROR_VICTIM] <= hp4_valid && error_victim && victim_alloc;
    end
  end

endmodule
