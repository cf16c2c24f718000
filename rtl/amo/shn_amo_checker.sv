// Atomic unit checker

module shn_amo_checker
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic    [   TRACKERS-1:0] live,
    input logic                      accept,
    input logic    [TRK_INDEX_W-1:0] exec_trk,
    input logic                      read_valid,
    input logic                      alu_valid,
    input logic                      rd_rsp_valid,
    input logic                      wr_valid,
    input logic                      wr_ready,
    input logic                      done,
    input logic    [TRK_INDEX_W-1:0] done_trk,
    input amo_op_e                   alu_op,
    input logic    [DBUF_WORD_W-1:0] alu_old,
    input logic    [DBUF_WORD_W-1:0] alu_operand,
    input logic    [DBUF_WORD_W-1:0] alu_swap,
    input logic    [DBUF_WORD_W-1:0] alu_new
);

  logic [DBUF_WORD_W-1:0] expected_new;
  logic [  DBUF_WORD_W:0] difference;
  logic                   signs_differ;
  logic                   less_unsigned;
  logic                   less_signed;

  // Recompute the result with a subtracting compare
  always_comb begin
    difference    = {1'b0, alu_old} - {1'b0, alu_operand};
    less_unsigned = difference[DBUF_WORD_W];
    signs_differ  = alu_old[DBUF_WORD_W-1] != alu_operand[DBUF_WORD_W-1];
    less_signed   = signs_differ ? alu_old[DBUF_WORD_W-1] : less_unsigned;
    unique case (alu_op)
      AMO_ADD:  expected_new = alu_old + alu_operand;
      AMO_SMIN: expected_new = less_signed ? alu_old : alu_operand;
      AMO_SMAX: expected_new = less_signed ? alu_operand : alu_old;
      AMO_UMIN: expected_new = less_unsigned ? alu_old : alu_operand;
      AMO_UMAX: expected_new = less_unsigned ? alu_operand : alu_old;
      AMO_SWAP: expected_new = alu_operand;
      AMO_CAS:  expected_new = (difference == '0) ? alu_swap : alu_old;
      default:  expected_new = alu_old;
    endcase
  end

  // Match the reference result in the execute stage
  property alu_result_p;
    @(posedge clk) disable iff (!rst_n) alu_valid |-> alu_new == expected_new;
  endproperty

  a_alu_result :
  assert property (alu_result_p)
  else $error("shn_amo result %h for op %0d, expected %h", alu_new, alu_op, expected_new);

  // Execute only atomics
  property exec_live_p;
    @(posedge clk) disable iff (!rst_n) accept |-> live[exec_trk];
  endproperty

  a_exec_live :
  assert property (exec_live_p)
  else $error("shn_amo execution of tracker %0d that holds no atomic", exec_trk);

  property done_live_p;
    @(posedge clk) disable iff (!rst_n) done |-> live[done_trk];
  endproperty

  a_done_live :
  assert property (done_live_p)
  else $error("shn_amo completion of tracker %0d that holds no atomic", done_trk);

  // Accept only into empty stages
  property accept_empty_p;
    @(posedge clk) disable iff (!rst_n) accept |-> !read_valid && !alu_valid;
  endproperty

  a_accept_empty :
  assert property (accept_empty_p)
  else $error("shn_amo accepted an execution over a busy stage");

  // Answer every word read in the next cycle
  property read_response_p;
    @(posedge clk) disable iff (!rst_n) rd_rsp_valid == read_valid;
  endproperty

  a_read_response :
  assert property (read_response_p)
  else $error("shn_amo data buffer word read not answered one cycle after acceptance");

  // Write the result within one cycle of waiting
  property write_progress_p;
    @(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |=> wr_valid && wr_ready;
  endproperty

  a_write_progress :
  assert property (write_progress_p)
  else $error("shn_amo result write waited more than one cycle");

endmodule

bind shn_amo shn_amo_checker #(
    .TRACKERS(TRACKERS)
) u_shn_amo_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .live        (live),
    .accept      (accept),
    .exec_trk    (exec_trk),
    .read_valid  (read_valid),
    .alu_valid   (alu_valid),
    .rd_rsp_valid(amo.rd_rsp_valid),
    .wr_valid    (amo.wr_valid),
    .wr_ready    (amo.wr_ready),
    .done        (amo.done),
    .done_trk    (write_trk),
    .alu_op      (alu_op),
    .alu_old     (alu_old),
    .alu_operand (alu_operand),
    .alu_swap    (alu_swap),
    .alu_new     (alu_new)
);
