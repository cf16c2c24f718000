// Memory master checker

module shn_mem_checker
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned TRACKER_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    localparam int unsigned IDS = 2 ** AXI_ID_W
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  axi_arvalid,
    input logic                  axi_arready,
    input logic [  AXI_ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic                  axi_rvalid,
    input logic                  axi_rready,
    input logic [  AXI_ID_W-1:0] axi_rid,
    input logic                  axi_rlast,
    input logic                  axi_awvalid,
    input logic                  axi_awready,
    input logic [  AXI_ID_W-1:0] axi_awid,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic                  axi_wvalid,
    input logic                  axi_wready,
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic                  axi_wlast,
    input logic                  axi_bvalid,
    input logic                  axi_bready,
    input logic [  AXI_ID_W-1:0] axi_bid,
    input logic                  issue,
    input logic [     TRK_W-1:0] issue_trk,
    input logic                  cancel,
    input logic [     TRK_W-1:0] cancel_trk,
    input logic                  done,
    input logic [     TRK_W-1:0] done_trk,
    input logic                  fill_valid,
    input logic [     TRK_W-1:0] fill_line,
    input logic                  order_push_full,

    // Cover points
    input logic cancel_after_ar,
    input logic read_ids_exhausted
);

  logic [  AXI_ID_W-1:0] last_arid;
  logic [AXI_ADDR_W-1:0] last_araddr;
  logic [  AXI_ID_W-1:0] last_awid;
  logic [AXI_ADDR_W-1:0] last_awaddr;
  logic [AXI_DATA_W-1:0] last_wdata;
  logic                  last_wlast;
  logic [       IDS-1:0] reads_out;
  logic [       IDS-1:0] writes_out;
  logic                  second_beat;
  logic [  TRACKERS-1:0] read_live;
  logic [  TRACKERS-1:0] read_cancelled;
  logic [ TRACKER_W-1:0] fill_trk;

  assign fill_trk = fill_line[TRACKER_W-1:0];

  // Remember payloads and outstanding IDs
  always_ff @(posedge clk) begin
    last_arid   <= axi_arid;
    last_araddr <= axi_araddr;
    last_awid   <= axi_awid;
    last_awaddr <= axi_awaddr;
    last_wdata  <= axi_wdata;
    last_wlast  <= axi_wlast;
    if (!rst_n) begin
      reads_out      <= '0;
      writes_out     <= '0;
      second_beat    <= 1'b0;
      read_live      <= '0;
      read_cancelled <= '0;
    end else begin
      if (axi_rvalid && axi_rready && axi_rlast) begin
        reads_out[axi_rid] <= 1'b0;
      end
      if (axi_arvalid && axi_arready) begin
        reads_out[axi_arid] <= 1'b1;
      end
      if (axi_bvalid && axi_bready) begin
        writes_out[axi_bid] <= 1'b0;
      end
      if (axi_awvalid && axi_awready) begin
        writes_out[axi_awid] <= 1'b1;
      end
      if (axi_wvalid && axi_wready) begin
        second_beat <= !second_beat;
      end
      if (done) begin
        read_live[done_trk[TRACKER_W-1:0]] <= 1'b0;
      end
      if (cancel) begin
        read_live[cancel_trk[TRACKER_W-1:0]]      <= 1'b0;
        read_cancelled[cancel_trk[TRACKER_W-1:0]] <= 1'b1;
      end
      if (issue) begin
        read_live[issue_trk[TRACKER_W-1:0]]      <= 1'b1;
        read_cancelled[issue_trk[TRACKER_W-1:0]] <= 1'b0;
      end
    end
  end

  // Hold AR until accepted
  property ar_stable_p;
    @(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid && axi_arid == last_arid && axi_araddr == last_araddr;
  endproperty

  a_ar_stable :
  assert property (ar_stable_p)
  else $error("shn_mem AR changed before acceptance");

  // Hold AW until accepted
  property aw_stable_p;
    @(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid && axi_awid == last_awid && axi_awaddr == last_awaddr;
  endproperty

  a_aw_stable :
  assert property (aw_stable_p)
  else $error("shn_mem AW changed before acceptance");

  // Hold W until accepted
  property w_stable_p;
    @(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && axi_wdata == last_wdata && axi_wlast == last_wlast;
  endproperty

  a_w_stable :
  assert property (w_stable_p)
  else $error("shn_mem W changed before acceptance");

  // Use each read ID once at a time
  property read_id_unique_p;
    @(posedge clk) disable iff (!rst_n) axi_arvalid && axi_arready |-> !reads_out[axi_arid];
  endproperty

  a_read_id_unique :
  assert property (read_id_unique_p)
  else $error("shn_mem read ID %0d reused while outstanding", axi_arid);

  // Use each write ID once at a time
  property write_id_unique_p;
    @(posedge clk) disable iff (!rst_n) axi_awvalid && axi_awready |-> !writes_out[axi_awid];
  endproperty

  a_write_id_unique :
  assert property (write_id_unique_p)
  else $error("shn_mem write ID %0d reused while outstanding", axi_awid);

  // Mark the second W beat last
  property wlast_p;
    @(posedge clk) disable iff (!rst_n) axi_wvalid |-> axi_wlast == second_beat;
  endproperty

  a_wlast :
  assert property (wlast_p)
  else $error("shn_mem WLAST not on the second beat");

  // Write no fill for a cancelled read
  property no_cancelled_fill_p;
    @(posedge clk) disable iff (!rst_n) fill_valid |-> !read_cancelled[fill_trk];
  endproperty

  a_no_cancelled_fill :
  assert property (no_cancelled_fill_p)
  else $error("shn_mem fill for cancelled read of tracker %0d", fill_trk);

  // Fill a line only while its read is live
  property fill_live_p;
    @(posedge clk) disable iff (!rst_n) fill_valid |-> read_live[fill_trk];
  endproperty

  a_fill_live :
  assert property (fill_live_p)
  else $error("shn_mem fill for tracker %0d without a live read", fill_trk);

  // Never push the write order queue when it holds an entry for every write ID
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) !order_push_full)
  else $error("shn_mem write order queue pushed while full");

  // Cancel a read whose AR has left, and wait for a free read ID
  cov_mem_cancel_after_ar :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_after_ar);
  cov_mem_read_ids_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) read_ids_exhausted);

  // Wait on AR, W and R backpressure
  cov_mem_ar_held :
  cover property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready);
  cov_mem_w_held :
  cover property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready);
  cov_mem_r_held :
  cover property (@(posedge clk) disable iff (!rst_n) axi_rvalid && !axi_rready);

