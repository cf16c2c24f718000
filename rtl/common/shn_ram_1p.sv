// One-port RAM wrapper

module shn_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef SHN_ASAP7
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;

  // Macro shapes and placed footprints
  localparam int unsigned SHAPES = 9;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int unsigned SHAPE_FOOTPRINT[SHAPES] = '{145, 171, 186, 1892, 530, 569, 595, 3278, 4151};

  // Pick the tiling with the smallest placed footprint
  // A footprint is the macro's outline plus the 2 um placement halo on each side, in square
  // micrometres. Counting halos keeps a wide array from being tiled into hundreds of small
  // macros, whose shared address nets and halos cost more than the bits a larger shape wastes.
  function automatic int unsigned best_shape();
    int unsigned best;
    int unsigned best_area;
    int unsigned area;
    best = 0;
    best_area = '1;
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      area = ((DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape])
           * ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape])
           * SHAPE_FOOTPRINT[shape];
      if (area <= best_area) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (USE_MACRO) begin : g_macro

    localparam int unsigned SHAPE = best_shape();
    localparam int unsigned TILE_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int unsigned TILE_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

    logic [   PADDED_W-1:0] padded_wdata;
    logic [   PADDED_W-1:0] row_rdata    [ROWS];
    logic [      ROW_W-1:0] row;
    logic [      ROW_W-1:0] read_row;
    logic                   read_pending;
    logic [      WIDTH-1:0] held_rdata;
    logic [TILE_ADDR_W-1:0] tile_addr;

    assign padded_wdata = PADDED_W'(wdata);
    assign tile_addr    = TILE_ADDR_W'(addr);

    // Select the tile row
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic tile_enable;

      assign tile_enable = en && (row == ROW_W'(row_index));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[column*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row_index][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        // Instantiate the chosen macro
        case (SHAPE)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk(clk),
                .ce_in(tile_enable),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk(clk),
                .ce_in(tile_enable),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk(clk),
                .ce_in(tile_enable),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(tile_enable),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(tile_enable),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(tile_enable),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(tile_enable),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(tile_enable),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(tile_enable),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
        endcase
      end
    end

    // Hold read data across writes and idle cycles
    // The macro output changes on every enabled cycle, writes included, so the last read
    // result is kept in flops.
    always_ff @(posedge clk) begin
      read_pending <= en && !we;
      if (en && !we) begin
        read_row <= row;
      end
      held_rdata <= rdata;
    end

    assign rdata = read_pending ? row_rdata[read_row][WIDTH-1:0] : held_rdata;

  end
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];

`ifndef SYNTHESIS
    // Start from random content
    initial begin
      logic [WIDTH+31:0] value;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        value = '0;
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
          value = (value << 32) | (WIDTH + 32)'($urandom());
        end
        memory[entry] = value[WIDTH-1:0];
      end
    end
`endif

    // Write one entry
    // A plain always block is used because the random fill above also writes the array.
    always @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
    end

    // Read one entry
    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= memory[addr];
      end
    end

  end

endmodule
