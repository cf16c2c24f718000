// One-hot to binary encoder

module shn_onehot_enc #(
    parameter  int unsigned N       = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] onehot,
    output logic [INDEX_W-1:0] index
);

  // Form each index bit as one OR reduction
  // A loop that accumulates into the index is mapped as a chain through all N bits.
  always_comb begin
    logic [N-1:0] column;
    for (int unsigned position = 0; position < INDEX_W; position++) begin
      for (int unsigned bit_index = 0; bit_index < N; bit_index++) begin
        column[bit_index] = onehot[bit_index] && bit_index[position];
      end
      index[position] = |column;
    end
  end

endmodule
