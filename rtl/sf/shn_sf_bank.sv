// Filter bank with its write register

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
    input logic    [ROW_INDEX_W-1:0] push_index,
    input sf_row_t                   push_row,

    // Newest copy of a row not yet readable
    input  logic    [ROW_INDEX_W-1:0] search_index,
    output logic                      search_hit,
    output sf_row_t                   search_row,

    // Pending write met by an init write
    output logic conflict
);

  localparam int unsigned TAG_LINE_W = LINE_W - SET_BITS;

  // Registered way, without the read-only poison flags and with the tag at this filter's width
  typedef struct packed {
    logic                  tag_lost;
    logic                  state_lost;
    logic                  state_rebuilt;
    sf_state_t             state;
    logic                  valid;
    logic [PART_W-1:0]     part;
    logic [TAG_LINE_W-1:0] tag;
  } held_way_t;

  typedef struct packed {
    held_way_t [SF_WAYS-1:0] way;
    logic [PLRU_W-1:0]         plru;
  } held_row_t;

  // Pack a row for the write register
  // Rows from HP4 never carry the poison flags, and tag bits above this filter's width are zero.
  function automatic held_row_t pack_row(input sf_row_t row);
    held_row_t held;
    held.plru = row.plru;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      held.way[way].tag_lost      = row.way[way].tag_lost;
      held.way[way].state_lost    = row.way[way].state_lost;
      held.way[way].state_rebuilt = row.way[way].state_rebuilt;
      held.way[way].state         = row.way[way].state;
      held.way[way].valid         = row.way[way].tag_word.valid;
      held.way[way].part          = row.way[way].tag_word.part;
      held.way[way].tag           = row.way[way].tag_word.tag[TAG_LINE_W-1:0];
    end
    return held;
  endfunction

  // Unpack a registered row
  function automatic sf_row_t unpack_row(input held_row_t held);
    sf_row_t row;
    row      = '0;
    row.plru = held.plru;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      row.way[way].tag_lost       = held.way[way].tag_lost;
      row.way[way].state_lost     = held.way[way].state_lost;
      row.way[way].state_rebuilt  = held.way[way].state_rebuilt;
      row.way[way].state          = held.way[way].state;
      row.way[way].tag_word.valid = held.way[way].valid;
      row.way[way].tag_word.part  = held.way[way].part;
      row.way[way].tag_word.tag   = SF_TAG_MAX_W'(held.way[way].tag);
    end
    return row;
  endfunction

  logic                         pending_valid;
  logic        [ROW_INDEX_W-1:0] pending_index;
  held_row_t                   pending_row;
  logic                         written_valid;
  logic        [ROW_INDEX_W-1:0] written_index;
  held_row_t                   written_row;
  logic                         write;
  logic        [ROW_INDEX_W-1:0] write_index;
  sf_row_t                       write_row;
  logic        [ ROW_CODE_W-1:0] write_code;
  logic        [ROW_INDEX_W-1:0] ram_read_index;

  // Register the HP4 row for the write port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else begin
      pending_valid <= push;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      pending_index <= push_index;
      pending_row   <= pack_row(push_row);
    end
  end

  // Write the pending row, or a zero row while the init walker runs
  assign write       = init_write || pending_valid;
  assign write_index = init_write ? init_index : pending_index;
  assign write_row   = init_write ? '0 : unpack_row(pending_row);
  assign conflict    = init_write && pending_valid;

  // Keep the row written in the last cycle
  // A read of that row in the same cycle may return the old word, so HP2 takes this copy.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_valid <= 1'b0;
    end else begin
      written_valid <= pending_valid && !init_write;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_valid) begin
      written_index <= pending_index;
      written_row   <= pending_row;
    end
  end

  // Find the newest copy
  always_comb begin
    search_hit = 1'b0;
    search_row = unpack_row(written_row);
    if (pending_valid && pending_index == search_index) begin
      search_hit = 1'b1;
      search_row = unpack_row(pending_row);
    end else if (written_valid && written_index == search_index) begin
      search_hit = 1'b1;
    end
  end

  shn_sf_row_enc #(
      .SETS(SETS)
  ) u_enc (
      .row (write_row),
      .code(write_code)
  );

  // Gate the read address with this bank's read
  // The lookup's set reaches every macro of the four banks, so each bank drives its own address
  // pins from a gate of its own. A shared net of about 300 pins misses the clock before buffering.
  assign ram_read_index = read ? read_index : '0;

  shn_ram_1r1w #(
      .WIDTH(ROW_CODE_W),
      .DEPTH(ROWS)
  ) u_ram (
      .clk    (clk),
      .rd_en  (read),
      .rd_addr(ram_read_index),
      .rd_data(read_code),
      .wr_en  (write),
      .wr_addr(write_index),
      .wr_data(write_code)
  );

endmodule
