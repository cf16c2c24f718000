// One-read one-write RAM wrapper

module shn_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

`ifdef SHN_ASAP7
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;

  // Macro shapes and placed footprints
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{32, 64, 128};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{46, 64, 64};
  localparam int unsigned SHAPE_FOOTPRINT[SHAPES] = '{210, 396, 465};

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
    logic [   PADDED_W-1:0] row_rdata       [ROWS];
    logic [      ROW_W-1:0] read_row;
    logic [      ROW_W-1:0] write_row;
    logic [      ROW_W-1:0] last_read_row;
    logic [TILE_ADDR_W-1:0] tile_read_addr;
    logic [TILE_ADDR_W-1:0] tile_write_addr;

    assign padded_wdata    = PADDED_W'(wr_data);
    assign tile_read_addr  = TILE_ADDR_W'(rd_addr);
    assign tile_write_addr = TILE_ADDR_W'(wr_addr);

    // Select the tile rows
    if (ROWS > 1) begin : g_rows
      assign read_row  = ROW_W'(rd_addr >> TILE_ADDR_W);
      assign write_row = ROW_W'(wr_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = rd_en && (read_row == ROW_W'(row_index));
      assign write_enable = wr_en && (write_row == ROW_W'(row_index));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[column*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row_index][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        // Instantiate the chosen macro with every write mask bit set
        case (SHAPE)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(read_enable),
                .raddr_in(tile_read_addr),
                .rdata_out(tile_rdata),
                .wclk(clk),
                .wen_in(write_enable),
                .waddr_in(tile_write_addr),
                .wdata_in(tile_wdata),
                .wmask_in({TILE_WIDTH{1'b1}})
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(read_enable),
                .raddr_in(tile_read_addr),
                .rdata_out(tile_rdata),
                .wclk(clk),
                .wen_in(write_enable),
                .waddr_in(tile_write_addr),
                .wdata_in(tile_wdata),
                .wmask_in({TILE_WIDTH{1'b1}})
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(read_enable),
                .raddr_in(tile_read_addr),
                .rdata_out(tile_rdata),
                .wclk(clk),
                .wen_in(write_enable),
                .waddr_in(tile_write_addr),
                .wdata_in(tile_wdata),
                .wmask_in({TILE_WIDTH{1'b1}})
            );
          end
        endcase
      end
    end

    // Steer the read row
    always_ff @(posedge clk) begin
      if (rd_en) begin
        last_read_row <= read_row;
      end
    end

    assign rd_data = row_rdata[last_read_row][WIDTH-1:0];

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
      if (wr_en) begin
        memory[wr_addr] <= wr_data;
      end
    end

    // Read one entry, old data on a same-address write
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= memory[rd_addr];
      end
    end

  end

endmodule
