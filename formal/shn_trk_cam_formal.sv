// Tracker hazard CAM proof harness

module shn_trk_cam_formal
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS    = 4,
    parameter  int unsigned VICTIMS     = 2,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS),
    localparam int unsigned ENTRIES     = TRACKERS + VICTIMS
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   search_bit,
    input logic                   alloc,
    input logic [TRK_INDEX_W-1:0] alloc_trk,
    input logic                   vic_alloc,
    input logic [      VIC_W-1:0] vic_alloc_index,
    input logic                   vic_alloc_bit,
    input logic                   vic_alloc_behind,
    input logic                   vic_done,
    input logic [      VIC_W-1:0] vic_done_index,
    input logic                   end_valid,
    input logic [TRK_INDEX_W-1:0] end_trk,
    input logic [   TRACKERS-1:0] passes,
    input logic                   handoff_ready,
    input logic                   act_valid,
    input act_t                   act,
    input logic [      SET_W-1:0] query_set
);

  logic [     LINE_W-1:0]             search_line;
  logic [     LINE_W-1:0]             vic_alloc_line;
  logic                               chained;
  logic [    VICTIMS-1:0]             vic_live;
  logic [   TRACKERS-1:0]             wake;
  logic                               handoff_valid;
  logic [TRK_INDEX_W-1:0]             handoff_source;
  logic [TRK_INDEX_W-1:0]             handoff_target;
  logic [   TRACKERS-1:0]             early_wake;
  logic [    SF_WAYS-1:0]             busy;
  logic [   TRACKERS-1:0][LINE_W-1:0] trk_line;
  logic                               started = 1'b0;
  logic [    ENTRIES-1:0]             valid;
  logic [    ENTRIES-1:0]             tail;
  logic [    ENTRIES-1:0]             has_pred;
  logic                               tail_on_victim_line;

  // Use two lines
  assign search_line    = LINE_W'(search_bit);
  assign vic_alloc_line = LINE_W'(vic_alloc_bit);

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Follow the tracker's rules for entering and ending entries
  assign valid    = u_cam.valid;
  assign tail     = u_cam.tail;
  assign has_pred = u_cam.u_shn_trk_cam_checker.has_pred;

  always_comb begin
    tail_on_victim_line = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (valid[entry] && tail[entry] && u_cam.line[entry] == vic_alloc_line) begin
        tail_on_victim_line = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (alloc) begin
        assume (!valid[alloc_trk]);
      end
      if (vic_alloc) begin
        assume (32'(vic_alloc_index) < VICTIMS && !valid[TRACKERS+32'(vic_alloc_index)]);
      end
      if (vic_alloc && !vic_alloc_behind) begin
        assume (!tail_on_victim_line && !(alloc && search_line == vic_alloc_line));
      end
      if (end_valid) begin
        assume (valid[end_trk] && !has_pred[end_trk]);
      end
      if (vic_done) begin
        assume (32'(vic_done_index) < VICTIMS && valid[TRACKERS+32'(vic_done_index)]
                && !has_pred[TRACKERS+32'(vic_done_index)]);
      end
    end
  end

  // Keep every stored line one of the two, and nothing parked
  // Both hold from reset here, because the set reservation is off, and they narrow the states
  // that the induction has to consider.
  always_comb begin
    if (rst_n) begin
      assert (!u_cam.parked_valid && u_cam.u_shn_trk_cam_checker.late_link == '0);
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        assert (u_cam.line[entry] <= LINE_W'(1));
      end
    end
  end

  shn_trk_cam #(
      .TRACKERS(TRACKERS),
      .VICTIMS (VICTIMS)
  ) u_cam (
      .clk             (clk),
      .rst_n           (rst_n),
      .search_line     (search_line),
      .chained         (chained),
      .alloc           (alloc),
      .alloc_trk       (alloc_trk),
      .vic_alloc       (vic_alloc),
      .vic_alloc_index (vic_alloc_index),
      .vic_alloc_line  (vic_alloc_line),
      .vic_alloc_behind(vic_alloc_behind),
      .vic_done        (vic_done),
      .vic_done_index  (vic_done_index),
      .vic_live        (vic_live),
      .end_valid       (end_valid),
      .end_trk         (end_trk),
      .wake            (wake),
      .passes          (passes),
      .handoff_valid   (handoff_valid),
      .handoff_ready   (handoff_ready),
      .handoff_source  (handoff_source),
      .handoff_target  (handoff_target),
      .early_wake      (early_wake),
      .resv_valid      (1'b0),
      .resv_line       ('0),
      .resv_release    (1'b0),
      .act_valid       (act_valid),
      .act             (act),
      .query_set       (query_set),
      .busy            (busy),
      .trk_line        (trk_line)
  );

endmodule
