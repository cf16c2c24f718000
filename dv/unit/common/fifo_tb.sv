// FIFO unit test

module fifo_tb;

  localparam int unsigned TESTS = 4;
  localparam int unsigned DEPTH[TESTS] = '{1, 3, 4, 16};

  logic clk;
  logic rst_n;
  int   errors  [TESTS];
  bit   finished[TESTS];

  for (genvar index = 0; index < TESTS; index++) begin : g_depth
    fifo_depth_test #(
        .DEPTH(DEPTH[index])
    ) u_test (
        .clk(clk),
        .rst_n(rst_n),
        .errors(errors[index]),
        .finished(finished[index])
    );
  end

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reset, wait for every depth and report
  initial begin
    int total;
    $display("fifo_tb: depths 1, 3, 4, 16 against a reference queue");
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (finished[0] && finished[1] && finished[2] && finished[3]);
      begin
        repeat (100000) @(posedge clk);
        $display("FAIL fifo_tb: cycle watchdog");
        $finish;
      end
    join_any
    total = errors[0] + errors[1] + errors[2] + errors[3];
    if (total == 0) begin
      $display("PASS fifo_tb");
    end else begin
      $display("FAIL fifo_tb: %0d errors", total);
    end
    $finish;
  end

endmodule
