// I/O stream order checker

module shn_io_checker
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    parameter int unsigned STREAMS = NUM_STREAMS,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    admit,
    input logic [TRK_INDEX_W-1:0]                  admit_trk,
    input logic                                    releasing,
    input logic [TRK_INDEX_W-1:0]                  release_trk,
    input logic [   TRACKERS-1:0]                  live,
    input logic [   TRACKERS-1:0]                  pred_valid,
    input logic [   TRACKERS-1:0]                  succ_valid,
    input logic [   TRACKERS-1:0][TRK_INDEX_W-1:0] succ,
    input logic [    STREAMS-1:0]                  tail_valid,
    input logic [    STREAMS-1:0][TRK_INDEX_W-1:0] tail,

    // Cover points
    input logic admit_links
);

  // Admit only into a tracker that holds no write
  property admit_free_p;
    @(posedge clk) disable iff (!rst_n) admit |-> !live[admit_trk];
  endproperty

  a_admit_free :
  assert property (admit_free_p)
  else $error("shn_io write admitted into a tracker that still holds a write");

  // End a write only after its stream predecessor
  property release_ordered_p;
    @(posedge clk) disable iff (!rst_n) releasing |-> !pred_valid[release_trk];
  endproperty

  a_release_ordered :
  assert property (release_ordered_p)
  else $error("shn_io write ended before its stream predecessor");

  // Keep every stream tail on a live write
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    property tail_live_p;
      @(posedge clk) disable iff (!rst_n) tail_valid[stream] |-> live[tail[stream]];
    endproperty

    a_tail_live :
    assert property (tail_live_p)
    else $error("shn_io stream %0d tail is not a live write", stream);
  end

  // Keep links between live writes, the later one waiting
  for (genvar trk = 0; trk < TRACKERS; trk++) begin : g_trk
    property link_live_p;
      @(posedge clk) disable iff (!rst_n)
      succ_valid[trk] |-> live[trk] && live[succ[trk]] && pred_valid[succ[trk]];
    endproperty

    a_link_live :
    assert property (link_live_p)
    else $error("shn_io stream link from tracker %0d is broken", trk);

    property pred_live_p;
      @(posedge clk) disable iff (!rst_n) pred_valid[trk] |-> live[trk];
    endproperty

    a_pred_live :
    assert property (pred_live_p)
    else $error("shn_io tracker %0d waits on a stream but holds no write", trk);
  end

  // Admit a write behind a live write of its stream
  cov_io_stream_chained :
  cover property (@(posedge clk) disable iff (!rst_n) admit_links);

endmodule

bind shn_io shn_io_checker #(
    .TRACKERS(TRACKERS),
    .STREAMS (STREAMS)
) u_shn_io_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .admit      (io.admit),
    .admit_trk  (admit_trk),
    .releasing  (releasing),
    .release_trk(release_trk),
    .live       (live),
    .pred_valid (pred_valid),
    .succ_valid (succ_valid),
    .succ       (succ),
    .tail_valid (tail_valid),
    .tail       (tail),

    // Cover points
    .admit_links(admit_links)
);
