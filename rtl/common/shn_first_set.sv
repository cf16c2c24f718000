// Lowest set bit

module shn_first_set #(
    parameter int unsigned N = 4
) (
    input  logic [N-1:0] bits,
    output logic [N-1:0] seen,
    output logic [N-1:0] first,
    output logic         any
);

  // OR each bit with every bit below it
  // The doubling spans keep the depth at log2(N) gates, where an isolation by x & -x or a scan
  // in a loop is mapped as a ripple through all N bits.
  always_comb begin
    seen = bits;
    for (int unsigned span = 1; span < N; span = span * 2) begin
      seen = seen | (seen << span);
    end
  end

  // Keep the set bit that has none below it
  assign first = bits & ~(seen << 1);
  assign any   = seen[N-1];

endmodule
