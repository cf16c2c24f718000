// Filter entry and poisoned-way counts

module shn_sf_count
  import shn_pkg::*;
  import shn_sf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Row written by HP4 and the row it replaces
    input logic    write,
    input sf_row_t old_row,
    input sf_row_t new_row,

    output logic [NUM_PARTS-1:0][15:0] occupancy,
    output logic [         15:0]       poison_count
);

  localparam int unsigned WAY_COUNT_W = $clog2(SF_WAYS + 1);

  typedef struct packed {
    logic [SF_WAYS-1:0]             valid;
    logic [SF_WAYS-1:0][PART_W-1:0] part;
    logic [SF_WAYS-1:0]             poison;
  } way_summary_t;

  logic         delta_valid;
  way_summary_t old_summary;
  way_summary_t new_summary;

  // Summarize a row
  // A poisoned way counts as an entry of the partition it keeps. It counts as poisoned only once
  // it has been written back, so a lost tag seen again before the write is not counted twice.
  // A valid entry always has a non-zero state word, so a newly poisoned way whose state word was
  // empty did not count before its error. The age bits take no part.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic way_summary_t summary_of(input sf_row_t row);
    way_summary_t summary;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      summary.valid[way] = row.way[way].tag_word.valid
                        && !(row.way[way].poison_new && row.way[way].poison_empty);
      summary.part[way] = row.way[way].tag_word.part;
      summary.poison[way] = row.way[way].tag_word.valid && !row.way[way].state_lost
                         && !row.way[way].poison_new && row.way[way].state.mode == MODE_POISON;
    end
    return summary;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the rows of a write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delta_valid <= 1'b0;
    end else begin
      delta_valid <= write;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      old_summary <= summary_of(old_row);
      new_summary <= summary_of(new_row);
    end
  end

  // Apply the difference
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy    <= '0;
      poison_count <= '0;
    end else if (delta_valid) begin
      logic [WAY_COUNT_W-1:0] added;
      logic [WAY_COUNT_W-1:0] removed;
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        added   = '0;
        removed = '0;
        for (int unsigned way = 0; way < SF_WAYS; way++) begin
          added = added
              + WAY_COUNT_W'(new_summary.valid[way] && new_summary.part[way] == PART_W'(part));
          removed = removed
              + WAY_COUNT_W'(old_summary.valid[way] && old_summary.part[way] == PART_W'(part));
        end
        occupancy[part] <= occupancy[part] + 16'(added) - 16'(removed);
      end
      added   = '0;
      removed = '0;
      for (int unsigned way = 0; way < SF_WAYS; way++) begin
        added   = added + WAY_COUNT_W'(new_summary.poison[way]);
        removed = removed + WAY_COUNT_W'(old_summary.poison[way]);
      end
      poison_count <= poison_count + 16'(added) - 16'(removed);
    end
  end

endmodule
