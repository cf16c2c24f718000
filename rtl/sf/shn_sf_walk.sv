// Filter maintenance walker

module shn_sf_walk
  import shn_pkg::*;
  import shn_sf_pkg::*;
#(
    parameter int unsigned SETS = SF_SETS
) (
    input logic clk,
    input logic rst_n,

    // Commands from the registers
    input logic        flush_start,
    input logic        clear_start,
    input logic        scrub_enable,
    input logic [15:0] scrub_interval,
    input logic        init_done,

    // Operation offered to HP1
    output logic                    op_valid,
    output maint_kind_e             op_kind,
    output logic        [SET_W-1:0] op_set,
    output logic                    op_urgent,
    input  logic                    op_take,

    // Result from HP4
    input logic result_valid,
    input logic result_again,

    // Status
    output logic flush_busy,
    output logic flush_done,
    output logic scrub_busy,
    output logic clear_busy,
    output logic clear_done
);

  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned INTERVAL_W = 16;
  localparam int unsigned WAIT_W = 6;

  logic                         flush_active;
  logic        [  SET_BITS-1:0] flush_set;
  logic                         clear_active;
  logic        [  SET_BITS-1:0] clear_set;
  logic                         scrub_due;
  logic        [  SET_BITS-1:0] scrub_set;
  logic        [INTERVAL_W-1:0] scrub_timer;
  logic                         outstanding;
  maint_kind_e                  outstanding_kind;
  logic        [    WAIT_W-1:0] wait_cycles;
  logic                         advance;

  // Choose the next operation
  // Flush and clear never run together, because the registers refuse a start while either runs.
  always_comb begin
    op_kind = MAINT_NONE;
    op_set  = '0;
    if (flush_active) begin
      op_kind = MAINT_FLUSH;
      op_set  = SET_W'(flush_set);
    end else if (clear_active) begin
      op_kind = MAINT_CLEAR;
      op_set  = SET_W'(clear_set);
    end else if (scrub_due) begin
      op_kind = MAINT_SCRUB;
      op_set  = SET_W'(scrub_set);
    end
  end

  assign op_valid  = init_done && !outstanding && op_kind != MAINT_NONE;

  // Take a slot ahead of requests after a long wait
  // Requests are refused only until the operation takes its slot, so that they lose no second slot.
  assign op_urgent = op_valid && wait_cycles == '1 && !op_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_cycles <= '0;
    end else if (!op_valid || op_take) begin
      wait_cycles <= '0;
    end else if (!op_urgent) begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  // Keep one operation in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding      <= 1'b0;
      outstanding_kind <= MAINT_NONE;
    end else if (op_take) begin
      outstanding      <= 1'b1;
      outstanding_kind <= op_kind;
    end else if (result_valid) begin
      outstanding <= 1'b0;
    end
  end

  assign advance = result_valid && outstanding && !result_again;

  // Walk every set for the flush range
  shn_sf_set_walk #(
      .SETS(SETS)
  ) u_flush_walk (
      .clk   (clk),
      .rst_n (rst_n),
      .start (flush_start),
      .step  (advance && outstanding_kind == MAINT_FLUSH),
      .active(flush_active),
      .set   (flush_set),
      .done  (flush_done)
  );

  // Walk every set for the poisoned-way clear
  shn_sf_set_walk #(
      .SETS(SETS)
  ) u_clear_walk (
      .clk   (clk),
      .rst_n (rst_n),
      .start (clear_start),
      .step  (advance && outstanding_kind == MAINT_CLEAR),
      .active(clear_active),
      .set   (clear_set),
      .done  (clear_done)
  );

  // Visit one row per interval while scrub is enabled
  // An interval of zero acts as one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_due   <= 1'b0;
      scrub_set   <= '0;
      scrub_timer <= '0;
    end else if (!scrub_enable) begin
      scrub_due   <= 1'b0;
      scrub_timer <= '0;
    end else begin
      if (advance && outstanding_kind == MAINT_SCRUB) begin
        scrub_due <= 1'b0;
        scrub_set <= scrub_set + 1'b1;
      end else if (!scrub_due && init_done && (scrub_timer + 1'b1 >= scrub_interval)) begin
        scrub_due <= 1'b1;
      end
      if (scrub_due || !init_done || scrub_timer + 1'b1 >= scrub_interval) begin
        scrub_timer <= '0;
      end else begin
        scrub_timer <= scrub_timer + 1'b1;
      end
    end
  end

  assign flush_busy = flush_active;
  assign clear_busy = clear_active;
  assign scrub_busy = scrub_enable && init_done;

endmodule
