// Snoop engine assertions

module shn_snp_checker
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    parameter int unsigned VICTIMS = NUM_VIC,
    localparam int unsigned ENTRIES = TRACKERS + VICTIMS,
    localparam int unsigned CREDIT_W = $clog2(SNP_CREDITS + 1),
    localparam int unsigned VICTIM_COUNT_W = $clog2(VICTIMS + 1)
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Whole flits and records are passed, each property reads a few fields.

    // SNP port
    input logic      [CREDIT_W-1:0] credits,
    input logic                     send,
    input logic                     lane_take,
    input logic                     mc_take,
    input logic                     stash_take,
    input logic                     snp_crd_rtn,
    input logic      [         5:0] err_events,
    input logic                     snp_valid,
    input snp_flit_t                snp_flit,

    // Stash offers
    input logic              stash_valid,
    input logic              stash_ready,
    input logic [ TRK_W-1:0] stash_tracker,
    input logic [  CA_W-1:0] stash_target,
    input logic [LINE_W-1:0] stash_line,
    input logic              stash_held,

    // Jobs
    input logic       job_in_valid,
    input snoop_job_t job_in,
    input logic       lane_valid,
    input logic       lane_backlog_valid,
    input logic       lane_backlog_ready,
    input logic       lane_enqueue,

    // Collection
    input logic [ENTRIES-1:0]             active,
    input logic [ENTRIES-1:0][NUM_CA-1:0] outstanding,
    input logic [ENTRIES-1:0]             complete,
    input logic [ENTRIES-1:0]             retire,

    // Victim data
    input logic                                   datin_valid,
    input dat_in_flit_t                           datin_flit,
    input logic                                   discard,
    input logic         [VICTIMS-1:0][NUM_CA-1:0] data_allowed,
    input logic         [VICTIMS-1:0][NUM_CA-1:0] data_from,
    input logic         [VICTIMS-1:0][NUM_CA-1:0] beat_low,
    input logic         [VICTIMS-1:0][NUM_CA-1:0] beat_high,
    input logic         [VICTIMS-1:0][       1:0] kept_dirty,

    // Victim buffer
    input logic                                             alloc,
    input victim_t                                          victim,
    input logic    [     NUM_PARTS-1:0]                     avail,
    input logic    [       VICTIMS-1:0]                     free,
    input logic    [VICTIM_COUNT_W-1:0]                     free_count,
    input logic    [     NUM_PARTS-1:0][VICTIM_COUNT_W-1:0] held,
    input logic                                             mwr_valid,
    input logic                                             mwr_ready,
    input logic    [        HTID_W-1:0]                     mwr_htid,
    input logic    [        LINE_W-1:0]                     mwr_line,
    input logic                                             mwr_done,
    input logic                                             mwr_response_hit,
    // verilator lint_on UNUSEDSIGNAL

    // Cover points
    input logic mc_valid
);

  // Map a home transaction ID to a table entry
  function automatic int unsigned entry_of(input logic [HTID_W-1:0] htid);
    if (!htid_is_victim(htid)) begin
      return int'(htid);
    end
    return TRACKERS + int'(htid) - NUM_TRK;
  endfunction

  // Credits

  a_send_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> credits != '0);

  a_lane_credit_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mc_take || stash_take) |-> credits > CREDIT_W'(1));

  a_send_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {lane_take, mc_take, stash_take}
  ) && (send == (lane_take || mc_take || stash_take)));

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(SNP_CREDITS));

  // A return beyond the initial count is dropped and reported
  a_credit_return_excess :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_crd_rtn && credits == CREDIT_W'(SNP_CREDITS) |=> err_events[3]);

  // Jobs

  a_job_masks_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_in_valid |-> ((job_in.inv_mask & job_in.home_mask) == '0)
        && (!job_in.fwd_valid
            || (((job_in.inv_mask | job_in.home_mask) & (NUM_CA'(1) << job_in.fwd_target)) == '0)));

  a_fwd_job_is_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_in_valid && job_in.fwd_valid |-> job_in.htid < HTID_W'(TRACKERS));

  a_lane_backlog_room :
  assert property (@(posedge clk) disable iff (!rst_n) lane_enqueue |-> lane_backlog_ready);

  // Forwarding snoop on the port two cycles after its job, or three after one
  // multicast turn, when it finds the lane empty and a credit free
  logic              watch_valid;
  logic [HTID_W-1:0] watch_htid;
  logic [       1:0] watch_age;
  logic              watch_seen;

  assign watch_seen = snp_valid && (snp_flit.htid == watch_htid)
      && (snp_flit.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_FWD_ONCE});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_valid <= 1'b0;
      watch_htid  <= '0;
      watch_age   <= '0;
    end else if (watch_valid) begin
      if (watch_seen) begin
        watch_valid <= 1'b0;
      end else begin
        watch_age <= watch_age + 1'b1;
      end
    end else if (job_in_valid && job_in.fwd_valid && !lane_valid && !lane_backlog_valid
        && (credits != '0)) begin
      watch_valid <= 1'b1;
      watch_htid  <= job_in.htid;
      watch_age   <= 2'd1;
    end
  end

  a_fwd_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    watch_valid && !watch_seen |-> watch_age < 2'd3);

  // Stash offers

  logic              offer_seen;
  logic [ TRK_W-1:0] offer_tracker;
  logic [  CA_W-1:0] offer_target;
  logic [LINE_W-1:0] offer_line;
  logic              sent_valid;
  logic [ TRK_W-1:0] sent_tracker;
  logic [  CA_W-1:0] sent_target;
  logic [LINE_W-1:0] sent_line;
  logic              stash_on_port;
  logic [       2:0] stash_wait;
  logic [       2:0] mc_wait;

  // Hold an offer until it is taken
  a_stash_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_valid && !stash_ready |=> stash_valid && $stable(
      stash_tracker
  ));

  a_stash_offer_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n) stash_valid && !stash_ready |=> $stable(
      stash_target
  ) && $stable(
      stash_line
  ));

  a_stash_offer_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) stash_valid |-> 32'(stash_tracker) < TRACKERS);

  // Offer only for a tracker whose snoop job has retired
  // A target's response with the write's htid then finds no job, so it is never taken as an
  // answer and is reported here once.
  logic [$clog2(ENTRIES)-1:0] offer_entry;

  assign offer_entry = $bits(offer_entry)'(stash_tracker);

  a_stash_offer_no_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_valid && stash_ready |-> !active[offer_entry]);

  // Remember the offer that waits for the port and the one sent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_seen <= 1'b0;
      sent_valid <= 1'b0;
    end else begin
      if (stash_valid && stash_ready) begin
        offer_seen <= 1'b1;
      end else if (stash_take) begin
        offer_seen <= 1'b0;
      end
      sent_valid <= stash_take;
    end
  end

  always_ff @(posedge clk) begin
    if (stash_valid && stash_ready) begin
      offer_tracker <= stash_tracker;
      offer_target  <= stash_target;
      offer_line    <= stash_line;
    end
    if (stash_take) begin
      sent_tracker <= offer_tracker;
      sent_target  <= offer_target;
      sent_line    <= offer_line;
    end
  end

  // Send each accepted offer once
  a_stash_held_matches :
  assert property (@(posedge clk) disable iff (!rst_n) stash_held == offer_seen);

  a_stash_take_held :
  assert property (@(posedge clk) disable iff (!rst_n) stash_take |-> offer_seen);

  assign stash_on_port = snp_valid && (snp_flit.opcode == SNP_STASH);

  a_stash_flit_sent :
  assert property (@(posedge clk) disable iff (!rst_n) stash_on_port == sent_valid);

  // Send the offer's fields with the forwarding fields zero
  a_stash_flit_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    stash_on_port |-> (snp_flit.dst == AGENT_W'(sent_target))
        && (snp_flit.htid == HTID_W'(sent_tracker)) && (snp_flit.line == sent_line)
        && (snp_flit.fwd_agent == '0) && (snp_flit.fwd_txn == '0));

  // Count the cycles an offer or a multicast flit waits with a pool credit free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_wait <= '0;
      mc_wait    <= '0;
    end else begin
      if (stash_take || !stash_held) begin
        stash_wait <= '0;
      end else if (credits > CREDIT_W'(1)) begin
        stash_wait <= stash_wait + 3'd1;
      end
      if (mc_take || !mc_valid) begin
        mc_wait <= '0;
      end else if (credits > CREDIT_W'(1)) begin
        mc_wait <= mc_wait + 3'd1;
      end
    end
  end

  // Serve the offer and the multicast queues within three other flits
  a_stash_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stash_wait <= 3'd3);

  a_mc_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mc_wait <= 3'd3);

  // Collection

  // Every snoop on the port is owed an answer, so no count can underflow
  // Stash answers go to the trackers, so a stash flit is owed nothing here.
  a_snoop_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_valid && (snp_flit.opcode != SNP_STASH) |-> active[entry_of(
      snp_flit.htid
  )] && outstanding[entry_of(
      snp_flit.htid
  )][snp_flit.dst[CA_W-1:0]]);

  a_retire_complete :
  assert property (@(posedge clk) disable iff (!rst_n) (retire & ~complete) == '0);

  // Victim data

  logic                      victim_beat;
  logic                      victim_stored;
  logic        [VICTIMS-1:0] answers_allowed;
  int unsigned               victim_slot;

  assign victim_beat   = datin_valid && htid_is_victim(datin_flit.htid);
  assign victim_stored = victim_beat && !discard;
  assign victim_slot   = int'(datin_flit.htid) - NUM_TRK;

  always_comb begin
    for (int unsigned slot = 0; slot < VICTIMS; slot++) begin
      answers_allowed[slot] = !active[TRACKERS+slot]
          || (((data_from[slot] | beat_low[slot] | beat_high[slot]) & ~data_allowed[slot]) == '0);
    end
  end

  // Drop only victim beats and snoop beats
  a_discard_snoop_or_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
    discard |-> victim_beat || (datin_flit.kind == DATI_SNOOP));

  // Data only from a CA sent SNP_INV_HOME
  a_victim_data_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) answers_allowed == '1);

  // Store only snoop beats of an active victim
  a_victim_store_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    victim_stored |-> (victim_slot < VICTIMS) && (datin_flit.kind == DATI_SNOOP)
        && active[TRACKERS+victim_slot]);

  // Never overwrite a kept dirty beat
  a_victim_dirty_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    victim_stored && (victim_slot < VICTIMS) |-> !kept_dirty[victim_slot][datin_flit.beat]);

  // Victim buffer

  a_alloc_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc |-> avail[victim.part] && free[victim.vic[$clog2(
      VICTIMS
  )-1:0]]);

  // Keep one free entry for every partition that holds none
  logic [2:0] empty_parts;

  always_comb begin
    empty_parts = '0;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      empty_parts = empty_parts + 3'(held[part] == '0);
    end
  end

  a_reserve_kept :
  assert property (@(posedge clk) disable iff (!rst_n) free_count >= VICTIM_COUNT_W'(empty_parts));

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == VICTIM_COUNT_W'($countones(
      free
  )));

  // Hold the memory write while stalled
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    mwr_valid && !mwr_ready |=> mwr_valid && $stable(
      mwr_htid
  ) && $stable(
      mwr_line
  ));

  // Every write response the memory master passes on finds its entry waiting
  a_write_response_waited :
  assert property (@(posedge clk) disable iff (!rst_n) mwr_done |-> mwr_response_hit);

  // Alternate the forwarding lane and the multicast queues
  cov_snp_lane_and_multicast :
  cover property (@(posedge clk) disable iff (!rst_n)
    lane_valid && mc_valid && credits > CREDIT_W'(1));

  // Keep the last credit for the forwarding lane, and run out of credits
  cov_snp_last_credit_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
    mc_valid && !lane_valid && credits == CREDIT_W'(1));
  cov_snp_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n) (lane_valid || mc_valid) && credits == '0);

  // Queue a forwarding snoop in the lane backlog
  cov_snp_lane_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) lane_backlog_valid);

  // Send a stash offer, and hold one for a pool credit
  cov_snp_stash_sent :
  cover property (@(posedge clk) disable iff (!rst_n) stash_take);
  cov_snp_stash_credit_wait :
  cover property (@(posedge clk) disable iff (!rst_n) stash_held && credits <= CREDIT_W'(1));

  // Fill the victim buffer and hold a victim write
  cov_snp_victims_full :
  cover property (@(posedge clk) disable iff (!rst_n) free_count == '0);
  cov_snp_victim_write_held :
  cover property (@(posedge clk) disable iff (!rst_n) mwr_valid && !mwr_ready);

endmodule

bind shn_snp shn_snp_checker #(
    .TRACKERS(TRACKERS),
    .VICTIMS (VICTIMS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .credits(credits),
    .send(send),
    .lane_take(lane_take),
    .mc_take(mc_take),
    .stash_take(stash_take),
    .snp_crd_rtn(snp_crd_rtn),
    .err_events(err_events),
    .snp_valid(snp_valid),
    .snp_flit(snp_flit),
    .stash_valid(stash.valid),
    .stash_ready(stash.ready),
    .stash_tracker(stash.tracker),
    .stash_target(stash.target),
    .stash_line(stash.line),
    .stash_held(stash_held),
    .job_in_valid(snpjob.valid),
    .job_in(snpjob.job),
    .lane_valid(lane_valid),
    .lane_backlog_valid(u_lane.backlog_valid),
    .lane_backlog_ready(u_lane.backlog_ready),
    .lane_enqueue(u_lane.enqueue),
    .active(u_collect.active),
    .outstanding(u_collect.outstanding),
    .complete(u_collect.complete),
    .retire(u_collect.retire),
    .datin_valid(datin.valid),
    .datin_flit(datin.flit),
    .discard(datin.discard),
    .data_allowed(u_collect.data_allowed),
    .data_from(u_collect.data_from),
    .beat_low(u_collect.beat_low),
    .beat_high(u_collect.beat_high),
    .kept_dirty(u_collect.kept_dirty),
    .alloc(vic.alloc),
    .victim(vic.victim),
    .avail(vic.avail),
    .free(u_victim.free),
    .free_count(u_victim.free_count),
    .held(u_victim.held),
    .mwr_valid(mwr.valid),
    .mwr_ready(mwr.ready),
    .mwr_htid(mwr.htid),
    .mwr_line(mwr.line),
    .mwr_done(mwr.done),
    .mwr_response_hit(u_victim.response_hit),

    // Cover points
    .mc_valid(mc_valid)
);
