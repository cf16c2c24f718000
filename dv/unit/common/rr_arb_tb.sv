// Round-robin arbiter unit test

module rr_arb_tb;

  localparam int unsigned N = 128;
  localparam int unsigned CYCLES = 200000;
  localparam int unsigned PHASES = 4;

  logic                clk;
  logic                rst_n;
  logic        [N-1:0] req;
  logic                advance;
  logic        [N-1:0] grant;
  logic                grant_valid;

  int unsigned         pointer;
  int unsigned         errors;
  int unsigned         grants;
  int unsigned         wraps;

  shn_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_valid(grant_valid)
  );

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Compute the expected winner from the pointer
  function automatic int expected_winner(input logic [N-1:0] requests, input int unsigned start);
    for (int unsigned offset = 0; offset < N; offset++) begin
      if (requests[(start+offset)%N]) begin
        return int'((start + offset) % N);
      end
    end
    return -1;
  endfunction

  // Draw a request vector of the given density in percent
  function automatic logic [N-1:0] draw(input int unsigned percent);
    logic [N-1:0] requests;
    for (int unsigned index = 0; index < N; index++) begin
      requests[index] = ($urandom_range(99) < percent);
    end
    return requests;
  endfunction

  // Drive random requests and compare every cycle
  initial begin
    int unsigned density;
    int          winner;
    void'($urandom(7));
    $display("rr_arb_tb: %0d requesters, %0d cycles against a pointer scan", N, CYCLES);
    rst_n   = 1'b0;
    req     = '0;
    advance = 1'b0;
    pointer = 0;
    errors  = 0;
    grants  = 0;
    wraps   = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // Sweep the density from sparse to full
      case ((cycle * PHASES) / CYCLES)
        0: density = 1;
        1: density = 10;
        2: density = 50;
        default: density = 100;
      endcase
      if ((cycle % (CYCLES / PHASES)) == 0) begin
        $display("rr_arb_tb: cycle %0d, request density %0d%%", cycle, density);
      end
      req     <= ($urandom_range(9) == 0) ? (N'(1) << (N - 1)) | draw(density) : draw(density);
      advance <= $urandom_range(3) != 0;
      #1;
      winner = expected_winner(req, pointer);
      if (grant_valid != (winner >= 0)) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR rr_arb_tb: cycle %0d grant_valid %0b, expected %0b", cycle, grant_valid,
                   winner >= 0);
        end
      end else if ((winner >= 0) && (grant != (N'(1) << winner))) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR rr_arb_tb: cycle %0d grant %h, expected requester %0d", cycle, grant,
                   winner);
        end
      end
      if (advance && (winner >= 0)) begin
        grants++;
        if (winner == N - 1) begin
          wraps++;
        end
        pointer = (int'(winner) + 1) % N;
      end
      @(posedge clk);
    end
    $display("rr_arb_tb: %0d grants, %0d from the last requester", grants, wraps);
    if (errors == 0 && grants > CYCLES / 4 && wraps > 100) begin
      $display("PASS rr_arb_tb");
    end else begin
      $display("FAIL rr_arb_tb: %0d errors, %0d grants, %0d wraps", errors, grants, wraps);
    end
    $finish;
  end

endmodule
