// Snoop filter assertions

module shn_sf_checker
  import shn_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                accepted,
    input logic [   TRK_W-1:0] look_trk,
    input logic [  LINE_W-1:0] look_line,
    input logic                hp1_lookup,
    input logic [  LINE_W-1:0] hp1_line,
    input logic                hp1_ahead,
    input logic                hp1_free,
    input logic                act_valid,
    input logic [   TRK_W-1:0] act_trk,
    input logic [SF_BANKS-1:0] bank_conflict,
    input logic                hp4_valid,
    input logic                proceed,
    input logic                victim_alloc,
    input logic                error_victim,
    input logic                victim_own,
    input logic [   WAY_W-1:0] target_way,
    input logic [   WAY_W-1:0] error_way,
    input logic [ SF_WAYS-1:0] busy_ways,
    input logic [ SF_WAYS-1:0] way_mask,
    input logic                vic_alloc,
    input logic [  LINE_W-1:0] victim_line,
    input logic                hp2_valid,
    input logic [  LINE_W-1:0] hp2_line,
    input logic                hp2_ahead,
    input logic                hp3_valid,
    input logic [  LINE_W-1:0] hp3_line,
    input logic                hp3_ahead,
    input logic                hp4_ahead,
    input logic                need_alloc,
    input logic [   TRK_W-1:0] hp4_trk,
    input logic [   SET_W-1:0] hp4_set,
    input logic                resv_seen,
    input logic [   TRK_W-1:0] resv_trk,
    input logic [   SET_W-1:0] resv_set,
    input logic [   WAY_W-1:0] resv_way,
    input logic                resv_held,
    input logic                order_lookup,
    input logic                order_all_busy,
    input logic                order_reservable,
    input logic                order_replay,
    input logic                queue_push,
    input logic                queue_full,
    input logic [ NUM_TRK-1:0] queue_match,
    input logic                hp4_flush,
    input logic                maint_take,
    input logic                maint_result,
    input logic                scrub_result,
    input logic                scrub_again,
    input logic                scrub_xor_lost,
    input logic                scrub_write,

    // HP3 way choice against the HP4 update of the same set
    input logic                                update_same_set,
    input shn_sf_pkg::sf_row_t                 hp3_row,
    input shn_sf_pkg::sf_row_t                 hp4_row,
    input logic                                hp3_lookup,
    input logic                                hp3_hit,
    input logic [                 WAY_W-1:0]   hp3_hit_way,
    input logic [               SF_WAYS-1:0]   update_changed,
    input logic [               SF_WAYS-1:0]   update_written,
    input logic [shn_sf_pkg::SF_TAG_MAX_W-1:0] hp3_tag,
    input logic [shn_sf_pkg::SF_TAG_MAX_W-1:0] hp4_tag,

    // Stash checks and install lookups
    input logic                    hp2_install,
    input logic                    mrd_issue,
    input logic                    install,
    input logic                    hp4_hit,
    input act_kind_e               act_kind,
    input replay_e                 act_replay,
    input grant_e                  act_grant,
    input logic                    act_record,
    input logic                    act_stash_go,
    input req_op_e                 hp4_opcode,
    input logic    [  AGENT_W-1:0] hp4_agent,
    input logic    [   PART_W-1:0] hp4_part,
    input logic                    hp4_stash,
    input logic                    hp4_blocked,
    input logic                    stash_enabled,
    input logic                    target_in_part,
    input logic    [  SF_WAYS-1:0] hp3_way_mask,
    input logic                    hp3_reserved,
    input logic                    write_row,
    input logic    [  SF_WAYS-1:0] row_written,
    input logic    [  SF_WAYS-1:0] row_freed,
    input logic                    row_touch,
    input sf_state_t               written_state,
    input logic    [   PART_W-1:0] written_part,
    input logic                    snpjob_valid,
    input logic                    mrd_cancel,
    input logic                    pool_alloc,
    input logic                    pool_write,
    input logic                    pool_release,
    input logic                    row_error,
    input logic                    any_poison,
    input logic                    no_candidate,
    input logic                    mask_poisoned,

    // Cover points
    input logic hp2_from_hp4,
    input logic hp2_from_queue,
    input logic hp3_from_hp4,
    input logic replay,
    input logic replay_no_victim,
    input logic replay_all_busy,
    input logic replay_victim_ahead,
    input logic resv_take,
    input logic resv_end,
    input logic resv_other,
    input logic marked,
    input logic writeback_stale,
    input logic upgrade_lost
);

  logic                          install_entry;
  logic            [ NUM_CA-1:0] install_sharers;
  longint unsigned               cycle;
  logic            [NUM_TRK-1:0] waiting;
  longint unsigned               waiting_since   [NUM_TRK];
  logic                          older_waiting;
  int unsigned                   waiting_ahead   [NUM_TRK];
  int unsigned                   waiting_passed  [NUM_TRK];
  int unsigned                   waiting_count;
  longint unsigned               waits_bounded;
  int unsigned                   worst_ahead;
  logic                          stash_drop;
  logic                          cancel_now;
  logic                          cancel_way;
  logic            [SF_WAYS-1:0] idle_ways;
  logic                          hp4_enabled;
  logic                          hp4_in_part;
  logic            [SF_WAYS-1:0] hp4_way_mask;
  logic                          hp4_reserved;
  logic            [  WAY_W-1:0] hp4_resv_way;

  // List the sharer pointers of the installed entry
  always_comb begin
    install_sharers = '0;
    for (int unsigned pointer = 0; pointer < 2; pointer++) begin
      if (written_state.payload[pointer*(CA_W+1)+CA_W]) begin
        install_sharers[written_state.payload[pointer*(CA_W+1)+:CA_W]] = 1'b1;
      end
    end
  end

  // Name the target as sole owner in a pointer entry of a masked way
  assign install_entry = write_row && row_written == (SF_WAYS'(1) << target_way) && row_freed == '0
                      && way_mask[target_way] && written_state.mode == MODE_PTR
                      && written_state.owner.valid && written_state.owner.ca == hp4_agent[CA_W-1:0]
                      && hp4_agent < AGENT_W'(NUM_CA) && install_sharers == '0
                      && written_state.part == hp4_part && written_part == hp4_part;

  // One action per lookup, four cycles after acceptance
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> ##4 act_valid);
  assert property (@(posedge clk) disable iff (!rst_n) act_valid |-> $past(
      accepted, 4
  ) && act_trk == $past(
      look_trk, 4
  ));

  // The registered lookup never meets a held bank read
  assert property (@(posedge clk) disable iff (!rst_n) hp1_lookup |-> hp1_free);

  // Init writes never meet a pending row write
  assert property (@(posedge clk) disable iff (!rst_n) bank_conflict == '0);

  // Victims come from idle ways in the mask
  assert property (@(posedge clk) disable iff (!rst_n)
    hp4_valid && proceed && victim_alloc |-> !busy_ways[target_way] && way_mask[target_way]);
  assert property (@(posedge clk) disable iff (!rst_n)
    hp4_valid && error_victim && !victim_own |-> !busy_ways[error_way]);

  // Only the reserving lookup allocates the reserved way
  // A lookup that was in HP3 when the reservation was taken did not see it.
  assert property (@(posedge clk) disable iff (!rst_n)
    hp4_valid && proceed && need_alloc && resv_seen && hp4_set == resv_set
        && target_way == resv_way |-> hp4_trk == resv_trk);

  // Record when each waiting lookup was first refused the reservation
  // A lookup waits from its first all-busy replay that does not reserve until it reserves,
  // proceeds or finds no way to reserve. A replay for another cause keeps it waiting. Each
  // waiting lookup also counts the lookups ahead of it, the holder included, and the
  // reservations that end while it waits.
  always_comb begin
    waiting_count = 0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) waiting_count += int'(waiting[trk]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle         <= 0;
      waiting       <= '0;
      waits_bounded <= 0;
      worst_ahead   <= 0;
    end else begin
      cycle <= cycle + 1;
      if (order_lookup) begin
        if (resv_take || !order_replay || (order_all_busy && !order_reservable)) begin
          waiting[hp4_trk] <= 1'b0;
        end else if (order_all_busy && !waiting[hp4_trk] && !(resv_held && resv_trk == hp4_trk))
        begin
          waiting[hp4_trk]        <= 1'b1;
          waiting_since[hp4_trk]  <= cycle;
          waiting_ahead[hp4_trk]  <= waiting_count + int'(resv_held);
          waiting_passed[hp4_trk] <= 0;
        end
      end
      if (resv_end) begin
        for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
          if (waiting[trk]) waiting_passed[trk] <= waiting_passed[trk] + 1;
        end
      end
      if (resv_take && waiting[hp4_trk]) begin
        waits_bounded <= waits_bounded + 1;
        if (waiting_ahead[hp4_trk] > worst_ahead) worst_ahead <= waiting_ahead[hp4_trk];
      end
    end
  end

  // Look for a lookup refused before the one in HP4
  always_comb begin
    older_waiting = 1'b0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      if (waiting[trk] && TRK_W'(trk) != hp4_trk
          && (!waiting[hp4_trk] || waiting_since[trk] < waiting_since[hp4_trk])) begin
        older_waiting = 1'b1;
      end
    end
  end

  // Give the reservation only to the oldest waiting lookup
  a_resv_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) resv_take |-> !older_waiting)
  else $error("shn_sf gave the set reservation to a lookup with an older refused lookup waiting");

  // Reserve after at most one reservation for each lookup ahead at the first refusal
  a_resv_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    resv_take && waiting[hp4_trk] |-> waiting_passed[hp4_trk] <= waiting_ahead[hp4_trk])
  else $error("shn_sf gave the set reservation to a lookup after more reservations than lookups ahead of it");

  a_resv_single :
  assert property (@(posedge clk) disable iff (!rst_n) resv_take |-> !resv_held)
  else $error("shn_sf took a second set reservation");

  a_resv_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("shn_sf queued a refused lookup into a full queue");

  a_resv_queue_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(queue_match))
  else $error("shn_sf queued one tracker twice");

  // Maintenance takes only idle ways and keeps one operation in flight
  assert property (@(posedge clk) disable iff (!rst_n)
    hp4_valid && hp4_flush && victim_alloc && !error_victim |-> !busy_ways[target_way]);
  assert property (@(posedge clk) disable iff (!rst_n) maint_take |-> !hp1_lookup);
  assert property (@(posedge clk) disable iff (!rst_n) maint_take |-> ##3 maint_result);
  assert property (@(posedge clk) disable iff (!rst_n) maint_take |=> !maint_take [* 3]);

  // Recompute a lost XOR word before the scrub leaves its row
  a_scrub_xor_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_result && scrub_xor_lost && !scrub_again |-> scrub_write)
  else $error("shn_sf scrub left a row with a lost XOR word");

  // Younger lookups of a victim's line are replayed behind it
  assert property (@(posedge clk) disable iff (!rst_n)
    vic_alloc && accepted && look_line == victim_line |=> hp1_ahead);
  assert property (@(posedge clk) disable iff (!rst_n)
    vic_alloc && hp1_lookup && hp1_line == victim_line |=> hp2_ahead);
  assert property (@(posedge clk) disable iff (!rst_n)
    vic_alloc && hp2_valid && hp2_line == victim_line |=> hp3_ahead);
  assert property (@(posedge clk) disable iff (!rst_n)
    vic_alloc && hp3_valid && hp3_line == victim_line && !victim_own |=> hp4_ahead);

  // HP3 reads the row that HP4 updates
  // The way choice runs on the row as read and takes HP4's update as masks. That is only exact
  // while both stages hold the same row and HP4 never changes the way that HP3 hits.
  assert property (@(posedge clk) disable iff (!rst_n)
    hp3_valid && update_same_set |-> hp3_row == hp4_row);
  assert property (@(posedge clk) disable iff (!rst_n)
    hp3_valid && hp3_lookup && hp3_hit |-> !update_changed[hp3_hit_way]);
  assert property (@(posedge clk) disable iff (!rst_n)
    hp3_valid && hp3_lookup && update_written != '0 |-> hp3_tag != hp4_tag);

  // Install a taken stash into a line that the write left invalid
  a_install_misses :
  assert property (@(posedge clk) disable iff (!rst_n) hp4_valid && install |-> !hp4_hit)
  else $error("shn_sf found an install's line in the filter");

  a_install_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
    hp4_valid && install |-> hp4_opcode == REQ_RD_UNIQUE && !hp4_stash)
  else $error("shn_sf met an install that is not a read unique");

  // Cancel an install rather than wait on busy ways or take the reservation
  a_install_no_busy_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_valid && install && act_kind == ACT_REPLAY |-> act_replay != RPL_ALL_BUSY)
  else $error("shn_sf replayed an install on busy ways");

  a_install_no_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) resv_take |-> !install)
  else $error("shn_sf reserved a set for an install");

  a_install_not_reserved_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    hp4_valid && install && proceed && resv_seen && hp4_set == resv_set |-> target_way != resv_way)
  else $error("shn_sf installed into the reserved way");

  // Write the target as sole owner of a pointer entry in its mask
  a_install_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_valid && act_kind == ACT_INSTALL |-> install && act_grant == ST_M && act_record
        && install_entry && !act_stash_go)
  else $error("shn_sf wrote a wrong install entry");

  // Send no snoop, memory read or pool request for an install
  a_install_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    hp4_valid && install |-> !snpjob_valid && !mrd_cancel && !pool_alloc && !pool_write)
  else $error("shn_sf snooped, read or took a vector for an install");

  a_install_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) hp2_install |-> !mrd_issue)
  else $error("shn_sf issued a memory read for an install");

  // Change nothing on a cancel
  a_cancel_only_install :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_valid && act_kind == ACT_CANCEL |-> install && (row_error || any_poison || no_candidate)
        && act_grant == ST_I && !act_record && !act_stash_go)
  else $error("shn_sf cancelled a lookup without cause");

  a_cancel_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_valid && act_kind == ACT_CANCEL |-> !victim_alloc && row_written == '0 && row_freed == '0
        && !row_touch && !snpjob_valid && !pool_alloc && !pool_write && !pool_release)
  else $error("shn_sf changed the filter for a cancelled install");

  // Never replay a miss whose masked ways are all poisoned as all-busy
  a_poisoned_mask_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_valid && !install && need_alloc && mask_poisoned |->
        !(act_kind == ACT_REPLAY && act_replay == RPL_ALL_BUSY))
  else $error("shn_sf replayed a miss with every masked way poisoned as all-busy");

  // Serve such a miss from memory in I once it is swept, and leave the filter unchanged
  a_poisoned_mask_uncached :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_valid && !install && need_alloc && mask_poisoned && act_kind != ACT_REPLAY |->
        act_kind == ACT_READ_MEM && act_grant == ST_I && !act_record && !victim_alloc
        && row_written == '0 && row_freed == '0 && !row_touch && !snpjob_valid && !mrd_cancel
        && !pool_alloc && !pool_write && !pool_release)
  else $error("shn_sf cached a miss with every masked way poisoned");

  cov_sf_poisoned_mask :
  cover property (@(posedge clk) disable iff (!rst_n)
    act_valid && !install && need_alloc && mask_poisoned && act_kind == ACT_READ_MEM);

  // Let a stash go only for an allowed write on a clean row
  a_stash_go_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_valid && act_stash_go |-> hp4_stash && !install && act_kind == ACT_WRITE
        && (hp4_opcode == REQ_WR_FULL || hp4_opcode == REQ_WR_PARTIAL))
  else $error("shn_sf let a stash go for a lookup that is not a stashing write");

  a_stash_go_checks :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_valid && act_stash_go |-> !hp4_blocked && !row_error && !any_poison)
  else $error("shn_sf let a stash go past a filter error");

  // Keep the registers, way mask and set reservation as HP3 saw them, one cycle earlier
  always_ff @(posedge clk) begin
    hp4_enabled  <= stash_enabled;
    hp4_in_part  <= target_in_part;
    hp4_way_mask <= hp3_way_mask;
    hp4_reserved <= hp3_reserved;
    hp4_resv_way <= resv_way;
  end

  // Take the registers as they stood in HP3
  a_stash_go_registers :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_valid && act_stash_go |-> hp4_enabled && hp4_in_part)
  else $error("shn_sf let a stash go that its registers refuse");

  // Split drops and cancels by cause
  // A drop or cancel counts under every cause that holds for it. With no row error and no poisoned
  // way, an install finds no lost or poisoned way, so it is cancelled either on a mask whose ways
  // are all busy or on a mask whose only idle way is reserved for another lookup.

  assign stash_drop = act_valid && act_kind == ACT_WRITE && hp4_stash && !act_stash_go;
  assign cancel_now = act_valid && act_kind == ACT_CANCEL;
  assign idle_ways  = hp4_way_mask & ~busy_ways;
  assign cancel_way = cancel_now && !row_error && !any_poison;

  // Drop a stash only for a cause that the specification names
  a_stash_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_drop |-> !hp4_enabled || !hp4_in_part || row_error || any_poison || hp4_blocked)
  else $error("shn_sf dropped a stash without a cause");

  // Cancel on an idle way only when it is reserved for another lookup
  a_cancel_reserved_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    cancel_way && idle_ways != '0 |-> hp4_reserved
        && idle_ways == (SF_WAYS'(1) << hp4_resv_way))
  else $error("shn_sf cancelled an install with an idle way that is not reserved");

  // Install, cancel and check stashes
  cov_sf_install :
  cover property (@(posedge clk) disable iff (!rst_n) act_valid && act_kind == ACT_INSTALL);
  cov_sf_install_victim :
  cover property (@(posedge clk) disable iff (!rst_n)
    act_valid && act_kind == ACT_INSTALL && victim_alloc);
  cov_sf_install_no_victim :
  cover property (@(posedge clk) disable iff (!rst_n)
    act_valid && install && act_kind == ACT_REPLAY && act_replay == RPL_NO_VICTIM);
  cov_sf_cancel_busy :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_way && idle_ways == '0);
  cov_sf_cancel_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_way && idle_ways != '0);
  cov_sf_cancel_error :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_now && row_error);
  cov_sf_cancel_poison :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_now && any_poison);
  cov_sf_stash_go :
  cover property (@(posedge clk) disable iff (!rst_n) act_valid && act_stash_go);
  cov_sf_stash_drop_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) stash_drop && !hp4_enabled);
  cov_sf_stash_drop_partition :
  cover property (@(posedge clk) disable iff (!rst_n) stash_drop && !hp4_in_part);
  cov_sf_stash_drop_error :
  cover property (@(posedge clk) disable iff (!rst_n) stash_drop && row_error);
  cov_sf_stash_drop_poison :
  cover property (@(posedge clk) disable iff (!rst_n) stash_drop && any_poison);
  cov_sf_stash_drop_barred :
  cover property (@(posedge clk) disable iff (!rst_n) stash_drop && hp4_blocked);

  // Take the newest row from the same-set bypass
  cov_sf_bypass_hp4 :
  cover property (@(posedge clk) disable iff (!rst_n) hp2_from_hp4);
  cov_sf_bypass_queue :
  cover property (@(posedge clk) disable iff (!rst_n) hp2_from_queue);
  cov_sf_bypass_hp3 :
  cover property (@(posedge clk) disable iff (!rst_n) hp3_from_hp4);

  // Replay for each cause
  cov_sf_replay_no_victim :
  cover property (@(posedge clk) disable iff (!rst_n) replay && replay_no_victim);
  cov_sf_replay_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) replay && replay_all_busy);
  cov_sf_replay_victim_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) replay && replay_victim_ahead);

  // Reserve a set, replay another lookup past it and take the reserved way
  cov_sf_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) resv_take);
  cov_sf_reserve_second :
  cover property (@(posedge clk) disable iff (!rst_n) replay && replay_all_busy && resv_other);
  cov_sf_reserve_end :
  cover property (@(posedge clk) disable iff (!rst_n) resv_end);

  // Replay lookups of a new victim's line from HP1 to HP3
  cov_sf_victim_marks_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) marked);

  // Find a write-back whose agent lost ownership to an older snoop
  cov_sf_writeback_stale :
  cover property (@(posedge clk) disable iff (!rst_n) hp4_valid && proceed && writeback_stale);

  // Serve an upgrade whose agent is no longer listed as a read unique
  cov_sf_upgrade_lost :
  cover property (@(posedge clk) disable iff (!rst_n) hp4_valid && proceed && upgrade_lost);

