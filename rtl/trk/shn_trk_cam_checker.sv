// Hazard CAM chain checker

module shn_trk_cam_checker
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS    = NUM_TRK,
    parameter  int unsigned VICTIMS     = NUM_VIC,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS),
    localparam int unsigned ENTRIES     = TRACKERS + VICTIMS,
    localparam int unsigned ENTRY_W     = $clog2(ENTRIES)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [    ENTRIES-1:0]                  valid,
    input logic [    ENTRIES-1:0]                  tail,
    input logic [    ENTRIES-1:0][     LINE_W-1:0] line,
    input logic [    ENTRIES-1:0]                  succ_valid,
    input logic [    ENTRIES-1:0][TRK_INDEX_W-1:0] succ,
    input logic [    ENTRIES-1:0]                  hit,
    input logic [    ENTRIES-1:0]                  ending,
    input logic                                    end_valid,
    input logic [    ENTRY_W-1:0]                  end_entry,
    input logic                                    vic_done,
    input logic [    ENTRY_W-1:0]                  vic_done_entry,
    input logic                                    parked_valid,
    input logic                                    park_behind_vic,
    input logic [TRK_INDEX_W-1:0]                  parked_trk,
    input logic                                    alloc,
    input logic [    ENTRY_W-1:0]                  alloc_entry,
    input logic                                    vic_alloc,
    input logic [    ENTRY_W-1:0]                  vic_alloc_entry,
    input logic [   TRACKERS-1:0]                  wake,

    // Cover points
    input logic release_wake,
    input logic hold_wake
);

  // Compare every pair each cycle at small sizes, one row per cycle at full size
  // A full pairwise check of 144 entries would slow the top-level testbench, so a second
  // tail or an order fault that lasts fewer than ENTRIES cycles may pass unseen there.
  localparam bit ScanRows = ENTRIES > 16;

  logic [ENTRIES-1:0][  ENTRY_W:0] rank;
  logic [ENTRIES-1:0]              exempt;
  logic [ENTRIES-1:0]              late_link;
  logic [ENTRIES-1:0][ENTRY_W-1:0] next;
  logic [  ENTRY_W:0]              survivors;
  logic [  ENTRY_W:0]              live_count;
  logic [ENTRIES-1:0]              rank_taken;
  logic                            ranks_ok;
  logic [ENTRIES-1:0]              has_pred;
  logic [ENTRIES-1:0]              head;
  logic                            pred_twice;
  logic                            links_ok;
  logic                            rows_ok;
  logic                            wake_ok;
  logic [ENTRY_W-1:0]              scan;
  logic                            parked_last;

  // Count the entries that stay
  always_comb begin
    survivors  = '0;
    live_count = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      survivors  = survivors + (ENTRY_W + 1)'(valid[entry] && !ending[entry]);
      live_count = live_count + (ENTRY_W + 1)'(valid[entry]);
    end
  end

  // Rank the entries by arrival, oldest zero
  // An ending entry moves every later one down. A tracker entered in the same cycle as a victim
  // ranks after it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        rank[entry] <= rank[entry]
            - (ENTRY_W + 1)'(end_valid && rank[end_entry] < rank[entry])
            - (ENTRY_W + 1)'(vic_done && rank[vic_done_entry] < rank[entry]);
      end
      if (vic_alloc) begin
        rank[vic_alloc_entry] <= survivors;
      end
      if (alloc) begin
        rank[alloc_entry] <= survivors + (ENTRY_W + 1)'(vic_alloc);
      end
    end
  end

  // Exempt the request parked for a set reservation
  // The reserved line's victim, which is newer, takes the parked request as its successor, so
  // that link runs against arrival order until the victim ends.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_link <= '0;
    end else begin
      if (vic_done) begin
        late_link[vic_done_entry] <= 1'b0;
      end
      if (vic_alloc) begin
        late_link[vic_alloc_entry] <= park_behind_vic;
      end
    end
  end

  always_comb begin
    exempt = '0;
    if (parked_valid) begin
      exempt[ENTRY_W'(parked_trk)] = 1'b1;
    end
  end

  // Check that the live ranks are exactly 0 to live_count - 1
  always_comb begin
    rank_taken = '0;
    ranks_ok   = 1'b1;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (valid[entry]) begin
        if (rank[entry] >= live_count || rank_taken[ENTRY_W'(rank[entry])]) begin
          ranks_ok = 1'b0;
        end
        rank_taken[ENTRY_W'(rank[entry])] = 1'b1;
      end
    end
  end

  // Step the row scan
  always_ff @(posedge clk) begin
    if (!rst_n || scan == ENTRY_W'(ENTRIES - 1)) begin
      scan <= '0;
    end else begin
      scan <= scan + 1'b1;
    end
  end

  // Widen the successor indices
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      next[entry] = ENTRY_W'(succ[entry]);
    end
  end

  // Find predecessors and check every link
  always_comb begin
    has_pred   = '0;
    pred_twice = 1'b0;
    links_ok   = 1'b1;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (tail[entry] && !valid[entry]) begin
        links_ok = 1'b0;
      end
      if (entry < TRACKERS && valid[entry] && tail[entry] == succ_valid[entry]) begin
        links_ok = 1'b0;
      end
      if (valid[entry] && succ_valid[entry]) begin
        pred_twice = pred_twice || (has_pred[next[entry]] && !exempt[next[entry]]);
        has_pred[next[entry]] = 1'b1;
        if (tail[entry] || !valid[next[entry]] || 32'(next[entry]) == entry
            || line[next[entry]] != line[entry]) begin
          links_ok = 1'b0;
        end
        if (!exempt[next[entry]] && !late_link[entry] && rank[entry] >= rank[next[entry]]) begin
          links_ok = 1'b0;
        end
      end
      if (!valid[entry] && succ_valid[entry]) begin
        links_ok = 1'b0;
      end
    end
  end

  // Mark the oldest entry of each chain
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      head[entry] = valid[entry] && !has_pred[entry]
          && (entry < TRACKERS || tail[entry] || succ_valid[entry]);
    end
  end

  // Check the order of each row against every other entry
  always_comb begin
    logic same_line;
    logic row_first;
    logic next_first;
    same_line  = 1'b0;
    row_first  = 1'b0;
    next_first = 1'b0;
    rows_ok    = 1'b1;
    for (int unsigned row = 0; row < ENTRIES; row++) begin
      if (valid[row] && !late_link[row] && !(succ_valid[row] && exempt[next[row]])
          && (!ScanRows || ENTRY_W'(row) == scan)) begin
        for (int unsigned other = 0; other < ENTRIES; other++) begin
          same_line  = line[other] == line[row];
          row_first  = rank[row] < rank[other];
          next_first = rank[next[row]] < rank[other];
          if (other != row && valid[other] && same_line) begin
            // Keep one tail and one head per line
            if ((tail[row] && tail[other]) || (head[row] && head[other])) begin
              rows_ok = 1'b0;
            end

            // Keep the chain head older than every tracker on its line
            if (other < TRACKERS && head[row] && !row_first) begin
              rows_ok = 1'b0;
            end

            // Link each entry to the next tracker to arrive on its line
            if (other < TRACKERS && succ_valid[row] && 32'(next[row]) != other && row_first
                && !next_first) begin
              rows_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // Wake only the oldest waiting tracker of a line
  always_comb begin
    wake_ok = 1'b1;
    for (int unsigned woken = 0; woken < TRACKERS; woken++) begin
      if (wake[woken]) begin
        if (!valid[woken]) begin
          wake_ok = 1'b0;
        end
        for (int unsigned other = 0; other < TRACKERS; other++) begin
          if (other != woken && valid[other] && !ending[other]
              && line[other] == line[woken] && rank[woken] >= rank[other]) begin
            wake_ok = 1'b0;
          end
        end
      end
    end
  end

  // Match at most one entry per search
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) (hit & (hit - 1'b1)) == '0)
  else $error("shn_trk_cam search matched two tails");

  // Rank live entries without gaps or repeats
  a_ranks :
  assert property (@(posedge clk) disable iff (!rst_n) ranks_ok)
  else $error("shn_trk_cam checker arrival ranks inconsistent");

  // Link successors forward on their own line, one predecessor each
  a_links :
  assert property (@(posedge clk) disable iff (!rst_n) links_ok && !pred_twice)
  else $error("shn_trk_cam chain link broken or shared");

  // Keep chains in arrival order with one tail and one head per line
  a_chain_order :
  assert property (@(posedge clk) disable iff (!rst_n) rows_ok)
  else $error("shn_trk_cam chain out of arrival order");

  // Wake successors in arrival order
  a_wake_order :
  assert property (@(posedge clk) disable iff (!rst_n) wake_ok)
  else $error("shn_trk_cam woke a tracker ahead of an older one on its line");

  // Chain a request behind a victim of its line, and behind a request
  cov_cam_chain_behind_victim :
  cover property (@(posedge clk) disable iff (!rst_n) alloc && (hit[ENTRIES-1:TRACKERS] != '0));
  cov_cam_chain_behind_request :
  cover property (@(posedge clk) disable iff (!rst_n) alloc && (hit[TRACKERS-1:0] != '0));

  // Delay the parked flag
  // Written without $rose, which the proof's front end does not read.
  always_ff @(posedge clk) begin
    parked_last <= parked_valid;
  end

  // Park a request for a reserved line, hold it past its chain and release it
  cov_cam_park :
  cover property (@(posedge clk) disable iff (!rst_n) parked_valid && !parked_last);
  cov_cam_park_hold :
  cover property (@(posedge clk) disable iff (!rst_n) hold_wake);
  cov_cam_park_release :
  cover property (@(posedge clk) disable iff (!rst_n) release_wake);
  cov_cam_park_behind_victim :
  cover property (@(posedge clk) disable iff (!rst_n) park_behind_vic);

endmodule

bind shn_trk_cam shn_trk_cam_checker #(
    .TRACKERS(TRACKERS),
    .VICTIMS (VICTIMS)
) u_shn_trk_cam_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid          (valid),
    .tail           (tail),
    .line           (line),
    .succ_valid     (succ_valid),
    .succ           (succ),
    .hit            (hit),
    .ending         (ending),
    .end_valid      (end_valid),
    .end_entry      (end_entry),
    .vic_done       (vic_done),
    .vic_done_entry (vic_done_entry),
    .parked_valid   (parked_valid),
    .park_behind_vic(park_behind_vic),
    .parked_trk     (parked_trk),
    .alloc          (alloc),
    .alloc_entry    (alloc_entry),
    .vic_alloc      (vic_alloc),
    .vic_alloc_entry(vic_alloc_entry),
    .wake           (wake),

    // Cover points
    .release_wake(release_wake),
    .hold_wake(hold_wake)
);
