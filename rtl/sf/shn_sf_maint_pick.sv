// Filter HP3 way choice for maintenance

module shn_sf_maint_pick
  import shn_pkg::*;
  import shn_sf_pkg::*;
#(
    parameter int unsigned SETS = SF_SETS
) (
    // The age bits take no part
    /* verilator lint_off UNUSEDSIGNAL */
    input sf_row_t               row,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [  SET_W-1:0] set,
    input logic    [ LINE_W-1:0] base,
    input logic    [ LINE_W-1:0] limit,

    // Way classes after the HP4 update of the same set
    input logic [SF_WAYS-1:0] busy_early,
    input logic [SF_WAYS-1:0] busy,
    input logic [SF_WAYS-1:0] poison,
    input logic [SF_WAYS-1:0] lost,
    input logic [SF_WAYS-1:0] freed,
    input logic [SF_WAYS-1:0] written,
    input logic [  WAY_W-1:0] update_way,

    output logic                   flush_valid,
    output logic [      WAY_W-1:0] flush_way,
    output logic                   flush_map,
    output logic [FMP_INDEX_W-1:0] flush_index,
    output logic                   flush_pending,
    output logic [    SF_WAYS-1:0] clear_mask,
    output logic                   poison_found
);

  localparam int unsigned SET_BITS = $clog2(SETS);

  logic [SF_WAYS-1:0] read_valid;
  logic [SF_WAYS-1:0] read_poison;
  logic [SF_WAYS-1:0] read_lost;
  logic [SF_WAYS-1:0] in_range;
  logic [SF_WAYS-1:0] read_candidates;
  logic [SF_WAYS-1:0] candidates;
  logic [SF_WAYS-1:0] changed;
  logic [SF_WAYS-1:0] update_bit;
  logic [SF_WAYS-1:0] fresh;
  logic [  WAY_W-1:0] way_kept;
  logic [  WAY_W-1:0] way_changed;

  // Classify the ways of the row as read against the range
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      logic [LINE_W-1:0] line;
      line = line_of(row.way[way].tag_word.tag, set, SET_BITS);
      read_valid[way] = row.way[way].tag_word.valid;
      read_poison[way] = read_valid[way] && !row.way[way].state_lost
                      && row.way[way].state.mode == MODE_POISON;
      read_lost[way] = read_valid[way] && !read_poison[way]
                    && (row.way[way].tag_lost || row.way[way].state_lost);
      in_range[way] = read_valid[way] && !read_poison[way] && line >= base && line <= limit;
      fresh[way] = read_poison[way] && row.way[way].poison_new;
    end
  end

  // Take the lowest idle in-range way
  // A lost way is left to the error path, which runs ahead of the flush in HP4. The lookup in HP4
  // can only change its own target way among the candidates of the row as read, so both choices
  // are found early and the update picks one.
  assign changed         = freed | written;
  assign update_bit      = SF_WAYS'(1) << update_way;
  assign read_candidates = in_range & ~busy_early & ~read_lost;
  assign candidates      = read_candidates & ~changed;

  assign way_kept        = lowest_way(read_candidates);
  assign way_changed     = lowest_way(read_candidates & ~update_bit);

  always_comb begin
    if (changed[update_way]) begin
      flush_way   = way_changed;
      flush_map   = !row.way[way_changed].state_lost
                 && row.way[way_changed].state.mode == MODE_MAP;
      flush_index = row.way[way_changed].state.payload[FMP_INDEX_W-1:0];
    end else begin
      flush_way   = way_kept;
      flush_map   = !row.way[way_kept].state_lost && row.way[way_kept].state.mode == MODE_MAP;
      flush_index = row.way[way_kept].state.payload[FMP_INDEX_W-1:0];
    end
  end

  assign flush_valid     = candidates != '0;

  // Visit the set again while an in-range way is busy or lost
  // A way that HP4 writes in this cycle holds a busy line, so it always counts.
  assign flush_pending   = (in_range & ~changed & (busy | lost)) != '0 || written != '0;

  // Clear idle poisoned ways
  assign clear_mask      = poison & ~busy;
  assign poison_found    = (fresh & ~freed) != '0;

endmodule
