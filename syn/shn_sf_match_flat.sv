// Filter way match between registers for layout

module shn_sf_match_flat
  import shn_pkg::*;
  import shn_sf_pkg::*;
(
    input  logic                       clk,
    input  sf_row_t                    row,
    input  logic                       lookup,
    input  logic    [SF_TAG_MAX_W-1:0] tag,
    input  req_op_e                    opcode,
    input  logic    [     SF_WAYS-1:0] way_mask,
    input  logic    [     SF_WAYS-1:0] busy_in,
    input  logic                       reserved_here,
    input  logic                       reserver,
    input  logic    [       WAY_W-1:0] reserved_way,
    input  logic                       hp1_same_set,
    input  logic    [SF_TAG_MAX_W-1:0] hp1_tag,
    input  logic                       hp2_same_set,
    input  logic    [SF_TAG_MAX_W-1:0] hp2_tag,
    input  logic    [     SF_WAYS-1:0] freed,
    input  logic    [     SF_WAYS-1:0] written,
    input  logic    [       WAY_W-1:0] update_way,
    input  logic                       touch,
    input  logic    [      PLRU_W-1:0] touched_in,
    output logic                       hit,
    output logic    [       WAY_W-1:0] hit_way,
    output logic                       own_error,
    output logic                       any_poison,
    output logic                       error_valid,
    output logic    [       WAY_W-1:0] error_way,
    output logic                       need_alloc,
    output logic                       no_candidate,
    output logic                       mask_poisoned,
    output logic                       evicts,
    output logic                       target_valid,
    output logic    [       WAY_W-1:0] target_way,
    output logic                       target_map,
    output logic    [ FMP_INDEX_W-1:0] target_index,
    output logic    [      PLRU_W-1:0] touched_plru,
    output logic    [     SF_WAYS-1:0] busy,
    output logic    [     SF_WAYS-1:0] busy_early,
    output logic    [     SF_WAYS-1:0] poison,
    output logic    [     SF_WAYS-1:0] lost,
    output logic                       reserve_valid,
    output logic    [       WAY_W-1:0] reserve_way
);

  sf_row_t                    row_q;
  logic                       lookup_q;
  logic    [SF_TAG_MAX_W-1:0] tag_q;
  req_op_e                    opcode_q;
  logic    [     SF_WAYS-1:0] way_mask_q;
  logic    [     SF_WAYS-1:0] busy_in_q;
  logic                       reserved_here_q;
  logic                       reserver_q;
  logic    [       WAY_W-1:0] reserved_way_q;
  logic                       hp1_same_set_q;
  logic    [SF_TAG_MAX_W-1:0] hp1_tag_q;
  logic                       hp2_same_set_q;
  logic    [SF_TAG_MAX_W-1:0] hp2_tag_q;
  logic    [     SF_WAYS-1:0] freed_q;
  logic    [     SF_WAYS-1:0] written_q;
  logic    [       WAY_W-1:0] update_way_q;
  logic                       touch_q;
  logic    [      PLRU_W-1:0] touched_in_q;
  logic                       hit_d;
  logic    [       WAY_W-1:0] hit_way_d;
  logic                       own_error_d;
  logic                       any_poison_d;
  logic                       error_valid_d;
  logic    [       WAY_W-1:0] error_way_d;
  logic                       need_alloc_d;
  logic                       no_candidate_d;
  logic                       mask_poisoned_d;
  logic                       evicts_d;
  logic                       target_valid_d;
  logic    [       WAY_W-1:0] target_way_d;
  logic                       target_map_d;
  logic    [ FMP_INDEX_W-1:0] target_index_d;
  logic    [      PLRU_W-1:0] touched_plru_d;
  logic    [     SF_WAYS-1:0] busy_d;
  logic    [     SF_WAYS-1:0] busy_early_d;
  logic    [     SF_WAYS-1:0] poison_d;
  logic    [     SF_WAYS-1:0] lost_d;
  logic                       reserve_valid_d;
  logic    [       WAY_W-1:0] reserve_way_d;

  // Register the inputs
  always_ff @(posedge clk) begin
    row_q           <= row;
    lookup_q        <= lookup;
    tag_q           <= tag;
    opcode_q        <= opcode;
    way_mask_q      <= way_mask;
    busy_in_q       <= busy_in;
    reserved_here_q <= reserved_here;
    reserver_q      <= reserver;
    reserved_way_q  <= reserved_way;
    hp1_same_set_q  <= hp1_same_set;
    hp1_tag_q       <= hp1_tag;
    hp2_same_set_q  <= hp2_same_set;
    hp2_tag_q       <= hp2_tag;
    freed_q         <= freed;
    written_q       <= written;
    update_way_q    <= update_way;
    touch_q         <= touch;
    touched_in_q    <= touched_in;
  end

  shn_sf_match u_match (
      .row          (row_q),
      .lookup       (lookup_q),
      .tag          (tag_q),
      .opcode       (opcode_q),
      .way_mask     (way_mask_q),
      .busy_in      (busy_in_q),
      .reserved_here(reserved_here_q),
      .reserver     (reserver_q),
      .reserved_way (reserved_way_q),
      .hp1_same_set (hp1_same_set_q),
      .hp1_tag      (hp1_tag_q),
      .hp2_same_set (hp2_same_set_q),
      .hp2_tag      (hp2_tag_q),
      .freed        (freed_q),
      .written      (written_q),
      .update_way   (update_way_q),
      .touch        (touch_q),
      .touched_in   (touched_in_q),
      .hit          (hit_d),
      .hit_way      (hit_way_d),
      .own_error    (own_error_d),
      .any_poison   (any_poison_d),
      .error_valid  (error_valid_d),
      .error_way    (error_way_d),
      .need_alloc   (need_alloc_d),
      .no_candidate (no_candidate_d),
      .mask_poisoned(mask_poisoned_d),
      .evicts       (evicts_d),
      .target_valid (target_valid_d),
      .target_way   (target_way_d),
      .target_map   (target_map_d),
      .target_index (target_index_d),
      .touched_plru (touched_plru_d),
      .busy         (busy_d),
      .busy_early   (busy_early_d),
      .poison       (poison_d),
      .lost         (lost_d),
      .reserve_valid(reserve_valid_d),
      .reserve_way  (reserve_way_d)
  );

  // Register the outputs
  always_ff @(posedge clk) begin
    hit           <= hit_d;
    hit_way       <= hit_way_d;
    own_error     <= own_error_d;
    any_poison    <= any_poison_d;
    error_valid   <= error_valid_d;
    error_way     <= error_way_d;
    need_alloc    <= need_alloc_d;
    no_candidate  <= no_candidate_d;
    mask_poisoned <= mask_poisoned_d;
    evicts        <= evicts_d;
    target_valid  <= target_valid_d;
    target_way    <= target_way_d;
    target_map    <= target_map_d;
    target_index  <= target_index_d;
    touched_plru  <= touched_plru_d;
    busy          <= busy_d;
    busy_early    <= busy_early_d;
    poison        <= poison_d;
    lost          <= lost_d;
    reserve_valid <= reserve_valid_d;
    reserve_way   <= reserve_way_d;
  end

endmodule
