// I/O write stream order

module shn_io
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    parameter int unsigned STREAMS = NUM_STREAMS,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS),
    localparam int unsigned STREAM_INDEX_W = $clog2(STREAMS),
    localparam int unsigned EVENTS = 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
           shn_io_if.io                   io,
           shn_datin_if.sink              datin,
    output logic             [EVENTS-1:0] err_events
);

  // Event bits
  localparam int unsigned EVENT_FULL_WRITE_BYTES = 0;

  // Stream tails
  logic [       STREAMS-1:0]                     tail_valid;
  logic [       STREAMS-1:0][   TRK_INDEX_W-1:0] tail;

  // Write links
  logic [      TRACKERS-1:0]                     live;
  logic [      TRACKERS-1:0]                     full;
  logic [      TRACKERS-1:0]                     pred_valid;
  logic [      TRACKERS-1:0]                     succ_valid;
  logic [      TRACKERS-1:0][   TRK_INDEX_W-1:0] succ;
  logic [      TRACKERS-1:0][STREAM_INDEX_W-1:0] stream_of;

  logic [   TRK_INDEX_W-1:0]                     admit_trk;
  logic [STREAM_INDEX_W-1:0]                     admit_stream;
  logic [   TRK_INDEX_W-1:0]                     release_trk;
  logic [STREAM_INDEX_W-1:0]                     release_stream;
  logic                                          releasing;
  logic                                          release_is_tail;
  logic                                          admit_links;
  logic [   TRK_INDEX_W-1:0]                     beat_trk;
  logic                                          full_bytes_wrong;
  logic                                          full_bytes_error;

  assign admit_trk = io.admit_trk[TRK_INDEX_W-1:0];
  assign admit_stream = io.admit_stream[STREAM_INDEX_W-1:0];
  assign release_trk = io.release_trk[TRK_INDEX_W-1:0];
  assign release_stream = stream_of[release_trk];
  assign releasing = io.release_valid && live[release_trk];
  assign release_is_tail = releasing && tail_valid[release_stream] && (tail[release_stream] == release_trk);

  // Link behind the stream's newest write unless that write ends now
  assign admit_links     = io.admit && tail_valid[admit_stream]
                           && !(release_is_tail && (release_stream == admit_stream));

  // Update the links
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid <= '0;
      live       <= '0;
      pred_valid <= '0;
      succ_valid <= '0;
    end else begin
      // Release an ended write and free its successor
      if (releasing) begin
        live[release_trk]       <= 1'b0;
        succ_valid[release_trk] <= 1'b0;
        if (succ_valid[release_trk]) begin
          pred_valid[succ[release_trk]] <= 1'b0;
        end
        if (release_is_tail) begin
          tail_valid[release_stream] <= 1'b0;
        end
      end

      // Record a new write as its stream's newest
      if (io.admit) begin
        live[admit_trk]          <= 1'b1;
        pred_valid[admit_trk]    <= admit_links;
        succ_valid[admit_trk]    <= 1'b0;
        tail_valid[admit_stream] <= 1'b1;
        if (admit_links) begin
          succ_valid[tail[admit_stream]] <= 1'b1;
        end
      end
    end
  end

  // Store the link fields
  // Each is read only behind its valid flag, so none is reset.
  always_ff @(posedge clk) begin
    if (io.admit) begin
      full[admit_trk]      <= io.admit_full;
      stream_of[admit_trk] <= admit_stream;
      tail[admit_stream]   <= admit_trk;
      if (admit_links) begin
        succ[tail[admit_stream]] <= admit_trk;
      end
    end
  end

  // Report writes whose stream predecessor has ended
  always_comb begin
    io.ordered = '1;
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      io.ordered[trk] = !pred_valid[trk];
    end
  end

  // Check that a full write sets every byte enable
  // The data buffer's ready arrives late, so it is taken last.
  assign beat_trk = datin.flit.htid[TRK_INDEX_W-1:0];
  assign full_bytes_wrong = datin.valid && !datin.stray && (datin.flit.kind == DATI_WRITE)
                            && (datin.flit.htid < HTID_W'(TRACKERS)) && live[beat_trk]
                            && full[beat_trk] && (datin.flit.be != '1);
  assign full_bytes_error = full_bytes_wrong && datin.ready_dbuf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_events <= '0;
    end else begin
      err_events[EVENT_FULL_WRITE_BYTES] <= full_bytes_error;
    end
  end

endmodule
