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
    input logic    [SF_WAYS-1:0] busy,
    input logic    [ LINE_W-1:0] base,
    input logic    [ LINE_W-1:0] limit,

    output logic               flush_valid,
    output logic [  WAY_W-1:0] flush_way,
    output logic               flush_pending,
    output logic [SF_WAYS-1:0] clear_mask,
    output logic               poison_found
);

  localparam int unsigned SET_BITS = $clog2(SETS);

  logic [SF_WAYS-1:0] valid;
  logic [SF_WAYS-1:0] poison;
  logic [SF_WAYS-1:0] lost;
  logic [SF_WAYS-1:0] in_range;
  logic [SF_WAYS-1:0] candidates;
  logic [SF_WAYS-1:0] fresh;

  // Classify the ways against the range
  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      logic [LINE_W-1:0] line;
      line = line_of(row.way[way].tag_word.tag, set, SET_BITS);
      valid[way] = row.way[way].tag_word.valid;
      poison[way] = valid[way] && !row.way[way].state_lost
                 && row.way[way].state.mode == MODE_POISON;
      lost[way] = valid[way] && !poison[way] && (row.way[way].tag_lost || row.way[way].state_lost);
      in_range[way] = valid[way] && !poison[way] && line >= base && line <= limit;
      fresh[way] = poison[way] && row.way[way].poison_new;
    end
  end

  // Take the lowest idle in-range way
  // A lost way is left to the error path, which runs ahead of the flush in HP4.
  assign candidates = in_range & ~busy & ~lost;

  assign flush_way = lowest_way(candidates);

  assign flush_valid   = candidates != '0;
  assign flush_pending = (in_range & (busy | lost)) != '0;

  // Clear idle poisoned ways
  assign clear_mask    = poison & ~busy;
  assign poison_found  = fresh != '0;

endmodule
