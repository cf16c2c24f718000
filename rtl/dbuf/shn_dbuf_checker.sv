// Data buffer checker

module shn_dbuf_checker
  import shn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic out_valid,
    input logic out_ready,
    input logic out_rsp_valid,
    input logic mem_valid,
    input logic mem_ready,
    input logic mem_rsp_valid,
    input logic datin_accept,
    input logic datin_beat,
    input logic fill_accept,
    input logic fill_beat,
    input logic fill_valid,
    input logic fill_ready,
    input logic fill_window,
    input logic copy_accept,
    input logic copy_beat,
    input logic stray,
    input logic datin_write,
    input logic out_beat,
    input logic mem_beat,
    input logic [BEATS_PER_LINE-1:0] merge_active,
    input logic [BEATS_PER_LINE-1:0] direct_active,

    // Cover points
    input logic read_blocked
);

  logic out_accepted;
  logic mem_accepted;

  // Remember accepted reads
  always_ff @(posedge clk) begin
    out_accepted <= rst_n && out_valid && out_ready;
    mem_accepted <= rst_n && mem_valid && mem_ready;
  end

  // Answer every read in the next cycle
  property out_response_p;
    @(posedge clk) disable iff (!rst_n) out_rsp_valid == out_accepted;
  endproperty

  a_out_response :
  assert property (out_response_p)
  else $error("shn_dbuf out_rd response not one cycle after acceptance");

  property mem_response_p;
    @(posedge clk) disable iff (!rst_n) mem_rsp_valid == mem_accepted;
  endproperty

  a_mem_response :
  assert property (mem_response_p)
  else $error("shn_dbuf mem_rd response not one cycle after acceptance");

  // Keep one writer per bank
  property one_writer_p;
    @(posedge clk) disable iff (!rst_n)
    !(datin_accept && fill_accept && datin_beat == fill_beat)
    && !(datin_accept && copy_accept && datin_beat == copy_beat)
    && !(fill_accept && copy_accept && fill_beat == copy_beat);
  endproperty

  a_one_writer :
  assert property (one_writer_p)
  else $error("shn_dbuf two writes accepted into one bank");

  // Drop stray agent beats
  property stray_dropped_p;
    @(posedge clk) disable iff (!rst_n) stray |-> !datin_write;
  endproperty

  a_stray_dropped :
  assert property (stray_dropped_p)
  else $error("shn_dbuf wrote a stray agent beat into a line");

  // Write no fill beat into a line whose tracker has closed its fill window
  property fill_inside_window_p;
    @(posedge clk) disable iff (!rst_n) fill_accept |-> fill_window;
  endproperty

  a_fill_inside_window :
  assert property (fill_inside_window_p)
  else $error("shn_dbuf wrote a fill beat outside its tracker's fill window");

  // Take a late fill beat off the memory side at once
  property late_fill_taken_p;
    @(posedge clk) disable iff (!rst_n) fill_valid && !fill_window |-> fill_ready;
  endproperty

  a_late_fill_taken :
  assert property (late_fill_taken_p)
  else $error("shn_dbuf held a fill beat that it must drop");

  // Keep one reader per bank
  property one_reader_p;
    @(posedge clk) disable iff (!rst_n)
    !(out_valid && out_ready && mem_valid && mem_ready && out_beat == mem_beat);
  endproperty

  a_one_reader :
  assert property (one_reader_p)
  else $error("shn_dbuf two reads accepted from one bank");

  // Give each bank's write port one stage at a time
  property one_write_stage_p;
    @(posedge clk) disable iff (!rst_n) (merge_active & direct_active) == '0;
  endproperty

  a_one_write_stage :
  assert property (one_write_stage_p)
  else $error("shn_dbuf merge and full-beat write in one bank in one cycle");

  // Hold a read behind a merge into its line and beat
  cov_dbuf_read_behind_merge :
  cover property (@(posedge clk) disable iff (!rst_n) read_blocked);

endmodule

bind shn_dbuf shn_dbuf_checker u_shn_dbuf_checker (
    .clk(clk),
    .rst_n(rst_n),
    .out_valid(out_rd.valid),
    .out_ready(out_rd.ready),
    .out_rsp_valid(out_rd.rsp_valid),
    .mem_valid(mem_rd.valid),
    .mem_ready(mem_rd.ready),
    .mem_rsp_valid(mem_rd.rsp_valid),
    .datin_accept(write_accept[0]),
    .datin_beat(write_beat[0]),
    .fill_accept(write_accept[1]),
    .fill_beat(write_beat[1]),
    .fill_valid(fill.valid),
    .fill_ready(fill.ready),
    .fill_window(dbctl.fill_window[fill.line]),
    .copy_accept(write_accept[2]),
    .copy_beat(write_beat[2]),
    .stray(datin.valid && datin.stray),
    .datin_write(write_accept[0]),
    .out_beat(out_rd.beat),
    .mem_beat(mem_rd.beat),
    .merge_active({merge_active[1], merge_active[0]}),
    .direct_active({direct_active[1], direct_active[0]}),

    // Cover points
    .read_blocked((out_rd.valid && out_blocked) || (mem_rd.valid && mem_blocked))
);
