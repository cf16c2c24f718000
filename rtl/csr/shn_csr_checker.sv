// Register block assertions

module shn_csr_checker
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS     = NUM_TRK,
    parameter int unsigned POOL_VECTORS = FMP_VECTORS
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             apb_psel,
    input logic                             apb_penable,
    input logic                             apb_pwrite,
    input logic       [     APB_ADDR_W-1:0] apb_paddr,
    input logic       [     APB_DATA_W-1:0] apb_pwdata,
    input logic       [                3:0] apb_pstrb,
    input logic       [                2:0] apb_pprot,
    input logic                             apb_pready,
    input logic                             apb_pslverr,
    input cfg_t                             cfg,
    input logic                             flush_start,
    input logic                             poison_clear_start,
    input err_event_t [NUM_ERR_SOURCES-1:0] err,

    // Stash counts
    input logic [NUM_STASH_EVENTS-1:0][31:0] stash_count,
    input logic                              clear_stash_counts
);

  localparam int unsigned TRK_MIN_SUM_W = TRK_W + 1 + $clog2(NUM_PARTS);
  localparam int unsigned TRK_MIN_SUM_MAX = TRACKERS - NUM_AGENTS;

  logic                     setup;
  logic                     access;
  logic [TRK_MIN_SUM_W-1:0] trk_min_sum;
  logic                     way_mask_zero;
  logic                     weight_zero;
  logic                     code_zero;
  logic                     stash_misplaced;
  cfg_t                     reset_cfg;

  assign setup  = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable;

  // Add the tracker minimums
  always_comb begin
    trk_min_sum   = '0;
    way_mask_zero = 1'b0;
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      trk_min_sum   = trk_min_sum + TRK_MIN_SUM_W'(cfg.trk_min[p]);
      way_mask_zero = way_mask_zero || (cfg.way_mask[p] == '0);
    end
  end

  // Find zero weights
  always_comb begin
    weight_zero = 1'b0;
    for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
      weight_zero = weight_zero || (cfg.qos_weight[qos] == '0);
    end
  end

  // Find events without a code
  always_comb begin
    code_zero = 1'b0;
    for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
      code_zero = code_zero || (err[source].valid && (err[source].code == '0));
    end
  end

  // Find stash marks outside the trackers' code 11
  always_comb begin
    stash_misplaced = 1'b0;
    for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
      stash_misplaced = stash_misplaced || (err[source].valid && err[source].stash
                                            && ((source != 1) || (err[source].code != 4'd11)));
    end
  end

  // Raise penable only with psel
  apb_enable_selected :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);

  // Enter the access phase only after a setup cycle or an unfinished access
  apb_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(
      setup || (access && !apb_pready)
  ));

  // Follow a setup cycle with its access phase
  apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);

  // Hold the transfer from setup to completion
  apb_transfer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (setup || (access && !apb_pready)) |=> ($stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ) && $stable(
      apb_pprot
  )));

  // Hold pready low in the first access cycle
  apb_first_wait :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> !apb_pready);

  // Complete the access after one wait state
  apb_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (access && !apb_pready) |=> apb_pready);

  // Raise pready only in the access phase
  apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> access);

  // Raise pready for one cycle per access
  apb_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  // Answer PSLVERR only with pready
  apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  // Accept nothing in reset
  apb_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  // Keep the configuration on a refused write
  refused_write_keeps_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
    (access && apb_pwrite && apb_pslverr) |=> $stable(
      cfg
  ));

  // Start nothing on a refused write
  refused_write_starts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (access && apb_pwrite && apb_pslverr) |=> !(flush_start || poison_clear_start));

  // Leave reset with the default configuration and the pool shares at the pool size
  always_comb begin
    reset_cfg = cfg_default();
    reset_cfg.pool_limit = '{default: (FMP_INDEX_W + 1)'(POOL_VECTORS)};
  end

  reset_cfg_default :
  assert property (@(posedge clk) !rst_n |=> (cfg == reset_cfg));

  // Keep every way mask open
  way_mask_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) !way_mask_zero);

  // Keep every weight nonzero
  weight_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) !weight_zero);

  // Keep the minimums within the shared trackers
  trk_min_sum_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_min_sum <= TRK_MIN_SUM_W'(TRK_MIN_SUM_MAX));

  // Require a code with every error event
  err_code_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) !code_zero);

  // Mark only a refused stash field, code 11 of the trackers
  err_stash_code :
  assert property (@(posedge clk) disable iff (!rst_n) !stash_misplaced);

  // Lower a stash count only by its clear
  for (genvar kind = 0; kind < NUM_STASH_EVENTS; kind++) begin : g_stash_count
    stash_count_rises :
    assert property (@(posedge clk) disable iff (!rst_n)
      !clear_stash_counts |=> stash_count[kind] >= $past(
        stash_count[kind]
    ));
  end

endmodule

bind shn_csr shn_csr_checker #(
    .TRACKERS    (TRACKERS),
    .POOL_VECTORS(POOL_VECTORS)
) u_shn_csr_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_paddr         (apb_paddr),
    .apb_pwdata        (apb_pwdata),
    .apb_pstrb         (apb_pstrb),
    .apb_pprot         (apb_pprot),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr),
    .cfg               (cfg),
    .flush_start       (maint.flush_start),
    .poison_clear_start(maint.poison_clear_start),
    .err               (err),
    .stash_count       (stash_count_q),
    .clear_stash_counts(clear_stash_counts)
);
