// Round-robin arbiter

module shn_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant,
    output logic         grant_valid
);

  logic [INDEX_W-1:0] pointer;
  logic [INDEX_W-1:0] granted_index;

  logic [N-1:0] upper;
  logic [N-1:0] upper_first;
  logic [N-1:0] any_first;

  // Keep requesters at or after the pointer
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      upper[index] = req[index] && (INDEX_W'(index) >= pointer);
    end
  end

  // Isolate the lowest set bit
  assign upper_first = upper & (~upper + 1'b1);
  assign any_first   = req & (~req + 1'b1);
  assign grant       = (upper != '0) ? upper_first : any_first;

  // Encode the winner
  always_comb begin
    granted_index = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (grant[index]) begin
        granted_index = INDEX_W'(index);
      end
    end
  end

  assign grant_valid = |req;

  // Move the pointer past the winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && grant_valid) begin
      pointer <= (granted_index == INDEX_W'(N - 1)) ? '0 : granted_index + 1'b1;
    end
  end

endmodule
