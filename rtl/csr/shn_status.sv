// Status and occupancy for the registers

module shn_status
  import shn_pkg::*;
#(
    parameter int unsigned VICTIMS = NUM_VIC
) (
    input logic clk,
    input logic rst_n,

    // Victim entries taken and released
    input logic vic_alloc,
    input logic vic_done,

    // Unit counts
    input logic       [      TRK_W:0]                trk_free,
    input logic       [NUM_PARTS-1:0][      TRK_W:0] trk_held,
    input logic       [NUM_PARTS-1:0][FMP_INDEX_W:0] pool_held,
    input sf_status_t                                sf,

    output status_t status
);

  logic [VIC_W:0] vic_free;

  // Count free victim entries
  // The victim buffer offers an entry again only after its done pulse, so this count matches
  // its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vic_free <= (VIC_W + 1)'(VICTIMS);
    end else begin
      vic_free <= vic_free - (VIC_W + 1)'(vic_alloc) + (VIC_W + 1)'(vic_done);
    end
  end

  // Gather the fields
  always_comb begin
    status                   = '0;
    status.init_done         = sf.init_done;
    status.flush_busy        = sf.flush_busy;
    status.scrub_busy        = sf.scrub_busy;
    status.poison_clear_busy = sf.poison_clear_busy;
    status.flush_done        = sf.flush_done;
    status.poison_clear_done = sf.poison_clear_done;
    status.trk_free          = trk_free;
    status.vic_free          = vic_free;
    status.poison_count      = sf.poison_count;
    status.occ_trk           = trk_held;
    status.occ_sf            = sf.occupancy;
    status.occ_pool          = pool_held;
  end

endmodule
