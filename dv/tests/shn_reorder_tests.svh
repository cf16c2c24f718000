// Reordered home-to-agent flits

localparam int unsigned REORDER_DELAY = 48;
localparam int unsigned REORDER_LINES = 8;

// Write streams and reads on a few lines, each line's writes from one IO agent in one stream
task automatic reorder_stream_lines();
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] expected;
  for (int unsigned round = 0; round < 4; round++) begin
    for (int unsigned index = 0; index < REORDER_LINES; index++) begin
      fork
        automatic int unsigned number = index;
        automatic int unsigned pass = round;
        automatic int writer = NUM_CA + int'(number % NUM_IO);
        automatic logic [LINE_W-1:0] line = line_in_set(800 + number, 0);
        begin
          logic [LINE_BITS-1:0] seen;
          io_write(writer, addr_of(line, 0), {8'(number), 8'(pass), 48'h0}, '1, int'(number), 1'b0);
          io_write(writer, addr_of(line, 0), {8'(number), 8'(pass), 48'h1}, 64'h0000_ff00_00ff_0f0f, int'(number),
                   1'b1);
          io_write(writer, addr_of(line, 0), {8'(number), 8'(pass), 48'h2}, 64'hf0f0_0000_ff00_0000, int'(number),
                   1'b1);
          ca_read(int'(number), addr_of(line, 0), seen);
          io_read(NUM_CA + int'((number + 1) % NUM_IO), addr_of(line, 0), seen);
          ca_write(int'(number + 8), addr_of(line, pass), {8'(number), 8'(pass), 48'h3});
          io_write(writer, addr_of(line, 0), {8'(number), 8'(pass), 48'h4}, 64'h00ff_00ff_00ff_00ff, int'(number),
                   1'b1);
        end
      join_none
    end
    wait fork;
  end

  // Every line ends with the scoreboard's value, read once by another IO agent
  for (int unsigned index = 0; index < REORDER_LINES; index++) begin
    io_read(NUM_CA + int'((index + 2) % NUM_IO), addr_of(line_in_set(800 + index, 0), 0), data);
    expected = shn_sb_pkg::sb_expected(line_in_set(800 + index, 0));
    if (data != expected) begin
      test_error($sformatf("io_reorder_answers: line %h reads %h, expected %h", line_in_set(800 + index, 0),
                           data[63:0], expected[63:0]));
    end
  end
endtask

task automatic test_io_reorder_answers();
  int unsigned target;
  int unsigned threads;
  if (!$value$plusargs("txns=%d", target)) target = 8000;
  if (!$value$plusargs("reorder_threads=%d", threads)) threads = 8;
  review_settle();
  u_fabric.reorder_delay_max = REORDER_DELAY;
  $display("INFO io_reorder_answers: home-to-agent flits take up to %0d extra cycles and overtake each other",
           REORDER_DELAY);

  // Directed streams of full and partial writes with reads between them
  $display("INFO io_reorder_answers: write streams on %0d lines", REORDER_LINES);
  reorder_stream_lines();

  // Random load that fills the trackers, so that retries and grants meet reordered answers
  $display("INFO io_reorder_answers: random traffic, %0d threads per agent, %0d transactions", threads, target);
  for (int agent = 0; agent < NUM_CA; agent++) ca_slot_limit[agent] = threads;
  for (int io = 0; io < NUM_IO; io++) io_slot_limit[io] = threads;
  build_pool(4, 6);
  start_random(target, threads);
  for (int agent = NUM_CA; agent < NUM_AGENTS; agent++) begin
    for (int unsigned thread = 0; thread < threads; thread++) begin
      fork
        automatic int worker = agent;
        random_io_worker(worker, 0);
      join_none
    end
  end
  wait fork;
  for (int agent = 0; agent < NUM_CA; agent++) ca_slot_limit[agent] = 12;
  for (int io = 0; io < NUM_IO; io++) io_slot_limit[io] = IO_SLOTS_USED;
  review_finish(20000);
  check_grants_settled();
  check_occupancy("io_reorder_answers");

  // The run must have delivered what the spec lets the fabric reorder
  $display("INFO io_reorder_answers: flits overtaken on SNP %0d, RSP_OUT %0d, DAT_OUT %0d", u_fabric.snp_overtakes,
           u_fabric.rsp_out_overtakes, u_fabric.dat_out_overtakes);
  $display("INFO io_reorder_answers: grants ahead of their retry %0d, completions ahead of their order ack %0d, acks ahead of their grant %0d",
           u_fabric.grant_overtakes, u_fabric.write_comp_overtakes, u_fabric.order_ack_overtakes);
  $display("INFO io_reorder_answers: %0d reads checked, %0d writes placed by the reference model",
           shn_sb_pkg::reads_checked, u_ref.writes_placed);
  if (u_fabric.snp_overtakes == 0 || u_fabric.rsp_out_overtakes == 0 || u_fabric.dat_out_overtakes == 0) begin
    test_error("stimulus: a home-to-agent channel had no flit overtaken");
  end
  if (u_fabric.grant_overtakes == 0) test_error("stimulus: no credit grant overtook its retry");
  if (u_fabric.write_comp_overtakes == 0) test_error("stimulus: no write completion overtook its order ack");
  u_fabric.reorder_delay_max = 0;
endtask

// Entry points with their cycle limits
task automatic run_reorder_test(input string name);
  case (name)
    "io_reorder_answers": begin
      watchdog_cycles = 400000;
      fork
        test_io_reorder_answers();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
