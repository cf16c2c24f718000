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

    // Set reservation
    input logic              resv_valid,
    input logic [LINE_W-1:0] resv_line,
    input logic              resv_release,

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
  logic [   TRACKERS-1:0]                  handoff_first;
  logic                                    handoff;
  logic                                    link;
  logic                                    end_copy;
  logic                                    act_record;
  logic                                    end_record_valid;
  logic [      SET_W-1:0]                  end_record_set;
  logic [      WAY_W-1:0]                  end_record_way;
  logic                                    handoff_record_valid;
  logic [      SET_W-1:0]                  handoff_record_set;
  logic [      WAY_W-1:0]                  handoff_record_way;
  logic [    ENTRIES-1:0]                  alloc_hit;
  logic [    ENTRIES-1:0]                  vic_alloc_hit;
  logic [   TRACKERS-1:0]                  end_hit;
  logic [   TRACKERS-1:0]                  end_copy_hit;
  logic [   TRACKERS-1:0]                  handoff_target_hit;
  logic [   TRACKERS-1:0]                  vic_wake_hit;
  logic [   TRACKERS-1:0]                  act_hit;

  logic [    ENTRIES-1:0]                  ending;
  logic [    ENTRIES-1:0]                  hit;
  logic                                    end_wake;
  logic [TRK_INDEX_W-1:0]                  end_wake_trk;
  logic                                    vic_wake;
  logic [TRK_INDEX_W-1:0]                  vic_wake_trk;
  logic [    ENTRY_W-1:0]                  vic_done_entry;
  logic [    ENTRY_W-1:0]                  vic_alloc_entry;
  logic [    ENTRY_W-1:0]                  end_entry;
  logic [    ENTRY_W-1:0]                  alloc_entry;
  logic                                    line_hit;
  logic                                    park;
  logic                                    parked_valid;
  logic [TRK_INDEX_W-1:0]                  parked_trk;
  logic                                    parked_free;
  logic                                    parked_now;
  logic [TRK_INDEX_W-1:0]                  parked_now_trk;
  logic                                    hold_wake;
  logic                                    park_behind_vic;
  logic                                    release_wake;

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
  assign line_hit        = |hit;

  // Park the first request for a reserved line
  // It does not join the line's chain and waits for the line's eviction instead, so the chain
  // ends and the reserving lookup can take the way.
  assign park            = alloc && resv_valid && !parked_valid && (search_line == resv_line);
  assign chained         = line_hit || park;

  assign parked_now      = parked_valid || park;
  assign parked_now_trk  = parked_valid ? parked_trk : alloc_trk;
  assign hold_wake       = end_wake && parked_valid && resv_valid && (end_wake_trk == parked_trk);
  assign park_behind_vic = vic_alloc && parked_now && resv_valid && (vic_alloc_line == resv_line);
  assign release_wake    = resv_release && parked_valid && parked_free;

  // Find the successors to wake
  assign end_wake        = end_valid && succ_valid[end_entry];
  assign end_wake_trk    = succ[end_entry];
  assign vic_wake        = vic_done && succ_valid[vic_done_entry];
  assign vic_wake_trk    = succ[vic_done_entry];

  always_comb begin
    wake = '0;
    if (end_wake && !hold_wake) begin
      wake[end_wake_trk] = 1'b1;
    end
    if (release_wake) begin
      wake[parked_trk] = 1'b1;
    end
    if (vic_wake) begin
      wake[vic_wake_trk] = 1'b1;
    end
  end

  // Pick a predecessor whose final line can go to its successor
  // The link stays until the predecessor ends, and that end releases the successor's memory
  // write and its own end. A request parked for a set reservation is never woken early, so it
  // still waits for the reserved line's eviction.
  always_comb begin
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      handoff_candidate[trk] = passes[trk] && valid[trk] && succ_valid[trk] && !handed[trk] &&
          !(parked_valid && succ[trk] == parked_trk);
    end
  end

  // Take the lowest candidate
  /* verilator lint_off PINCONNECTEMPTY */
  shn_first_set #(
      .N(TRACKERS)
  ) u_handoff_first (
      .bits (handoff_candidate),
      .seen (),
      .first(handoff_first),
      .any  (handoff_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  shn_onehot_enc #(
      .N(TRACKERS)
  ) u_handoff_enc (
      .onehot(handoff_first),
      .index (handoff_source)
  );

  assign handoff_target = succ[handoff_source];
  assign handoff        = handoff_valid && handoff_ready;

  always_comb begin
    early_wake = '0;
    if (handoff) begin
      early_wake[handoff_target] = 1'b1;
    end
  end

  // Decode the writes of the cycle once
  // Each entry then loads a shared value under its own enable, where a write through a
  // variable index is built as a shift and mask across the whole array.
  assign link = alloc && line_hit;
  assign end_copy = end_wake && !hold_wake && !handed[end_trk];
  assign act_record = act_valid && (act.kind != ACT_REPLAY);
  assign end_record_valid = record_valid[end_trk];
  assign end_record_set = record_set[end_trk];
  assign end_record_way = record_way[end_trk];
  assign handoff_record_valid = record_valid[handoff_source];
  assign handoff_record_set = record_set[handoff_source];
  assign handoff_record_way = record_way[handoff_source];

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      alloc_hit[entry]     = alloc && (alloc_entry == ENTRY_W'(entry));
      vic_alloc_hit[entry] = vic_alloc && (vic_alloc_entry == ENTRY_W'(entry));
    end
    for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
      end_hit[trk]            = end_valid && (end_trk == TRK_INDEX_W'(trk));
      end_copy_hit[trk]       = end_copy && (end_wake_trk == TRK_INDEX_W'(trk));
      handoff_target_hit[trk] = handoff && (handoff_target == TRK_INDEX_W'(trk));
      vic_wake_hit[trk]       = vic_wake && (vic_wake_trk == TRK_INDEX_W'(trk));
      act_hit[trk]            = act_record && (act.trk[TRK_INDEX_W-1:0] == TRK_INDEX_W'(trk));
    end
  end

  // Update the links
  // The predecessor is the one entry that hit, so its match bit selects it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid      <= '0;
      tail       <= '0;
      succ_valid <= '0;
      succ       <= '0;
      line       <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (ending[entry]) begin
          valid[entry]      <= 1'b0;
          tail[entry]       <= 1'b0;
          succ_valid[entry] <= 1'b0;
        end

        // Link a new tracker behind the newest entry on its line
        if (alloc_hit[entry]) begin
          valid[entry]      <= 1'b1;
          tail[entry]       <= 1'b1;
          succ_valid[entry] <= 1'b0;
          line[entry]       <= search_line;
        end
        if (link && hit[entry]) begin
          tail[entry]       <= 1'b0;
          succ_valid[entry] <= 1'b1;
          succ[entry]       <= alloc_trk;
        end

        // Enter a victim; one created for a lookup's own line stays ahead of that lookup
        if (vic_alloc_hit[entry]) begin
          valid[entry]      <= 1'b1;
          tail[entry]       <= !vic_alloc_behind && !park_behind_vic;
          succ_valid[entry] <= park_behind_vic;
          succ[entry]       <= parked_now_trk;
          line[entry]       <= vic_alloc_line;
        end
      end
    end
  end

  // Update the way records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= '0;
      record_set   <= '0;
      record_way   <= '0;
      handed       <= '0;
    end else begin
      for (int unsigned trk = 0; trk < TRACKERS; trk++) begin
        if (end_hit[trk]) begin
          record_valid[trk] <= 1'b0;
        end

        // Hand the way record to the woken successor
        if (end_copy_hit[trk]) begin
          record_valid[trk] <= end_record_valid;
          record_set[trk]   <= end_record_set;
          record_way[trk]   <= end_record_way;
        end
        if (handoff && handoff_first[trk]) begin
          handed[trk]       <= 1'b1;
          record_valid[trk] <= 1'b0;
        end
        if (handoff_target_hit[trk]) begin
          record_valid[trk] <= handoff_record_valid;
          record_set[trk]   <= handoff_record_set;
          record_way[trk]   <= handoff_record_way;
        end
        if (vic_wake_hit[trk]) begin
          record_valid[trk] <= 1'b0;
        end

        // Record the way after HP4
        if (act_hit[trk]) begin
          record_valid[trk] <= act.record_valid;
          record_set[trk]   <= act.set;
          record_way[trk]   <= act.way;
        end

        if (alloc_hit[trk]) begin
          record_valid[trk] <= 1'b0;
          handed[trk]       <= 1'b0;
        end
      end
    end
  end

  // Track the parked request
  // Its predecessor's end leaves it waiting, and the reserved line's eviction takes it as
  // successor. A reservation that ends without that eviction wakes it once its predecessor
  // has ended.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked_valid <= 1'b0;
      parked_trk   <= '0;
      parked_free  <= 1'b0;
    end else begin
      if (park_behind_vic || resv_release) begin
        parked_valid <= 1'b0;
      end else if (park) begin
        parked_valid <= 1'b1;
        parked_trk   <= alloc_trk;
        parked_free  <= !line_hit;
      end else if (hold_wake) begin
        parked_free <= 1'b1;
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
  // Each way is one OR reduction over the trackers, so it maps as a balanced tree.
  always_comb begin
    logic [TRACKERS-1:0] holds;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      for (int unsigned index = 0; index < TRACKERS; index++) begin
        holds[index] = record_valid[index] && (record_set[index] == query_set)
                       && (record_way[index] == WAY_W'(way));
      end
      busy[way] = |holds;
    end
  end

  // Expose tracker lines
  always_comb begin
    for (int unsigned index = 0; index < TRACKERS; index++) begin
      trk_line[index] = line[index];
    end
  end

endmodule
