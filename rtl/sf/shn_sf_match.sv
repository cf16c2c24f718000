// Filter HP3 tag compare and way choice

module shn_sf_match
  import shn_pkg::*;
  import shn_sf_pkg::*;
(
    input sf_row_t                    row,
    input logic                       lookup,
    input logic    [SF_TAG_MAX_W-1:0] tag,
    input req_op_e                    opcode,
    input logic    [     SF_WAYS-1:0] way_mask,
    input logic    [     SF_WAYS-1:0] busy_in,

    // Set reservation
    input logic             reserved_here,
    input logic             reserver,
    input logic [WAY_W-1:0] reserved_way,

    // Lines of the younger lookups in the same set
    input logic                    hp1_same_set,
    input logic [SF_TAG_MAX_W-1:0] hp1_tag,
    input logic                    hp2_same_set,
    input logic [SF_TAG_MAX_W-1:0] hp2_tag,

    // HP4 update of the same set in this cycle
    input logic [SF_WAYS-1:0] freed,
    input logic [SF_WAYS-1:0] written,
    input logic [  WAY_W-1:0] update_way,
    input logic               touch,
    input logic [ PLRU_W-1:0] touched_in,

    output logic                   hit,
    output logic [      WAY_W-1:0] hit_way,
    output logic                   own_error,
    output logic                   any_poison,
    output logic                   error_valid,
    output logic [      WAY_W-1:0] error_way,
    output logic                   need_alloc,
    output logic                   no_candidate,
    output logic                   mask_poisoned,
    output logic                   evicts,
    output logic                   target_valid,
    output logic [      WAY_W-1:0] target_way,
    output logic                   target_map,
    output logic [FMP_INDEX_W-1:0] target_index,
    output logic [     PLRU_W-1:0] touched_plru,
    output logic [    SF_WAYS-1:0] busy,
    output logic [    SF_WAYS-1:0] busy_early,
    output logic [    SF_WAYS-1:0] poison,
    output logic [    SF_WAYS-1:0] lost,
    output logic                   reserve_valid,
    output logic [      WAY_W-1:0] reserve_way
);

  // Row as read
  logic [SF_WAYS-1:0]                  read_valid;
  logic [SF_WAYS-1:0]                  read_poison;
  logic [SF_WAYS-1:0]                  read_lost;
  logic [SF_WAYS-1:0]                  tag_busy;
  logic [SF_WAYS-1:0]                  map;
  logic [SF_WAYS-1:0][FMP_INDEX_W-1:0] index;
  logic [SF_WAYS-1:0]                  match;

  // Row after the HP4 update
  logic [SF_WAYS-1:0]                  changed;
  logic                                update_changed;
  logic [SF_WAYS-1:0]                  valid;
  logic [ PLRU_W-1:0]                  plru_bits;
  logic [SF_WAYS-1:0]                  errors;
  logic [SF_WAYS-1:0]                  reserved_bit;
  logic [SF_WAYS-1:0]                  open_ways;
  logic [SF_WAYS-1:0]                  candidates;
  logic [SF_WAYS-1:0]                  invalid_candidates;
  logic [  WAY_W-1:0]                  invalid_way;
  logic [  WAY_W-1:0]                  alloc_way;

  // Age walks of the read row
  logic [SF_WAYS-1:0]                  read_open;
  logic [SF_WAYS-1:0]                  read_candidates;
  logic [SF_WAYS-1:0]                  update_bit;
  logic [  WAY_W-1:0]                  walk_kept;
  logic [  WAY_W-1:0]                  walk_changed;
  logic [  WAY_W-1:0]                  walk_touched;
  logic [  WAY_W-1:0]                  plru_way;
  logic [FMP_INDEX_W-1:0]              evict_index;
  logic                                evict_map;

  // Only the choices and the touched bits of the walks are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                walk_kept_valid;
  logic                                walk_changed_valid;
  logic                                walk_touched_valid;
  logic [ PLRU_W-1:0]                  walk_kept_bits;
  logic [ PLRU_W-1:0]                  walk_changed_bits;
  logic [ PLRU_W-1:0]                  walk_touched_bits;
  logic [ PLRU_W-1:0]                  reserve_touched;
  logic                                touch_valid;
  logic [  WAY_W-1:0]                  touch_choice;
  /* verilator lint_on UNUSEDSIGNAL */

  // Classify the ways of the row as read
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      read_valid[way] = row.way[way].tag_word.valid;
      read_poison[way] = read_valid[way] && !row.way[way].state_lost
                      && row.way[way].state.mode == MODE_POISON;
      read_lost[way] = read_valid[way] && !read_poison[way]
                    && (row.way[way].tag_lost || row.way[way].state_lost);
      match[way] = lookup && read_valid[way] && !read_poison[way]
                && row.way[way].tag_word.tag == tag;
      tag_busy[way] = read_valid[way]
                   && ((hp1_same_set && row.way[way].tag_word.tag == hp1_tag)
                       || (hp2_same_set && row.way[way].tag_word.tag == hp2_tag));
      map[way] = !row.way[way].state_lost && row.way[way].state.mode == MODE_MAP;
      index[way] = row.way[way].state.payload[FMP_INDEX_W-1:0];
    end
  end

  // Apply the HP4 update of the same set
  // HP4 only changes ways that this lookup neither hits nor may take while they keep their line,
  // so the compare runs on the row as read and the update masks the way classes late. A written
  // way holds HP4's line and is busy.
  assign changed        = freed | written;
  assign update_changed = changed[update_way];
  assign valid          = (read_valid & ~freed) | written;
  assign poison         = read_poison & ~freed;
  assign lost           = read_lost & ~changed;
  assign busy_early     = busy_in | tag_busy;
  assign busy           = busy_in | written | (tag_busy & ~changed);
  assign plru_bits      = touch ? touched_in : row.plru;

  // Find the hit way
  assign hit_way        = lowest_way(match);

  assign hit            = match != '0;
  assign own_error      = hit && read_lost[hit_way];
  assign any_poison     = poison != '0;

  // Pick an idle way with a lost word
  assign errors         = lost & ~match & ~busy;

  assign error_way      = lowest_way(errors);

  assign error_valid    = errors != '0;

  // Choose the way for a new entry
  // Invalid ways in the mask go first; lost and poisoned ways are never chosen. Only the
  // reserving lookup may take a reserved way, and it takes no other unless that way is poisoned.
  assign reserved_bit   = reserved_here ? (SF_WAYS'(1) << reserved_way) : '0;
  assign open_ways      = way_mask & ~busy & ~poison & ~lost;

  always_comb begin
    if (reserver && (reserved_bit & ~poison) != '0) begin
      candidates = open_ways & reserved_bit;
    end else if (reserver) begin
      candidates = open_ways;
    end else begin
      candidates = open_ways & ~reserved_bit;
    end
  end
  assign invalid_candidates = candidates & ~valid;

  assign invalid_way = lowest_way(invalid_candidates);

  // Walk the ages of the row as read
  // An eviction has no invalid candidate, so a freed way is never a candidate then, and the only
  // way HP4 may change among the candidates of the row as read is its own target way. The three
  // walks cover that way kept, that way changed, and that way changed with its age touched.
  assign read_open = way_mask & ~busy_early & ~read_poison & ~read_lost;
  assign update_bit = SF_WAYS'(1) << update_way;

  always_comb begin
    if (reserver && (reserved_bit & ~read_poison) != '0) begin
      read_candidates = read_open & reserved_bit;
    end else if (reserver) begin
      read_candidates = read_open;
    end else begin
      read_candidates = read_open & ~reserved_bit;
    end
  end

  shn_plru16 u_walk_kept (
      .mask        (read_candidates),
      .bits        (row.plru),
      .choose_valid(walk_kept_valid),
      .choose_way  (walk_kept),
      .touch_way   (walk_kept),
      .touched_bits(walk_kept_bits)
  );

  shn_plru16 u_walk_changed (
      .mask        (read_candidates & ~update_bit),
      .bits        (row.plru),
      .choose_valid(walk_changed_valid),
      .choose_way  (walk_changed),
      .touch_way   (walk_changed),
      .touched_bits(walk_changed_bits)
  );

  shn_plru16 u_walk_touched (
      .mask        (read_candidates & ~update_bit),
      .bits        (touched_in),
      .choose_valid(walk_touched_valid),
      .choose_way  (walk_touched),
      .touch_way   (walk_touched),
      .touched_bits(walk_touched_bits)
  );

  // Select the walk and its pool index late
  always_comb begin
    if (touch) begin
      plru_way    = walk_touched;
      evict_index = index[walk_touched];
      evict_map   = map[walk_touched];
    end else if (update_changed) begin
      plru_way    = walk_changed;
      evict_index = index[walk_changed];
      evict_map   = map[walk_changed];
    end else begin
      plru_way    = walk_kept;
      evict_index = index[walk_kept];
      evict_map   = map[walk_kept];
    end
  end

  // Touch the chosen way
  shn_plru16 u_touch (
      .mask        ('0),
      .bits        (plru_bits),
      .choose_valid(touch_valid),
      .choose_way  (touch_choice),
      .touch_way   (target_way),
      .touched_bits(touched_plru)
  );

  // Pick the way a new reservation marks
  shn_plru16 u_reserve_plru (
      .mask        (way_mask & ~poison),
      .bits        (plru_bits),
      .choose_valid(reserve_valid),
      .choose_way  (reserve_way),
      .touch_way   (reserve_way),
      .touched_bits(reserve_touched)
  );

  assign need_alloc   = !hit
                     && (opcode == REQ_RD_SHARED || opcode == REQ_RD_UNIQUE
                         || opcode == REQ_UPGRADE);
  assign no_candidate = candidates == '0;
  assign mask_poisoned = way_mask != '0 && (way_mask & ~poison) == '0;
  assign evicts       = invalid_candidates == '0;
  assign alloc_way    = evicts ? plru_way : invalid_way;
  assign target_way   = hit ? hit_way : alloc_way;
  assign target_valid = hit || (need_alloc && !no_candidate);

  // Name the pool vector of a hit or an evicted way
  assign target_map   = hit ? map[hit_way] : evict_map;
  assign target_index = hit ? index[hit_way] : evict_index;

endmodule
