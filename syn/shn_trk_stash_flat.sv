// Stash offer stage with flat ports for layout

module shn_trk_stash_flat
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK
) (
    input logic clk,
    input logic rst_n,

    // Offer requests of the trackers
    input  logic [TRACKERS-1:0]             offer_request,
    output logic                            offer_taken,
    output logic [TRACKERS-1:0]             offer_pick,
    input  logic [TRACKERS-1:0]             dropped,
    input  logic [TRACKERS-1:0][LINE_W-1:0] trk_line,
    input  logic [TRACKERS-1:0][  CA_W-1:0] trk_target,

    // Offers to the snoop unit
    output logic              stash_valid,
    output logic [ TRK_W-1:0] stash_tracker,
    output logic [  CA_W-1:0] stash_target,
    output logic [LINE_W-1:0] stash_line,
    input  logic              stash_ready,

    // Outcome events
    input logic                refused,
    input logic                act_valid,
    input act_t                act,
    input logic [TRACKERS-1:0] trk_stash,
    input logic                decline,

    output logic [NUM_STASH_EVENTS-1:0][1:0] stash_hits
);

  shn_stash_if stash_bus ();

  // Connect the interface
  assign stash_valid     = stash_bus.valid;
  assign stash_tracker   = stash_bus.tracker;
  assign stash_target    = stash_bus.target;
  assign stash_line      = stash_bus.line;
  assign stash_bus.ready = stash_ready;

  shn_trk_stash #(
      .TRACKERS(TRACKERS)
  ) u_stash (
      .clk          (clk),
      .rst_n        (rst_n),
      .offer_request(offer_request),
      .offer_taken  (offer_taken),
      .offer_pick   (offer_pick),
      .dropped      (dropped),
      .trk_line     (trk_line),
      .trk_target   (trk_target),
      .refused      (refused),
      .act_valid    (act_valid),
      .act          (act),
      .trk_stash    (trk_stash),
      .decline      (decline),
      .stash_hits   (stash_hits),
      .stash        (stash_bus.trk)
  );

endmodule
