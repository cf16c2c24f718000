// Salween-HN APB4 master

module shn_apb_master
  import shn_pkg::*;
#(
  parameter int unsigned TIMEOUT_CYCLES = 1000
) (
  input  logic                  clk,
  input  logic                  rst_n,
  output logic                  apb_psel,
  output logic                  apb_penable,
  output logic                  apb_pwrite,
  output logic [APB_ADDR_W-1:0] apb_paddr,
  output logic [APB_DATA_W-1:0] apb_pwdata,
  output logic [           3:0] apb_pstrb,
  output logic [           2:0] apb_pprot,
  input  logic                  apb_pready,
  input  logic [APB_DATA_W-1:0] apb_prdata,
  input  logic                  apb_pslverr,
  output logic [          31:0] error_count
);

  int unsigned timeouts;
  int unsigned transfers;
  int unsigned last_wait_states;

  assign error_count = timeouts;

  // Drive idle
  initial begin
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
  end

  // Transfers asked by the callers, oldest first
  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            strb;
  } transfer_t;

  transfer_t             asked[$];
  int unsigned           tickets_issued = 0;
  int unsigned           tickets_served = 0;
  logic [APB_DATA_W-1:0] served_rdata;
  logic                  served_slverr;

  // Run one transfer
  // One process drives the bus and callers wait for their turn, so that the transfer is generated
  // once instead of at every call site.
  task automatic apb_transfer(input logic write, input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                              input logic [3:0] strb, output logic [APB_DATA_W-1:0] rdata, output logic slverr);
    int unsigned ticket;
    asked.push_back('{write: write, addr: addr, wdata: wdata, strb: strb});
    ticket = ++tickets_issued;
    wait (tickets_served == ticket);
    rdata  = served_rdata;
    slverr = served_slverr;
  endtask

  // Serve the transfers in order
  initial begin
    transfer_t transfer;
    int unsigned waited;
    forever begin
      wait (tickets_issued != tickets_served);
      transfer = asked.pop_front();

      // Drive the setup phase
      @(posedge clk);
      apb_psel <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite <= transfer.write;
      apb_paddr <= transfer.addr;
      apb_pwdata <= transfer.write ? transfer.wdata : '0;
      apb_pstrb <= transfer.write ? transfer.strb : 4'b0000;
      apb_pprot <= 3'b000;

      // Enter the access phase
      @(posedge clk);
      apb_penable <= 1'b1;

      // Wait for the completer, sampling between edges where its registered outputs have settled
      waited = 0;
      @(negedge clk);
      while (!apb_pready && waited < TIMEOUT_CYCLES) begin
        @(negedge clk);
        waited++;
      end
      if (!apb_pready) begin
        timeouts++;
        $display("[%0t] APB TIMEOUT addr 0x%03h", $time, transfer.addr);
      end
      served_rdata  = apb_prdata;
      served_slverr = apb_pready && apb_pslverr;
      last_wait_states = waited;
      transfers++;

      // Return to idle
      @(posedge clk);
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
      apb_pwrite <= 1'b0;
      apb_pstrb <= 4'b0000;
      tickets_served++;
    end
  end

  // Write a register
  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data, input logic [3:0] strb,
                           output logic slverr);
    logic [APB_DATA_W-1:0] unused;
    apb_transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  // Read a register
  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data, output logic slverr);
    apb_transfer(1'b0, addr, '0, 4'b0000, data, slverr);
  endtask

  // Return the wait states of the last completed transfer
  function automatic int unsigned apb_wait_states();
    return last_wait_states;
  endfunction

  // Return the number of transfers that never completed
  function automatic int unsigned apb_errors();
    return timeouts;
  endfunction

endmodule
