// SECDED unit test

module secded_tb;

  localparam int unsigned WIDTHS = 4;
  localparam int unsigned DATA_W[WIDTHS] = '{16, 19, 34, 64};
  localparam int unsigned CODE_W[WIDTHS] = '{22, 25, 41, 72};

  int errors  [WIDTHS];
  bit finished[WIDTHS];

  for (genvar index = 0; index < WIDTHS; index++) begin : g_width
    secded_width_test #(
        .DATA_W(DATA_W[index]),
        .EXPECTED_CODE_W(CODE_W[index]),
        .SAMPLES(16)
    ) u_test (
        .errors  (errors[index]),
        .finished(finished[index])
    );
  end

  // Wait for every width and report
  initial begin
    int total;
    $display("secded_tb: widths 16, 19, 34, 64, every single and double flip");
    wait (finished[0] && finished[1] && finished[2] && finished[3]);
    total = errors[0] + errors[1] + errors[2] + errors[3];
    if (total == 0) begin
      $display("PASS secded_tb");
    end else begin
      $display("FAIL secded_tb: %0d errors", total);
    end
    $finish;
  end

endmodule
