// Full-map pool with flat ports for layout

module shn_fmp_flat
  import shn_pkg::*;
  import shn_sf_pkg::*;
#(
    parameter int unsigned POOL_VECTORS = FMP_VECTORS
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // Pool access from HP3 and HP4
    output logic                   ready,
    input  logic                   read,
    input  logic [FMP_INDEX_W-1:0] read_index,
    output logic [     NUM_CA-1:0] read_vector,
    output logic                   read_err,
    input  logic                   write,
    input  logic [FMP_INDEX_W-1:0] write_index,
    input  logic [     NUM_CA-1:0] write_vector,
    input  logic                   alloc,
    input  logic [     PART_W-1:0] alloc_part,
    output logic                   alloc_ok,
    output logic [FMP_INDEX_W-1:0] alloc_index,
    input  logic                   release_valid,
    input  logic [FMP_INDEX_W-1:0] release_index,
    input  logic [     PART_W-1:0] release_part,

    output logic [FMP_EVENT_W-1:0] err_events,
    output logic [NUM_PARTS-1:0][FMP_INDEX_W:0] held
);

  shn_fmp_if fmp_bus ();

  // Connect the interface
  assign fmp_bus.read          = read;
  assign fmp_bus.read_index    = read_index;
  assign fmp_bus.write         = write;
  assign fmp_bus.write_index   = write_index;
  assign fmp_bus.write_vector  = write_vector;
  assign fmp_bus.alloc         = alloc;
  assign fmp_bus.alloc_part    = alloc_part;
  assign fmp_bus.release_valid = release_valid;
  assign fmp_bus.release_index = release_index;
  assign fmp_bus.release_part  = release_part;
  assign ready                 = fmp_bus.ready;
  assign read_vector           = fmp_bus.read_vector;
  assign read_err              = fmp_bus.read_err;
  assign alloc_ok              = fmp_bus.alloc_ok;
  assign alloc_index           = fmp_bus.alloc_index;

  shn_fmp #(
      .VECTORS(POOL_VECTORS)
  ) u_fmp (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .fmp(fmp_bus.fmp),
      .err_events(err_events),
      .held(held)
  );

endmodule
