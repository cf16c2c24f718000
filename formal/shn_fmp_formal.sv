// Full-map pool proof harness

module shn_fmp_formal
  import shn_pkg::*;
  import shn_sf_pkg::*;
#(
    parameter  int unsigned VECTORS = 4,
    localparam int unsigned INDEX_W = $clog2(VECTORS)
) (
    input logic                   clk,
    input logic                   rst_n,
    input cfg_t                   cfg,
    input logic                   read,
    input logic [FMP_INDEX_W-1:0] read_index,
    input logic                   write,
    input logic [FMP_INDEX_W-1:0] write_index,
    input logic [     NUM_CA-1:0] write_vector,
    input logic                   alloc,
    input logic [     PART_W-1:0] alloc_part,
    input logic                   release_valid,
    input logic [FMP_INDEX_W-1:0] release_index,
    input logic [     PART_W-1:0] release_part
);

  logic [FMP_EVENT_W-1:0]                err_events;
  logic [  NUM_PARTS-1:0][FMP_INDEX_W:0] held;
  logic                                  started = 1'b0;

  shn_fmp_if fmp ();

  assign fmp.read          = read;
  assign fmp.read_index    = read_index;
  assign fmp.write         = write;
  assign fmp.write_index   = write_index;
  assign fmp.write_vector  = write_vector;
  assign fmp.alloc         = alloc;
  assign fmp.alloc_part    = alloc_part;
  assign fmp.release_valid = release_valid;
  assign fmp.release_index = release_index;
  assign fmp.release_part  = release_part;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Release only vectors that were granted
  // The checker's shadow of the vectors in use is the environment's record as well.
  always_comb begin
    if (rst_n && release_valid) begin
      assume (32'(release_index) < VECTORS && u_fmp.u_shn_fmp_free_checker.taken[INDEX_W'(release_index)]);
    end
  end

  shn_fmp #(
      .VECTORS(VECTORS)
  ) u_fmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .fmp       (fmp),
      .err_events(err_events),
      .held      (held)
  );

endmodule
