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

  logic    [      DEPTH-1:0]                  entry_valid;
  logic    [      DEPTH-1:0][ROW_INDEX_W-1:0] entry_index;
  sf_row_t                                    entry_row   [DEPTH];
  logic                                       drain;
  logic                                       write;
  logic    [ROW_INDEX_W-1:0]                  ram_index;
  sf_row_t                                    write_row;
  logic    [ ROW_CODE_W-1:0]                  write_code;

  // Drain the oldest entry when the bank is not read
  assign drain    = entry_valid[0] && !read && !init_write;
  assign write    = drain || init_write;

  assign full     = entry_valid[DEPTH-1];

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

  always_ff @(posedge clk) begin
    if (drain) begin
      entry_index[0] <= entry_valid[1] ? entry_index[1] : push_index;
      entry_row[0]   <= entry_valid[1] ? entry_row[1] : push_row;
      entry_index[1] <= push_index;
      entry_row[1]   <= push_row;
    end else if (push) begin
      if (entry_valid[0]) begin
        entry_index[1] <= push_index;
        entry_row[1]   <= push_row;
      end else begin
        entry_index[0] <= push_index;
        entry_row[0]   <= push_row;
      end
    end
  end

  // Find the newest queued copy
  always_comb begin
    search_hit = 1'b0;
    search_row = entry_row[0];
    if (entry_valid[1] && entry_index[1] == search_index) begin
      search_hit = 1'b1;
      search_row = entry_row[1];
    end else if (entry_valid[0] && entry_index[0] == search_index) begin
      search_hit = 1'b1;
    end
  end

  // Encode the written row
  assign write_row = init_write ? '0 : entry_row[0];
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
