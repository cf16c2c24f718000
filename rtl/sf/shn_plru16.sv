// 16-way tree pseudo-LRU

module shn_plru16
  import shn_pkg::*;
(
    input  logic [SF_WAYS-1:0] mask,
    input  logic [ PLRU_W-1:0] bits,
    output logic               choose_valid,
    output logic [  WAY_W-1:0] choose_way,
    input  logic [  WAY_W-1:0] touch_way,
    output logic [ PLRU_W-1:0] touched_bits
);

  // Heap order: node n has children 2n+1 and 2n+2, ways are nodes 15 to 30
  localparam int unsigned NODES = 2 * SF_WAYS - 1;

  logic [NODES-1:0] any_below;

  // Mark subtrees holding a candidate
  always_comb begin
    any_below = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      any_below[PLRU_W+way] = mask[way];
    end
    for (int node = PLRU_W - 1; node >= 0; node--) begin
      any_below[node] = any_below[2*node+1] | any_below[2*node+2];
    end
  end

  // Walk down to the victim
  // A node's bit points at the older half; the walk turns away from a half with no candidate.
  always_comb begin
    int unsigned node;
    logic        go_right;
    node = 0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      go_right = bits[node] ? any_below[2*node+2] : !any_below[2*node+1];
      node = go_right ? 2 * node + 2 : 2 * node + 1;
    end
    choose_way   = WAY_W'(node - PLRU_W);
    choose_valid = any_below[0];
  end

  // Point the path away from the touched way
  always_comb begin
    int unsigned node;
    touched_bits = bits;
    node = 0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      touched_bits[node] = !touch_way[WAY_W-1-level];
      node = touch_way[WAY_W-1-level] ? 2 * node + 2 : 2 * node + 1;
    end
  end

endmodule
