// Filter bank with its write queue

module shn_sf_bank
  import shn_pkg::*;
  import shn_sf_pkg::*;
#(
    parameter int unsigned SETS = SF_SETS,
    localparam int unsigned ROWS = SETS / SF_BANKS,
    localparam int unsigned ROW_INDEX_W = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned TAG_DATA_W = 1 + PART_W + LINE_W - SET_BITS,
    localparam int unsigned TAG_CODE_W = secded_code_w(TAG_DATA_W),
    localparam int unsigned WAY_CODE_W = TAG_CODE_W + SF_STATE_CODE_W,
    localparam int unsigned ROW_CODE_W = SF_WAYS * WAY_CODE_W + PLRU_W + TAG_CODE_W + SF_STATE_CODE_W
) (
    input logic clk,
    input logic rst_n,

    // Lookup read
    input  logic                   read,
    input  logic [ROW_INDEX_W-1:0] read_index,
    output logic [ ROW_CODE_W-1:0] read_code,

    // Init walker
    input logic                   init_write,
    input logic [ROW_INDEX_W-1:0] init_index,

    // Row update from HP4
    input logic                      push,
    input logic                      push_expected,
    input logic    [ROW_INDEX_W-1:0] push_index,
    input sf_row_t                   push_row,

    // Newest queued copy of a row
    input  logic    [ROW_INDEX_W-1:0] search_index,
    output logic                      search_hit,
    output sf_row_t                   search_row,

    // Queue state
    output logic full,
    output logic full_next,
    output logic overflow
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned TAG_LINE_W = LINE_W - SET_BITS;

  // Queued way, without the read-only poison flags and with the tag at this filter's width
  typedef struct packed {
    logic                  tag_lost;
    logic                  state_lost;
    logic                  state_rebuilt;
    sf_state_t             state;
    logic                  valid;
    logic [PART_W-1:0]     part;
    logic [TAG_LINE_W-1:0] tag;
  } queued_way_t;

  typedef struct packed {
    queued_way_t [SF_WAYS-1:0] way;
    logic [PLRU_W-1:0]         plru;
  } queued_row_t;

  // Pack a row for the queue
  // Rows from HP4 never carry the poison flags, and tag bits above this filter's width are zero.
  function automatic queued_row_t pack_row(input sf_row_t row);
    queued_row_t queued;
    queued.plru = row.plru;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      queued.way[way].tag_lost      = row.way[way].tag_lost;
      queued.way[way].state_lost    = row.way[way].state_lost;
      queued.way[way].state_rebuilt = row.way[way].state_rebuilt;
      queued.way[way].state         = row.way[way].state;
      queued.way[way].valid         = row.way[way].tag_word.valid;
      queued.way[way].part          = row.way[way].tag_word.part;
      queued.way[way].tag           = row.way[way].tag_word.tag[TAG_LINE_W-1:0];
    end
    return queued;
  endfunction

  // Unpack a queued row
  function automatic sf_row_t unpack_row(input queued_row_t queued);
    sf_row_t row;
    row      = '0;
    row.plru = queued.plru;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      row.way[way].tag_lost       = queued.way[way].tag_lost;
      row.way[way].state_lost     = queued.way[way].state_lost;
      row.way[way].state_rebuilt  = queued.way[way].state_rebuilt;
      row.way[way].state          = queued.way[way].state;
      row.way[way].tag_word.valid = queued.way[way].valid;
      row.way[way].tag_word.part  = queued.way[way].part;
      row.way[way].tag_word.tag   = SF_TAG_MAX_W'(queued.way[way].tag);
    end
    return row;
  endfunction

  logic        [      DEPTH-1:0]                  entry_valid;
  logic        [      DEPTH-1:0][ROW_INDEX_W-1:0] entry_index;
  queued_row_t                                    entry_row   [DEPTH];
  queued_row_t                                    push_queued;
  logic                                           drain;
  logic                                           write;
  logic        [ROW_INDEX_W-1:0]                  ram_index;
  sf_row_t                                        write_row;
  logic        [ ROW_CODE_W-1:0]                  write_code;

  // Drain the oldest entry when the bank is not read
  assign drain = entry_valid[0] && !read && !init_write;
  assign write = drain || init_write;

  assign full = entry_valid[DEPTH-1];

  // Predict a full queue in the next cycle
  // A push that may still be cancelled counts as made.
  assign full_next = drain ? push_expected && entry_valid[1]
                           : entry_valid[1] || (push_expected && entry_valid[0]);
  assign overflow = push && full && !drain;

  // Shift the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      if (drain) begin
        entry_valid[0] <= entry_valid[1] || (push && entry_valid[0]);
        entry_valid[1] <= push && entry_valid[1];
      end else if (push) begin
        entry_valid[0] <= 1'b1;
        entry_valid[1] <= entry_valid[0];
      end
    end
  end

  assign push_queued = pack_row(push_row);

  always_ff @(posedge clk) begin
    if (drain) begin
      entry_index[0] <= entry_valid[1] ? entry_index[1] : push_index;
      entry_row[0]   <= entry_valid[1] ? entry_row[1] : push_queued;
      entry_index[1] <= push_index;
      entry_row[1]   <= push_queued;
    end else if (push) begin
      if (entry_valid[0]) begin
        entry_index[1] <= push_index;
        entry_row[1]   <= push_queued;
      end else begin
        entry_index[0] <= push_index;
        entry_row[0]   <= push_queued;
      end
    end
  end

  // Find the newest queued copy
  always_comb begin
    search_hit = 1'b0;
    search_row = unpack_row(entry_row[0]);
    if (entry_valid[1] && entry_index[1] == search_index) begin
      search_hit = 1'b1;
      search_row = unpack_row(entry_row[1]);
    end else if (entry_valid[0] && entry_index[0] == search_index) begin
      search_hit = 1'b1;
    end
  end

  // Encode the written row
  assign write_row = init_write ? '0 : unpack_row(entry_row[0]);
  assign ram_index = read ? read_index : (init_write ? init_index : entry_index[0]);

  shn_sf_row_enc #(
      .SETS(SETS)
  ) u_enc (
      .row (write_row),
      .code(write_code)
  );

  shn_ram_1p #(
      .WIDTH(ROW_CODE_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk  (clk),
      .en   (read || write),
      .we   (!read),
      .addr (ram_index),
      .wdata(write_code),
      .rdata(read_code)
  );

endmodule
