// Filter maintenance pick between registers for layout

module shn_sf_maint_pick_flat
  import shn_pkg::*;
  import shn_sf_pkg::*;
#(
    parameter int unsigned SETS = SF_SETS
) (
    input  logic                      clk,
    input  sf_row_t                   row,
    input  logic    [      SET_W-1:0] set,
    input  logic    [     LINE_W-1:0] base,
    input  logic    [     LINE_W-1:0] limit,
    input  logic    [    SF_WAYS-1:0] busy_early,
    input  logic    [    SF_WAYS-1:0] busy,
    input  logic    [    SF_WAYS-1:0] poison,
    input  logic    [    SF_WAYS-1:0] lost,
    input  logic    [    SF_WAYS-1:0] freed,
    input  logic    [    SF_WAYS-1:0] written,
    input  logic    [      WAY_W-1:0] update_way,
    output logic                      flush_valid,
    output logic    [      WAY_W-1:0] flush_way,
    output logic                      flush_map,
    output logic    [FMP_INDEX_W-1:0] flush_index,
    output logic                      flush_pending,
    output logic    [    SF_WAYS-1:0] clear_mask,
    output logic                      poison_found
);

  sf_row_t                   row_q;
  logic    [      SET_W-1:0] set_q;
  logic    [     LINE_W-1:0] base_q;
  logic    [     LINE_W-1:0] limit_q;
  logic    [    SF_WAYS-1:0] busy_early_q;
  logic    [    SF_WAYS-1:0] busy_q;
  logic    [    SF_WAYS-1:0] poison_q;
  logic    [    SF_WAYS-1:0] lost_q;
  logic    [    SF_WAYS-1:0] freed_q;
  logic    [    SF_WAYS-1:0] written_q;
  logic    [      WAY_W-1:0] update_way_q;
  logic                      flush_valid_d;
  logic    [      WAY_W-1:0] flush_way_d;
  logic                      flush_map_d;
  logic    [FMP_INDEX_W-1:0] flush_index_d;
  logic                      flush_pending_d;
  logic    [    SF_WAYS-1:0] clear_mask_d;
  logic                      poison_found_d;

  // Register the inputs
  always_ff @(posedge clk) begin
    row_q        <= row;
    set_q        <= set;
    base_q       <= base;
    limit_q      <= limit;
    busy_early_q <= busy_early;
    busy_q       <= busy;
    poison_q     <= poison;
    lost_q       <= lost;
    freed_q      <= freed;
    written_q    <= written;
    update_way_q <= update_way;
  end

  shn_sf_maint_pick #(
      .SETS(SETS)
  ) u_maint_pick (
      .row          (row_q),
      .set          (set_q),
      .base         (base_q),
      .limit        (limit_q),
      .busy_early   (busy_early_q),
      .busy         (busy_q),
      .poison       (poison_q),
      .lost         (lost_q),
      .freed        (freed_q),
      .written      (written_q),
      .update_way   (update_way_q),
      .flush_valid  (flush_valid_d),
      .flush_way    (flush_way_d),
      .flush_map    (flush_map_d),
      .flush_index  (flush_index_d),
      .flush_pending(flush_pending_d),
      .clear_mask   (clear_mask_d),
      .poison_found (poison_found_d)
  );

  // Register the outputs
  always_ff @(posedge clk) begin
    flush_valid   <= flush_valid_d;
    flush_way     <= flush_way_d;
    flush_map     <= flush_map_d;
    flush_index   <= flush_index_d;
    flush_pending <= flush_pending_d;
    clear_mask    <= clear_mask_d;
    poison_found  <= poison_found_d;
  end

endmodule
