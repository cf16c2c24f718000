// Hazard CAM, line chains and way records

module shn_trk_cam
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    parameter int unsigned VICTIMS = NUM_VIC,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS),
    localparam int unsigned ENTRIES = TRACKERS + VICTIMS,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Search at HP1
    input  logic [LINE_W-1:0] search_line,
    output logic              chained,

    // Tracker admission
    input logic                   alloc,
    input logic [TRK_INDEX_W-1:0] alloc_trk,

    // Victim entries
    input  logic               vic_alloc,
    input  logic [  VIC_W-1:0] vic_alloc_index,
    input  logic [ LINE_W-1:0] vic_alloc_line,
    input  logic               vic_alloc_behind,
    input  logic               vic_done,
    input  logic [  VIC_W-1:0] vic_done_index,
    output logic [VICTIMS-1:0] vic_live,

    // Tracker end
    input  logic                   end_valid,
    input  logic [TRK_INDEX_W-1:0] end_trk,
    output logic [   TRACKERS-1:0] wake,

    // Early wake of a successor with the predecessor's final line
    input  logic [   TRACKERS-1:0] passes,
    output logic                   handoff_valid,
    input  logic                   handoff_ready,
    output logic [TRK_INDEX_W-1:0] handoff_source,
    output logic [TRK_INDEX_W-1:0] handoff_target,
    output logic [   TRACKERS-1:0] early_wake,

    // Way records
    input  logic               act_valid,
    // Only the tracker ID, kind and way record of an action are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  act_t               act,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  SET_W-1:0] query_set,
    output logic [SF_WAYS-1:0] busy,

    // Tracker lines
    output logic [TRACKERS-1:0][LINE_W-1:0] trk_line
);

  logic [    ENTRIES-1:0]                  valid;
  logic [    ENTRIES-1:0]                  tail;
  logic [    ENTRIES-1:0][     LINE_W-1:0] line;
  logic [    ENTRIES-1:0]                  succ_valid;
  logic [    ENTRIES-1:0][TRK_INDEX_W-1:0] succ;
  logic [   TRACKERS-1:0]                  record_valid;
  logic [   TRACKERS-1:0][      SET_W-1:0] record_set;
  logic [   TRACKERS-1:0][      WAY_W-1:0] record_way;
  logic [   TRACKERS-1:0]                  handed;
  logic [   TRACKERS-1:0]                  handoff_candidate;
  logic                                    handoff;

  logic [    ENTRIES-1:0]                  ending;
  logic [    ENTRIES-1:0]                  hit;
  logic [    ENTRY_W-1:0]                  pred;
  logic                                    end_wake;
  logic [TRK_INDEX_W-1:0]                  end_wake_trk;
  logic                                    vic_wake;
  logic [TRK_INDEX_W-1:0]                  vic_wake_trk;
  logic [    ENTRY_W-1:0]                  vic_done_entry;
  logic [    ENTRY_W-1:0]                  vic_alloc_entry;
  logic [    ENTRY_W-1:0]                  end_entry;
  logic [    ENTRY_W-1:0]                  alloc_entry;

  assign vic_done_entry  = ENTRY_W'(TRACKERS) + ENTRY_W'(vic_done_index);
  assign vic_alloc_entry = ENTRY_W'(TRACKERS) + ENTRY_W'(vic_alloc_index);
  assign end_entry       = ENTRY_W'(end_trk);
  assign alloc_entry     = ENTRY_W'(alloc_trk);

  // Mark entries that end this cycle
  always_comb begin
    ending = '0;
    if (end_valid) begin
      ending[end_entry] = 1'b1;
    end
    if (vic_done) begin
      ending[vic_done_entry] = 1'b1;
    end
  end

  // Match the newest entry on the line
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      hit[entry] = valid[entry] && tail[entry] && !ending[entry] && (line[entry] == search_line);
    end
  end
  assign chained = |hit;

  // Encode the predecessor
  always_comb begin
    pred = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (hit[entry]) begin
        pred = pred | ENTRY_W'(entry);
      end
    end
  end

  // Find the successors to wake
  assign end_wake     = end_valid && succ_valid[end_entry];
  assign end_wake_trk = succ[end_entry];
  assign vic_wake     = vic_done && succ_valid[vic_done_entry];
  assign vic_wake_trk = succ[vic_done_entry];

  always_comb begin
    wake = '0;
    if (end_wake) begin
      wake[end_wake_trk] = 1'b1;
    end
    if (vic_wake) begin
      wake[vic_wake_trk] = 1'b1;
    end
  end

  // Pick a predecessor whose final line can go to its successor
  // The link stays until the predecessor ends, and that end releases the successor's memory
  // write and its own end.
  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      handoff_candidate[trk] = passes[trk] && valid[trk] && succ_valid[trk] && !handed[trk];
    end
  end

  always_comb begin
    handoff_valid  = 1'b0;
    handoff_source = '0;
    for (int trk = TRACKERS - 1; trk >= 0; trk--) begin
      if (handoff_candidate[trk]) begin
        handoff_valid  = 1'b1;
        handoff_source = TRK_INDEX_W'(trk);
      end
    end
  end
  assign handoff_target = succ[handoff_source];
  assign handoff        = handoff_valid && handoff_ready;

  always_comb begin
    early_wake = '0;
    if (handoff) begin
      early_wake[handoff_target] = 1'b1;
    end
  end

  // Update entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid        <= '0;
      tail         <= '0;
      succ_valid   <= '0;
      succ         <= '0;
      line         <= '0;
      record_valid <= '0;
      record_set   <= '0;
      record_way   <= '0;
      handed       <= '0;
    end else begin
      // Release ended entries
      if (end_valid) begin
        valid[end_entry]      <= 1'b0;
        tail[end_entry]       <= 1'b0;
        succ_valid[end_entry] <= 1'b0;
        record_valid[end_trk] <= 1'b0;
      end
      if (vic_done) begin
        valid[vic_done_entry]      <= 1'b0;
        tail[vic_done_entry]       <= 1'b0;
        succ_valid[vic_done_entry] <= 1'b0;
      end

      // Hand the way record to the woken successor
      if (end_wake && !handed[end_trk]) begin
        record_valid[end_wake_trk] <= record_valid[end_trk];
        record_set[end_wake_trk]   <= record_set[end_trk];
        record_way[end_wake_trk]   <= record_way[end_trk];
      end
      if (handoff) begin
        handed[handoff_source]       <= 1'b1;
        record_valid[handoff_source] <= 1'b0;
        record_valid[handoff_target] <= record_valid[handoff_source];
        record_set[handoff_target]   <= record_set[handoff_source];
        record_way[handoff_target]   <= record_way[handoff_source];
      end
      if (vic_wake) begin
        record_valid[vic_wake_trk] <= 1'b0;
      end

      // Record the way after HP4
      if (act_valid && (act.kind != ACT_REPLAY)) begin
        record_valid[act.trk[TRK_INDEX_W-1:0]] <= act.record_valid;
        record_set[act.trk[TRK_INDEX_W-1:0]]   <= act.set;
        record_way[act.trk[TRK_INDEX_W-1:0]]   <= act.way;
      end

      // Link a new tracker behind the newest entry on its line
      if (alloc) begin
        valid[alloc_entry]      <= 1'b1;
        tail[alloc_entry]       <= 1'b1;
        succ_valid[alloc_entry] <= 1'b0;
        line[alloc_entry]       <= search_line;
        record_valid[alloc_trk] <= 1'b0;
        handed[alloc_trk]       <= 1'b0;
        if (chained) begin
          tail[pred]       <= 1'b0;
          succ_valid[pred] <= 1'b1;
          succ[pred]       <= alloc_trk;
        end
      end

      // Enter a victim; one created for a lookup's own line stays ahead of that lookup
      if (vic_alloc) begin
        valid[vic_alloc_entry]      <= 1'b1;
        tail[vic_alloc_entry]       <= !vic_alloc_behind;
        succ_valid[vic_alloc_entry] <= 1'b0;
        line[vic_alloc_entry]       <= vic_alloc_line;
      end
    end
  end

  // Report live victim entries
  always_comb begin
    for (int unsigned index = 0; index < VICTIMS; index++) begin
      vic_live[index] = valid[TRACKERS+index];
    end
  end

  // Compare the queried set against every record
  always_comb begin
    busy = '0;
    for (int unsigned index = 0; index < TRACKERS; index++) begin
      if (record_valid[index] && (record_set[index] == query_set)) begin
        busy[record_way[index]] = 1'b1;
      end
    end
  end

  // Expose tracker lines
  always_comb begin
    for (int unsigned index = 0; index < TRACKERS; index++) begin
      trk_line[index] = line[index];
    end
  end

endmodule
