// Full-map pool directed testbench

module tb_fmp;
  import shn_pkg::*;

  localparam int VECTORS = 8;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic [1:0] events;
  int errors;
  int cycle;

  shn_fmp_if fmp ();
  logic [NUM_PARTS-1:0][FMP_INDEX_W:0] held;

  shn_fmp #(
      .VECTORS(VECTORS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .fmp       (fmp),
      .err_events(events),
      .held      (held)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;
  always @(posedge clk) cycle++;

  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Clear every request
  task automatic idle();
    fmp.read = 1'b0;
    fmp.read_index = '0;
    fmp.write = 1'b0;
    fmp.write_index = '0;
    fmp.write_vector = '0;
    fmp.alloc = 1'b0;
    fmp.alloc_part = '0;
    fmp.release_valid = 1'b0;
    fmp.release_index = '0;
    fmp.release_part = '0;
  endtask

  // Take one vector in a cycle, returning whether it was granted
  task automatic take(input int part, output bit granted, output int index);
    @(negedge clk);
    idle();
    fmp.alloc = 1'b1;
    fmp.alloc_part = PART_W'(part);
    #1;
    granted = fmp.alloc_ok;
    index   = int'(fmp.alloc_index);
  endtask

  // Give one vector back
  task automatic give(input int part, input int index);
    @(negedge clk);
    idle();
    fmp.release_valid = 1'b1;
    fmp.release_index = FMP_INDEX_W'(index);
    fmp.release_part  = PART_W'(part);
  endtask

  initial begin
    bit granted;
    int index;
    bit seen[VECTORS];
    int taken[$];
    logic [NUM_CA-1:0] vector;

    $display("tb_fmp: %0d vectors", VECTORS);
    cfg = cfg_default();
    cfg.pool_limit[1] = 11'd2;
    idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Ready stays low while the free list fills
    @(posedge clk);
    #1;
    if (fmp.ready) fail("ready in the first cycle after reset");
    fmp.alloc = 1'b1;
    #1;
    if (fmp.alloc_ok) fail("grant before the free list is filled");
    fmp.alloc = 1'b0;
    while (!fmp.ready) @(negedge clk);
    repeat (3) @(negedge clk);
    $display("cycle %0d: free list filled", cycle);

    // Grant every vector once, one per cycle
    for (int count = 0; count < VECTORS; count++) begin
      take(0, granted, index);
      if (!granted) fail($sformatf("grant %0d refused", count));
      if (granted && seen[index]) fail($sformatf("vector %0d granted twice", index));
      if (granted) begin
        seen[index] = 1'b1;
        taken.push_back(index);
      end
    end
    take(0, granted, index);
    if (granted) fail("grant from an empty pool");
    $display("cycle %0d: %0d vectors granted back to back", cycle, taken.size());

    // Release all, then check the partition limit
    foreach (taken[position]) begin
      give(0, taken[position]);
    end
    @(negedge clk);
    idle();
    taken.delete();
    repeat (4) @(negedge clk);
    for (int count = 0; count < 3; count++) begin
      take(1, granted, index);
      if (count < 2 && !granted) fail("grant under the partition limit refused");
      if (count == 2 && granted) fail("grant past the partition limit");
      if (granted) taken.push_back(index);
    end
    take(2, granted, index);
    if (!granted) fail("other partition refused at partition 1's limit");
    if (granted) taken.push_back(index);
    $display("cycle %0d: partition limit held", cycle);

    // Read a vector in the cycle it is written
    @(negedge clk);
    idle();
    fmp.write = 1'b1;
    fmp.write_index = FMP_INDEX_W'(taken[0]);
    fmp.write_vector = 16'h1234;
    @(negedge clk);
    idle();
    fmp.read = 1'b1;
    fmp.read_index = FMP_INDEX_W'(taken[0]);
    fmp.write = 1'b1;
    fmp.write_index = FMP_INDEX_W'(taken[0]);
    fmp.write_vector = 16'h8421;
    @(negedge clk);
    idle();
    if (fmp.read_vector != 16'h8421 || fmp.read_err) fail("same-index bypass lost the write");
    fmp.read = 1'b1;
    fmp.read_index = FMP_INDEX_W'(taken[0]);
    @(negedge clk);
    idle();
    if (fmp.read_vector != 16'h8421 || fmp.read_err) fail("stored vector");

    // Single-bit error corrected, double-bit error reported
    dut.u_vectors.g_flops.memory[taken[0]] ^= 22'h000010;
    fmp.read = 1'b1;
    fmp.read_index = FMP_INDEX_W'(taken[0]);
    @(negedge clk);
    idle();
    vector = fmp.read_vector;
    if (vector != 16'h8421 || fmp.read_err) fail("single-bit error not corrected");
    dut.u_vectors.g_flops.memory[taken[0]] ^= 22'h000100;
    fmp.read = 1'b1;
    fmp.read_index = FMP_INDEX_W'(taken[0]);
    @(negedge clk);
    idle();
    if (!fmp.read_err) fail("double-bit error not reported");
    $display("cycle %0d: bypass and error checks done", cycle);

    if (errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
