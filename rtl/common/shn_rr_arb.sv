// Round-robin arbiter

module shn_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant,
    output logic         grant_valid
);

  logic [N-1:0] eligible;
  logic [N-1:0] eligible_next;
  logic [N-1:0] upper;
  logic [N-1:0] upper_seen;
  logic [N-1:0] upper_first;
  logic [N-1:0] upper_before;
  logic [N-1:0] any_seen;
  logic [N-1:0] any_first;
  logic [N-1:0] any_before;
  logic         upper_valid;

  // Keep requesters at or after the pointer
  assign upper = req & eligible;

  // Find the first requester in each half of the rotation
  shn_first_set #(
      .N(N)
  ) u_upper_first (
      .bits (upper),
      .seen (upper_seen),
      .first(upper_first),
      .any  (upper_valid)
  );

  shn_first_set #(
      .N(N)
  ) u_any_first (
      .bits (req),
      .seen (any_seen),
      .first(any_first),
      .any  (grant_valid)
  );

  assign upper_before = upper_seen << 1;
  assign any_before = any_seen << 1;

  // Grant the first requester at or after the pointer, or the first of all
  assign grant = upper_valid ? upper_first : any_first;

  // Move the pointer past the winner
  // The mask holds the positions after the winner, or every position when the winner is the
  // last one.
  assign eligible_next = (upper_valid ? upper_before : any_before) | {N{grant[N-1]}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible <= '1;
    end else if (advance && grant_valid) begin
      eligible <= eligible_next;
    end
  end

endmodule
