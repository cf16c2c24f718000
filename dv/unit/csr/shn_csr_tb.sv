// Register block APB test

module shn_csr_tb
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS     = NUM_TRK,
    parameter int unsigned POOL_VECTORS = FMP_VECTORS
);

  localparam int unsigned CLOCK_PERIOD = 10;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  // Offsets from the register map
  localparam logic [11:0] STATUS = 12'h000;
  localparam logic [11:0] IRQ_STATUS = 12'h004;
  localparam logic [11:0] IRQ_ENABLE = 12'h008;
  localparam logic [11:0] ERR_CTRL = 12'h00C;
  localparam logic [11:0] ERR_LOG_INFO = 12'h010;
  localparam logic [11:0] ERR_LOG_LINE_LO = 12'h014;
  localparam logic [11:0] ERR_LOG_LINE_HI = 12'h018;
  localparam logic [11:0] ERR_COUNT0 = 12'h020;
  localparam logic [11:0] POISON_COUNT = 12'h03C;
  localparam logic [11:0] PART_MAP0 = 12'h040;
  localparam logic [11:0] PART_MAP1 = 12'h044;
  localparam logic [11:0] QOS_CTRL = 12'h048;
  localparam logic [11:0] TRK_MIN0 = 12'h050;
  localparam logic [11:0] WAY_MASK0 = 12'h060;
  localparam logic [11:0] POOL_LIMIT0 = 12'h070;
  localparam logic [11:0] FLUSH_BASE_LO = 12'h080;
  localparam logic [11:0] FLUSH_BASE_HI = 12'h084;
  localparam logic [11:0] FLUSH_LIMIT_LO = 12'h088;
  localparam logic [11:0] FLUSH_LIMIT_HI = 12'h08C;
  localparam logic [11:0] FLUSH_CTRL = 12'h090;
  localparam logic [11:0] SCRUB_CTRL = 12'h094;
  localparam logic [11:0] POISON_CLEAR = 12'h098;
  localparam logic [11:0] STASH_CTRL = 12'h0A0;
  localparam logic [11:0] STASH_TAKEN = 12'h0A4;
  localparam logic [11:0] STASH_DECLINED = 12'h0A8;
  localparam logic [11:0] STASH_DROPPED = 12'h0AC;
  localparam logic [11:0] STASH_CANCELLED = 12'h0B0;
  localparam logic [11:0] OCC_TRK0 = 12'h100;
  localparam logic [11:0] OCC_SF0 = 12'h104;
  localparam logic [11:0] OCC_POOL0 = 12'h108;

  // Reset values from the register map
  localparam logic [31:0] STATUS_RESET = 32'h0010_8000;
  localparam logic [31:0] IRQ_ENABLE_RESET = 32'h0000_003A;
  localparam logic [31:0] QOS_CTRL_RESET = 32'h0080_0011;
  localparam logic [31:0] WAY_MASK_RESET = 32'h0000_FFFF;
  localparam logic [31:0] POOL_LIMIT_RESET = 32'h0000_0400;
  localparam logic [31:0] SCRUB_CTRL_RESET = 32'h0100_0000;
  localparam logic [31:0] STASH_CTRL_RESET = 32'h0000_0000;

  // Writable bits from the register map
  localparam logic [31:0] IRQ_BITS = 32'h0000_00FF;
  localparam logic [31:0] PART_MAP1_BITS = 32'h0000_00FF;
  localparam logic [31:0] QOS_CTRL_BITS = 32'h03FF_00FF;
  localparam logic [31:0] TRK_MIN_BITS = 32'h0000_00FF;
  localparam logic [31:0] WAY_MASK_BITS = 32'h0000_FFFF;
  localparam logic [31:0] POOL_LIMIT_BITS = 32'h0000_07FF;
  localparam logic [31:0] LINE_HI_BITS = 32'h0000_03FF;
  localparam logic [31:0] SCRUB_CTRL_BITS = 32'hFFFF_0001;
  localparam logic [31:0] STASH_ENABLE_BITS = 32'h0000_000F;

  // STASH_CTRL action bit and the ERR_LOG_INFO stash mark
  localparam logic [31:0] STASH_CLEAR_COUNTS = 32'h8000_0000;
  localparam logic [31:0] LOG_STASH = 32'h0800_0000;

  // Interrupt bits
  localparam logic [31:0] IRQ_SF_SBE = 32'h01;
  localparam logic [31:0] IRQ_SF_DBE = 32'h02;
  localparam logic [31:0] IRQ_FMP_DBE = 32'h04;
  localparam logic [31:0] IRQ_DBUF_DBE = 32'h08;
  localparam logic [31:0] IRQ_AXI_ERR = 32'h10;
  localparam logic [31:0] IRQ_PROTOCOL = 32'h20;
  localparam logic [31:0] IRQ_FLUSH_DONE = 32'h40;
  localparam logic [31:0] IRQ_POISON_CLEAR_DONE = 32'h80;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    apb_psel;
  logic                                    apb_penable;
  logic                                    apb_pwrite;
  logic        [      APB_ADDR_W-1:0]      apb_paddr;
  logic        [      APB_DATA_W-1:0]      apb_pwdata;
  logic        [                 3:0]      apb_pstrb;
  logic        [                 2:0]      apb_pprot;
  logic                                    apb_pready;
  logic        [      APB_DATA_W-1:0]      apb_prdata;
  logic                                    apb_pslverr;
  logic                                    irq;
  cfg_t                                    cfg;
  maint_t                                  maint;
  status_t                                 status;
  err_event_t  [ NUM_ERR_SOURCES-1:0]      err;
  err_hits_t   [ NUM_ERR_SOURCES-1:0]      err_hits;
  logic        [NUM_STASH_EVENTS-1:0][1:0] stash_hits;

  // Further events of a source in the same cycle, by class
  err_hits_t   [ NUM_ERR_SOURCES-1:0]      extra_hits;

  // Events driven in the access phase of the next transfer
  err_event_t  [ NUM_ERR_SOURCES-1:0]      access_err;
  logic                                    access_flush_done;
  logic        [NUM_STASH_EVENTS-1:0][1:0] access_stash_hits;

  int unsigned                             errors;
  int unsigned                             checks;
  int unsigned                             cycle;
  int unsigned                             flush_pulses;
  int unsigned                             poison_clear_pulses;

  shn_csr #(
      .TRACKERS    (TRACKERS),
      .POOL_VECTORS(POOL_VECTORS)
  ) u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .cfg        (cfg),
      .maint      (maint),
      .status     (status),
      .err        (err),
      .err_hits   (err_hits),
      .stash_hits (stash_hits)
  );

  // Error collection of the units, checked on its own
  logic       [                8:0] collect_trk_events;
  logic       [        AGENT_W-1:0] collect_request_agent;
  logic       [         LINE_W-1:0] collect_request_line;
  err_event_t [NUM_ERR_SOURCES-1:0] collect_errors;
  err_hits_t  [NUM_ERR_SOURCES-1:0] collect_hits;

  shn_err_collect u_collect (
      .clk                (clk),
      .rst_n              (rst_n),
      .rx_events          ('0),
      .trk_events         (collect_trk_events),
      .rty_events         ('0),
      .sf_events          ('0),
      .fmp_events         ('0),
      .snp_events         ('0),
      .dbuf_events        ('0),
      .mem_events         ('0),
      .port_request_agent ('0),
      .port_request_line  ('0),
      .port_response_agent('0),
      .port_beat_agent    ('0),
      .request_agent      (collect_request_agent),
      .request_line       (collect_request_line),
      .response_agent     ('0),
      .beat_agent         ('0),
      .retry_agent        ('0),
      .sf_context         ('0),
      .memory_read_line   ('0),
      .memory_write_line  ('0),
      .errors             (collect_errors),
      .hits               (collect_hits)
  );

  // Count class of each code, from the error count table
  function automatic int unsigned class_of_code(input logic [3:0] code);
    case (code)
      4'd1: return 0;
      4'd2, 4'd3, 4'd4: return 1;
      4'd5: return 2;
      4'd15: return 3;
      4'd6: return 4;
      4'd7, 4'd8, 4'd9: return 5;
      default: return 6;
    endcase
  endfunction

  // Count the logged event of each source with the further ones
  always_comb begin
    err_hits = extra_hits;
    for (int source = 0; source < NUM_ERR_SOURCES; source++) begin
      if (err[source].valid) begin
        err_hits[source][class_of_code(err[source].code)] =
            err_hits[source][class_of_code(err[source].code)] + 1'b1;
      end
    end
  end

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("csr: FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Count maintenance pulses
  always @(posedge clk) begin
    if (rst_n && maint.flush_start) begin
      flush_pulses <= flush_pulses + 1;
    end
    if (rst_n && maint.poison_clear_start) begin
      poison_clear_pulses <= poison_clear_pulses + 1;
    end
  end

  // Compare one value
  task automatic check(input string what, input logic [63:0] seen, input logic [63:0] expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $display("csr: ERROR %s: seen 0x%0h, expected 0x%0h", what, seen, expected);
    end
  endtask

  // Drive the idle bus
  task automatic bus_idle();
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    apb_pstrb   = '0;
    apb_pprot   = '0;
  endtask

  // Run one transfer, inputs changing on the falling edge
  task automatic transfer(input logic write, input logic [11:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, input logic [2:0] protection,
                          output logic [31:0] read_data, output logic slave_error);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = address;
    apb_pwdata  = write ? data : 32'h0;
    apb_pstrb   = write ? strobe : 4'h0;
    apb_pprot   = protection;

    // Enter the access phase and expect its wait state
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    check($sformatf("pready in the first access cycle at 0x%03h", address), 64'(apb_pready),
          64'(0));
    check($sformatf("pslverr in the first access cycle at 0x%03h", address), 64'(apb_pslverr),
          64'(0));

    // Complete the access with any events of this cycle
    @(negedge clk);
    err               = access_err;
    status.flush_done = access_flush_done;
    stash_hits        = access_stash_hits;
    #1;
    if (!apb_pready) begin
      errors++;
      $display("csr: ERROR access to 0x%03h without pready after one wait state", address);
    end
    read_data   = apb_prdata;
    slave_error = apb_pslverr;

    // Return to idle
    @(negedge clk);
    bus_idle();
    err               = '0;
    status.flush_done = 1'b0;
    stash_hits        = '0;
    access_err        = '0;
    access_flush_done = 1'b0;
    access_stash_hits = '0;
  endtask

  // Read and compare a register
  task automatic read_expect(input string what, input logic [11:0] address,
                             input logic [31:0] expected);
    logic [31:0] data;
    logic        slave_error;
    transfer(1'b0, address, '0, 4'h0, 3'b000, data, slave_error);
    check({what, " pslverr"}, 64'(slave_error), 64'(0));
    check(what, 64'(data), 64'(expected));
  endtask

  // Write a register that must accept
  task automatic write_ok(input string what, input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    logic        slave_error;
    transfer(1'b1, address, data, 4'hF, 3'b000, unused, slave_error);
    check({what, " write pslverr"}, 64'(slave_error), 64'(0));
  endtask

  // Write a register that must refuse
  task automatic write_refused(input string what, input logic [11:0] address,
                               input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] unused;
    logic        slave_error;
    transfer(1'b1, address, data, strobe, 3'b000, unused, slave_error);
    check({what, " refused pslverr"}, 64'(slave_error), 64'(1));
  endtask

  // Read an address that must return an error
  task automatic read_refused(input string what, input logic [11:0] address);
    logic [31:0] data;
    logic        slave_error;
    transfer(1'b0, address, '0, 4'h0, 3'b000, data, slave_error);
    check({what, " read pslverr"}, 64'(slave_error), 64'(1));
    check({what, " read data"}, 64'(data), 64'(0));
  endtask

  // Build one error event
  function automatic err_event_t make_event(input logic [3:0] code, input logic [4:0] agent,
                                            input logic [10:0] set, input logic [3:0] way,
                                            input logic [41:0] line);
    err_event_t error_event;
    error_event.valid = 1'b1;
    error_event.code  = code;
    error_event.stash = 1'b0;
    error_event.agent = agent;
    error_event.set   = set;
    error_event.way   = way;
    error_event.line  = line;
    return error_event;
  endfunction

  // Pulse events for one cycle
  task automatic pulse_events(input err_event_t [NUM_ERR_SOURCES-1:0] events);
    @(negedge clk);
    err = events;
    @(negedge clk);
    err = '0;
  endtask

  // Expected ERR_LOG_INFO word, from the field table
  function automatic logic [31:0] info_word(input logic [3:0] code, input logic [4:0] agent,
                                            input logic [10:0] set, input logic [3:0] way,
                                            input logic [2:0] source, input logic overflow);
    return 32'h8000_0000 | (32'(overflow) << 30) | (32'(source) << 24) | (32'(set) << 13)
        | (32'(way) << 9) | (32'(agent) << 4) | 32'(code);
  endfunction

  // Drive the reset status of the other units
  task automatic status_reset();
    status          = '0;
    status.trk_free = 8'd128;
    status.vic_free = 5'd16;
  endtask

  // Hold reset for some cycles
  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Compare every register with its reset value
  task automatic check_reset_values(input string phase);
    $display("csr: %s: reset values", phase);
    read_expect("STATUS", STATUS, STATUS_RESET);
    read_expect("IRQ_STATUS", IRQ_STATUS, 32'h0);
    read_expect("IRQ_ENABLE", IRQ_ENABLE, IRQ_ENABLE_RESET);
    read_expect("ERR_CTRL", ERR_CTRL, 32'h0);
    read_expect("ERR_LOG_INFO", ERR_LOG_INFO, 32'h0);
    read_expect("ERR_LOG_LINE_LO", ERR_LOG_LINE_LO, 32'h0);
    read_expect("ERR_LOG_LINE_HI", ERR_LOG_LINE_HI, 32'h0);
    for (int n = 0; n < 7; n++) begin
      read_expect($sformatf("ERR_COUNT%0d", n), ERR_COUNT0 + 12'(4 * n), 32'h0);
    end
    read_expect("POISON_COUNT", POISON_COUNT, 32'h0);
    read_expect("PART_MAP0", PART_MAP0, 32'h0);
    read_expect("PART_MAP1", PART_MAP1, 32'h0);
    read_expect("QOS_CTRL", QOS_CTRL, QOS_CTRL_RESET);
    for (int p = 0; p < 4; p++) begin
      read_expect($sformatf("TRK_MIN%0d", p), TRK_MIN0 + 12'(4 * p), 32'h0);
      read_expect($sformatf("WAY_MASK%0d", p), WAY_MASK0 + 12'(4 * p), WAY_MASK_RESET);
      read_expect($sformatf("POOL_LIMIT%0d", p), POOL_LIMIT0 + 12'(4 * p), POOL_LIMIT_RESET);
      read_expect($sformatf("OCC_TRK%0d", p), OCC_TRK0 + 12'(16 * p), 32'h0);
      read_expect($sformatf("OCC_SF%0d", p), OCC_SF0 + 12'(16 * p), 32'h0);
      read_expect($sformatf("OCC_POOL%0d", p), OCC_POOL0 + 12'(16 * p), 32'h0);
    end
    read_expect("FLUSH_BASE_LO", FLUSH_BASE_LO, 32'h0);
    read_expect("FLUSH_BASE_HI", FLUSH_BASE_HI, 32'h0);
    read_expect("FLUSH_LIMIT_LO", FLUSH_LIMIT_LO, 32'h0);
    read_expect("FLUSH_LIMIT_HI", FLUSH_LIMIT_HI, 32'h0);
    read_expect("FLUSH_CTRL", FLUSH_CTRL, 32'h0);
    read_expect("SCRUB_CTRL", SCRUB_CTRL, SCRUB_CTRL_RESET);
    read_expect("POISON_CLEAR", POISON_CLEAR, 32'h0);
    read_expect("STASH_CTRL", STASH_CTRL, STASH_CTRL_RESET);
    read_expect("STASH_TAKEN", STASH_TAKEN, 32'h0);
    read_expect("STASH_DECLINED", STASH_DECLINED, 32'h0);
    read_expect("STASH_DROPPED", STASH_DROPPED, 32'h0);
    read_expect("STASH_CANCELLED", STASH_CANCELLED, 32'h0);

    // Compare the configuration outputs with the reset configuration
    for (int agent = 0; agent < 20; agent++) begin
      check($sformatf("cfg agent %0d partition", agent), 64'(cfg.agent_part[agent]), 64'(0));
    end
    check("cfg weight 0", 64'(cfg.qos_weight[0]), 64'(1));
    check("cfg weight 1", 64'(cfg.qos_weight[1]), 64'(1));
    check("cfg aging limit", 64'(cfg.aging_limit), 64'(128));
    for (int p = 0; p < 4; p++) begin
      check($sformatf("cfg trk_min %0d", p), 64'(cfg.trk_min[p]), 64'(0));
      check($sformatf("cfg way_mask %0d", p), 64'(cfg.way_mask[p]), 64'hFFFF);
      check($sformatf("cfg pool_limit %0d", p), 64'(cfg.pool_limit[p]), 64'(1024));
    end
    check("cfg stash enable", 64'(cfg.stash_enable), 64'(0));
    check("maint flush base", 64'(maint.flush_base), 64'(0));
    check("maint flush limit", 64'(maint.flush_limit), 64'(0));
    check("maint scrub enable", 64'(maint.scrub_enable), 64'(0));
    check("maint scrub interval", 64'(maint.scrub_interval), 64'(256));
    check("irq after reset", 64'(irq), 64'(0));
  endtask

  // Write a pattern and read back the writable bits
  task automatic check_read_write(input logic [31:0] pattern);
    logic [31:0] hi_pattern;
    hi_pattern = ~pattern;
    $display("csr: read/write pattern 0x%08h", pattern);
    write_ok("IRQ_ENABLE", IRQ_ENABLE, pattern);
    read_expect("IRQ_ENABLE", IRQ_ENABLE, pattern & IRQ_BITS);
    write_ok("PART_MAP0", PART_MAP0, pattern);
    read_expect("PART_MAP0", PART_MAP0, pattern);
    write_ok("PART_MAP1", PART_MAP1, hi_pattern);
    read_expect("PART_MAP1", PART_MAP1, hi_pattern & PART_MAP1_BITS);
    for (int agent = 0; agent < 16; agent++) begin
      check($sformatf("cfg agent %0d partition", agent), 64'(cfg.agent_part[agent]),
            64'(pattern[2*agent+:2]));
    end
    for (int agent = 0; agent < 4; agent++) begin
      check($sformatf("cfg agent %0d partition", 16 + agent), 64'(cfg.agent_part[16+agent]),
            64'(hi_pattern[2*agent+:2]));
    end
    write_ok("QOS_CTRL", QOS_CTRL, pattern);
    read_expect("QOS_CTRL", QOS_CTRL, pattern & QOS_CTRL_BITS);
    check("cfg weight 0", 64'(cfg.qos_weight[0]), 64'(pattern[3:0]));
    check("cfg weight 1", 64'(cfg.qos_weight[1]), 64'(pattern[7:4]));
    check("cfg aging limit", 64'(cfg.aging_limit), 64'(pattern[25:16]));
    for (int p = 0; p < 4; p++) begin
      logic [31:0] mask;
      logic [31:0] limit;
      mask  = (p % 2 == 0) ? pattern : pattern ^ 32'h0000_0F0F;
      limit = (p % 2 == 0) ? hi_pattern : pattern;
      write_ok($sformatf("WAY_MASK%0d", p), WAY_MASK0 + 12'(4 * p), mask);
      read_expect($sformatf("WAY_MASK%0d", p), WAY_MASK0 + 12'(4 * p), mask & WAY_MASK_BITS);
      check($sformatf("cfg way_mask %0d", p), 64'(cfg.way_mask[p]), 64'(mask & WAY_MASK_BITS));
      write_ok($sformatf("POOL_LIMIT%0d", p), POOL_LIMIT0 + 12'(4 * p), limit);
      read_expect($sformatf("POOL_LIMIT%0d", p), POOL_LIMIT0 + 12'(4 * p), limit & POOL_LIMIT_BITS);
      check($sformatf("cfg pool_limit %0d", p), 64'(cfg.pool_limit[p]),
            ((limit & POOL_LIMIT_BITS) > 1024) ? 64'(1024) : 64'(limit & POOL_LIMIT_BITS));
    end
    write_ok("FLUSH_BASE_LO", FLUSH_BASE_LO, pattern);
    write_ok("FLUSH_BASE_HI", FLUSH_BASE_HI, hi_pattern);
    write_ok("FLUSH_LIMIT_LO", FLUSH_LIMIT_LO, hi_pattern);
    write_ok("FLUSH_LIMIT_HI", FLUSH_LIMIT_HI, pattern);
    read_expect("FLUSH_BASE_LO", FLUSH_BASE_LO, pattern);
    read_expect("FLUSH_BASE_HI", FLUSH_BASE_HI, hi_pattern & LINE_HI_BITS);
    read_expect("FLUSH_LIMIT_LO", FLUSH_LIMIT_LO, hi_pattern);
    read_expect("FLUSH_LIMIT_HI", FLUSH_LIMIT_HI, pattern & LINE_HI_BITS);
    check("maint flush base", 64'(maint.flush_base), {22'h0, hi_pattern[9:0], pattern});
    check("maint flush limit", 64'(maint.flush_limit), {22'h0, pattern[9:0], hi_pattern});
    write_ok("SCRUB_CTRL", SCRUB_CTRL, pattern);
    read_expect("SCRUB_CTRL", SCRUB_CTRL, pattern & SCRUB_CTRL_BITS);
    check("maint scrub enable", 64'(maint.scrub_enable), 64'(pattern[0]));
    check("maint scrub interval", 64'(maint.scrub_interval), 64'(pattern[31:16]));
    write_ok("STASH_CTRL", STASH_CTRL, pattern);
    read_expect("STASH_CTRL", STASH_CTRL, pattern & STASH_ENABLE_BITS);
    check("cfg stash enable", 64'(cfg.stash_enable), 64'(pattern[3:0]));
  endtask

  // Check the minimums and their sum limit
  task automatic check_trk_min();
    $display("csr: tracker minimums");
    write_ok("TRK_MIN0 108", TRK_MIN0, 32'hFFFF_FF6C);
    read_expect("TRK_MIN0", TRK_MIN0, 32'hFFFF_FF6C & TRK_MIN_BITS);
    check("cfg trk_min 0", 64'(cfg.trk_min[0]), 64'd108);
    write_refused("TRK_MIN1 1 over 108", TRK_MIN0 + 12'h4, 32'h1, 4'hF);
    read_expect("TRK_MIN1 after refusal", TRK_MIN0 + 12'h4, 32'h0);
    write_refused("TRK_MIN0 255", TRK_MIN0, 32'hFF, 4'hF);
    read_expect("TRK_MIN0 after refusal", TRK_MIN0, 32'h6C);
    write_ok("TRK_MIN0 27", TRK_MIN0, 32'd27);
    for (int p = 1; p < 4; p++) begin
      write_ok($sformatf("TRK_MIN%0d 27", p), TRK_MIN0 + 12'(4 * p), 32'd27);
    end
    for (int p = 0; p < 4; p++) begin
      read_expect($sformatf("TRK_MIN%0d", p), TRK_MIN0 + 12'(4 * p), 32'd27);
      check($sformatf("cfg trk_min %0d", p), 64'(cfg.trk_min[p]), 64'd27);
    end
    write_refused("TRK_MIN3 28", TRK_MIN0 + 12'hC, 32'd28, 4'hF);
    write_ok("TRK_MIN3 0", TRK_MIN0 + 12'hC, 32'd0);
    write_ok("TRK_MIN2 54", TRK_MIN0 + 12'h8, 32'd54);
    read_expect("TRK_MIN2", TRK_MIN0 + 12'h8, 32'd54);
    write_refused("TRK_MIN1 28", TRK_MIN0 + 12'h4, 32'd28, 4'hF);
    read_expect("TRK_MIN1 after refusal", TRK_MIN0 + 12'h4, 32'd27);
    for (int p = 0; p < 4; p++) begin
      write_ok($sformatf("TRK_MIN%0d 0", p), TRK_MIN0 + 12'(4 * p), 32'd0);
    end
  endtask

  // Check every refused access
  task automatic check_slave_errors();
    logic [11:0] unmapped[12];
    $display("csr: PSLVERR cases");

    // Refuse unmapped and unaligned addresses
    unmapped = '{
        12'h01C,
        12'h04C,
        12'h09C,
        12'h0B4,
        12'h0FC,
        12'h10C,
        12'h13C,
        12'h140,
        12'h800,
        12'hFFC,
        12'h041,
        12'h002
    };
    write_ok("PART_MAP0 before unmapped", PART_MAP0, 32'h1234_5678);
    foreach (unmapped[i]) begin
      read_refused($sformatf("unmapped 0x%03h", unmapped[i]), unmapped[i]);
      write_refused($sformatf("unmapped 0x%03h", unmapped[i]), unmapped[i], 32'hFFFF_FFFF, 4'hF);
    end
    read_expect("PART_MAP0 after unmapped writes", PART_MAP0, 32'h1234_5678);

    // Refuse writes to read-only registers
    write_refused("STATUS", STATUS, 32'hFFFF_FFFF, 4'hF);
    write_refused("ERR_LOG_INFO", ERR_LOG_INFO, 32'hFFFF_FFFF, 4'hF);
    write_refused("ERR_LOG_LINE_LO", ERR_LOG_LINE_LO, 32'hFFFF_FFFF, 4'hF);
    write_refused("ERR_LOG_LINE_HI", ERR_LOG_LINE_HI, 32'hFFFF_FFFF, 4'hF);
    for (int n = 0; n < 7; n++) begin
      write_refused($sformatf("ERR_COUNT%0d", n), ERR_COUNT0 + 12'(4 * n), 32'h1, 4'hF);
    end
    write_refused("POISON_COUNT", POISON_COUNT, 32'hFFFF_FFFF, 4'hF);
    for (int kind = 0; kind < 4; kind++) begin
      write_refused($sformatf("stash count %0d", kind), STASH_TAKEN + 12'(4 * kind), 32'h1, 4'hF);
    end
    for (int p = 0; p < 4; p++) begin
      write_refused($sformatf("OCC_TRK%0d", p), OCC_TRK0 + 12'(16 * p), 32'h1, 4'hF);
      write_refused($sformatf("OCC_SF%0d", p), OCC_SF0 + 12'(16 * p), 32'h1, 4'hF);
      write_refused($sformatf("OCC_POOL%0d", p), OCC_POOL0 + 12'(16 * p), 32'h1, 4'hF);
    end
    read_expect("STATUS after write", STATUS, STATUS_RESET);
    read_expect("ERR_LOG_INFO after write", ERR_LOG_INFO, 32'h0);
    read_expect("ERR_COUNT0 after write", ERR_COUNT0, 32'h0);

    // Refuse writes without all strobes
    write_ok("IRQ_ENABLE", IRQ_ENABLE, 32'h3A);
    write_refused("IRQ_ENABLE strobe 0x7", IRQ_ENABLE, 32'hFF, 4'h7);
    write_refused("IRQ_ENABLE strobe 0x1", IRQ_ENABLE, 32'hFF, 4'h1);
    write_refused("IRQ_ENABLE strobe 0x0", IRQ_ENABLE, 32'hFF, 4'h0);
    read_expect("IRQ_ENABLE after strobes", IRQ_ENABLE, 32'h3A);
    write_refused("WAY_MASK1 strobe 0xE", WAY_MASK0 + 12'h4, 32'h1, 4'hE);
    write_refused("FLUSH_CTRL strobe 0x1", FLUSH_CTRL, 32'h1, 4'h1);
    write_refused("ERR_CTRL strobe 0x1", ERR_CTRL, 32'h3, 4'h1);
    write_ok("STASH_CTRL", STASH_CTRL, 32'h5);
    write_refused("STASH_CTRL strobe 0x1", STASH_CTRL, 32'hA, 4'h1);
    write_refused("STASH_CTRL strobe 0x8", STASH_CTRL, 32'h8000_000A, 4'h8);
    read_expect("STASH_CTRL after strobes", STASH_CTRL, 32'h5);
    check("cfg stash enable after strobes", 64'(cfg.stash_enable), 64'h5);
    write_ok("STASH_CTRL off", STASH_CTRL, 32'h0);

    // Refuse an empty way mask
    for (int p = 0; p < 4; p++) begin
      write_ok($sformatf("WAY_MASK%0d", p), WAY_MASK0 + 12'(4 * p), 32'h0000_8001);
      write_refused($sformatf("WAY_MASK%0d zero", p), WAY_MASK0 + 12'(4 * p), 32'h0, 4'hF);
      write_refused($sformatf("WAY_MASK%0d zero field", p), WAY_MASK0 + 12'(4 * p), 32'hFFFF_0000,
                    4'hF);
      read_expect($sformatf("WAY_MASK%0d after refusal", p), WAY_MASK0 + 12'(4 * p), 32'h0000_8001);
      check($sformatf("cfg way_mask %0d", p), 64'(cfg.way_mask[p]), 64'h8001);
    end

    // Refuse a zero weight
    write_ok("QOS_CTRL", QOS_CTRL, 32'h0040_0023);
    write_refused("QOS_CTRL weight 0 zero", QOS_CTRL, 32'h0080_0010, 4'hF);
    write_refused("QOS_CTRL weight 1 zero", QOS_CTRL, 32'h0080_0001, 4'hF);
    write_refused("QOS_CTRL weights zero", QOS_CTRL, 32'h03FF_FF00, 4'hF);
    read_expect("QOS_CTRL after refusal", QOS_CTRL, 32'h0040_0023);

    // Ignore the protection type
    begin
      logic [31:0] unused;
      logic        slave_error;
      transfer(1'b1, QOS_CTRL, 32'h0080_0011, 4'hF, 3'b111, unused, slave_error);
      check("QOS_CTRL with pprot pslverr", 64'(slave_error), 64'(0));
      read_expect("QOS_CTRL after pprot write", QOS_CTRL, QOS_CTRL_RESET);
    end
  endtask

  // Check the maintenance commands and their refusal while busy
  task automatic check_maintenance();
    int unsigned pulses;
    $display("csr: maintenance commands");
    write_ok("FLUSH_BASE_LO", FLUSH_BASE_LO, 32'h1111_2222);
    write_ok("FLUSH_BASE_HI", FLUSH_BASE_HI, 32'h0000_0133);
    write_ok("FLUSH_LIMIT_LO", FLUSH_LIMIT_LO, 32'h4444_5555);
    write_ok("FLUSH_LIMIT_HI", FLUSH_LIMIT_HI, 32'h0000_0266);

    // Pulse a flush start once
    pulses = flush_pulses;
    write_ok("FLUSH_CTRL start", FLUSH_CTRL, 32'h1);
    @(negedge clk);
    check("flush start pulses", 64'(flush_pulses - pulses), 64'(1));
    check("maint flush base", 64'(maint.flush_base), 64'h133_1111_2222);
    check("maint flush limit", 64'(maint.flush_limit), 64'h266_4444_5555);
    write_ok("FLUSH_CTRL without start", FLUSH_CTRL, 32'h0);
    check("flush start pulses without start", 64'(flush_pulses - pulses), 64'(1));

    // Pulse a poisoned-way clear once
    pulses = poison_clear_pulses;
    write_ok("POISON_CLEAR start", POISON_CLEAR, 32'h1);
    @(negedge clk);
    check("poison clear pulses", 64'(poison_clear_pulses - pulses), 64'(1));
    write_ok("POISON_CLEAR without start", POISON_CLEAR, 32'hFFFF_FFFE);
    check("poison clear pulses without start", 64'(poison_clear_pulses - pulses), 64'(1));

    // Refuse the flush and clear registers while either runs
    for (int busy = 0; busy < 2; busy++) begin
      string name;
      name = (busy == 0) ? "flush busy" : "poison clear busy";
      @(negedge clk);
      status.flush_busy = (busy == 0);
      status.poison_clear_busy = (busy == 1);
      pulses = flush_pulses + poison_clear_pulses;
      write_refused({"FLUSH_BASE_LO ", name}, FLUSH_BASE_LO, 32'h0, 4'hF);
      write_refused({"FLUSH_BASE_HI ", name}, FLUSH_BASE_HI, 32'h0, 4'hF);
      write_refused({"FLUSH_LIMIT_LO ", name}, FLUSH_LIMIT_LO, 32'h0, 4'hF);
      write_refused({"FLUSH_LIMIT_HI ", name}, FLUSH_LIMIT_HI, 32'h0, 4'hF);
      write_refused({"FLUSH_CTRL ", name}, FLUSH_CTRL, 32'h1, 4'hF);
      write_refused({"POISON_CLEAR ", name}, POISON_CLEAR, 32'h1, 4'hF);
      @(negedge clk);
      check({"pulses while ", name}, 64'(flush_pulses + poison_clear_pulses), 64'(pulses));
      read_expect({"FLUSH_BASE_LO ", name}, FLUSH_BASE_LO, 32'h1111_2222);
      read_expect({"FLUSH_BASE_HI ", name}, FLUSH_BASE_HI, 32'h0000_0133);
      read_expect({"FLUSH_LIMIT_LO ", name}, FLUSH_LIMIT_LO, 32'h4444_5555);
      read_expect({"FLUSH_LIMIT_HI ", name}, FLUSH_LIMIT_HI, 32'h0000_0266);
      write_ok({"SCRUB_CTRL ", name}, SCRUB_CTRL, 32'h0040_0001);
      read_expect({"SCRUB_CTRL ", name}, SCRUB_CTRL, 32'h0040_0001);
      write_ok({"ERR_CTRL ", name}, ERR_CTRL, 32'h0);
      @(negedge clk);
      status.flush_busy = 1'b0;
      status.poison_clear_busy = 1'b0;
    end
    write_ok("FLUSH_BASE_LO after busy", FLUSH_BASE_LO, 32'h0);
    read_expect("FLUSH_BASE_LO after busy", FLUSH_BASE_LO, 32'h0);
  endtask

  // Check the status and occupancy registers
  task automatic check_status();
    $display("csr: status and occupancy");
    @(negedge clk);
    status.init_done    = 1'b1;
    status.scrub_busy   = 1'b1;
    status.trk_free     = 8'h55;
    status.vic_free     = 5'h0A;
    status.poison_count = 16'hBEEF;
    status.occ_trk      = {8'h44, 8'h33, 8'h22, 8'h11};
    status.occ_sf       = {16'h8004, 16'h7003, 16'h6002, 16'h5001};
    status.occ_pool     = {11'h7FF, 11'h400, 11'h123, 11'h001};
    read_expect("STATUS fields", STATUS, 32'h000A_5505);
    read_expect("POISON_COUNT", POISON_COUNT, 32'h0000_BEEF);
    read_expect("OCC_TRK0", OCC_TRK0, 32'h11);
    read_expect("OCC_TRK3", OCC_TRK0 + 12'h30, 32'h44);
    read_expect("OCC_SF1", OCC_SF0 + 12'h10, 32'h6002);
    read_expect("OCC_SF3", OCC_SF0 + 12'h30, 32'h8004);
    read_expect("OCC_POOL2", OCC_POOL0 + 12'h20, 32'h400);
    read_expect("OCC_POOL3", OCC_POOL0 + 12'h30, 32'h7FF);
    read_expect("OCC_POOL0", OCC_POOL0, 32'h001);
    read_expect("OCC_TRK1", OCC_TRK0 + 12'h10, 32'h22);
    @(negedge clk);
    status.flush_busy        = 1'b1;
    status.poison_clear_busy = 1'b1;
    status.scrub_busy        = 1'b0;
    status.init_done         = 1'b0;
    read_expect("STATUS busy fields", STATUS, 32'h000A_550A);
    @(negedge clk);
    status_reset();
    read_expect("STATUS restored", STATUS, STATUS_RESET);
  endtask

  // Check the first-error log, the counts and the interrupt
  task automatic check_errors();
    err_event_t [NUM_ERR_SOURCES-1:0]       events;
    logic       [                6:0][31:0] expected_counts;
    $display("csr: error log, counts and irq");

    // Log one protocol error
    events    = '0;
    events[3] = make_event(4'd11, 5'd17, 11'h5A5, 4'hC, 42'h2AB_CDEF_0123);
    pulse_events(events);
    read_expect("ERR_LOG_INFO first", ERR_LOG_INFO, info_word(
                4'd11, 5'd17, 11'h5A5, 4'hC, 3'd3, 1'b0));
    read_expect("ERR_LOG_LINE_LO first", ERR_LOG_LINE_LO, 32'hCDEF_0123);
    read_expect("ERR_LOG_LINE_HI first", ERR_LOG_LINE_HI, 32'h0000_02AB);
    read_expect("IRQ_STATUS protocol", IRQ_STATUS, IRQ_PROTOCOL);
    read_expect("ERR_COUNT6", ERR_COUNT0 + 12'h18, 32'd1);
    check("irq on protocol", 64'(irq), 64'(1));

    // Keep the first error over later ones
    events    = '0;
    events[0] = make_event(4'd1, 5'd0, 11'h001, 4'h1, 42'h1);
    pulse_events(events);
    read_expect("ERR_LOG_INFO kept", ERR_LOG_INFO, info_word(4'd11, 5'd17, 11'h5A5, 4'hC, 3'd3, 1'b1
                ));
    read_expect("ERR_LOG_LINE_LO kept", ERR_LOG_LINE_LO, 32'hCDEF_0123);
    read_expect("ERR_COUNT0", ERR_COUNT0, 32'd1);
    read_expect("IRQ_STATUS two", IRQ_STATUS, IRQ_PROTOCOL | IRQ_SF_SBE);

    // Clear the log only
    write_ok("ERR_CTRL clear log", ERR_CTRL, 32'h1);
    read_expect("ERR_LOG_INFO cleared", ERR_LOG_INFO, 32'h0);
    read_expect("ERR_LOG_LINE_LO cleared", ERR_LOG_LINE_LO, 32'h0);
    read_expect("ERR_LOG_LINE_HI cleared", ERR_LOG_LINE_HI, 32'h0);
    read_expect("ERR_COUNT0 kept", ERR_COUNT0, 32'd1);
    read_expect("ERR_COUNT6 kept", ERR_COUNT0 + 12'h18, 32'd1);

    // Log the lowest source of one cycle
    events    = '0;
    events[6] = make_event(4'd2, 5'd0, 11'h7FF, 4'hF, 42'h3FF_FFFF_FFFF);
    events[2] = make_event(4'd7, 5'd3, 11'h000, 4'h0, 42'h155_5555_5555);
    events[5] = make_event(4'd14, 5'd19, 11'h0, 4'h0, 42'h0);
    pulse_events(events);
    read_expect("ERR_LOG_INFO lowest source", ERR_LOG_INFO, info_word(
                4'd7, 5'd3, 11'h0, 4'h0, 3'd2, 1'b1));
    read_expect("ERR_LOG_LINE_LO lowest source", ERR_LOG_LINE_LO, 32'h5555_5555);
    read_expect("ERR_LOG_LINE_HI lowest source", ERR_LOG_LINE_HI, 32'h0000_0155);
    read_expect("ERR_COUNT1 one cycle", ERR_COUNT0 + 12'h04, 32'd1);
    read_expect("ERR_COUNT5 one cycle", ERR_COUNT0 + 12'h14, 32'd1);
    read_expect("ERR_COUNT6 one cycle", ERR_COUNT0 + 12'h18, 32'd2);

    // Clear the counts only
    write_ok("ERR_CTRL clear counts", ERR_CTRL, 32'h2);
    for (int n = 0; n < 7; n++) begin
      read_expect($sformatf("ERR_COUNT%0d cleared", n), ERR_COUNT0 + 12'(4 * n), 32'h0);
    end
    read_expect("ERR_LOG_INFO after count clear", ERR_LOG_INFO, info_word(
                4'd7, 5'd3, 11'h0, 4'h0, 3'd2, 1'b1));

    // Count every code by class
    write_ok("ERR_CTRL clear both", ERR_CTRL, 32'h3);
    write_ok("IRQ_STATUS clear", IRQ_STATUS, 32'hFF);
    for (int code = 1; code <= 15; code++) begin
      events    = '0;
      events[code%8] = make_event(4'(code), 5'(code), 11'(code), 4'(code), 42'(code));
      pulse_events(events);
    end
    expected_counts = {32'd5, 32'd3, 32'd1, 32'd1, 32'd1, 32'd3, 32'd1};
    for (int n = 0; n < 7; n++) begin
      read_expect($sformatf("ERR_COUNT%0d by class", n), ERR_COUNT0 + 12'(4 * n),
                  expected_counts[n]);
    end
    read_expect("ERR_LOG_INFO code 1 first", ERR_LOG_INFO, info_word(
                4'd1, 5'd1, 11'd1, 4'd1, 3'd1, 1'b1));
    read_expect("IRQ_STATUS every class", IRQ_STATUS, 32'h3F);

    // Count eight events of one class in one cycle
    events = '0;
    for (int source = 0; source < 8; source++) begin
      events[source] = make_event(4'd10 + 4'(source % 5), 5'(source), 11'h0, 4'h0, 42'h0);
    end
    pulse_events(events);
    read_expect("ERR_COUNT6 eight at once", ERR_COUNT0 + 12'h18, 32'd13);

    // Count several events of one source in one cycle
    @(negedge clk);
    err[1]           = make_event(4'd13, 5'd6, 11'h0, 4'h0, 42'h0);
    extra_hits[1][6] = 4'd2;
    extra_hits[1][5] = 4'd1;
    @(negedge clk);
    err        = '0;
    extra_hits = '0;
    read_expect("ERR_COUNT6 three of one source", ERR_COUNT0 + 12'h18, 32'd16);
    read_expect("ERR_COUNT5 one more of that source", ERR_COUNT0 + 12'h14, 32'd4);

    // Flag a single event into an empty log as no overflow
    write_ok("ERR_CTRL clear log for overflow", ERR_CTRL, 32'h1);
    events    = '0;
    events[4] = make_event(4'd5, 5'd0, 11'h12, 4'h3, 42'h0);
    pulse_events(events);
    read_expect("ERR_LOG_INFO single event", ERR_LOG_INFO, info_word(
                4'd5, 5'd0, 11'h12, 4'h3, 3'd4, 1'b0));

    // Flag two events of one source into an empty log as an overflow
    write_ok("ERR_CTRL clear log for two events", ERR_CTRL, 32'h1);
    read_expect("ERR_LOG_INFO overflow cleared", ERR_LOG_INFO, 32'h0);
    @(negedge clk);
    err[6]           = make_event(4'd6, 5'd0, 11'h0, 4'h0, 42'h0);
    extra_hits[6][4] = 4'd1;
    @(negedge clk);
    err        = '0;
    extra_hits = '0;
    read_expect("ERR_LOG_INFO two events of one source", ERR_LOG_INFO, info_word(
                4'd6, 5'd0, 11'h0, 4'h0, 3'd6, 1'b1));

    // Raise no interrupt for a data buffer correction
    write_ok("IRQ_STATUS clear", IRQ_STATUS, 32'hFF);
    write_ok("IRQ_ENABLE all", IRQ_ENABLE, 32'hFF);
    events    = '0;
    events[7] = make_event(4'd15, 5'd0, 11'h0, 4'h0, 42'h0);
    pulse_events(events);
    read_expect("IRQ_STATUS after code 15", IRQ_STATUS, 32'h0);
    read_expect("ERR_COUNT3 after code 15", ERR_COUNT0 + 12'h0C, 32'd2);
    check("irq after code 15", 64'(irq), 64'(0));

    // Clear single IRQ_STATUS bits
    write_ok("IRQ_ENABLE reset value", IRQ_ENABLE, 32'h3A);
    events = '0;
    events[0] = make_event(4'd1, 5'd0, 11'h0, 4'h0, 42'h0);
    events[1] = make_event(4'd3, 5'd0, 11'h0, 4'h0, 42'h0);
    events[2] = make_event(4'd5, 5'd0, 11'h0, 4'h0, 42'h0);
    events[3] = make_event(4'd6, 5'd0, 11'h0, 4'h0, 42'h0);
    events[4] = make_event(4'd9, 5'd0, 11'h0, 4'h0, 42'h0);
    events[5] = make_event(4'd12, 5'd0, 11'h0, 4'h0, 42'h0);
    pulse_events(events);
    read_expect("IRQ_STATUS six", IRQ_STATUS,
                IRQ_SF_SBE | IRQ_SF_DBE | IRQ_FMP_DBE | IRQ_DBUF_DBE | IRQ_AXI_ERR | IRQ_PROTOCOL);
    write_ok("IRQ_STATUS write zero", IRQ_STATUS, 32'h0);
    read_expect("IRQ_STATUS unchanged", IRQ_STATUS, 32'h3F);
    write_ok("IRQ_STATUS clear 0x05", IRQ_STATUS, 32'h05);
    read_expect("IRQ_STATUS partly cleared", IRQ_STATUS, 32'h3A);
    check("irq with enabled bits", 64'(irq), 64'(1));
    write_ok("IRQ_STATUS clear 0x3A", IRQ_STATUS, 32'h3A);
    read_expect("IRQ_STATUS clear", IRQ_STATUS, 32'h0);
    check("irq after clear", 64'(irq), 64'(0));

    // Hold irq low for a disabled bit until it is enabled
    events    = '0;
    events[4] = make_event(4'd1, 5'd0, 11'h0, 4'h0, 42'h0);
    pulse_events(events);
    read_expect("IRQ_STATUS SF_SBE", IRQ_STATUS, IRQ_SF_SBE);
    check("irq with SF_SBE disabled", 64'(irq), 64'(0));
    write_ok("IRQ_ENABLE SF_SBE", IRQ_ENABLE, IRQ_SF_SBE);
    check("irq with SF_SBE enabled", 64'(irq), 64'(1));
    write_ok("IRQ_STATUS clear SF_SBE", IRQ_STATUS, IRQ_SF_SBE);
    check("irq after SF_SBE clear", 64'(irq), 64'(0));

    // Set the done bits from status pulses
    @(negedge clk);
    status.flush_done = 1'b1;
    @(negedge clk);
    status.flush_done        = 1'b0;
    status.poison_clear_done = 1'b1;
    @(negedge clk);
    status.poison_clear_done = 1'b0;
    read_expect("IRQ_STATUS done bits", IRQ_STATUS, IRQ_FLUSH_DONE | IRQ_POISON_CLEAR_DONE);
    check("irq with done bits disabled", 64'(irq), 64'(0));
    write_ok("IRQ_ENABLE POISON_CLEAR_DONE", IRQ_ENABLE, IRQ_POISON_CLEAR_DONE);
    check("irq with POISON_CLEAR_DONE", 64'(irq), 64'(1));
    write_ok("IRQ_STATUS clear POISON_CLEAR_DONE", IRQ_STATUS, IRQ_POISON_CLEAR_DONE);
    check("irq after POISON_CLEAR_DONE clear", 64'(irq), 64'(0));
    write_ok("IRQ_ENABLE FLUSH_DONE", IRQ_ENABLE, IRQ_FLUSH_DONE);
    check("irq with FLUSH_DONE", 64'(irq), 64'(1));

    // Keep a bit set by an event that meets its clear
    access_flush_done = 1'b1;
    write_ok("IRQ_STATUS clear meeting FLUSH_DONE", IRQ_STATUS, IRQ_FLUSH_DONE);
    read_expect("IRQ_STATUS set wins", IRQ_STATUS, IRQ_FLUSH_DONE);
    write_ok("IRQ_STATUS clear FLUSH_DONE", IRQ_STATUS, IRQ_FLUSH_DONE);
    read_expect("IRQ_STATUS cleared", IRQ_STATUS, 32'h0);
    check("irq after FLUSH_DONE clear", 64'(irq), 64'(0));

    // Log and count an event that meets the clear
    access_err    = '0;
    access_err[1] = make_event(4'd8, 5'd2, 11'h3, 4'h4, 42'h5);
    write_ok("ERR_CTRL clear meeting an event", ERR_CTRL, 32'h3);
    read_expect("ERR_LOG_INFO event at clear", ERR_LOG_INFO, info_word(
                4'd8, 5'd2, 11'h3, 4'h4, 3'd1, 1'b0));
    read_expect("ERR_LOG_LINE_LO event at clear", ERR_LOG_LINE_LO, 32'h5);
    read_expect("ERR_COUNT5 event at clear", ERR_COUNT0 + 12'h14, 32'd1);
    read_expect("ERR_COUNT6 cleared", ERR_COUNT0 + 12'h18, 32'd0);
    read_expect("IRQ_STATUS event at clear", IRQ_STATUS, IRQ_AXI_ERR);

    // Saturate a count loaded through the hierarchy
    $display("csr: count saturation (count preloaded through the hierarchy)");
    @(negedge clk);
    force u_csr.count_q = {32'd0, 32'hFFFF_FFFD, 160'd0};
    @(negedge clk);
    release u_csr.count_q;
    read_expect("ERR_COUNT5 preloaded", ERR_COUNT0 + 12'h14, 32'hFFFF_FFFD);
    events    = '0;
    events[0] = make_event(4'd7, 5'd0, 11'h0, 4'h0, 42'h0);
    events[3] = make_event(4'd8, 5'd0, 11'h0, 4'h0, 42'h0);
    events[7] = make_event(4'd9, 5'd0, 11'h0, 4'h0, 42'h0);
    pulse_events(events);
    read_expect("ERR_COUNT5 saturated", ERR_COUNT0 + 12'h14, 32'hFFFF_FFFF);
    pulse_events(events);
    read_expect("ERR_COUNT5 stays saturated", ERR_COUNT0 + 12'h14, 32'hFFFF_FFFF);
    write_ok("ERR_CTRL clear counts", ERR_CTRL, 32'h2);
    read_expect("ERR_COUNT5 after clear", ERR_COUNT0 + 12'h14, 32'h0);
  endtask

  // Reset in the middle of a transfer sequence
  task automatic check_reset_mid_access();
    $display("csr: reset in the middle of an access sequence");
    write_ok("WAY_MASK2", WAY_MASK0 + 12'h8, 32'h0000_00F0);
    write_ok("PART_MAP1", PART_MAP1, 32'h0000_00E4);
    write_ok("TRK_MIN1", TRK_MIN0 + 12'h4, 32'd9);
    write_ok("SCRUB_CTRL", SCRUB_CTRL, 32'h0002_0001);
    write_ok("IRQ_ENABLE", IRQ_ENABLE, 32'hFF);
    write_ok("STASH_CTRL", STASH_CTRL, 32'h0000_000C);
    @(negedge clk);
    stash_hits = {4{2'd2}};
    @(negedge clk);
    stash_hits = '0;
    read_expect("STASH_DROPPED before reset", STASH_DROPPED, 32'd2);
    pulse_events({NUM_ERR_SOURCES{make_event(4'd13, 5'd4, 11'h0, 4'h0, 42'h0)}});
    check("irq before reset", 64'(irq), 64'(1));

    // Start a write and enter reset in its access phase
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = WAY_MASK0;
    apb_pwdata  = 32'h0000_0003;
    apb_pstrb   = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    rst_n       = 1'b0;
    #1;
    check("pready in reset", 64'(apb_pready), 64'(0));
    check("pslverr in reset", 64'(apb_pslverr), 64'(0));

    // Hold the access through reset
    repeat (3) begin
      @(negedge clk);
      check("pready held low in reset", 64'(apb_pready), 64'(0));
    end
    check("irq in reset", 64'(irq), 64'(0));
    bus_idle();
    repeat (2) @(negedge clk);

    // Start an access in the first cycle after reset ends
    rst_n       = 1'b1;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = WAY_MASK0;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    check("wait state first access after reset", 64'(apb_pready), 64'(0));
    @(negedge clk);
    #1;
    check("pready first access after reset", 64'(apb_pready), 64'(1));
    check("pslverr first access after reset", 64'(apb_pslverr), 64'(0));
    check("WAY_MASK0 first access after reset", 64'(apb_prdata), 64'(WAY_MASK_RESET));
    @(negedge clk);
    bus_idle();
    check_reset_values("after reset in mid-sequence");
  endtask

  // Enter reset in the completing cycle of a write
  task automatic check_reset_at_completion();
    $display("csr: reset in the completing cycle of a write");
    write_ok("WAY_MASK1", WAY_MASK0 + 12'h4, 32'h0000_0F00);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = WAY_MASK0 + 12'h4;
    apb_pwdata  = 32'h0000_0030;
    apb_pstrb   = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check("pready in the completing cycle in reset", 64'(apb_pready), 64'(0));
    @(negedge clk);
    bus_idle();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check("cfg way_mask 1 after a write cut by reset", 64'(cfg.way_mask[1]), 64'hFFFF);
    read_expect("WAY_MASK1 after a write cut by reset", WAY_MASK0 + 12'h4, WAY_MASK_RESET);
  endtask

  // Read the four stash counts
  task automatic expect_stash_counts(input string what,
                                     input logic [NUM_STASH_EVENTS-1:0][31:0] expected);
    read_expect({"STASH_TAKEN ", what}, STASH_TAKEN, expected[shn_pkg::STASH_TAKEN]);
    read_expect({"STASH_DECLINED ", what}, STASH_DECLINED, expected[shn_pkg::STASH_DECLINED]);
    read_expect({"STASH_DROPPED ", what}, STASH_DROPPED, expected[shn_pkg::STASH_DROPPED]);
    read_expect({"STASH_CANCELLED ", what}, STASH_CANCELLED, expected[shn_pkg::STASH_CANCELLED]);
  endtask

  // Check the stash counts, their clear and their saturation
  task automatic check_stash_counts();
    logic [NUM_STASH_EVENTS-1:0][31:0] expected;
    logic [NUM_STASH_EVENTS-1:0][ 1:0] hits;
    $display("csr: stash counts");
    write_ok("STASH_CTRL clear counts", STASH_CTRL, STASH_CLEAR_COUNTS);
    expected = '0;
    expect_stash_counts("cleared", expected);

    // Count zero to three events of each kind a cycle
    for (int step = 0; step < 40; step++) begin
      for (int kind = 0; kind < NUM_STASH_EVENTS; kind++) begin
        hits[kind] = 2'((step * (kind + 1) + kind) % 4);
        expected[kind] = expected[kind] + 32'(hits[kind]);
      end
      @(negedge clk);
      stash_hits = hits;
    end
    @(negedge clk);
    stash_hits = '0;
    expect_stash_counts("after counting", expected);

    // Keep them over an error count clear
    write_ok("ERR_CTRL clear both", ERR_CTRL, 32'h3);
    expect_stash_counts("after ERR_CTRL clear", expected);

    // Set the enables and clear the counts in one write, reading CLEAR_COUNTS as 0
    write_ok("STASH_CTRL enable and clear", STASH_CTRL, STASH_CLEAR_COUNTS | 32'h0000_0009);
    read_expect("STASH_CTRL after clear", STASH_CTRL, 32'h0000_0009);
    check("cfg stash enable with clear", 64'(cfg.stash_enable), 64'h9);
    expected = '0;
    expect_stash_counts("after STASH_CTRL clear", expected);

    // Change the enables without clearing
    for (int kind = 0; kind < NUM_STASH_EVENTS; kind++) begin
      @(negedge clk);
      stash_hits = '0;
      stash_hits[kind] = 2'(kind % 3 + 1);
      expected[kind] = 32'(kind % 3 + 1);
    end
    @(negedge clk);
    stash_hits = '0;
    write_ok("STASH_CTRL enable only", STASH_CTRL, 32'hFFFF_FFF6 & ~STASH_CLEAR_COUNTS);
    read_expect("STASH_CTRL enable only", STASH_CTRL, 32'h0000_0006);
    check("cfg stash enable only", 64'(cfg.stash_enable), 64'h6);
    expect_stash_counts("kept over an enable write", expected);

    // Count outcomes that meet the clear
    access_stash_hits = {2'd1, 2'd2, 2'd3, 2'd1};
    write_ok("STASH_CTRL clear meeting outcomes", STASH_CTRL, STASH_CLEAR_COUNTS);
    expected = {32'd1, 32'd2, 32'd3, 32'd1};
    expect_stash_counts("outcomes at clear", expected);

    // Saturate the counts loaded through the hierarchy
    $display("csr: stash count saturation (counts preloaded through the hierarchy)");
    @(negedge clk);
    force u_csr.stash_count_q = {4{32'hFFFF_FFFD}};
    @(negedge clk);
    release u_csr.stash_count_q;
    expected = {4{32'hFFFF_FFFD}};
    expect_stash_counts("preloaded", expected);
    @(negedge clk);
    stash_hits = {2'd3, 2'd2, 2'd3, 2'd1};
    @(negedge clk);
    stash_hits = '0;
    expected   = {32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFE};
    expect_stash_counts("near saturation", expected);
    @(negedge clk);
    stash_hits = {4{2'd3}};
    @(negedge clk);
    stash_hits = '0;
    expected   = {4{32'hFFFF_FFFF}};
    expect_stash_counts("saturated", expected);
    write_ok("STASH_CTRL clear after saturation", STASH_CTRL, STASH_CLEAR_COUNTS);
    expected = '0;
    expect_stash_counts("cleared after saturation", expected);
  endtask

  // Check the stash mark of the error log
  task automatic check_stash_log();
    err_event_t [NUM_ERR_SOURCES-1:0] events;
    $display("csr: stash mark in ERR_LOG_INFO");
    write_ok("ERR_CTRL clear both", ERR_CTRL, 32'h3);

    // Log a refused stash field of the trackers
    events          = '0;
    events[1]       = make_event(4'd11, 5'd18, 11'h0, 4'h0, 42'h3A5_0F0F_1234);
    events[1].stash = 1'b1;
    pulse_events(events);
    read_expect("ERR_LOG_INFO stash", ERR_LOG_INFO, info_word(4'd11, 5'd18, 11'h0, 4'h0, 3'd1, 1'b0
                ) | LOG_STASH);
    read_expect("ERR_LOG_LINE_LO stash", ERR_LOG_LINE_LO, 32'h0F0F_1234);
    read_expect("ERR_LOG_LINE_HI stash", ERR_LOG_LINE_HI, 32'h0000_03A5);
    read_expect("ERR_COUNT6 stash", ERR_COUNT0 + 12'h18, 32'd1);

    // Keep the mark while later errors overflow the log
    events    = '0;
    events[0] = make_event(4'd11, 5'd2, 11'h0, 4'h0, 42'h1);
    pulse_events(events);
    read_expect("ERR_LOG_INFO stash kept", ERR_LOG_INFO, info_word(
                4'd11, 5'd18, 11'h0, 4'h0, 3'd1, 1'b1) | LOG_STASH);
    read_expect("ERR_COUNT6 after a plain code 11", ERR_COUNT0 + 12'h18, 32'd2);

    // Log a plain code 11 without the mark after a clear
    write_ok("ERR_CTRL clear log", ERR_CTRL, 32'h1);
    pulse_events(events);
    read_expect("ERR_LOG_INFO plain code 11", ERR_LOG_INFO, info_word(
                4'd11, 5'd2, 11'h0, 4'h0, 3'd0, 1'b0));
    write_ok("ERR_CTRL clear both after stash", ERR_CTRL, 32'h3);
  endtask

  // Check that the trackers' refused stash field is logged as code 11 with the stash mark
  task automatic check_stash_collect();
    $display("csr: refused stash field in the error collection");

    // Name the request a cycle ahead of its event
    for (int step = 0; step < 3; step++) begin
      @(negedge clk);
      collect_request_agent = 5'd19 - 5'(step);
      collect_request_line  = 42'h2A5_5A5A_1234 + 42'(step);
      collect_trk_events    = '0;
      @(negedge clk);
      collect_request_agent = '0;
      collect_request_line  = '0;
      collect_trk_events    = (step == 1) ? 9'b0_0000_0010 : (step == 2) ? 9'b0_0100_0010 : 9'b0_0100_0000;
      #1;
      check($sformatf("collect %0d valid", step), 64'(collect_errors[1].valid), 64'(1));
      check($sformatf("collect %0d code", step), 64'(collect_errors[1].code), 64'd11);
      check($sformatf("collect %0d stash mark", step), 64'(collect_errors[1].stash),
            64'(step == 0));
      check($sformatf("collect %0d agent", step), 64'(collect_errors[1].agent),
            64'(5'd19 - 5'(step)));
      check($sformatf("collect %0d line", step), 64'(collect_errors[1].line),
            64'(42'h2A5_5A5A_1234 + 42'(step)));
      check($sformatf("collect %0d set and way", step), 64'({
            collect_errors[1].set, collect_errors[1].way}), 64'(0));
      check($sformatf("collect %0d protocol hits", step), 64'(collect_hits[1][6]),
            64'((step == 2) ? 2 : 1));
      check($sformatf("collect %0d other hits", step), 64'(collect_hits[1][5:0]), 64'(0));
      for (int source = 0; source < NUM_ERR_SOURCES; source++) begin
        if (source != 1) begin
          check($sformatf("collect %0d source %0d quiet", step, source),
                64'(collect_errors[source].valid), 64'(0));
        end
      end
    end
    @(negedge clk);
    collect_trk_events = '0;
  endtask

  // Keep the decision of the first access cycle when the walker finishes in the wait state
  task automatic check_refusal_held();
    logic [31:0] unused;
    logic        slave_error;
    $display("csr: refusal decided before the walker finishes");
    write_ok("FLUSH_BASE_LO", FLUSH_BASE_LO, 32'h0000_1000);
    @(negedge clk);
    status.flush_busy = 1'b1;
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = FLUSH_BASE_LO;
    apb_pwdata  = 32'h0000_2000;
    apb_pstrb   = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    @(negedge clk);
    status.flush_busy = 1'b0;
    #1;
    check("pready after the walker finished", 64'(apb_pready), 64'(1));
    check("pslverr after the walker finished", 64'(apb_pslverr), 64'(1));
    @(negedge clk);
    bus_idle();
    read_expect("FLUSH_BASE_LO after a refusal held", FLUSH_BASE_LO, 32'h0000_1000);
    transfer(1'b1, FLUSH_BASE_LO, 32'h0, 4'hF, 3'b000, unused, slave_error);
    check("FLUSH_BASE_LO write when idle", 64'(slave_error), 64'(0));
  endtask

  // Continue an access phase held through reset in the first cycle after reset
  task automatic check_access_at_reset_exit();
    $display("csr: access phase held through reset");
    write_ok("PART_MAP0", PART_MAP0, 32'hFFFF_FFFF);
    @(negedge clk);
    rst_n       = 1'b0;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = QOS_CTRL;
    apb_pwdata  = 32'h0010_0032;
    apb_pstrb   = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    check("pready held in reset", 64'(apb_pready), 64'(0));
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check("wait state at reset exit", 64'(apb_pready), 64'(0));
    check("cfg weight 1 before completion", 64'(cfg.qos_weight[1]), 64'(1));
    @(negedge clk);
    #1;
    check("pready after reset exit", 64'(apb_pready), 64'(1));
    check("pslverr after reset exit", 64'(apb_pslverr), 64'(0));
    @(negedge clk);
    bus_idle();
    read_expect("QOS_CTRL written at reset exit", QOS_CTRL, 32'h0010_0032);
    read_expect("PART_MAP0 reset", PART_MAP0, 32'h0);
    check("cfg weight 1 at reset exit", 64'(cfg.qos_weight[1]), 64'(3));
    check("cfg aging at reset exit", 64'(cfg.aging_limit), 64'(16));
  endtask

  // Check the limits that follow the block's sizes
  // The register block's minimum sum is the trackers less one reserve per agent.
  task automatic check_size_limits();
    int unsigned limit;
    limit = TRACKERS - NUM_AGENTS;
    $display("csr: size limits at %0d trackers and %0d pool vectors, minimum sum %0d", TRACKERS,
             POOL_VECTORS, limit);
    read_expect("POOL_LIMIT0 at reset", POOL_LIMIT0, 32'(POOL_VECTORS));
    check("cfg pool_limit 0 at reset", 64'(cfg.pool_limit[0]), 64'(POOL_VECTORS));

    // Minimums beyond the trackers
    if (limit < 60) begin
      write_refused("TRK_MIN0 60", TRK_MIN0, 32'd60, 4'hF);
      read_expect("TRK_MIN0 after refusal of 60", TRK_MIN0, 32'h0);
      check("cfg trk_min 0 after refusal of 60", 64'(cfg.trk_min[0]), 64'd0);
    end
    write_refused("TRK_MIN0 one over the sum", TRK_MIN0, 32'(limit + 1), 4'hF);
    write_ok("TRK_MIN0 at the sum", TRK_MIN0, 32'(limit));
    check("cfg trk_min 0 at the sum", 64'(cfg.trk_min[0]), 64'(limit));
    write_refused("TRK_MIN3 1 over the sum", TRK_MIN0 + 12'hC, 32'd1, 4'hF);
    write_ok("TRK_MIN0 0", TRK_MIN0, 32'd0);

    // Spread the sum over the partitions
    for (int unsigned p = 0; p < 4; p++) begin
      write_ok($sformatf("TRK_MIN%0d quarter", p), TRK_MIN0 + 12'(4 * p), 32'(limit / 4));
    end
    write_ok("TRK_MIN3 rest", TRK_MIN0 + 12'hC, 32'(limit - 3 * (limit / 4)));
    write_refused("TRK_MIN2 one more", TRK_MIN0 + 12'h8, 32'(limit / 4 + 1), 4'hF);
    for (int unsigned p = 0; p < 4; p++) begin
      write_ok($sformatf("TRK_MIN%0d 0", p), TRK_MIN0 + 12'(4 * p), 32'd0);
    end

    // Pool limits above the pool
    write_ok("POOL_LIMIT1 over the pool", POOL_LIMIT0 + 12'h4, 32'(POOL_VECTORS + 1));
    read_expect("POOL_LIMIT1 over the pool", POOL_LIMIT0 + 12'h4, 32'(POOL_VECTORS + 1));
    check("cfg pool_limit 1 over the pool", 64'(cfg.pool_limit[1]), 64'(POOL_VECTORS));
    write_ok("POOL_LIMIT1 below the pool", POOL_LIMIT0 + 12'h4, 32'(POOL_VECTORS - 1));
    check("cfg pool_limit 1 below the pool", 64'(cfg.pool_limit[1]), 64'(POOL_VECTORS - 1));
    write_ok("POOL_LIMIT1 back", POOL_LIMIT0 + 12'h4, 32'(POOL_VECTORS));
  endtask

  // Run the test
  initial begin
    errors                = 0;
    checks                = 0;
    cycle                 = 0;
    flush_pulses          = 0;
    poison_clear_pulses   = 0;
    rst_n                 = 1'b0;
    err                   = '0;
    extra_hits            = '0;
    access_err            = '0;
    access_flush_done     = 1'b0;
    stash_hits            = '0;
    access_stash_hits     = '0;
    collect_trk_events    = '0;
    collect_request_agent = '0;
    collect_request_line  = '0;
    bus_idle();
    status_reset();
    $display("csr: start");

    // Write in reset and expect nothing to change
    repeat (2) @(negedge clk);
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = IRQ_ENABLE;
    apb_pwdata = 32'h0000_00FF;
    apb_pstrb  = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    err[0] = make_event(4'd11, 5'd1, 11'h0, 4'h0, 42'h0);
    repeat (3) begin
      @(negedge clk);
      check("pready in reset", 64'(apb_pready), 64'(0));
    end
    bus_idle();
    err = '0;

    // Complete a setup phase in the first cycle after reset ends
    @(negedge clk);
    rst_n       = 1'b1;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = QOS_CTRL;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    check("first access wait state", 64'(apb_pready), 64'(0));
    @(negedge clk);
    #1;
    check("first access pready", 64'(apb_pready), 64'(1));
    check("first access pslverr", 64'(apb_pslverr), 64'(0));
    check("first access QOS_CTRL", 64'(apb_prdata), 64'(QOS_CTRL_RESET));
    @(negedge clk);
    bus_idle();

    // Run only the size limits at reduced sizes
    if ($test$plusargs("sizes_only")) begin
      check_size_limits();
    end else begin
      check_reset_values("after power-on reset");
      check_size_limits();
      check_read_write(32'hFFFF_FFFF);
      check_read_write(32'hA5A5_A5A5);
      check_read_write(32'h5A5A_5A5A);
      check_read_write(32'h0000_0011);
      check_trk_min();
      check_slave_errors();
      check_maintenance();
      check_status();
      check_errors();
      check_stash_counts();
      check_stash_log();
      check_stash_collect();
      check_refusal_held();
      check_reset_mid_access();
      check_reset_at_completion();
      check_access_at_reset_exit();
    end

    repeat (4) @(negedge clk);
    $display("csr: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("csr: PASS");
    end else begin
      $display("csr: FAIL");
    end
    $finish;
  end

endmodule
