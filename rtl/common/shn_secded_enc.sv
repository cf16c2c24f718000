// SECDED encoder

module shn_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = shn_secded_check_width(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W + 1
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  // Count Hamming check bits
  function automatic int unsigned shn_secded_check_width(input int unsigned width);
    int unsigned check;
    check = 1;
    while ((2 ** check) < (width + check + 1)) begin
      check++;
    end
    return check;
  endfunction

  localparam int unsigned HAMMING_W = DATA_W + CHECK_W;

  logic [HAMMING_W:1] hamming;

  // Place data bits at non-power-of-two positions
  always_comb begin
    int unsigned next;
    next = 0;
    hamming = '0;
    for (int unsigned position = 1; position <= HAMMING_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        hamming[position] = data[next];
        next++;
      end
    end

    // Fill check bits with group parity
    for (int unsigned check = 0; check < CHECK_W; check++) begin
      for (int unsigned position = 1; position <= HAMMING_W; position++) begin
        if ((position & (2 ** check)) != 0 && position != (2 ** check)) begin
          hamming[2**check] ^= hamming[position];
        end
      end
    end
  end

  // Append overall parity at bit 0
  assign code = {hamming, ^hamming};

endmodule
