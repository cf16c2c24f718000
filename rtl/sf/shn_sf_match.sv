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

    output logic               hit,
    output logic [  WAY_W-1:0] hit_way,
    output logic               own_error,
    output logic               any_poison,
    output logic               error_valid,
    output logic [  WAY_W-1:0] error_way,
    output logic               need_alloc,
    output logic               no_candidate,
    output logic               evicts,
    output logic               target_valid,
    output logic [  WAY_W-1:0] target_way,
    output logic [ PLRU_W-1:0] touched_plru,
    output logic [SF_WAYS-1:0] busy,
    output logic               reserve_valid,
    output logic [  WAY_W-1:0] reserve_way
);

  logic [SF_WAYS-1:0] valid;
  logic [SF_WAYS-1:0] poison;
  logic [SF_WAYS-1:0] lost;
  logic [SF_WAYS-1:0] match;
  logic [SF_WAYS-1:0] errors;
  logic [SF_WAYS-1:0] candidates;
  logic [SF_WAYS-1:0] reserved_bit;
  logic [SF_WAYS-1:0] open_ways;
  // The reservation only reads the choice, never the updated age bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ PLRU_W-1:0] reserve_touched;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SF_WAYS-1:0] invalid_candidates;
  logic               plru_valid;
  logic [  WAY_W-1:0] plru_way;
  logic [  WAY_W-1:0] invalid_way;
  logic [  WAY_W-1:0] alloc_way;

  // Classify the ways
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      valid[way] = row.way[way].tag_word.valid;
      poison[way] = valid[way] && !row.way[way].state_lost
                 && row.way[way].state.mode == MODE_POISON;
      lost[way] = valid[way] && !poison[way] && (row.way[way].tag_lost || row.way[way].state_lost);
      match[way] = lookup && valid[way] && !poison[way] && row.way[way].tag_word.tag == tag;
      busy[way] = busy_in[way]
               || (valid[way] && hp1_same_set && row.way[way].tag_word.tag == hp1_tag)
               || (valid[way] && hp2_same_set && row.way[way].tag_word.tag == hp2_tag);
    end
  end

  // Find the hit way
  assign hit_way      = lowest_way(match);

  assign hit          = match != '0;
  assign own_error    = hit && lost[hit_way];
  assign any_poison   = poison != '0;

  // Pick an idle way with a lost word
  assign errors       = lost & ~match & ~busy;

  assign error_way    = lowest_way(errors);

  assign error_valid  = errors != '0;

  // Choose the way for a new entry
  // Invalid ways in the mask go first; lost and poisoned ways are never chosen. Only the
  // reserving lookup may take a reserved way, and it takes no other unless that way is poisoned.
  assign reserved_bit = reserved_here ? (SF_WAYS'(1) << reserved_way) : '0;
  assign open_ways    = way_mask & ~busy & ~poison & ~lost;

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

  shn_plru16 u_plru (
      .mask        (candidates),
      .bits        (row.plru),
      .choose_valid(plru_valid),
      .choose_way  (plru_way),
      .touch_way   (target_way),
      .touched_bits(touched_plru)
  );

  // Pick the way a new reservation marks
  shn_plru16 u_reserve_plru (
      .mask        (way_mask & ~poison),
      .bits        (row.plru),
      .choose_valid(reserve_valid),
      .choose_way  (reserve_way),
      .touch_way   (reserve_way),
      .touched_bits(reserve_touched)
  );

  assign need_alloc   = !hit
                     && (opcode == REQ_RD_SHARED || opcode == REQ_RD_UNIQUE
                         || opcode == REQ_UPGRADE);
  assign no_candidate = !plru_valid;
  assign evicts = invalid_candidates == '0;
  assign alloc_way = evicts ? plru_way : invalid_way;
  assign target_way = hit ? hit_way : alloc_way;
  assign target_valid = hit || (need_alloc && plru_valid);

endmodule