endmodule

bind shn_sf shn_sf_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .accepted     (look_accept),
    .look_trk     (look.look.trk),
    .look_line    (look.look.line),
    .hp1_lookup   (in_valid),
    .hp1_line     (in_look.line),
    .hp1_ahead    (hp1.ahead),
    .hp1_free     (look_ready_base),
    .act_valid    (act.valid),
    .act_trk      (act.act.trk),
    .bank_conflict(bank_conflict),
    .hp4_valid    (hp4_valid),
    .proceed      (proceed),
    .victim_alloc (victim_alloc),
    .error_victim (error_victim),
    .victim_own   (victim_own),
    .target_way   (hp4_target_way),
    .error_way    (hp4_error_way),
    .busy_ways    (hp4_busy),
    .way_mask     (cfg.way_mask[hp4.look.part]),
    .vic_alloc    (vic.alloc),
    .victim_line  (vic.victim.line),
    .hp2_valid    (hp2_valid),
    .hp2_line     (hp2.look.line),
    .hp2_ahead    (hp2.ahead),
    .hp3_valid    (hp3_valid),
    .hp3_line     (hp3.look.line),
    .hp3_ahead    (hp3.ahead),
    .hp4_ahead    (hp4.ahead),
    .need_alloc   (hp4_need_alloc),
    .hp4_trk      (hp4.look.trk),
    .hp4_set      (hp4.set),
    .resv_seen    (hp4_resv_seen && resv_valid),
    .resv_trk     (resv_trk),
    .resv_set     (resv_set),
    .resv_way     (resv_way),
    .resv_held    (resv_valid),
    .order_lookup (queue_lookup),
    .order_all_busy(replay && replay_cause == RPL_ALL_BUSY),
    .order_reservable(hp4_reserve_valid),
    .order_replay (replay),
    .queue_push   (queue_push),
    .queue_full   (queue_valid[NUM_TRK-1]),
    .queue_match  (queue_match),
    .hp4_flush    (hp4.maint == shn_sf_pkg::MAINT_FLUSH),
    .maint_take   (maint_take),
    .maint_result (hp4_valid && hp4_maint),
    .scrub_result   (hp4_valid && hp4.maint == shn_sf_pkg::MAINT_SCRUB),
    .scrub_again    (walk_again),
    .scrub_xor_lost (hp4_xor_lost),
    .scrub_write    (write_row),
    .update_same_set(update_same_set),
    .hp3_row      (hp3_row_reg),
    .hp4_row      (hp4_row),
    .hp3_lookup   (!hp3_maint),
    .hp3_hit      (match_hit),
    .hp3_hit_way  (match_hit_way),
    .update_changed(update_freed | update_written),
    .update_written(update_written),
    .hp3_tag      (hp3.tag),
    .hp4_tag      (hp4.tag),

    // Stash checks and install lookups
    .hp2_install   (hp2_valid && hp2.maint == shn_sf_pkg::MAINT_NONE && hp2.look.install),
    .mrd_issue     (mrd.issue),
    .install       (hp4_valid && !hp4_maint && hp4.look.install),
    .hp4_hit       (hp4_hit),
    .act_kind      (act.act.kind),
    .act_replay    (act.act.replay),
    .act_grant     (act.act.grant),
    .act_record    (act.act.record_valid),
    .act_stash_go  (act.act.stash_go),
    .hp4_opcode    (hp4.look.opcode),
    .hp4_agent     (hp4.look.agent),
    .hp4_part      (hp4.look.part),
    .hp4_stash     (hp4.look.stash),
    .hp4_blocked   (hp4.look.stash_blocked),
    .stash_enabled (cfg.stash_enable[hp3.look.part]),
    .target_in_part(cfg.agent_part[hp3.look.stash_target] == hp3.look.part),
    .hp3_way_mask  (cfg.way_mask[hp3.look.part]),
    .hp3_reserved  (resv_valid && resv_set == hp3.set),
    .write_row     (write_row),
    .row_written   (row_written),
    .row_freed     (row_freed),
    .row_touch     (row_touch),
    .written_state (new_row.way[hp4_target_way].state),
    .written_part  (new_row.way[hp4_target_way].tag_word.part),
    .snpjob_valid  (snpjob.valid),
    .mrd_cancel    (mrd.cancel),
    .pool_alloc    (fmp.alloc),
    .pool_write    (fmp.write),
    .pool_release  (fmp.release_valid),
    .row_error     (hp4_row_error),
    .any_poison    (hp4_any_poison),
    .no_candidate  (hp4_no_candidate),
    .mask_poisoned (hp4_mask_poisoned),

    // Cover points
    .hp2_from_hp4(hp2_valid && hp4_valid && write_row && hp4.set == hp2.set),
    .hp2_from_queue(hp2_valid && bank_search_hit[hp2.set[BANK_W-1:0]]
                    && !(hp4_valid && write_row && hp4.set == hp2.set)),
    .hp3_from_hp4(hp3_valid && hp4_valid && write_row && hp4.set == hp3.set),
    .replay(hp4_valid && !hp4_maint && replay),
    .replay_no_victim(replay_cause == RPL_NO_VICTIM),
    .replay_all_busy(replay_cause == RPL_ALL_BUSY),
    .replay_victim_ahead(replay_cause == RPL_VICTIM_AHEAD),
    .resv_take(resv_take),
    .resv_end(resv_end),
    .resv_other(resv_valid && resv_trk != hp4.look.trk),
    .marked(hp4_valid && (mark_hp1 || mark_hp2 || mark_hp3)),
    .writeback_stale(hp4.look.opcode == REQ_WRITE_BACK && decide_kind == ACT_STALE),
    .upgrade_lost(hp4.look.opcode == REQ_UPGRADE && !u_decide.is_listed)
);
