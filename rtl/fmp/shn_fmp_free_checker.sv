// Full-map pool free list checker

module shn_fmp_free_checker
  import shn_pkg::*;
#(
    parameter  int unsigned VECTORS  = FMP_VECTORS,
    parameter  int unsigned PREFETCH = 2,
    localparam int unsigned INDEX_W  = $clog2(VECTORS),
    localparam int unsigned COUNT_W  = $clog2(VECTORS + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                alloc,
    input logic                                alloc_ok,
    input logic [FMP_INDEX_W-1:0]              alloc_index,
    input logic                                release_valid,
    input logic [FMP_INDEX_W-1:0]              release_index,
    input logic                                init_done,
    input logic [    INDEX_W-1:0]              init_index,
    input logic [    INDEX_W-1:0]              free_head,
    input logic [    INDEX_W-1:0]              free_tail,
    input logic [    COUNT_W-1:0]              free_count,
    input logic [    INDEX_W-1:0]              free_entries     [VECTORS],
    input logic                                free_read_pending,
    input logic [    INDEX_W-1:0]              free_read_data,
    input logic [   PREFETCH-1:0][INDEX_W-1:0] prefetch,
    input logic [            1:0]              prefetch_count
);

  logic [VECTORS-1:0]      taken;
  logic [VECTORS-1:0][1:0] copies;
  logic [VECTORS-1:0]      expected;
  logic                    exact;
  logic                    consume;

  assign consume = alloc && alloc_ok;

  // Shadow the vectors in use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else begin
      if (release_valid) begin
        taken[INDEX_W'(release_index)] <= 1'b0;
      end
      if (consume) begin
        taken[INDEX_W'(alloc_index)] <= 1'b1;
      end
    end
  end

  // Count a copy, stopping at two
  function automatic logic [1:0] add_copy(input logic [1:0] count);
    return (count == 2'd2) ? 2'd2 : count + 1'b1;
  endfunction

  // Count each vector's copies in the list, the read in flight and the prefetched heads
  always_comb begin
    logic [INDEX_W-1:0] vector;
    vector = '0;
    copies = '0;
    for (int unsigned slot = 0; slot < VECTORS; slot++) begin
      if (slot < 32'(free_count)) begin
        vector = free_entries[INDEX_W'(32'(free_head)+slot)];
        copies[vector] = add_copy(copies[vector]);
      end
    end
    if (free_read_pending) begin
      copies[free_read_data] = add_copy(copies[free_read_data]);
    end
    for (int unsigned slot = 0; slot < PREFETCH; slot++) begin
      if (slot < 32'(prefetch_count)) begin
        vector = prefetch[slot];
        copies[vector] = add_copy(copies[vector]);
      end
    end
  end

  // Expect one copy of every vector not in use, or during the fill of those written so far
  always_comb begin
    exact = 1'b1;
    for (int unsigned vector = 0; vector < VECTORS; vector++) begin
      expected[vector] = init_done ? !taken[vector] : vector < 32'(init_index);
      if (copies[vector] != {1'b0, expected[vector]}) begin
        exact = 1'b0;
      end
    end
  end

  // Never hand out a vector in use
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !consume || (32'(alloc_index) < VECTORS && !taken[INDEX_W'(alloc_index)]))
  else $error("shn_fmp granted vector %0d while it is in use", alloc_index);

  // Hold every vector not in use exactly once on the free side
  a_free_exact :
  assert property (@(posedge clk) disable iff (!rst_n) exact)
  else $error("shn_fmp free list lost or duplicated a vector");

  // Place the tail free_count entries after the head
  a_list_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_count) <= VECTORS && free_tail == INDEX_W'(32'(free_head) + 32'(free_count)))
  else $error("shn_fmp free list pointers out of step with the count");

  // Fill the list in index order after reset before any grant
  a_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done || (free_head == '0 && free_count == COUNT_W'(init_index) && !free_read_pending
                    && prefetch_count == '0 && taken == '0))
  else $error("shn_fmp free list not in its fill state before the fill ends");

  // Keep at most two heads prefetched or in flight
  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(prefetch_count) + 32'(free_read_pending) <= PREFETCH)
  else $error("shn_fmp prefetched more than %0d heads", PREFETCH);

endmodule

bind shn_fmp shn_fmp_free_checker #(
    .VECTORS (VECTORS),
    .PREFETCH(PREFETCH)
) u_shn_fmp_free_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .alloc            (fmp.alloc),
    .alloc_ok         (fmp.alloc_ok),
    .alloc_index      (fmp.alloc_index),
    .release_valid    (fmp.release_valid),
    .release_index    (fmp.release_index),
    .init_done        (init_done),
    .init_index       (init_index),
    .free_head        (free_head),
    .free_tail        (free_tail),
    .free_count       (free_count),
    .free_entries     (u_free.g_flops.memory),
    .free_read_pending(free_read_pending),
    .free_read_data   (free_read_data),
    .prefetch         (prefetch),
    .prefetch_count   (prefetch_count)
);
