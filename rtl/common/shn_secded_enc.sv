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

  // Find the Hamming position of a data bit
  function automatic int unsigned data_position(input int unsigned index);
    int unsigned seen;
    seen = 0;
    for (int unsigned position = 1; position <= HAMMING_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (seen == index) begin
          return position;
        end
        seen++;
      end
    end
    return 0;
  endfunction

  logic [HAMMING_W:1] placed;
  logic [HAMMING_W:1] hamming;
  logic [CHECK_W-1:0] checks;

  // Place data bits at non-power-of-two positions
  always_comb begin
    placed = '0;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      placed[data_position(index)] = data[index];
    end
  end

  // Fill check bits with group parity over the data positions
  for (genvar check = 0; check < CHECK_W; check++) begin : g_check
    localparam logic [HAMMING_W:1] GROUP = group_mask(check);
    assign checks[check] = ^(placed & GROUP);
  end

  always_comb begin
    hamming = placed;
    for (int unsigned check = 0; check < CHECK_W; check++) begin
      hamming[2**check] = checks[check];
    end
  end

  // Mark the data positions a check bit covers
  function automatic logic [HAMMING_W:1] group_mask(input int unsigned check);
    logic [HAMMING_W:1] mask;
    mask = '0;
    for (int unsigned position = 1; position <= HAMMING_W; position++) begin
      if ((position & (2 ** check)) != 0 && (position & (position - 1)) != 0) begin
        mask[position] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Append overall parity at bit 0
  assign code = {hamming, ^hamming};

endmodule
