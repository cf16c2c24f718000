// Gate-level reset check

`timescale 1ns / 10ps

module shn_gate_reset_tb;

  localparam int unsigned HALF_PERIOD = 2;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RUN_CYCLES = 64;
  localparam int unsigned CONTROLS = 14;

  logic                       clk;
  logic                       rst_n;
  logic        [CONTROLS-1:0] control;
  int unsigned                unknown_cycles;

  // Control outputs
  wire                        crd_valid;
  wire                        rsp_in_crd_rtn;
  wire                        dat_in_crd_rtn;
  wire                        snp_valid;
  wire                        rsp_out_valid;
  wire                        dat_out_valid;
  wire                        axi_awvalid;
  wire                        axi_wvalid;
  wire                        axi_bready;
  wire                        axi_arvalid;
  wire                        axi_rready;
  wire                        apb_pready;
  wire                        apb_pslverr;
  wire                        irq;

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

  // Netlist with every payload input unknown
  shn_top u_top (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(1'b0),
      .req_flit('x),
      .crd_valid(crd_valid),
      .crd_agent(),
      .rsp_in_valid(1'b0),
      .rsp_in_flit('x),
      .rsp_in_crd_rtn(rsp_in_crd_rtn),
      .dat_in_valid(1'b0),
      .dat_in_flit('x),
      .dat_in_crd_rtn(dat_in_crd_rtn),
      .snp_valid(snp_valid),
      .snp_flit(),
      .snp_crd_rtn(1'b0),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit(),
      .rsp_out_crd_rtn(1'b0),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit(),
      .dat_out_crd_rtn(1'b0),
      .axi_awvalid(axi_awvalid),
      .axi_awready(1'b0),
      .axi_awid(),
      .axi_awaddr(),
      .axi_awlen(),
      .axi_awsize(),
      .axi_awburst(),
      .axi_awcache(),
      .axi_awprot(),
      .axi_wvalid(axi_wvalid),
      .axi_wready(1'b0),
      .axi_wdata(),
      .axi_wstrb(),
      .axi_wlast(),
      .axi_bvalid(1'b0),
      .axi_bready(axi_bready),
      .axi_bid('x),
      .axi_bresp('x),
      .axi_arvalid(axi_arvalid),
      .axi_arready(1'b0),
      .axi_arid(),
      .axi_araddr(),
      .axi_arlen(),
      .axi_arsize(),
      .axi_arburst(),
      .axi_arcache(),
      .axi_arprot(),
      .axi_rvalid(1'b0),
      .axi_rready(axi_rready),
      .axi_rid('x),
      .axi_rdata('x),
      .axi_rresp('x),
      .axi_rlast('x),
      .apb_psel(1'b0),
      .apb_penable(1'b0),
      .apb_pwrite('x),
      .apb_paddr('x),
      .apb_pwdata('x),
      .apb_pstrb('x),
      .apb_pprot('x),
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

  initial begin
    $display("gate reset: reset held for %0d cycles", RESET_CYCLES);
    rst_n = 1'b0;
    unknown_cycles = 0;
    repeat (RESET_CYCLES) @(posedge clk);

    // Release reset away from the clock edge
    @(negedge clk);
    rst_n = 1'b1;
    $display("gate reset: reset released, checking %0d cycles", RUN_CYCLES);

    // Sample the control outputs between edges
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (unknown_cycles == 0) begin
          $display("gate reset: unknown control output at %0t", $time);
          $display("  crd %b rsp_in_crd %b dat_in_crd %b snp %b rsp_out %b dat_out %b", crd_valid,
                   rsp_in_crd_rtn, dat_in_crd_rtn, snp_valid, rsp_out_valid, dat_out_valid);
          $display("  aw %b w %b b %b ar %b r %b pready %b pslverr %b irq %b", axi_awvalid,
                   axi_wvalid, axi_bready, axi_arvalid, axi_rready, apb_pready, apb_pslverr, irq);
        end
        unknown_cycles++;
      end
    end

    if (unknown_cycles == 0) begin
      $display("PASS: every control output known after reset");
    end else begin
      $display("FAIL: control outputs unknown in %0d of %0d cycles", unknown_cycles, RUN_CYCLES);
    end
    $finish;
  end

endmodule
