// FIFO checker

module shn_fifo_checker #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [COUNT_W-1:0] count
);

  logic [  WIDTH-1:0] last_push_data;
  logic [COUNT_W-1:0] expected_count;
  logic               started;

  // Remember the last cycle
  always_ff @(posedge clk) begin
    last_push_data <= push_data;
    expected_count <= count + COUNT_W'(push_valid && push_ready) - COUNT_W'(pop_valid && pop_ready);
    started <= rst_n;
  end

  // Hold a refused push
  // A push offered while the FIFO is full must wait with the same data, otherwise the entry is
  // lost without any other sign.
  property push_held_p;
    @(posedge clk) disable iff (!rst_n)
    push_valid && !push_ready |=> push_valid && push_data == last_push_data;
  endproperty

  a_push_held_when_full :
  assert property (push_held_p)
  else $error("shn_fifo push dropped while full");

  // Keep the count in range
  // The bound is constant-true when DEPTH + 1 is a power of two, which is harmless.
  /* verilator lint_off CMPCONST */
  property count_in_range_p;
    @(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH);
  endproperty
  /* verilator lint_on CMPCONST */

  a_count_in_range :
  assert property (count_in_range_p)
  else $error("shn_fifo count %0d above depth", count);

  // Match the flags to the count
  property flags_p;
    @(posedge clk) disable iff (!rst_n)
    push_ready == (count != COUNT_W'(DEPTH)) && pop_valid == (count != '0);
  endproperty

  a_flags :
  assert property (flags_p)
  else $error("shn_fifo flags disagree with count");

  // Step the count by the accepted transfers
  property count_step_p;
    @(posedge clk) disable iff (!rst_n) started |-> count == expected_count;
  endproperty

  a_count_step :
  assert property (count_step_p)
  else $error("shn_fifo count step wrong");

endmodule

bind shn_fifo shn_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_shn_fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data(push_data),
    .pop_valid(pop_valid),
    .pop_ready(pop_ready),
    .count(count)
);
