// Snoop filter internal types

package shn_sf_pkg;
  import shn_pkg::*;

  // Widest tag, reached at the smallest filter of 16 sets
  localparam int unsigned SF_MIN_SET_W = 4;
  localparam int unsigned SF_TAG_MAX_W = LINE_W - SF_MIN_SET_W;

  // Tag word in data form
  // The tag field is sized for the smallest filter; unused upper bits stay zero.
  typedef struct packed {
    logic                    valid;
    logic [PART_W-1:0]       part;
    logic [SF_TAG_MAX_W-1:0] tag;
  } sf_tag_word_t;

  // Way in data form with the lost-word flags
  // A lost state word keeps its state field when the row's state XOR word rebuilt it.
  // A poisoned way found by this read and not yet written back carries poison_new, and
  // poison_empty when its readable state word shows that the way was invalid.
  typedef struct packed {
    logic         poison_empty;
    logic         poison_new;
    logic         state_lost;
    logic         state_rebuilt;
    logic         tag_lost;
    sf_state_t    state;
    sf_tag_word_t tag_word;
  } sf_way_t;

  // Set row in data form
  typedef struct packed {
    sf_way_t [SF_WAYS-1:0] way;
    logic [PLRU_W-1:0]     plru;
  } sf_row_t;

  // Maintenance operations of the walker
  typedef enum logic [1:0] {
    MAINT_NONE  = 2'd0,
    MAINT_FLUSH = 2'd1,
    MAINT_SCRUB = 2'd2,
    MAINT_CLEAR = 2'd3
  } maint_kind_e;

  // Lookup carried down the pipeline
  // A lookup marked behind an error or sweep victim of its line also sets ahead_sweep.
  typedef struct packed {
    maint_kind_e             maint;
    look_t                   look;
    logic [SET_W-1:0]        set;
    logic [SF_TAG_MAX_W-1:0] tag;
    logic                    ahead;
    logic                    ahead_sweep;
    logic [VIC_W-1:0]        ahead_vic;
  } sf_lookup_t;

  // Error event bits
  localparam int unsigned SF_EVENT_CORRECTED = 0;
  localparam int unsigned SF_EVENT_STATE_LOST = 1;
  localparam int unsigned SF_EVENT_TAG_REBUILT = 2;
  localparam int unsigned SF_EVENT_TAG_POISONED = 3;
  localparam int unsigned SF_EVENT_POOL_ERROR = 4;
  localparam int unsigned SF_EVENT_ERROR_VICTIM = 5;
  localparam int unsigned SF_EVENT_W = 6;

  // Pool error event bits
  localparam int unsigned FMP_EVENT_CORRECTED = 0;
  localparam int unsigned FMP_EVENT_DOUBLE = 1;
  localparam int unsigned FMP_EVENT_W = 2;

  // SECDED codeword width for a data width
  function automatic int unsigned secded_code_w(input int unsigned data_w);
    int unsigned check;
    check = 1;
    while ((2 ** check) < (data_w + check + 1)) begin
      check++;
    end
    return data_w + check + 1;
  endfunction

  // Lowest way of a way vector, way 0 when none is set
  function automatic logic [WAY_W-1:0] lowest_way(input logic [SF_WAYS-1:0] ways);
    logic [WAY_W-1:0] lowest;
    lowest = '0;
    for (int way = SF_WAYS - 1; way >= 0; way--) begin
      if (ways[way]) begin
        lowest = WAY_W'(way);
      end
    end
    return lowest;
  endfunction

  // Rebuild a line address from its tag and set
  function automatic logic [LINE_W-1:0] line_of(
      input logic [SF_TAG_MAX_W-1:0] tag, input logic [SET_W-1:0] set, input int unsigned set_w);
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] low_mask;
    low_mask = (LINE_W'(1) << set_w) - 1'b1;
    line = (LINE_W'(tag) << set_w) | ((LINE_W'(set) ^ LINE_W'(tag)) & low_mask);
    return line;
  endfunction

endpackage
