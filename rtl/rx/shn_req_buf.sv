// One agent's request buffer, with resent requests ahead of fresh ones
//
// Entries stay in the slot they were written to. A short list of slot numbers keeps the order:
// resent requests (push_first) in arrival order, then fresh requests in arrival order. The head is
// the first slot of the list.

module shn_req_buf #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               push_first,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  logic [  WIDTH-1:0]             entries     [DEPTH];
  logic [  DEPTH-1:0]             used;
  logic [  DEPTH-1:0][SLOT_W-1:0] order;
  logic [COUNT_W-1:0]             first_count;
  logic                           push;
  logic                           pop;
  logic [ SLOT_W-1:0]             free_slot;
  logic [  DEPTH-1:0][SLOT_W-1:0] order_popped;
  logic [COUNT_W-1:0]             count_popped;
  logic [COUNT_W-1:0]             first_popped;
  logic [COUNT_W-1:0]             place;
  logic [  DEPTH-1:0][SLOT_W-1:0] order_next;

  assign push_ready = count != COUNT_W'(DEPTH);
  assign pop_valid  = count != '0;
  assign pop_data   = entries[order[0]];
  assign push       = push_valid && push_ready;
  assign pop        = pop_valid && pop_ready;

  // Write to the lowest free slot, never the one popped in the same cycle
  always_comb begin
    free_slot = '0;
    for (int slot = DEPTH - 1; slot >= 0; slot--) begin
      if (!used[slot]) free_slot = SLOT_W'(slot);
    end
  end

  // Drop the head from the list, then place the pushed slot behind the last resent request or at
  // the tail
  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      order_popped[index] = (pop && index < DEPTH - 1) ? order[index+1] : order[index];
    end
    count_popped = count - COUNT_W'(pop);
    first_popped = first_count - COUNT_W'(pop && first_count != '0);
    place = push_first ? first_popped : count_popped;
    for (int index = 0; index < DEPTH; index++) begin
      if (!push || COUNT_W'(index) < place) order_next[index] = order_popped[index];
      else if (COUNT_W'(index) == place) order_next[index] = free_slot;
      else if (index > 0) order_next[index] = order_popped[index-1];
      else order_next[index] = order_popped[index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used        <= '0;
      order       <= '0;
      first_count <= '0;
      count       <= '0;
    end else begin
      used <= (used & ~(DEPTH'(pop) << order[0])) | (DEPTH'(push) << free_slot);
      order <= order_next;
      first_count <= first_popped + COUNT_W'(push && push_first);
      count <= count_popped + COUNT_W'(push);
    end
  end

  // Store data
  always_ff @(posedge clk) begin
    if (push) begin
      entries[free_slot] <= push_data;
    end
  end

endmodule
