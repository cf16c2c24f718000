// Snoop engine

module shn_snp
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    parameter int unsigned VICTIMS = NUM_VIC,
    localparam int unsigned ERR_W = 6
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // No register field steers the snoop engine yet, the port keeps the unit contract.
    input cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Units
    shn_snpjob_if.snp  snpjob,
    shn_vic_if.snp     vic,
    shn_snpdone_if.snp snpdone,
    shn_rspin_if.sink  rspin,
    shn_datin_if.snp   datin,
    shn_stash_if.snp   stash,
    shn_mwr_if.req     mwr,

    // SNP channel
    output logic      snp_valid,
    output snp_flit_t snp_flit,
    input  logic      snp_crd_rtn,

    output logic [ERR_W-1:0] err_events
);

  // Error event bits
  localparam int unsigned ERR_RSP_UNMATCHED = 0;
  localparam int unsigned ERR_BEAT_UNMATCHED = 1;
  localparam int unsigned ERR_JOB_CONFLICT = 2;
  localparam int unsigned ERR_CREDIT_EXCESS = 3;
  localparam int unsigned ERR_BEATS_DISOWNED = 4;
  localparam int unsigned ERR_BEATS_DISOWNED_HIGH = 5;

  localparam int unsigned TRACKER_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned VICTIM_W = (VICTIMS > 1) ? $clog2(VICTIMS) : 1;
  localparam int unsigned CREDIT_W = $clog2(SNP_CREDITS + 1);

  logic       [ ERR_W-1:0] errors;

  // Job registration

  logic                    job_valid;
  logic       [NUM_CA-1:0] job_fwd_bit;
  logic                    victim_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The lane reads the requester fields before this register, and the victim
  // line is kept by the victim buffer, so synthesis trims those bits.
  snoop_job_t              job;
  victim_t                 victim;
  // verilator lint_on UNUSEDSIGNAL
  logic       [NUM_CA-1:0] victim_owner_bit;
  logic       [NUM_CA-1:0] victim_inv;
  logic       [NUM_CA-1:0] victim_home;

  // Register jobs for the queues and the table
  // The forwarding lane takes the job a cycle earlier, straight from HP4.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid    <= 1'b0;
      victim_valid <= 1'b0;
    end else begin
      job_valid    <= snpjob.valid;
      victim_valid <= vic.alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (snpjob.valid) begin
      job <= snpjob.job;
    end
    if (vic.alloc) begin
      victim <= vic.victim;
    end
  end

  assign job_fwd_bit      = job.fwd_valid ? (NUM_CA'(1) << job.fwd_target) : '0;

  // Snoop the owner home and the other holders plain, or every CA home on a broadcast
  assign victim_owner_bit = victim.owner.valid ? (NUM_CA'(1) << victim.owner.ca) : '0;
  assign victim_inv       = victim.broadcast ? '0 : (victim.holders & ~victim_owner_bit);
  assign victim_home      = victim.broadcast ? '1 : victim_owner_bit;

  // Forwarding lane

  logic      fwd_job_valid;
  logic      lane_valid;
  snp_flit_t lane_flit;
  logic      lane_take;

  assign fwd_job_valid = snpjob.valid && snpjob.job.fwd_valid;

  shn_snp_lane #(
      .TRACKERS(TRACKERS)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(fwd_job_valid),
      .job(snpjob.job),
      .lane_valid(lane_valid),
      .lane_flit(lane_flit),
      .lane_take(lane_take)
  );

  // Multicast queues

  logic                                mc_valid;
  snp_flit_t                           mc_flit;
  logic                                mc_take;
  logic      [VICTIMS-1:0][LINE_W-1:0] victim_line;

  shn_snp_queue #(
      .TRACKERS(TRACKERS),
      .VICTIMS (VICTIMS)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .track_push(job_valid && ((job.inv_mask | job.home_mask) != '0)),
      .track_index(job.htid[TRACKER_W-1:0]),
      .track_part(job.part),
      .track_line(job.line),
      .track_inv(job.inv_mask),
      .track_home(job.home_mask),
      .victim_push(victim_valid && ((victim_inv | victim_home) != '0)),
      .victim_index(victim.vic[VICTIM_W-1:0]),
      .victim_part(victim.part),
      .victim_inv(victim_inv),
      .victim_home(victim_home),
      .victim_line(victim_line),
      .mc_valid(mc_valid),
      .mc_flit(mc_flit),
      .mc_take(mc_take)
  );

  // Response collection

  logic [VICTIMS-1:0] victim_complete;
  logic [VICTIMS-1:0] victim_data;
  logic [VICTIMS-1:0] victim_dirty;
  logic [VICTIMS-1:0] victim_retire;

  shn_snp_collect #(
      .TRACKERS(TRACKERS),
      .VICTIMS (VICTIMS)
  ) u_collect (
      .clk(clk),
      .rst_n(rst_n),
      .track_start(job_valid),
      .track_index(job.htid[TRACKER_W-1:0]),
      .track_targets(job.inv_mask | job.home_mask | job_fwd_bit),
      .track_home(job.home_mask),
      .track_fwd_valid(job.fwd_valid),
      .track_fwd_target(job.fwd_target),
      .victim_start(victim_valid),
      .victim_index(victim.vic[VICTIM_W-1:0]),
      .victim_targets(victim_inv | victim_home),
      .victim_home(victim_home),
      .rspin(rspin),
      .datin(datin),
      .snpdone(snpdone),
      .victim_complete(victim_complete),
      .victim_data(victim_data),
      .victim_dirty(victim_dirty),
      .victim_retire(victim_retire),
      .response_unmatched(errors[ERR_RSP_UNMATCHED]),
      .beat_unmatched(errors[ERR_BEAT_UNMATCHED]),
      .beats_disowned(errors[ERR_BEATS_DISOWNED_HIGH:ERR_BEATS_DISOWNED]),
      .start_conflict(errors[ERR_JOB_CONFLICT])
  );

  // Victim buffer

  shn_snp_victim #(
      .VICTIMS(VICTIMS)
  ) u_victim (
      .clk(clk),
      .rst_n(rst_n),
      .vic(vic),
      .complete(victim_complete),
      .data(victim_data),
      .dirty(victim_dirty),
      .retire(victim_retire),
      .victim_line(victim_line),
      .mwr(mwr)
  );

  // Stash offers

  logic      stash_held;
  snp_flit_t offer_flit;
  snp_flit_t stash_flit;
  logic      stash_take;
  logic      stash_accept;

  // Build the stash flit, with the forwarding fields zero
  always_comb begin
    offer_flit        = '0;
    offer_flit.opcode = SNP_STASH;
    offer_flit.dst    = AGENT_W'(stash.target);
    offer_flit.htid   = HTID_W'(stash.tracker);
    offer_flit.line   = stash.line;
  end

  // Hold one offer until its flit is sent
  assign stash.ready  = !stash_held || stash_take;
  assign stash_accept = stash.valid && stash.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_held <= 1'b0;
    end else if (stash_accept) begin
      stash_held <= 1'b1;
    end else if (stash_take) begin
      stash_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stash_accept) begin
      stash_flit <= offer_flit;
    end
  end

  // SNP port

  logic [CREDIT_W-1:0] credits;
  logic                credit_take;
  logic                lane_ready;
  logic                mc_ready;
  logic                stash_ready;
  logic                pool_ready;
  logic                pool_take;
  logic                pool_turn;
  logic                stash_turn;
  logic                stash_pick;
  logic                send;

  // Keep the last credit for the forwarding lane
  assign lane_ready  = lane_valid && (credits != '0);
  assign mc_ready    = mc_valid && (credits > CREDIT_W'(1));
  assign stash_ready = stash_held && (credits > CREDIT_W'(1));
  assign pool_ready  = mc_ready || stash_ready;

  // Alternate the lane with the pool side when both wait
  assign lane_take   = lane_ready && !(pool_turn && pool_ready);
  assign pool_take   = pool_ready && !lane_take;

  // Alternate the multicast queues with the stash offer within the pool side
  assign stash_pick  = stash_ready && (!mc_ready || stash_turn);
  assign stash_take  = pool_take && stash_pick;
  assign mc_take     = pool_take && !stash_pick;
  assign send        = lane_take || pool_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_turn  <= 1'b0;
      stash_turn <= 1'b0;
    end else begin
      if (lane_take && pool_ready) begin
        pool_turn <= 1'b1;
      end else if (pool_take) begin
        pool_turn <= 1'b0;
      end
      if (mc_take && stash_ready) begin
        stash_turn <= 1'b1;
      end else if (stash_take) begin
        stash_turn <= 1'b0;
      end
    end
  end

  // Drop a credit return beyond the initial count
  assign credit_take = snp_crd_rtn && credits != CREDIT_W'(SNP_CREDITS);
  assign errors[ERR_CREDIT_EXCESS] = snp_crd_rtn && !credit_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits   <= CREDIT_W'(SNP_CREDITS);
      snp_valid <= 1'b0;
    end else begin
      credits   <= credits + CREDIT_W'(credit_take) - CREDIT_W'(send);
      snp_valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      if (lane_take) begin
        snp_flit <= lane_flit;
      end else if (stash_take) begin
        snp_flit <= stash_flit;
      end else begin
        snp_flit <= mc_flit;
      end
    end
  end

  // Error events

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_events <= '0;
    end else begin
      err_events <= errors;
    end
  end

endmodule
