// Full-map pool assertions

module shn_fmp_checker
  import shn_pkg::*;
#(
    parameter int unsigned VECTORS = FMP_VECTORS
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ready,
    input logic                   alloc,
    input logic                   alloc_ok,
    input logic [FMP_INDEX_W-1:0] alloc_index,
    input logic [     PART_W-1:0] alloc_part,
    input logic                   release_valid,
    input logic [FMP_INDEX_W-1:0] release_index,
    input logic [     PART_W-1:0] release_part,

    // Cover points
    input logic pool_empty,
    input logic read_bypass
);

  localparam int unsigned COUNT_W = FMP_INDEX_W + 1;
  localparam int unsigned INDEX_W = $clog2(VECTORS);

  logic [  VECTORS-1:0]              taken;
  logic [NUM_PARTS-1:0][COUNT_W-1:0] held;
  logic                              consume;

  assign consume = alloc && alloc_ok;

  // Shadow the vectors in use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
      held  <= '0;
    end else begin
      if (release_valid) begin
        taken[INDEX_W'(release_index)] <= 1'b0;
      end
      if (consume) begin
        taken[INDEX_W'(alloc_index)] <= 1'b1;
      end
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        held[part] <= held[part] + COUNT_W'(consume && alloc_part == PART_W'(part))
            - COUNT_W'(release_valid && release_part == PART_W'(part));
      end
    end
  end

  // Never hand out a vector in use or release a free one
  assert property (@(posedge clk) disable iff (!rst_n)
    consume |-> 32'(alloc_index) < VECTORS && !taken[INDEX_W'(alloc_index)]);
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> 32'(release_index) < VECTORS && taken[INDEX_W'(release_index)]);
  assert property (@(posedge clk) disable iff (!rst_n)
    consume && release_valid |-> alloc_index != release_index);

  // Counts never go negative
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> held[release_part] != '0
                      || (consume && alloc_part == release_part));

  // Nothing is granted before the free list is filled
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> !alloc_ok);

  // Refuse a vector with the pool empty, and at a partition's limit
  cov_fmp_pool_empty :
  cover property (@(posedge clk) disable iff (!rst_n) alloc && !alloc_ok && pool_empty);
  cov_fmp_pool_limit :
  cover property (@(posedge clk) disable iff (!rst_n) ready && alloc && !alloc_ok && !pool_empty);

  // Take a vector from the same-index bypass
  cov_fmp_read_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) read_bypass);

endmodule

bind shn_fmp shn_fmp_checker #(
    .VECTORS(VECTORS)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .ready        (fmp.ready),
    .alloc        (fmp.alloc),
    .alloc_ok     (fmp.alloc_ok),
    .alloc_index  (fmp.alloc_index),
    .alloc_part   (fmp.alloc_part),
    .release_valid(fmp.release_valid),
    .release_index(fmp.release_index),
    .release_part (fmp.release_part),

    // Cover points
    .pool_empty (init_done && prefetch_count == '0 && free_count == '0 && !free_read_pending),
    .read_bypass(bypass_valid)
);
