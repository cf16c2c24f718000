// Request buffer checker

module shn_req_buf_checker #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned SLOT_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           push_valid,
    input logic                           push_ready,
    input logic [  WIDTH-1:0]             push_data,
    input logic                           push_first,
    input logic                           pop_valid,
    input logic                           pop_ready,
    input logic [  WIDTH-1:0]             pop_data,
    input logic [COUNT_W-1:0]             count,
    input logic [  WIDTH-1:0]             entries    [DEPTH],
    input logic [  DEPTH-1:0]             used,
    input logic [  DEPTH-1:0][SLOT_W-1:0] order,
    input logic [COUNT_W-1:0]             first_count
);

  // Reference queues of resent and fresh requests, heads in slot 0
  logic        [  WIDTH-1:0] resent       [DEPTH];
  logic        [  WIDTH-1:0] fresh        [DEPTH];
  logic        [COUNT_W-1:0] resent_count;
  logic        [COUNT_W-1:0] fresh_count;
  logic        [  WIDTH-1:0] expected     [DEPTH];
  int unsigned               model_count;
  logic        [COUNT_W-1:0] used_count;
  logic                      push;
  logic                      pop;
  logic                      pop_resent;
  logic                      pop_fresh;
  logic                      push_resent;
  logic                      push_fresh;
  logic                      list_match;
  logic                      stored_match;

  assign push        = push_valid && push_ready;
  assign pop         = pop_valid && pop_ready;
  assign pop_resent  = pop && resent_count != '0;
  assign pop_fresh   = pop && resent_count == '0;
  assign push_resent = push && push_first;
  assign push_fresh  = push && !push_first;
  assign model_count = 32'(resent_count) + 32'(fresh_count);

  // Count the accepted transfers of each kind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resent_count <= '0;
      fresh_count  <= '0;
    end else begin
      resent_count <= resent_count + COUNT_W'(push_resent) - COUNT_W'(pop_resent);
      fresh_count  <= fresh_count + COUNT_W'(push_fresh) - COUNT_W'(pop_fresh);
    end
  end

  // Shift out the head and append the push
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      if (pop_resent && slot + 1 < DEPTH) begin
        resent[slot] <= resent[slot+1];
      end
      if (push_resent && 32'(resent_count) - 32'(pop_resent) == slot) begin
        resent[slot] <= push_data;
      end
      if (pop_fresh && slot + 1 < DEPTH) begin
        fresh[slot] <= fresh[slot+1];
      end
      if (push_fresh && 32'(fresh_count) - 32'(pop_fresh) == slot) begin
        fresh[slot] <= push_data;
      end
    end
  end

  // Line up resent requests ahead of fresh ones
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (index < 32'(resent_count)) begin
        expected[index] = resent[index];
      end else if (index - 32'(resent_count) < DEPTH) begin
        expected[index] = fresh[index-32'(resent_count)];
      end else begin
        expected[index] = '0;
      end
    end
  end

  // Count the used slots
  always_comb begin
    used_count = '0;
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      used_count = used_count + COUNT_W'(used[slot]);
    end
  end

  // Check the listed slots are distinct and used
  always_comb begin
    list_match = 1'b1;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (index < 32'(count)) begin
        if (32'(order[index]) >= DEPTH || !used[order[index]]) begin
          list_match = 1'b0;
        end
        for (int unsigned other = index + 1; other < DEPTH; other++) begin
          if (other < 32'(count) && order[other] == order[index]) begin
            list_match = 1'b0;
          end
        end
      end
    end
  end

  // Compare the listed entries with the reference
  always_comb begin
    stored_match = 1'b1;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (index < 32'(count)) begin
        if (32'(order[index]) >= DEPTH || entries[order[index]] != expected[index]) begin
          stored_match = 1'b0;
        end
      end
    end
  end

  // Pop resent requests first, each kind in push order
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_valid || pop_data == expected[0])
  else $error("shn_req_buf popped data out of order");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == model_count)
  else $error("shn_req_buf count %0d, expected %0d", count, model_count);

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) model_count <= DEPTH)
  else $error("shn_req_buf holds more than its depth");

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) !push || model_count < DEPTH)
  else $error("shn_req_buf accepted a push while full");

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (model_count != DEPTH))
  else $error("shn_req_buf push_ready wrong for %0d entries", model_count);

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (model_count != 0))
  else $error("shn_req_buf pop_valid wrong for %0d entries", model_count);

  // Keep the slots, list and stored entries in step with the reference
  a_first_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_count == resent_count && first_count <= count)
  else $error("shn_req_buf first_count %0d, expected %0d", first_count, resent_count);

  a_used_count :
  assert property (@(posedge clk) disable iff (!rst_n) used_count == count)
  else $error("shn_req_buf has %0d used slots for %0d entries", used_count, count);

  a_list :
  assert property (@(posedge clk) disable iff (!rst_n) list_match)
  else $error("shn_req_buf order list names a free or repeated slot");

  a_stored :
  assert property (@(posedge clk) disable iff (!rst_n) stored_match)
  else $error("shn_req_buf storage differs from the reference queue");

  // Pass a fresh request and move both ways at once
  cov_first_passes_fresh :
  cover property (@(posedge clk) disable iff (!rst_n)
    push_resent && 32'(fresh_count) > 32'(pop_fresh));

  cov_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

endmodule

bind shn_req_buf shn_req_buf_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_shn_req_buf_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (push_valid),
    .push_ready (push_ready),
    .push_data  (push_data),
    .push_first (push_first),
    .pop_valid  (pop_valid),
    .pop_ready  (pop_ready),
    .pop_data   (pop_data),
    .count      (count),
    .entries    (entries),
    .used       (used),
    .order      (order),
    .first_count(first_count)
);
