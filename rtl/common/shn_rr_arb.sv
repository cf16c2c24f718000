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
  logic [N-1:0] upper_before;
  logic [N-1:0] any_seen;
  logic [N-1:0] any_before;
  logic         upper_valid;

  // OR each bit with every bit below it
  // The doubling spans keep the depth at log2(N) gates, where an isolation by x & -x or a scan
  // in a loop is mapped as a ripple through all N bits.
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] bits);
    logic [N-1:0] result;
    result = bits;
    for (int unsigned span = 1; span < N; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  // Keep requesters at or after the pointer
  assign upper         = req & eligible;

  // Find the first requester in each half of the rotation
  assign upper_seen    = prefix_or(upper);
  assign any_seen      = prefix_or(req);
  assign upper_before  = upper_seen << 1;
  assign any_before    = any_seen << 1;
  assign upper_valid   = upper_seen[N-1];
  assign grant_valid   = any_seen[N-1];

  // Grant the first requester at or after the pointer, or the first of all
  assign grant         = upper_valid ? (upper & ~upper_before) : (req & ~any_before);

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
