// SECDED decoder

module shn_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = shn_secded_check_width(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W + 1
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              single_err,
    output logic              double_err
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
  logic [HAMMING_W:1] corrected;
  logic [CHECK_W-1:0] syndrome;
  logic               parity;

  assign hamming = code[CODE_W-1:1];
  assign parity  = ^code;

  // Compute syndrome
  always_comb begin
    syndrome = '0;
    for (int unsigned check = 0; check < CHECK_W; check++) begin
      for (int unsigned position = 1; position <= HAMMING_W; position++) begin
        if ((position & (2 ** check)) != 0) begin
          syndrome[check] ^= hamming[position];
        end
      end
    end
  end

  // Flip the bit the syndrome names
  always_comb begin
    corrected = hamming;
    for (int unsigned position = 1; position <= HAMMING_W; position++) begin
      if (parity && syndrome == CHECK_W'(position)) begin
        corrected[position] = ~hamming[position];
      end
    end
  end

  // Classify the error
  // A syndrome past the last position with odd parity cannot come from one flip, so it is
  // reported as uncorrectable.
  always_comb begin
    single_err = 1'b0;
    double_err = 1'b0;
    if (parity) begin
      if (32'(syndrome) > HAMMING_W) begin
        double_err = 1'b1;
      end else begin
        single_err = 1'b1;
      end
    end else if (syndrome != '0) begin
      double_err = 1'b1;
    end
  end

  // Extract data bits
  always_comb begin
    int unsigned next;
    next = 0;
    data = '0;
    for (int unsigned position = 1; position <= HAMMING_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        data[next] = corrected[position];
        next++;
      end
    end
  end

endmodule
