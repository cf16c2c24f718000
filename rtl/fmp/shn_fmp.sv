// Full-map vector pool

module shn_fmp
  import shn_pkg::*;
  import shn_sf_pkg::*;
#(
    parameter int unsigned VECTORS = FMP_VECTORS
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Only the pool limits are read from the shared configuration record
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                            cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           shn_fmp_if.fmp                   fmp,
    output logic          [FMP_EVENT_W-1:0] err_events,

    // Vectors held per partition
    output logic [NUM_PARTS-1:0][FMP_INDEX_W:0] held
);

  localparam int unsigned INDEX_W = $clog2(VECTORS);
  localparam int unsigned COUNT_W = $clog2(VECTORS + 1);
  localparam int unsigned PREFETCH = 2;

  // Vector store
  logic [FMP_CODE_W-1:0]              write_code;
  logic [FMP_CODE_W-1:0]              read_code;
  logic                               read_pending;
  logic                               write_pending;
  logic [   INDEX_W-1:0]              last_read_index;
  logic [   INDEX_W-1:0]              last_write_index;
  logic                               bypass_valid;
  logic [    NUM_CA-1:0]              bypass_vector;
  logic [    NUM_CA-1:0]              decoded_vector;
  logic                               decoded_single;
  logic                               decoded_double;

  // Free list
  logic                               init_done;
  logic [   INDEX_W-1:0]              init_index;
  logic [   INDEX_W-1:0]              free_head;
  logic [   INDEX_W-1:0]              free_tail;
  logic [   COUNT_W-1:0]              free_count;
  logic                               free_write;
  logic                               release_direct;
  logic [   INDEX_W-1:0]              free_write_index;
  logic                               free_read;
  logic [   INDEX_W-1:0]              free_read_data;
  logic                               free_read_pending;
  logic [  PREFETCH-1:0][INDEX_W-1:0] prefetch;
  logic [           1:0]              prefetch_count;
  logic [           1:0]              prefetch_kept;
  logic                               consume;
  logic [ NUM_PARTS-1:0][COUNT_W-1:0] part_count;
  logic                               direct_slot;
  logic [   COUNT_W-1:0]              count_up;
  logic [   COUNT_W-1:0]              count_down;

  // Encode and store a vector
  shn_secded_enc #(
      .DATA_W(FMP_DATA_W)
  ) u_enc (
      .data(fmp.write_vector),
      .code(write_code)
  );

  shn_ram_1r1w #(
      .WIDTH(FMP_CODE_W),
      .DEPTH(VECTORS)
  ) u_vectors (
      .clk    (clk),
      .rd_en  (fmp.read),
      .rd_addr(INDEX_W'(fmp.read_index)),
      .rd_data(read_code),
      .wr_en  (fmp.write),
      .wr_addr(INDEX_W'(fmp.write_index)),
      .wr_data(write_code)
  );

  shn_secded_dec #(
      .DATA_W(FMP_DATA_W)
  ) u_dec (
      .code      (read_code),
      .data      (decoded_vector),
      .single_err(decoded_single),
      .double_err(decoded_double)
  );

  // Bypass a write to the index being read
  // The RAM returns old data when both ports meet on one index. Both indices are registered and
  // compared in the next cycle, which keeps the compare off the late read address.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending  <= 1'b0;
      write_pending <= 1'b0;
    end else begin
      read_pending  <= fmp.read;
      write_pending <= fmp.write;
    end
  end

  always_ff @(posedge clk) begin
    last_read_index <= INDEX_W'(fmp.read_index);
    last_write_index <= INDEX_W'(fmp.write_index);
    bypass_vector <= fmp.write_vector;
  end

  assign bypass_valid = read_pending && write_pending && last_read_index == last_write_index;

  assign fmp.read_vector = bypass_valid ? bypass_vector : decoded_vector;
  assign fmp.read_err    = read_pending && !bypass_valid && decoded_double;

  // Fill the free list after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done  <= 1'b0;
      init_index <= '0;
    end else if (!init_done) begin
      if (init_index == INDEX_W'(VECTORS - 1)) begin
        init_done <= 1'b1;
      end
      init_index <= init_index + 1'b1;
    end
  end

  assign fmp.ready = init_done;

  // Push released vectors
  // Hand a released vector straight to an idle prefetch
  // Without this, a vector released into an empty list could not be granted for three cycles.
  // The release comes late from the pool read and the transition table, so it only selects
  // among results formed without it.
  assign direct_slot = init_done && free_count == '0 && !free_read_pending
                    && prefetch_kept < 2'(PREFETCH);
  assign release_direct = fmp.release_valid && direct_slot;

  assign free_write = !init_done || (fmp.release_valid && !direct_slot);
  assign free_write_index = init_done ? INDEX_W'(fmp.release_index) : init_index;

  shn_ram_1r1w #(
      .WIDTH(INDEX_W),
      .DEPTH(VECTORS)
  ) u_free (
      .clk    (clk),
      .rd_en  (free_read),
      .rd_addr(free_head),
      .rd_data(free_read_data),
      .wr_en  (free_write),
      .wr_addr(free_tail),
      .wr_data(free_write_index)
  );

  // Grant from the prefetched head
  assign consume = fmp.alloc && fmp.alloc_ok;

  assign fmp.alloc_ok    = init_done && prefetch_count != '0
                        && (FMP_INDEX_W + 1)'(part_count[fmp.alloc_part]) < cfg.pool_limit[fmp.alloc_part];
  assign fmp.alloc_index = FMP_INDEX_W'(prefetch[0]);

  // Keep two indices ahead of the grants
  assign prefetch_kept = prefetch_count - 2'(consume);
  assign free_read     = init_done && free_count != '0
                      && (prefetch_kept + 2'(free_read_pending)) < 2'(PREFETCH);

  // Form both count steps ahead of the late push and pop
  assign count_up = free_count + 1'b1;
  assign count_down = free_count - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_head         <= '0;
      free_tail         <= '0;
      free_count        <= '0;
      free_read_pending <= 1'b0;
      prefetch_count    <= '0;
    end else begin
      if (free_read) begin
        free_head <= free_head + 1'b1;
      end
      if (free_write) begin
        free_tail <= free_tail + 1'b1;
      end
      if (free_write && !free_read) begin
        free_count <= count_up;
      end else if (free_read && !free_write) begin
        free_count <= count_down;
      end
      free_read_pending <= free_read;
      prefetch_count    <= prefetch_kept + 2'(free_read_pending) + 2'(release_direct);
    end
  end

  always_ff @(posedge clk) begin
    if (consume) begin
      prefetch[0] <= prefetch[1];
    end
    if (free_read_pending) begin
      prefetch[prefetch_kept[0]] <= free_read_data;
    end
    if (release_direct) begin
      prefetch[prefetch_kept[0]] <= INDEX_W'(fmp.release_index);
    end
  end

  // Count vectors per partition
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_count <= '0;
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        if (consume && fmp.alloc_part == PART_W'(part)) begin
          if (!(fmp.release_valid && fmp.release_part == PART_W'(part))) begin
            part_count[part] <= part_count[part] + 1'b1;
          end
        end else if (fmp.release_valid && fmp.release_part == PART_W'(part)) begin
          part_count[part] <= part_count[part] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      held[part] = (FMP_INDEX_W + 1)'(part_count[part]);
    end
  end

  // Report errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_events <= '0;
    end else begin
      err_events[FMP_EVENT_CORRECTED] <= read_pending && !bypass_valid && decoded_single;
      err_events[FMP_EVENT_DOUBLE]    <= fmp.read_err;
    end
  end

endmodule
