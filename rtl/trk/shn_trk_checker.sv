// Tracker assertions

module shn_trk_checker
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS),
    localparam int unsigned ENTRIES = TRACKERS + NUM_VIC,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(TRACKERS + 1),
    localparam int unsigned STABLE_CYCLES = 4,
    localparam int unsigned RSP_CREDIT_W = $clog2(RSP_OUT_CREDITS + 1),
    localparam int unsigned DAT_CREDIT_W = $clog2(DAT_OUT_CREDITS + 1),
    localparam int unsigned RESPONSE_QUEUE_DEPTH = 8,
    localparam int unsigned RESPONSE_COUNT_W = $clog2(RESPONSE_QUEUE_DEPTH + 1),
    localparam int unsigned GRANT_WAIT_LIMIT = 4,
    localparam int unsigned REQUEST_WAIT_LIMIT = 6
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Line chains
    input logic [ENTRIES-1:0]                  cam_valid,
    input logic [ENTRIES-1:0]                  cam_tail,
    input logic [ENTRIES-1:0][     LINE_W-1:0] cam_line,
    input logic [ENTRIES-1:0]                  cam_succ_valid,
    input logic [ENTRIES-1:0][TRK_INDEX_W-1:0] cam_succ,

    // Accounting
    input logic [  TRACKERS-1:0]                             free,
    input logic [   COUNT_W-1:0]                             free_count,
    input logic [   COUNT_W-1:0]                             unused,
    input logic [NUM_AGENTS-1:0][NUM_PARTS-1:0][COUNT_W-1:0] held,
    input logic [NUM_AGENTS-1:0][  COUNT_W-1:0]              reserved,
    input logic [NUM_AGENTS-1:0][  COUNT_W-1:0]              taken,
    input logic [ NUM_PARTS-1:0][  COUNT_W-1:0]              part_held,
    input logic                                              primed,
    input logic                                              slack_one,
    input logic                                              slack_two,
    input logic                                              free_one,
    input logic                                              free_two,
    input logic [ NUM_PARTS-1:0]                             short_one,
    input logic [ NUM_PARTS-1:0]                             short_two,
    input logic [ NUM_PARTS-1:0]                             even,
    input logic [ NUM_PARTS-1:0]                             gap_one,
    input logic [ NUM_PARTS-1:0]                             pool_ready,
    input logic [ NUM_PARTS-1:0]                             pool_two,
    input logic                                              resv_admit,
    input logic [   AGENT_W-1:0]                             fresh_agent,
    input logic                                              release_valid,
    input logic [   AGENT_W-1:0]                             release_agent,
    input logic [    PART_W-1:0]                             release_part,
    input logic [ NUM_PARTS-1:0]                             first_pool_parts,
    input logic [           1:0]                             first_pool_takes,

    // Occupancy for the registers
    input logic [NUM_PARTS-1:0][TRK_W:0] occupancy,
    input logic [      TRK_W:0]          occupancy_free,

    // Outbound credits
    input logic [RSP_CREDIT_W-1:0] rsp_credits,
    input logic [DAT_CREDIT_W-1:0] dat_credits,
    input logic                    rsp_send,
    input logic                    dat_issue,

    // Retry and grant queue
    input logic [RESPONSE_COUNT_W-1:0] response_queue_count,
    input logic                        request_taken,
    input logic                        grant_offer,

    // Stash phase
    // The checker reads a few fields of each record.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                              admitted,
    input logic          [     TRK_INDEX_W-1:0]              alloc_trk,
    input logic          [        TRACKERS-1:0]              trk_stash,
    input req_op_e       [        TRACKERS-1:0]              trk_opcode,
    input logic          [        TRACKERS-1:0][AGENT_W-1:0] stash_agent,
    input logic          [        TRACKERS-1:0][  TXN_W-1:0] stash_txn,
    input logic                                              act_valid,
    input act_t                                              act,
    input logic                                              look_valid,
    input look_t                                             look,
    input logic                                              slot_drop,
    input logic          [        TRACKERS-1:0]              dropped,
    input logic          [     TRK_INDEX_W-1:0]              slot_trk,
    input logic                                              answer_accept,
    input logic                                              answer_take,
    input logic          [     TRK_INDEX_W-1:0]              answer_trk,
    input logic                                              offer_pick,
    input logic          [     TRK_INDEX_W-1:0]              offer_pick_trk,
    input logic                                              snoop_done,
    input logic          [           TRK_W-1:0]              snoop_done_trk,
    input logic          [NUM_STASH_EVENTS-1:0][        1:0] stash_hits,
    input logic                                              offer_valid,
    input logic                                              offer_ready,
    input logic          [           TRK_W-1:0]              offer_trk,
    input logic                                              end_valid,
    input logic          [     TRK_INDEX_W-1:0]              end_trk,
    input logic                                              handoff_go,
    input logic          [     TRK_INDEX_W-1:0]              handoff_source,
    input logic                                              mwr_taken,
    input logic          [        TRACKERS-1:0]              mwr_taken_pick,
    input logic                                              rspin_valid,
    input rsp_in_flit_t                                      rspin_flit,
    input logic                                              rsp_out_valid,
    input rsp_out_flit_t                                     rsp_out_flit,
    input logic                                              dat_out_valid,
    input dat_out_flit_t                                     dat_out_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // Stash causes
    input logic             fill_valid,
    input logic [TRK_W-1:0] fill_trk,
    input logic             fill_err,
    input logic             snoop_lost,
    input logic             field_refused,
    input logic             field_write,

    // Cover points
    input logic grant_accept,
    input logic retried,
    input logic request_waits,
    input logic response_queue_full,
    input logic handoff_valid,
    input logic handoff,
    input logic partial_dirty
);

  logic        [      ENTRIES-1:0] has_pred;
  logic                            two_tails;
  logic                            two_heads;
  logic        [      ENTRY_W-1:0] scan;
  int unsigned                     held_total;
  int unsigned                     reserved_total;
  int unsigned                     busy_trackers;
  int unsigned                     occupancy_total;
  int unsigned                     part_held_total;
  int                              owed;
  int                              spendable;
  int                              deficit         [NUM_PARTS];
  int                              beyond          [NUM_PARTS];
  logic        [    NUM_PARTS-1:0] at_minimum;
  logic        [    NUM_PARTS-1:0] at_minimum_last;
  logic                            taken_adds_up;
  logic                            covered;
  logic                            covered_last;
  logic        [              1:0] first_pool_last;
  logic        [STABLE_CYCLES-1:0] cfg_same;
  logic                            stable;
  cfg_t                            cfg_last;

  // Find entries with a predecessor
  always_comb begin
    has_pred = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (cam_valid[entry] && cam_succ_valid[entry]) begin
        has_pred[ENTRY_W'(cam_succ[entry])] = 1'b1;
      end
    end
  end

  // Compare one entry per cycle against every other on its line
  // The scan visits every entry within ENTRIES cycles, so a second tail or head that lasts
  // that long is caught; a shorter one may pass unseen.
  always_ff @(posedge clk) begin
    if (!rst_n || (scan == ENTRY_W'(ENTRIES - 1))) begin
      scan <= '0;
    end else begin
      scan <= scan + 1'b1;
    end
  end

  always_comb begin
    two_tails = 1'b0;
    two_heads = 1'b0;
    for (int unsigned other = 0; other < ENTRIES; other++) begin
      if ((ENTRY_W'(other) != scan) && cam_valid[scan] && cam_valid[other]
          && (cam_line[scan] == cam_line[other])) begin
        if (cam_tail[scan] && cam_tail[other]) begin
          two_tails = 1'b1;
        end
        if (!has_pred[scan] && !has_pred[other]
            && ((32'(scan) < TRACKERS) || cam_tail[scan])
            && ((other < TRACKERS) || cam_tail[other])) begin
          two_heads = 1'b1;
        end
      end
    end
  end

  // Sum the counts
  always_comb begin
    held_total     = 0;
    reserved_total = 0;
    busy_trackers  = 0;
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        held_total = held_total + 32'(held[agent][part]);
      end
      reserved_total = reserved_total + 32'(reserved[agent]);
    end
    // A tracker that ended last cycle still counts as taken
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      busy_trackers = busy_trackers + 32'(!free[trk]);
    end
    busy_trackers   = busy_trackers + 32'(release_valid);
    part_held_total = 0;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      part_held_total = part_held_total + 32'(part_held[part]);
    end
    occupancy_total = 32'(occupancy_free);
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      occupancy_total = occupancy_total + 32'(occupancy[part]);
    end
  end

  // Recompute what is owed and what may be spent from the counts
  // Trackers count under their recorded partition and reservations under the agent's current
  // one, with each agent's first exempt once per partition. Trackers held for a partition
  // beyond its minimum count as free.
  always_comb begin
    owed = 0;
    spendable = int'(free_count);
    taken_adds_up = 1'b1;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      beyond[part] = int'(part_held[part]);
    end
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      int total;
      total = int'(reserved[agent]);
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        int count;
        count = int'(held[agent][part]);
        total = total + count;
        if (cfg.agent_part[agent] == PART_W'(part)) begin
          count = count + int'(reserved[agent]);
        end
        if (count > 0) begin
          beyond[part] = beyond[part] + count - 1;
        end
      end
      if (32'(taken[agent]) != total) begin
        taken_adds_up = 1'b0;
      end
      if (taken[agent] == '0) begin
        owed = owed + 1;
      end
    end
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      deficit[part] = int'(cfg.trk_min[part]) - beyond[part];
      at_minimum[part] = deficit[part] <= 0;
      if (deficit[part] > 0) begin
        owed = owed + deficit[part];
      end else if (-deficit[part] < int'(part_held[part])) begin
        spendable = spendable - deficit[part];
      end else begin
        spendable = spendable + int'(part_held[part]);
      end
    end
    covered = spendable >= owed;
  end

  // Trust the pipelined flags once the configuration has held for a few cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_same        <= '0;
      covered_last    <= 1'b0;
      at_minimum_last <= '0;
      first_pool_last <= '0;
    end else begin
      cfg_same        <= {cfg_same[STABLE_CYCLES-2:0], cfg == cfg_last};
      covered_last    <= covered;
      at_minimum_last <= at_minimum;
      first_pool_last <= first_pool_takes;
    end
    cfg_last <= cfg;
  end
  assign stable = primed && (&cfg_same) && (cfg == cfg_last);

  one_tail_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_tails);

  one_head_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_heads);

  free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(free_count) + reserved_total + part_held_total + busy_trackers) == TRACKERS);

  taken_is_held_and_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) taken_adds_up);

  unused_is_free_and_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(unused) == 32'(free_count) + part_held_total);

  // Check the registered flags against the recomputed counts
  slack_flags_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    stable |-> ((slack_one == (spendable - owed >= 1))
                && (slack_two == (spendable - owed >= 2))));

  free_flags_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    stable |-> ((free_one == (spendable >= 1)) && (free_two == (spendable >= 2))));

  for (genvar part = 0; part < NUM_PARTS; part++) begin : g_part
    short_flags_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      stable |-> ((short_one[part] == (deficit[part] >= 1))
                  && (short_two[part] == (deficit[part] >= 2))
                  && (even[part] == (deficit[part] >= 0))
                  && (gap_one[part] == (deficit[part] + int'(part_held[part]) >= 1))));

    pool_flags_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      stable |-> ((pool_ready[part] == ((part_held[part] != '0) && (deficit[part] >= 0)))
                  && (pool_two[part] == (part_held[part] >= COUNT_W'(2)))));

    // Keep a partition at its minimum once it is there
    // The one exception is an agent's first tracker in the partition taken from the held
    // ones because the rule refused a free one.
    minimum_kept :
    assert property (@(posedge clk) disable iff (!rst_n) (stable && $past(
        stable
    ) && at_minimum_last[part] && !$past(
        first_pool_parts[part]
    )) |-> at_minimum[part]);
  end

  held_matches :
  assert property (@(posedge clk) disable iff (!rst_n) held_total == busy_trackers);

  occupancy_adds_up :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_total == TRACKERS);

  release_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> (held[release_agent][release_part] != '0));

  reservation_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
    resv_admit |-> (reserved[fresh_agent] != '0));

  // Keep what is owed covered once it is
  // A raised minimum can leave more owed than is free, and admissions then may not cover it.
  // A first tracker taken from the held ones because the rule refused a free one lowers its
  // partition's count by one, so each such take may leave one more owed than is free.
  admission_covers_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (stable && covered_last && $past(
      stable
  )) |-> (spendable - owed >= -int'(first_pool_last)));

  rsp_send_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_send |-> (rsp_credits != '0));

  dat_issue_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_issue |-> (dat_credits != '0));

  rsp_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_credits <= RSP_CREDIT_W'(RSP_OUT_CREDITS));

  dat_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_credits <= DAT_CREDIT_W'(DAT_OUT_CREDITS));

  // Take grants and new requests only while the retry and grant queue has room
  grant_only_with_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_accept |-> (response_queue_count <= RESPONSE_COUNT_W'(GRANT_WAIT_LIMIT)));

  request_only_with_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_taken |-> (response_queue_count <= RESPONSE_COUNT_W'(REQUEST_WAIT_LIMIT)));

  // Hold new requests above four flits after an offer refused for room
  request_after_room_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant_offer && (response_queue_count > RESPONSE_COUNT_W'(GRANT_WAIT_LIMIT))) |=>
      !(request_taken && (response_queue_count > RESPONSE_COUNT_W'(GRANT_WAIT_LIMIT))));

  // Follow each stashing write
  // The shadow flags are set by the events that the tracker sees and cleared at admission.
  logic [   TRACKERS-1:0]      stash_held;
  logic [   TRACKERS-1:0]      stash_taken;
  logic [   TRACKERS-1:0]      stash_installed;
  logic [   TRACKERS-1:0]      stash_cancelled;
  logic [   TRACKERS-1:0]      stash_offered;
  logic [   TRACKERS-1:0]      stash_ordered;
  logic [   TRACKERS-1:0]      stash_acked;
  logic [   TRACKERS-1:0][1:0] stash_beats;
  logic [   TRACKERS-1:0][1:0] stash_outcomes;
  logic                        act_trk_ok;
  logic [TRK_INDEX_W-1:0]      act_trk;
  logic                        act_drop;
  logic                        act_outcome;
  logic                        decline;
  logic                        offer_go;
  logic [TRK_INDEX_W-1:0]      offer_index;
  logic                        rsp_ok;
  logic [TRK_INDEX_W-1:0]      rsp_trk;
  logic                        dat_ok;
  logic [TRK_INDEX_W-1:0]      dat_trk;
  logic                        ack_ok;
  logic [TRK_INDEX_W-1:0]      ack_trk;
  logic                        target_ack;
  logic [   TRACKERS-1:0]      write_trk;
  logic [   TRACKERS-1:0]      stash_waiting;
  logic [   TRACKERS-1:0]      waiting_now;
  logic                        target_reply;
  logic [            1:0]      decline_delay;

  // Mark the write trackers
  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      write_trk[trk] = (trk_opcode[trk] == REQ_WR_FULL) || (trk_opcode[trk] == REQ_WR_PARTIAL);
    end
  end

  assign act_trk = act.trk[TRK_INDEX_W-1:0];
  assign act_trk_ok = act_valid && (32'(act.trk) < TRACKERS);
  assign act_drop = act_trk_ok && (act.kind == ACT_WRITE) && trk_stash[act_trk] && !act.stash_go;
  assign act_outcome = act_trk_ok && ((act.kind == ACT_INSTALL) || (act.kind == ACT_CANCEL));
  assign decline = answer_accept && !answer_take;
  assign offer_go = offer_valid && offer_ready;
  assign offer_index = offer_trk[TRK_INDEX_W-1:0];
  assign rsp_ok = rsp_out_valid && (32'(rsp_out_flit.htid) < TRACKERS);
  assign rsp_trk = rsp_out_flit.htid[TRK_INDEX_W-1:0];
  assign dat_ok = dat_out_valid && (32'(dat_out_flit.htid) < TRACKERS);
  assign dat_trk = dat_out_flit.htid[TRK_INDEX_W-1:0];
  assign ack_ok = rspin_valid && (32'(rspin_flit.htid) < TRACKERS);
  assign ack_trk = rspin_flit.htid[TRK_INDEX_W-1:0];
  assign target_ack = ack_ok && (rspin_flit.opcode == RSPI_COMP_ACK)
                      && (rspin_flit.src == stash_agent[ack_trk]) && stash_installed[ack_trk]
                      && (stash_beats[ack_trk] == 2'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_held      <= '0;
      stash_taken     <= '0;
      stash_installed <= '0;
      stash_cancelled <= '0;
      stash_offered   <= '0;
      stash_ordered   <= '0;
      stash_acked     <= '0;
      stash_beats     <= '0;
      stash_outcomes  <= '0;
      stash_waiting   <= '0;
      decline_delay   <= '0;
    end else begin
      decline_delay <= {decline_delay[0], decline};
      if (act_trk_ok && (act.kind == ACT_WRITE) && trk_stash[act_trk] && act.stash_go) begin
        stash_held[act_trk] <= 1'b1;
      end
      if (act_drop || act_outcome) begin
        stash_outcomes[act_trk] <= stash_outcomes[act_trk] + 2'd1;
      end
      if (act_outcome) begin
        stash_installed[act_trk] <= 1'b1;
        stash_cancelled[act_trk] <= act.kind == ACT_CANCEL;
        if (act.kind == ACT_CANCEL) begin
          stash_held[act_trk] <= 1'b0;
        end
      end
      if (slot_drop) begin
        stash_held[slot_trk]     <= 1'b0;
        stash_outcomes[slot_trk] <= stash_outcomes[slot_trk] + 2'd1;
      end
      if (answer_accept) begin
        stash_taken[answer_trk] <= answer_take;
      end
      if (decline) begin
        stash_held[answer_trk]     <= 1'b0;
        stash_outcomes[answer_trk] <= stash_outcomes[answer_trk] + 2'd1;
      end
      if (offer_pick) begin
        stash_waiting[offer_pick_trk] <= 1'b1;
      end
      if (answer_accept) begin
        stash_waiting[answer_trk] <= 1'b0;
      end
      if (offer_go) begin
        stash_offered[offer_index] <= 1'b1;
      end
      if (rsp_ok && (rsp_out_flit.opcode == RSPO_ORDER_ACK)) begin
        stash_ordered[rsp_trk] <= 1'b1;
      end
      if (dat_ok && stash_installed[dat_trk] && (stash_beats[dat_trk] != 2'd2)) begin
        stash_beats[dat_trk] <= stash_beats[dat_trk] + 2'd1;
      end
      if (target_ack) begin
        stash_acked[ack_trk] <= 1'b1;
      end
      if (admitted) begin
        stash_held[alloc_trk]      <= 1'b0;
        stash_taken[alloc_trk]     <= 1'b0;
        stash_installed[alloc_trk] <= 1'b0;
        stash_cancelled[alloc_trk] <= 1'b0;
        stash_offered[alloc_trk]   <= 1'b0;
        stash_ordered[alloc_trk]   <= 1'b0;
        stash_acked[alloc_trk]     <= 1'b0;
        stash_beats[alloc_trk]     <= '0;
        stash_outcomes[alloc_trk]  <= '0;
        stash_waiting[alloc_trk]   <= 1'b0;
      end
    end
  end

  // Record why a tracker's line may be flagged
  // A memory fill with an error or an owner's lost line flags the merged line. Each tracker keeps
  // which of the two it has seen since admission, so that a flagged drop is counted by cause.
  logic [TRACKERS-1:0] fill_error_seen;
  logic [TRACKERS-1:0] owner_lost_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_error_seen <= '0;
      owner_lost_seen <= '0;
    end else begin
      if (fill_valid && fill_err && (32'(fill_trk) < TRACKERS)) begin
        fill_error_seen[fill_trk[TRK_INDEX_W-1:0]] <= 1'b1;
      end
      if (snoop_done && snoop_lost && (32'(snoop_done_trk) < TRACKERS)) begin
        owner_lost_seen[snoop_done_trk[TRK_INDEX_W-1:0]] <= 1'b1;
      end
      if (admitted) begin
        fill_error_seen[alloc_trk] <= 1'b0;
        owner_lost_seen[alloc_trk] <= 1'b0;
      end
    end
  end

  // Drop a flagged line only after a fill error or a lost owner line
  stash_flagged_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_drop |-> (fill_error_seen[slot_trk] || owner_lost_seen[slot_trk]));

  // Count one outcome per stashing write and none for any other tracker
  stash_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_valid |-> (stash_outcomes[end_trk] == 2'(trk_stash[end_trk])));

  stash_outcome_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((act_drop || act_outcome) |-> (stash_outcomes[act_trk] == '0))
    and (slot_drop |-> (stash_outcomes[slot_trk] == '0))
    and (decline |-> (stash_outcomes[answer_trk] == '0)));

  // End a stash answer wait on the first response of its target, and on no other
  // The wait starts when the offer stage picks the write, and a flagged line never waits.
  assign waiting_now  = stash_waiting & ~dropped;
  assign target_reply = ack_ok && (rspin_flit.src == stash_agent[ack_trk]);

  stash_wait_ends_on_reply :
  assert property (@(posedge clk) disable iff (!rst_n)
    (target_reply && waiting_now[ack_trk]) |-> answer_accept);

  stash_answer_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_accept |-> (target_reply && waiting_now[answer_trk]));

  // Keep snoop completions away from a write that waits for its stash answer
  stash_wait_no_snoop :
  assert property (@(posedge clk) disable iff (!rst_n)
    (snoop_done && (32'(snoop_done_trk) < TRACKERS))
    |-> !waiting_now[snoop_done_trk[TRK_INDEX_W-1:0]]);

  // Count every settled decline once, two cycles later
  stash_decline_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_hits[STASH_DECLINED] == {1'b0, decline_delay[1]});

  // Hold the memory write and the early wake while the stash may be taken
  // A tracker drops a flagged line a cycle before the offer stage reports it.
  stash_no_memory_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    mwr_taken |-> ((mwr_taken_pick & stash_held & ~dropped) == '0));

  stash_no_pass_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    handoff_go |-> !(stash_held[handoff_source] && !dropped[handoff_source]));

  // Offer once, after the ordering acknowledgment, for a write that holds its stash
  stash_offer_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    offer_go |-> ((32'(offer_trk) < TRACKERS) && !stash_offered[offer_index]
                  && stash_ordered[offer_index] && stash_held[offer_index]));

  // Re-enter and install only a taken stash
  stash_install_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    (look_valid && look.install) |-> stash_taken[look.trk[TRK_INDEX_W-1:0]]);

  stash_action_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_outcome |-> (stash_taken[act_trk] && !stash_installed[act_trk]));

  // Send a write's data only as stash beats to the target, after its install action
  stash_beats_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dat_ok && write_trk[dat_trk]) |-> (stash_installed[dat_trk]
                                        && (stash_beats[dat_trk] != 2'd2)
                                        && (dat_out_flit.dst == stash_agent[dat_trk])
                                        && (dat_out_flit.txn == stash_txn[dat_trk])
                                        && (dat_out_flit.state
                                            == (stash_cancelled[dat_trk] ? ST_I : ST_M))));

  // Complete an installed or cancelled stash after the target's acknowledgment
  stash_complete_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsp_ok && (rsp_out_flit.opcode == RSPO_WRITE_COMP) && stash_installed[rsp_trk])
    |-> stash_acked[rsp_trk]);

  // Take, decline, cancel and drop a stash
  cov_trk_stash_offer :
  cover property (@(posedge clk) disable iff (!rst_n) offer_go);
  cov_trk_stash_decline :
  cover property (@(posedge clk) disable iff (!rst_n)
    decline && (rspin_flit.opcode == RSPI_STASH_DECLINE));
  cov_trk_stash_decline_other :
  cover property (@(posedge clk) disable iff (!rst_n)
    decline && (rspin_flit.opcode != RSPI_STASH_DECLINE));
  cov_trk_stash_install :
  cover property (@(posedge clk) disable iff (!rst_n) act_outcome && (act.kind == ACT_INSTALL));
  cov_trk_stash_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) act_outcome && (act.kind == ACT_CANCEL));
  cov_trk_stash_drop_fill_error :
  cover property (@(posedge clk) disable iff (!rst_n) slot_drop && fill_error_seen[slot_trk]);
  cov_trk_stash_drop_owner_lost :
  cover property (@(posedge clk) disable iff (!rst_n) slot_drop && owner_lost_seen[slot_trk]);

  // Refuse a stash field on a request that is not a write, or that names no CA
  cov_trk_stash_field_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) field_refused && !field_write);
  cov_trk_stash_field_target :
  cover property (@(posedge clk) disable iff (!rst_n) field_refused && field_write);

  // Retry a fresh request, grant a credit and admit the resent request
  cov_trk_retry :
  cover property (@(posedge clk) disable iff (!rst_n) retried);
  cov_trk_grant :
  cover property (@(posedge clk) disable iff (!rst_n) grant_accept);
  cov_trk_reserved_admit :
  cover property (@(posedge clk) disable iff (!rst_n) resv_admit);

  // Hold requests while the retry and grant queue is full
  cov_trk_response_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) request_waits && response_queue_full);

  // Run out of outbound response and data credits
  cov_trk_rsp_credits_empty :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_credits == '0);
  cov_trk_dat_credits_empty :
  cover property (@(posedge clk) disable iff (!rst_n) dat_credits == '0);

  // Wake a successor early, and wait for the copy port
  cov_trk_early_wake :
  cover property (@(posedge clk) disable iff (!rst_n) handoff);
  cov_trk_early_wake_held :
  cover property (@(posedge clk) disable iff (!rst_n) handoff_valid && !handoff);

  // Collect dirty owner data for a partial I/O write
  cov_trk_partial_write_dirty :
  cover property (@(posedge clk) disable iff (!rst_n) partial_dirty);

endmodule

bind shn_trk shn_trk_checker #(
    .TRACKERS(TRACKERS)
) u_shn_trk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg),
    .cam_valid(u_cam.valid),
    .cam_tail(u_cam.tail),
    .cam_line(u_cam.line),
    .cam_succ_valid(u_cam.succ_valid),
    .cam_succ(u_cam.succ),
    .free(free),
    .free_count(u_admit.free_count),
    .unused(u_admit.unused),
    .held(u_admit.held),
    .reserved(u_admit.reserved),
    .taken(u_admit.taken),
    .part_held(u_admit.part_held),
    .primed(u_admit.primed),
    .slack_one(u_admit.now.slack_one),
    .slack_two(u_admit.now.slack_two),
    .free_one(u_admit.now.free_one),
    .free_two(u_admit.now.free_two),
    .short_one(u_admit.now.short_one),
    .short_two(u_admit.now.short_two),
    .even(u_admit.now.even),
    .gap_one(u_admit.now.gap_one),
    .pool_ready(u_admit.now.pool_ready),
    .pool_two(u_admit.now.pool_two),
    .resv_admit(resv_admit),
    .fresh_agent(req.flit.src),
    .release_valid(release_valid),
    .release_agent(release_agent),
    .release_part(release_part),
    .first_pool_parts((NUM_PARTS'(u_admit.grant_accept && u_admit.grant_first_pool)
                       << u_admit.grant_part)
                      | (NUM_PARTS'(u_admit.fresh_take && u_admit.fresh_pool
                                    && u_admit.fresh_views[u_admit.grant_accept].first) << u_admit.fresh_part)),
    .first_pool_takes(2'(u_admit.grant_accept && u_admit.grant_first_pool)
                      + 2'(u_admit.fresh_take && u_admit.fresh_pool
                           && u_admit.fresh_views[u_admit.grant_accept].first)),
    .occupancy(occupancy),
    .occupancy_free(free_count),
    .rsp_credits(u_out.rsp_credits),
    .dat_credits(u_out.dat_credits),
    .rsp_send(u_out.rsp_send),
    .dat_issue(u_out.dat_issue),
    .response_queue_count(u_out.queue_count),
    .request_taken(take_new),
    .grant_offer(rty.grant),

    // Stash phase
    .admitted(admitted),
    .alloc_trk(alloc_trk),
    .trk_stash(trk_stash),
    .trk_opcode(trk_opcode),
    .stash_agent(trk_stash_agent),
    .stash_txn(trk_stash_txn),
    .act_valid(act.valid),
    .act(act.act),
    .look_valid(look.valid && look.ready),
    .look(look.look),
    .slot_drop(u_stash.slot_drop),
    .dropped(stash_dropped),
    .slot_trk(u_stash.slot_trk),
    .answer_accept(answer_accept),
    .answer_take(answer_take),
    .answer_trk(ack_trk),
    .offer_pick(u_stash.offer_taken),
    .offer_pick_trk(u_stash.pick_trk),
    .snoop_done(snpdone.valid),
    .snoop_done_trk(snpdone.tracker),
    .stash_hits(stash_hits),
    .offer_valid(stash.valid),
    .offer_ready(stash.ready),
    .offer_trk(stash.tracker),
    .end_valid(end_valid),
    .end_trk(end_trk),
    .handoff_go(handoff),
    .handoff_source(handoff_source),
    .mwr_taken(mwr_taken),
    .mwr_taken_pick(mwr_taken_pick),
    .rspin_valid(rspin.valid),
    .rspin_flit(rspin.flit),
    .rsp_out_valid(rsp_out_valid),
    .rsp_out_flit(rsp_out_flit),
    .dat_out_valid(dat_out_valid),
    .dat_out_flit(dat_out_flit),

    // Stash causes
    .fill_valid(mrd.done),
    .fill_trk(mrd.done_trk),
    .fill_err(mrd.done_err),
    .snoop_lost(snpdone.lost),
    .field_refused(stash_refused),
    .field_write(stash_write),

    // Cover points
    .grant_accept(grant_accept),
    .retried(retried),
    .request_waits(req.valid && look.ready && new_turn && primed),
    .response_queue_full(!retry_space),
    .handoff_valid(handoff_valid),
    .handoff(handoff),
    .partial_dirty(snpdone.valid && snpdone.dirty
                   && trk_opcode[snpdone.tracker[TRK_INDEX_W-1:0]] == REQ_WR_PARTIAL
                   && trk_agent[snpdone.tracker[TRK_INDEX_W-1:0]] >= AGENT_W'(NUM_CA))
);
