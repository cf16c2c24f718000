// Gate-level line read and write-back test

`timescale 1ns / 10ps

module shn_gate_line_tb;

  localparam int unsigned HALF_PERIOD = 2;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned WAIT_CYCLES = 5000;
  localparam int unsigned SETTLE_CYCLES = 200;
  localparam int unsigned READ_LATENCY = 12;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned MEMORY_LINES = 4;
  localparam int unsigned CONTROLS = 14;

  // Flit widths
  localparam int unsigned REQ_W = 81;
  localparam int unsigned RSP_IN_W = 25;
  localparam int unsigned DAT_IN_W = 304;
  localparam int unsigned SNP_W = 71;
  localparam int unsigned RSP_OUT_W = 28;
  localparam int unsigned DAT_OUT_W = 281;
  localparam int unsigned LINE_W = 42;

  // Encodings
  localparam logic [3:0] REQ_RD_SHARED = 4'h1;
  localparam logic [3:0] REQ_RD_UNIQUE = 4'h2;
  localparam logic [3:0] REQ_WRITE_BACK = 4'h4;
  localparam logic [2:0] RSPI_COMP_ACK = 3'd4;
  localparam logic [2:0] RSPO_DBUF_GRANT = 3'd3;
  localparam logic [1:0] ST_E = 2'd2;

  // Agents, transactions and the line
  localparam logic [4:0] WRITER = 5'd0;
  localparam logic [4:0] READER = 5'd1;
  localparam logic [7:0] READ_TXN = 8'h11;
  localparam logic [7:0] WRITE_TXN = 8'h12;
  localparam logic [7:0] REREAD_TXN = 8'h21;
  localparam logic [LINE_W-1:0] LINE = 42'h0_2468_ace1;

  logic                        clk;
  logic                        rst_n;
  int unsigned                 cycle;
  int unsigned                 failures;

  // Fabric port
  logic                        req_valid;
  logic        [    REQ_W-1:0] req_flit;
  wire                         crd_valid;
  wire         [          4:0] crd_agent;
  logic                        rsp_in_valid;
  logic        [ RSP_IN_W-1:0] rsp_in_flit;
  wire                         rsp_in_crd_rtn;
  logic                        dat_in_valid;
  logic        [ DAT_IN_W-1:0] dat_in_flit;
  wire                         dat_in_crd_rtn;
  wire                         snp_valid;
  wire         [    SNP_W-1:0] snp_flit;
  logic                        snp_crd_rtn;
  wire                         rsp_out_valid;
  wire         [RSP_OUT_W-1:0] rsp_out_flit;
  logic                        rsp_out_crd_rtn;
  wire                         dat_out_valid;
  wire         [DAT_OUT_W-1:0] dat_out_flit;
  logic                        dat_out_crd_rtn;

  // AXI4 master
  wire                         axi_awvalid;
  wire         [          5:0] axi_awid;
  wire         [         47:0] axi_awaddr;
  wire         [          7:0] axi_awlen;
  wire         [          2:0] axi_awsize;
  wire         [          1:0] axi_awburst;
  wire                         axi_wvalid;
  wire         [        255:0] axi_wdata;
  wire         [         31:0] axi_wstrb;
  wire                         axi_wlast;
  logic                        axi_bvalid;
  wire                         axi_bready;
  logic        [          5:0] axi_bid;
  wire                         axi_arvalid;
  wire         [          5:0] axi_arid;
  wire         [         47:0] axi_araddr;
  wire         [          7:0] axi_arlen;
  wire         [          2:0] axi_arsize;
  wire         [          1:0] axi_arburst;
  logic                        axi_rvalid;
  wire                         axi_rready;
  logic        [          5:0] axi_rid;
  logic        [        255:0] axi_rdata;
  logic                        axi_rlast;

  // APB4 and interrupt
  wire                         apb_pready;
  wire                         apb_pslverr;
  wire                         irq;

  shn_top u_top (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_flit(req_flit),
      .crd_valid(crd_valid),
      .crd_agent(crd_agent),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_flit(rsp_in_flit),
      .rsp_in_crd_rtn(rsp_in_crd_rtn),
      .dat_in_valid(dat_in_valid),
      .dat_in_flit(dat_in_flit),
      .dat_in_crd_rtn(dat_in_crd_rtn),
      .snp_valid(snp_valid),
      .snp_flit(snp_flit),
      .snp_crd_rtn(snp_crd_rtn),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit(rsp_out_flit),
      .rsp_out_crd_rtn(rsp_out_crd_rtn),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit(dat_out_flit),
      .dat_out_crd_rtn(dat_out_crd_rtn),
      .axi_awvalid(axi_awvalid),
      .axi_awready(1'b1),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(),
      .axi_awprot(),
      .axi_wvalid(axi_wvalid),
      .axi_wready(1'b1),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_bid(axi_bid),
      .axi_bresp(2'b00),
      .axi_arvalid(axi_arvalid),
      .axi_arready(1'b1),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(),
      .axi_arprot(),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(2'b00),
      .axi_rlast(axi_rlast),
      .apb_psel(1'b0),
      .apb_penable(1'b0),
      .apb_pwrite(1'b0),
      .apb_paddr(12'h000),
      .apb_pwdata(32'h0000_0000),
      .apb_pstrb(4'h0),
      .apb_pprot(3'b000),
      .apb_pready(apb_pready),
      .apb_prdata(),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // Toggle the clock
  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= rst_n ? cycle + 1 : 0;
  end

  // Memory lines, fresh lines follow a pattern of their address
  logic              memory_valid[MEMORY_LINES];
  logic [LINE_W-1:0] memory_line [MEMORY_LINES];
  logic [     511:0] memory_data [MEMORY_LINES];

  function automatic logic [255:0] fresh_beat(input logic [LINE_W-1:0] line, input logic beat);
    logic [255:0] data;
    for (int word = 0; word < 8; word++) begin
      data[32*word+:32] = line[31:0] * 32'h9e37_79b9 + {27'h0, beat, word[3:0]};
    end
    return data;
  endfunction

  function automatic logic [255:0] memory_beat(input logic [LINE_W-1:0] line, input logic beat);
    logic [255:0] data;
    data = fresh_beat(line, beat);
    for (int entry = 0; entry < MEMORY_LINES; entry++) begin
      if (memory_valid[entry] && memory_line[entry] == line) begin
        data = memory_data[entry][256*beat+:256];
      end
    end
    return data;
  endfunction

  task automatic memory_write(input logic [LINE_W-1:0] line, input logic [511:0] data);
    int slot;
    slot = -1;
    for (int entry = MEMORY_LINES - 1; entry >= 0; entry--) begin
      if (!memory_valid[entry] || memory_line[entry] == line) begin
        slot = entry;
      end
    end
    if (slot < 0) begin
      fail("memory model full");
    end else begin
      memory_valid[slot] = 1'b1;
      memory_line[slot]  = line;
      memory_data[slot]  = data;
    end
  endtask

  task automatic fail(input string message);
    $display("gate line: error at cycle %0d: %s", cycle, message);
    failures++;
  endtask

  // AXI4 read side
  // Reads are answered in order after a fixed latency, two beats each.
  logic        [       5:0] read_id   [QUEUE_DEPTH];
  logic        [LINE_W-1:0] read_line [QUEUE_DEPTH];
  int unsigned              read_due  [QUEUE_DEPTH];
  int unsigned              read_head;
  int unsigned              read_tail;
  logic                     read_beat;
  int unsigned              reads;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_head  <= 0;
      read_tail  <= 0;
      read_beat  <= 1'b0;
      reads      <= 0;
      axi_rvalid <= 1'b0;
    end else begin
      if (axi_arvalid === 1'b1) begin
        if (axi_araddr[5:0] !== 6'h00 || axi_arlen !== 8'd1 || axi_arsize !== 3'd5 ||
            axi_arburst !== 2'b01) begin
          fail($sformatf(
               "AR address %h len %0d size %0d burst %0d",
               axi_araddr,
               axi_arlen,
               axi_arsize,
               axi_arburst
               ));
        end
        read_id[read_tail%QUEUE_DEPTH]   <= axi_arid;
        read_line[read_tail%QUEUE_DEPTH] <= axi_araddr[47:6];
        read_due[read_tail%QUEUE_DEPTH]  <= cycle + READ_LATENCY;
        read_tail                        <= read_tail + 1;
        reads                            <= reads + 1;
      end

      // Offer the next beat, held until taken
      if (axi_rvalid && axi_rready !== 1'b1) begin
        axi_rvalid <= 1'b1;
      end else if (read_head != read_tail && cycle >= read_due[read_head%QUEUE_DEPTH] &&
                   !(axi_rvalid && axi_rlast)) begin
        axi_rvalid <= 1'b1;
        axi_rid    <= read_id[read_head%QUEUE_DEPTH];
        axi_rdata  <= memory_beat(read_line[read_head%QUEUE_DEPTH], read_beat);
        axi_rlast  <= read_beat;
        read_beat  <= !read_beat;
        if (read_beat) begin
          read_head <= read_head + 1;
        end
      end else begin
        axi_rvalid <= 1'b0;
      end
    end
  end

  // AXI4 write side
  logic        [       5:0] write_id   [QUEUE_DEPTH];
  logic        [LINE_W-1:0] write_line [QUEUE_DEPTH];
  int unsigned              write_head;
  int unsigned              write_tail;
  logic        [     511:0] write_data;
  logic                     write_beat;
  int unsigned              writes;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_head <= 0;
      write_tail <= 0;
      write_beat <= 1'b0;
      writes     <= 0;
      axi_bvalid <= 1'b0;
    end else begin
      if (axi_awvalid === 1'b1) begin
        if (axi_awaddr[5:0] !== 6'h00 || axi_awlen !== 8'd1 || axi_awsize !== 3'd5 ||
            axi_awburst !== 2'b01) begin
          fail($sformatf(
               "AW address %h len %0d size %0d burst %0d",
               axi_awaddr,
               axi_awlen,
               axi_awsize,
               axi_awburst
               ));
        end
        write_id[write_tail%QUEUE_DEPTH]   <= axi_awid;
        write_line[write_tail%QUEUE_DEPTH] <= axi_awaddr[47:6];
        write_tail                         <= write_tail + 1;
      end

      // Collect the W beats of the oldest address
      if (axi_wvalid === 1'b1) begin
        if (write_head == write_tail && axi_awvalid !== 1'b1) begin
          fail("W beat ahead of its AW");
        end
        if (axi_wstrb !== '1 || axi_wlast !== write_beat) begin
          fail($sformatf("W strobes %h last %b on beat %0d", axi_wstrb, axi_wlast, write_beat));
        end
        write_data[256*write_beat+:256] = axi_wdata;
        write_beat <= !write_beat;
        if (write_beat) begin
          memory_write(write_line[write_head%QUEUE_DEPTH], write_data);
          axi_bid    <= write_id[write_head%QUEUE_DEPTH];
          axi_bvalid <= 1'b1;
          write_head <= write_head + 1;
          writes     <= writes + 1;
        end
      end

      if (axi_bvalid && axi_bready === 1'b1 && !(axi_wvalid === 1'b1 && write_beat)) begin
        axi_bvalid <= 1'b0;
      end
    end
  end

  // Fabric monitors and outbound credit returns
  logic        [RSP_OUT_W-1:0] rsp_out_seen   [QUEUE_DEPTH];
  logic        [DAT_OUT_W-1:0] dat_out_seen   [QUEUE_DEPTH];
  int unsigned                 rsp_out_count;
  int unsigned                 dat_out_count;
  int unsigned                 snp_count;
  int unsigned                 credits        [          2];
  int unsigned                 rsp_in_credits;
  int unsigned                 dat_in_credits;
  int unsigned                 unknown_cycles;
  logic        [ CONTROLS-1:0] control;

  // Gather the control outputs
  // Icarus returns true from $isunknown of any concatenation, even of known bits, so the check
  // reads a vector.
  assign control = {
    crd_valid,
    rsp_in_crd_rtn,
    dat_in_crd_rtn,
    snp_valid,
    rsp_out_valid,
    dat_out_valid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    apb_pready,
    apb_pslverr,
    irq
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_out_count   <= 0;
      dat_out_count   <= 0;
      snp_count       <= 0;
      credits[0]      <= 0;
      credits[1]      <= 0;
      rsp_in_credits  <= 0;
      dat_in_credits  <= 0;
      unknown_cycles  <= 0;
      snp_crd_rtn     <= 1'b0;
      rsp_out_crd_rtn <= 1'b0;
      dat_out_crd_rtn <= 1'b0;
    end else begin
      if ($isunknown(control)) begin
        unknown_cycles <= unknown_cycles + 1;
      end
      if (rsp_out_valid === 1'b1) begin
        rsp_out_seen[rsp_out_count%QUEUE_DEPTH] <= rsp_out_flit;
        rsp_out_count                           <= rsp_out_count + 1;
      end
      if (dat_out_valid === 1'b1) begin
        dat_out_seen[dat_out_count%QUEUE_DEPTH] <= dat_out_flit;
        dat_out_count                           <= dat_out_count + 1;
      end
      if (snp_valid === 1'b1) begin
        snp_count <= snp_count + 1;
      end
      if (crd_valid === 1'b1) begin
        if (crd_agent === WRITER || crd_agent === READER) begin
          credits[crd_agent[0]] <= credits[crd_agent[0]] + 1;
        end else begin
          fail($sformatf("request credit to agent %0d", crd_agent));
        end
      end
      if (rsp_in_crd_rtn === 1'b1) begin
        rsp_in_credits <= rsp_in_credits + 1;
      end
      if (dat_in_crd_rtn === 1'b1) begin
        dat_in_credits <= dat_in_credits + 1;
      end
      snp_crd_rtn     <= snp_valid === 1'b1;
      rsp_out_crd_rtn <= rsp_out_valid === 1'b1;
      dat_out_crd_rtn <= dat_out_valid === 1'b1;
    end
  end

  // Send one flit on an inbound channel
  task automatic send_req(input logic [3:0] opcode, input logic [4:0] source,
                          input logic [7:0] txn);
    @(negedge clk);
    req_valid = 1'b1;
    req_flit  = {opcode, source, txn, LINE, 6'h00, 1'b0, 1'b1, 5'h00, 3'h0, 1'b0, 5'h00};
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic send_comp_ack(input logic [4:0] source, input logic [7:0] htid);
    @(negedge clk);
    rsp_in_valid = 1'b1;
    rsp_in_flit  = {RSPI_COMP_ACK, source, htid, 8'h00, 1'b0};
    @(negedge clk);
    rsp_in_valid = 1'b0;
  endtask

  task automatic send_write_beat(input logic [4:0] source, input logic [7:0] htid, input logic beat,
                                 input logic [255:0] data);
    @(negedge clk);
    dat_in_valid = 1'b1;
    dat_in_flit  = {source, htid, beat, 1'b0, 1'b0, 32'hffff_ffff, data};
    @(negedge clk);
    dat_in_valid = 1'b0;
  endtask

  // Wait for a count to reach a value
  task automatic wait_dat_out(input int unsigned count);
    int unsigned waited;
    waited = 0;
    while (dat_out_count < count && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (dat_out_count < count) begin
      fail($sformatf("%0d of %0d DAT_OUT beats after %0d cycles", dat_out_count, count, waited));
    end
  endtask

  task automatic wait_rsp_out(input int unsigned count);
    int unsigned waited;
    waited = 0;
    while (rsp_out_count < count && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (rsp_out_count < count) begin
      fail($sformatf("%0d of %0d RSP_OUT flits after %0d cycles", rsp_out_count, count, waited));
    end
  endtask

  task automatic wait_writes(input int unsigned count);
    int unsigned waited;
    waited = 0;
    while (writes < count && waited < WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (writes < count) begin
      fail($sformatf("%0d of %0d AXI writes after %0d cycles", writes, count, waited));
    end
  endtask

  // Check the two DAT_OUT beats of one read and return their htid
  task automatic check_line(input int unsigned first, input logic [4:0] destination,
                            input logic [7:0] txn, input logic [511:0] expected,
                            output logic [7:0] htid);
    logic [DAT_OUT_W-1:0] flit;
    logic [          1:0] beats;
    beats = 2'b00;
    htid  = dat_out_seen[first%QUEUE_DEPTH][267:260];
    for (int index = first; index < first + 2; index++) begin
      flit = dat_out_seen[index%QUEUE_DEPTH];
      if (flit[280:276] !== destination || flit[275:268] !== txn || flit[267:260] !== htid ||
          flit[258:257] !== ST_E || flit[256] !== 1'b0) begin
        fail($sformatf(
             "DAT_OUT dst %0d txn %h htid %h state %0d err %b",
             flit[280:276],
             flit[275:268],
             flit[267:260],
             flit[258:257],
             flit[256]
             ));
      end else if (flit[255:0] !== expected[256*flit[259]+:256]) begin
        fail($sformatf(
             "DAT_OUT beat %0d data %h, expected %h",
             flit[259],
             flit[255:0],
             expected[256*flit[259]+:256]
             ));
      end else begin
        beats[flit[259]] = 1'b1;
      end
    end
    if (beats !== 2'b11) begin
      fail($sformatf("DAT_OUT beats seen %b", beats));
    end
  endtask

  logic [511:0] fresh_line;
  logic [511:0] dirty_line;
  logic [7:0] htid;
  logic [RSP_OUT_W-1:0] grant;

  initial begin
    failures     = 0;
    req_valid    = 1'b0;
    req_flit     = '0;
    rsp_in_valid = 1'b0;
    rsp_in_flit  = '0;
    dat_in_valid = 1'b0;
    dat_in_flit  = '0;
    for (int entry = 0; entry < MEMORY_LINES; entry++) begin
      memory_valid[entry] = 1'b0;
    end
    fresh_line = {fresh_beat(LINE, 1'b1), fresh_beat(LINE, 1'b0)};
    dirty_line = ~{fresh_line[255:0], fresh_line[511:256]};

    $display("gate line: reset held for %0d cycles", RESET_CYCLES);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Read the fresh line from memory
    $display("gate line: CA %0d reads line %h unique", WRITER, LINE);
    send_req(REQ_RD_UNIQUE, WRITER, READ_TXN);
    wait_dat_out(2);
    check_line(0, WRITER, READ_TXN, fresh_line, htid);
    if (reads != 1) begin
      fail($sformatf("%0d AXI reads for the first read", reads));
    end
    send_comp_ack(WRITER, htid);

    // Write the line back with new data
    $display("gate line: CA %0d writes the line back", WRITER);
    send_req(REQ_WRITE_BACK, WRITER, WRITE_TXN);
    wait_rsp_out(1);
    grant = rsp_out_seen[0];
    if (grant[27:25] !== RSPO_DBUF_GRANT || grant[24:20] !== WRITER || grant[19:12] !== WRITE_TXN)
    begin
      fail($sformatf(
           "RSP_OUT opcode %0d dst %0d txn %h, expected a data-buffer grant",
           grant[27:25],
           grant[24:20],
           grant[19:12]
           ));
    end
    send_write_beat(WRITER, grant[11:4], 1'b1, dirty_line[511:256]);
    send_write_beat(WRITER, grant[11:4], 1'b0, dirty_line[255:0]);
    wait_writes(1);
    if (memory_beat(
            LINE, 1'b0
        ) !== dirty_line[255:0] || memory_beat(
            LINE, 1'b1
        ) !== dirty_line[511:256]) begin
      fail("AXI write data differs from the written-back line");
    end

    // Read the line again from another CA
    $display("gate line: CA %0d reads the line shared", READER);
    send_req(REQ_RD_SHARED, READER, REREAD_TXN);
    wait_dat_out(4);
    check_line(2, READER, REREAD_TXN, dirty_line, htid);
    if (reads != 2) begin
      fail($sformatf("%0d AXI reads after the second read", reads));
    end
    send_comp_ack(READER, htid);

    // Check that nothing else was sent and every credit came back
    repeat (SETTLE_CYCLES) @(posedge clk);
    if (snp_count != 0 || rsp_out_count != 1 || dat_out_count != 4 || writes != 1 || reads != 2)
    begin
      fail($sformatf(
           "%0d SNP, %0d RSP_OUT, %0d DAT_OUT, %0d writes, %0d reads",
           snp_count,
           rsp_out_count,
           dat_out_count,
           writes,
           reads
           ));
    end
    if (credits[0] != 2 || credits[1] != 1 || rsp_in_credits != 2 || dat_in_credits != 2) begin
      fail($sformatf(
           "credits returned: CA 0 %0d, CA 1 %0d, RSP_IN %0d, DAT_IN %0d",
           credits[0],
           credits[1],
           rsp_in_credits,
           dat_in_credits
           ));
    end
    if (unknown_cycles != 0) begin
      fail($sformatf("control outputs unknown in %0d cycles", unknown_cycles));
    end

    if (failures == 0) begin
      $display("PASS: line read, written back and read again in %0d cycles", cycle);
    end else begin
      $display("FAIL: %0d errors", failures);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #(2 * HALF_PERIOD * 8 * WAIT_CYCLES);
    $display("FAIL: time-out at cycle %0d", cycle);
    $finish;
  end

endmodule
