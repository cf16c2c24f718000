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

  // Mark the positions a check bit covers, itself included
  function automatic logic [HAMMING_W:1] group_mask(input int unsigned check);
    logic [HAMMING_W:1] mask;
    mask = '0;
    for (int unsigned position = 1; position <= HAMMING_W; position++) begin
      if ((position & (2 ** check)) != 0) begin
        mask[position] = 1'b1;
      end
    end
    return mask;
  endfunction

  logic [HAMMING_W:1] hamming;
  logic [HAMMING_W:1] corrected;
  logic [ CHECK_W-1:0] syndrome;
  logic               parity;
  logic               in_range;
  // Bit 0 of the flip mask stands for the overall parity bit, which carries no data
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HAMMING_W:0] flip;
  /* verilator lint_on UNUSEDSIGNAL */

  assign hamming = code[CODE_W-1:1];
  assign parity  = ^code;

  // Compute syndrome
  for (genvar check = 0; check < CHECK_W; check++) begin : g_syndrome
    localparam logic [HAMMING_W:1] GROUP = group_mask(check);
    assign syndrome[check] = ^(hamming & GROUP);
  end

  // Flip the bit the syndrome names
  assign in_range  = 32'(syndrome) <= HAMMING_W;
  assign flip      = (HAMMING_W + 1)'(1) << syndrome;
  assign corrected = (parity && in_range) ? (hamming ^ flip[HAMMING_W:1]) : hamming;

  // Classify the error
  // A syndrome past the last position with odd parity cannot come from one flip, so it is
  // reported as uncorrectable.
  assign single_err = parity && in_range;
  assign double_err = parity ? !in_range : (syndrome != '0);

  // Extract data bits
  for (genvar index = 0; index < DATA_W; index++) begin : g_data
    assign data[index] = corrected[data_position(index)];
  end

endmodule
