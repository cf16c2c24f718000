// SECDED test for one data width

module secded_width_test #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned EXPECTED_CODE_W = 72,
    parameter int unsigned SAMPLES = 8
) (
    output int errors,
    output bit finished
);

  localparam int unsigned CODE_W = EXPECTED_CODE_W;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic              single_err;
  logic              double_err;

  shn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  shn_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code(received),
      .data(decoded),
      .single_err(single_err),
      .double_err(double_err)
  );

  // Check one received word
  task automatic expect_result(input bit want_single, input bit want_double, input string what);
    #1;
    if (decoded !== data || single_err !== want_single || double_err !== want_double) begin
      errors++;
      if (errors < 10) begin
        $display("secded %0d: %s wrong: data %h decoded %h single %b double %b", DATA_W, what,
                 data, decoded, single_err, double_err);
      end
    end
  endtask

  // Recompute the parity checks from the code positions
  // The test's own view of the code: bit 0 is overall parity, bit p holds Hamming position p,
  // and every Hamming group over positions must have even parity.
  function automatic bit code_is_consistent(input logic [CODE_W-1:0] word);
    int unsigned syndrome;
    syndrome = 0;
    for (int unsigned position = 1; position < CODE_W; position++) begin
      if (word[position]) begin
        syndrome ^= position;
      end
    end
    return syndrome == 0 && (^word) == 1'b0;
  endfunction

  // Extract data from the non-power-of-two positions
  function automatic logic [DATA_W-1:0] data_of(input logic [CODE_W-1:0] word);
    logic [DATA_W-1:0] result;
    int unsigned next;
    next   = 0;
    result = '0;
    for (int unsigned position = 1; position < CODE_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        result[next] = word[position];
        next++;
      end
    end
    return result;
  endfunction

  initial begin
    errors   = 0;
    finished = 0;

    // Check the code width
    if ($bits(code) != EXPECTED_CODE_W || u_enc.CODE_W != EXPECTED_CODE_W) begin
      errors++;
      $display("secded %0d: code width %0d, expected %0d", DATA_W, u_enc.CODE_W, EXPECTED_CODE_W);
    end

    for (int sample = 0; sample < SAMPLES; sample ++) begin

      // Choose data, corners first
      if (sample == 0) begin
        data = '0;
      end else if (sample == 1) begin
        data = '1;
      end else begin
        data = DATA_W'({$urandom(), $urandom(), $urandom()});
      end
      received = 'x;
      #1;

      // Check the encoder against the test's parity rules
      if (!code_is_consistent(code) || data_of(code) !== data) begin
        errors++;
        $display("secded %0d: code %h for data %h breaks the parity rules", DATA_W, code, data);
      end

      // Decode the clean word
      received = code;
      expect_result(1'b0, 1'b0, "clean word");

      // Flip every single bit
      for (int unsigned first = 0; first < CODE_W; first++) begin
        received = code;
        received[first] = ~received[first];
        expect_result(1'b1, 1'b0, $sformatf("single flip %0d", first));
      end

      // Flip every pair of bits
      for (int unsigned first = 0; first < CODE_W; first++) begin
        for (int unsigned second = first + 1; second < CODE_W; second++) begin
          received = code;
          received[first] = ~received[first];
          received[second] = ~received[second];
          #1;
          if (single_err !== 1'b0 || double_err !== 1'b1) begin
            errors++;
            if (errors < 10) begin
              $display("secded %0d: double flip %0d %0d not flagged", DATA_W, first, second);
            end
          end
        end
      end
    end

    $display("secded %0d -> %0d bits: %0d samples, %0d errors", DATA_W, CODE_W, SAMPLES, errors);
    finished = 1;
  end

endmodule
