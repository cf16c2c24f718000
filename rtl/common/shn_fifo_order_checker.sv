// FIFO order checker

module shn_fifo_order_checker #(
    parameter  int unsigned WIDTH     = 8,
    parameter  int unsigned DEPTH     = 4,
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1),
    localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 push_valid,
    input logic                 push_ready,
    input logic [    WIDTH-1:0] push_data,
    input logic                 pop_valid,
    input logic                 pop_ready,
    input logic [    WIDTH-1:0] pop_data,
    input logic [  COUNT_W-1:0] count,
    input logic [    WIDTH-1:0] entries      [DEPTH],
    input logic [POINTER_W-1:0] write_pointer,
    input logic [POINTER_W-1:0] read_pointer
);

  // Reference queue, head in slot 0
  logic [  WIDTH-1:0] model          [DEPTH];
  logic [  WIDTH-1:0] model_head;
  logic [COUNT_W-1:0] model_count;
  logic               push;
  logic               pop;
  logic               stored_match;
  logic               pointers_match;

  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign model_head = model[0];

  // Count the accepted transfers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      model_count <= model_count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Shift out the head and append the push
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (pop && slot + 1 < DEPTH) begin
        model[slot] <= model[slot+1];
      end
      if (push && 32'(model_count) - 32'(pop) == slot) begin
        model[slot] <= push_data;
      end
    end
  end

  // Compare every stored entry with the reference queue
  always_comb begin
    int unsigned position;
    stored_match = 1'b1;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      position = 32'(read_pointer) + slot;
      if (position >= DEPTH) begin
        position = position - DEPTH;
      end
      if (slot < 32'(model_count) && entries[position] != model[slot]) begin
        stored_match = 1'b0;
      end
    end
  end

  // Place the write pointer count entries after the read pointer
  always_comb begin
    int unsigned position;
    position = 32'(read_pointer) + 32'(count);
    if (position >= DEPTH) begin
      position = position - DEPTH;
    end
    pointers_match = 32'(read_pointer) < DEPTH && 32'(write_pointer) < DEPTH
                  && 32'(write_pointer) == position;
  end

  // Pop in push order, none lost or duplicated
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_valid || pop_data == model_head)
  else $error("shn_fifo popped data out of push order");

  // Report full and empty from the reference count
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count)
  else $error("shn_fifo count %0d, expected %0d", count, model_count);

  // The bound is constant-true when DEPTH + 1 is a power of two.
  /* verilator lint_off CMPCONST */
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) model_count <= COUNT_W'(DEPTH))
  else $error("shn_fifo accepted more than its depth");
  /* verilator lint_on CMPCONST */

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (model_count != COUNT_W'(DEPTH)))
  else $error("shn_fifo push_ready wrong for %0d entries", model_count);

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (model_count != '0))
  else $error("shn_fifo pop_valid wrong for %0d entries", model_count);

  // Keep the storage and pointers in step with the reference queue
  a_stored :
  assert property (@(posedge clk) disable iff (!rst_n) stored_match)
  else $error("shn_fifo storage differs from the reference queue");

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) pointers_match)
  else $error("shn_fifo pointers out of step with the count");

endmodule

bind shn_fifo shn_fifo_order_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_shn_fifo_order_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_valid   (push_valid),
    .push_ready   (push_ready),
    .push_data    (push_data),
    .pop_valid    (pop_valid),
    .pop_ready    (pop_ready),
    .pop_data     (pop_data),
    .count        (count),
    .entries      (entries),
    .write_pointer(write_pointer),
    .read_pointer (read_pointer)
);
