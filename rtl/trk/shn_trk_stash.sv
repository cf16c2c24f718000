// Stash offer stage and outcome counts

module shn_trk_stash
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS)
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
    shn_stash_if.trk stash,

    // Outcome events
    input logic                refused,
    input logic                act_valid,
    // Only the kind, the tracker and the stash decision are counted.
    /* verilator lint_off UNUSEDSIGNAL */
    input act_t                act,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TRACKERS-1:0] trk_stash,
    input logic                decline,

    output logic [NUM_STASH_EVENTS-1:0][1:0] stash_hits
);

  logic                        pick_valid;
  logic      [TRK_INDEX_W-1:0] pick_trk;
  logic                        slot_valid;
  logic      [TRK_INDEX_W-1:0] slot_trk;
  logic                        slot_drop;
  logic                        slot_move;
  logic                        refused_q;
  logic                        act_q_valid;
  act_kind_e                   act_q_kind;
  logic                        act_q_stash_go;
  logic      [TRK_INDEX_W-1:0] act_q_trk;
  logic                        decline_q;

  // Pick the next stash to offer
  shn_rr_arb #(
      .N(TRACKERS)
  ) u_offer_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (offer_request),
      .advance    (offer_taken),
      .grant      (offer_pick),
      .grant_valid(pick_valid)
  );

  shn_onehot_enc #(
      .N(TRACKERS)
  ) u_offer_enc (
      .onehot(offer_pick),
      .index (pick_trk)
  );

  // Hold the pick in a slot, which selects the line from flops
  // A pick whose line is flagged is dropped by its tracker, and it leaves the slot without an
  // offer.
  assign offer_taken = pick_valid && !slot_valid;
  assign slot_drop   = slot_valid && dropped[slot_trk];
  assign slot_move   = slot_valid && (slot_drop || !stash.valid || stash.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      slot_trk   <= '0;
    end else begin
      if (offer_taken) begin
        slot_valid <= 1'b1;
        slot_trk   <= pick_trk;
      end else if (slot_move) begin
        slot_valid <= 1'b0;
      end
    end
  end

  // Raise the offer to the snoop unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash.valid   <= 1'b0;
      stash.tracker <= '0;
      stash.target  <= '0;
      stash.line    <= '0;
    end else begin
      if (slot_move && !slot_drop) begin
        stash.valid   <= 1'b1;
        stash.tracker <= TRK_W'(slot_trk);
        stash.target  <= trk_target[slot_trk];
        stash.line    <= trk_line[slot_trk];
      end else if (stash.ready) begin
        stash.valid <= 1'b0;
      end
    end
  end

  // Register the outcome events
  // An action is counted a cycle after it arrives, so the tracker's stash flag is read from a
  // registered index.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_q      <= 1'b0;
      act_q_valid    <= 1'b0;
      act_q_kind     <= ACT_REPLAY;
      act_q_stash_go <= 1'b0;
      act_q_trk      <= '0;
      decline_q      <= 1'b0;
      stash_hits     <= '0;
    end else begin
      refused_q <= refused;
      act_q_valid <= act_valid;
      act_q_kind <= act.kind;
      act_q_stash_go <= act.stash_go;
      act_q_trk <= act.trk[TRK_INDEX_W-1:0];
      decline_q <= decline;
      stash_hits[STASH_TAKEN] <= {1'b0, act_q_valid && (act_q_kind == ACT_INSTALL)};
      stash_hits[STASH_CANCELLED] <= {1'b0, act_q_valid && (act_q_kind == ACT_CANCEL)};
      stash_hits[STASH_DECLINED] <= {1'b0, decline_q};
      stash_hits[STASH_DROPPED]   <= 2'(refused_q) + 2'(slot_drop)
                                     + 2'(act_q_valid && (act_q_kind == ACT_WRITE)
                                          && trk_stash[act_q_trk] && !act_q_stash_go);
    end
  end

endmodule
