// FIFO test for one depth

module fifo_depth_test #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output int   errors,
    output bit   finished
);

  localparam int unsigned WIDTH = 16;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] reference  [$];
  int                 pushes;
  int                 pops;
  bit                 refused;

  shn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push_data),
      .pop_valid(pop_valid),
      .pop_ready(pop_ready),
      .pop_data(pop_data),
      .count(count)
  );

  // Report one mismatch
  function automatic void fail(input string what);
    errors++;
    if (errors < 10) begin
      $display("fifo depth %0d: %s at %0t", DEPTH, what, $time);
    end
  endfunction

  initial begin
    int bias;
    errors = 0;
    finished = 0;
    pushes = 0;
    pops = 0;
    push_valid = 0;
    push_data = '0;
    pop_ready = 0;
    refused = 0;
    wait (rst_n);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin

      // Change the traffic mix every 500 cycles
      bias = (cycle / 500) % 3;

      // Drive the next push and pop, holding a refused push
      @(negedge clk);
      if (!refused) begin
        push_valid = $urandom_range(0, 3) < ((bias == 0) ? 3 : 1);
        push_data  = WIDTH'($urandom());
      end
      pop_ready = $urandom_range(0, 3) < ((bias == 1) ? 3 : 1) + ((bias == 2) ? 1 : 0);

      // Compare against the reference queue
      if (count != COUNT_W'(reference.size())) begin
        fail($sformatf("count %0d, expected %0d", count, reference.size()));
      end
      if (push_ready != (reference.size() < DEPTH)) begin
        fail("push_ready wrong");
      end
      if (pop_valid != (reference.size() != 0)) begin
        fail("pop_valid wrong");
      end
      if (pop_valid && reference.size() != 0 && pop_data != reference[0]) begin
        fail($sformatf("pop_data %h, expected %h", pop_data, reference[0]));
      end

      // Update the reference at the clock edge
      @(posedge clk);
      if (pop_valid && pop_ready && reference.size() != 0) begin
        void'(reference.pop_front());
        pops++;
      end
      if (push_valid && push_ready) begin
        reference.push_back(push_data);
        pushes++;
      end
      refused = push_valid && !push_ready;
    end

    $display("fifo depth %0d: %0d pushes, %0d pops, %0d errors", DEPTH, pushes, pops, errors);
    if (pushes < CYCLES / 8 || pops < CYCLES / 8) begin
      fail("too little traffic");
    end
    finished = 1;
  end

endmodule