endmodule

bind shn_mem shn_mem_checker #(
    .TRACKERS(TRACKERS)
) u_shn_mem_checker (
    .clk(clk),
    .rst_n(rst_n),
    .axi_arvalid(axi_arvalid),
    .axi_arready(axi_arready),
    .axi_arid(axi_arid),
    .axi_araddr(axi_araddr),
    .axi_rvalid(axi_rvalid),
    .axi_rready(axi_rready),
    .axi_rid(axi_rid),
    .axi_rlast(axi_rlast),
    .axi_awvalid(axi_awvalid),
    .axi_awready(axi_awready),
    .axi_awid(axi_awid),
    .axi_awaddr(axi_awaddr),
    .axi_wvalid(axi_wvalid),
    .axi_wready(axi_wready),
    .axi_wdata(axi_wdata),
    .axi_wlast(axi_wlast),
    .axi_bvalid(axi_bvalid),
    .axi_bready(axi_bready),
    .axi_bid(axi_bid),
    .issue(mrd.issue),
    .issue_trk(mrd.issue_trk),
    .cancel(mrd.cancel),
    .cancel_trk(mrd.cancel_trk),
    .done(mrd.done),
    .done_trk(mrd.done_trk),
    .fill_valid(fill.valid),
    .fill_line(fill.line),
    .order_push_full(u_wr.accept && u_wr.order_head == u_wr.order_tail
                     && u_wr.order_head_lap != u_wr.order_tail_lap),

    // Cover points
    .cancel_after_ar(mrd.cancel && u_rd.live[u_rd.cancel_trk]),
    .read_ids_exhausted(u_rd.stage_valid && !u_rd.id_available)
);
