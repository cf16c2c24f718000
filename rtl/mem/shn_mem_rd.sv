// Memory read engine

module shn_mem_rd
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS   = NUM_TRK,
    parameter  int unsigned READ_IDS   = AXI_READ_IDS,
    localparam int unsigned TRACKER_W  = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    localparam int unsigned ID_INDEX_W = (READ_IDS > 1) ? $clog2(READ_IDS) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
           shn_mrd_if.mem                  mrd,
           shn_dbw_if.src                  fill,
    output logic                           axi_arvalid,
    input  logic                           axi_arready,
    output logic          [  AXI_ID_W-1:0] axi_arid,
    output logic          [AXI_ADDR_W-1:0] axi_araddr,
    output logic          [           7:0] axi_arlen,
    output logic          [           2:0] axi_arsize,
    output logic          [           1:0] axi_arburst,
    output logic          [           3:0] axi_arcache,
    output logic          [           2:0] axi_arprot,
    input  logic                           axi_rvalid,
    output logic                           axi_rready,
    input  logic          [  AXI_ID_W-1:0] axi_rid,
    input  logic          [AXI_DATA_W-1:0] axi_rdata,
    // Bit 1 alone tells SLVERR and DECERR from OKAY and EXOKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [           1:0] axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           axi_rlast,
    output logic                           read_error,
    output logic          [    LINE_W-1:0] error_line,
    output logic                           unexpected_id
);

  localparam int unsigned COUNT_W = $clog2(TRACKERS + 1);

  // Fixed burst shape: two 32-byte beats, normal non-cacheable bufferable, data, secure
  localparam logic [7:0] BURST_LEN = 8'd1;
  localparam logic [2:0] BURST_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;
  localparam logic [2:0] PROT_DATA = 3'b000;

  // Per-tracker queue state
  logic [  TRACKERS-1:0] present;
  logic [  TRACKERS-1:0] wanted;
  logic [  TRACKERS-1:0] live;
  logic [ID_INDEX_W-1:0] live_id          [TRACKERS];

  // Issue queue
  logic                  queue_push;
  logic                  queue_pop;
  logic                  queue_valid;
  logic [ TRACKER_W-1:0] queue_head;
  // The queue holds one entry per tracker, so it never fills and its count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  queue_room;
  logic [   COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    LINE_W-1:0] table_line;

  // Stage between queue and AR
  logic                  stage_valid;
  logic                  stage_drop;
  logic                  stage_fresh;
  logic [ TRACKER_W-1:0] stage_trk;
  logic [    LINE_W-1:0] stage_held_line;
  logic [    LINE_W-1:0] stage_line;
  logic                  stage_advance;
  logic                  stage_send;
  logic                  stage_hit_cancel;
  logic                  stage_hit_issue;
  logic                  ar_pending;

  // Read ID table
  logic [  READ_IDS-1:0] id_busy;
  logic [  READ_IDS-1:0] id_discard;
  logic [  READ_IDS-1:0] id_second;
  logic [  READ_IDS-1:0] id_error;
  logic [ TRACKER_W-1:0] id_trk           [READ_IDS];
  logic                  id_available;
  logic [ID_INDEX_W-1:0] id_free;

  // R channel
  logic [ID_INDEX_W-1:0] rid;
  logic                  r_known;
  logic                  r_handshake;
  logic                  r_error;
  logic                  r_burst_error;
  logic                  r_keep;

  // R beat buffer, two entries
  logic [           1:0] slot_valid;
  logic [           1:0] slot_drop;
  logic [           1:0] slot_beat;
  logic [           1:0] slot_last;
  logic [           1:0] slot_error;
  logic [ TRACKER_W-1:0] slot_trk         [       2];
  logic [AXI_DATA_W-1:0] slot_data        [       2];
  logic                  slot_head;
  logic                  slot_tail;
  logic                  slot_pop;

  logic [ TRACKER_W-1:0] issue_trk;
  logic [ TRACKER_W-1:0] cancel_trk;

  assign issue_trk  = mrd.issue_trk[TRACKER_W-1:0];
  assign cancel_trk = mrd.cancel_trk[TRACKER_W-1:0];

  // Queue one entry per tracker
  assign queue_pop  = queue_valid && (!stage_valid || stage_advance);
  assign queue_push = mrd.issue && (!present[issue_trk] || (queue_pop && queue_head == issue_trk));

  shn_fifo #(
      .WIDTH(TRACKER_W),
      .DEPTH(TRACKERS)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(queue_push),
      .push_ready(queue_room),
      .push_data(issue_trk),
      .pop_valid(queue_valid),
      .pop_ready(queue_pop),
      .pop_data(queue_head),
      .count(queue_count)
  );

  // Keep each tracker's line
  shn_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(TRACKERS)
  ) u_line_table (
      .clk(clk),
      .rd_en(queue_pop),
      .rd_addr(queue_head),
      .rd_data(table_line),
      .wr_en(mrd.issue),
      .wr_addr(issue_trk),
      .wr_data(mrd.issue_line)
  );

  // Keep each read ID's line for the error log
  // A cancelled read keeps its ID after its tracker has moved on, so the line is kept per ID.
  shn_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(READ_IDS)
  ) u_id_line (
      .clk(clk),
      .rd_en(r_burst_error),
      .rd_addr(rid),
      .rd_data(error_line),
      .wr_en(stage_send),
      .wr_addr(id_free),
      .wr_data(stage_line)
  );

  // Pick the lowest free read ID
  always_comb begin
    id_available = 1'b0;
    id_free      = '0;
    for (int index = READ_IDS - 1; index >= 0; index--) begin
      if (!id_busy[index]) begin
        id_available = 1'b1;
        id_free      = ID_INDEX_W'(index);
      end
    end
  end

  // Move the stage into AR or drop it
  // The line table output is valid only in the first stage cycle, so a stalled stage keeps a copy.
  assign stage_line = stage_fresh ? table_line : stage_held_line;
  assign stage_hit_cancel = mrd.cancel && stage_valid && stage_trk == cancel_trk;
  assign stage_hit_issue = mrd.issue && stage_valid && stage_trk == issue_trk;
  assign stage_send       = stage_valid && !stage_drop && !stage_hit_issue && id_available
      && (!ar_pending || axi_arready);
  assign stage_advance = stage_valid && (stage_drop || stage_hit_issue || stage_send);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_drop  <= 1'b0;
      stage_fresh <= 1'b0;
    end else begin
      stage_fresh <= queue_pop;
      if (queue_pop) begin
        stage_valid <= 1'b1;
        stage_drop  <= !wanted[queue_head] || (mrd.cancel && cancel_trk == queue_head)
            || (mrd.issue && issue_trk == queue_head);
      end else if (stage_advance) begin
        stage_valid <= 1'b0;
        stage_drop  <= 1'b0;
      end else if (stage_hit_cancel) begin
        stage_drop <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      stage_trk <= queue_head;
    end
    if (stage_fresh) begin
      stage_held_line <= table_line;
    end
  end

  // Drive AR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_pending <= 1'b0;
    end else if (stage_send) begin
      ar_pending <= 1'b1;
    end else if (axi_arready) begin
      ar_pending <= 1'b0;
    end
  end

  assign axi_arvalid = ar_pending;

  always_ff @(posedge clk) begin
    if (stage_send) begin
      axi_arid   <= AXI_ID_W'(id_free);
      axi_araddr <= {stage_line, {LINE_OFFSET_W{1'b0}}};
    end
  end

  assign axi_arlen   = BURST_LEN;
  assign axi_arsize  = BURST_SIZE;
  assign axi_arburst = BURST_INCR;
  assign axi_arcache = CACHE_NORMAL;
  assign axi_arprot  = PROT_DATA;

  // Take R beats into the buffer
  // The buffer keeps R ready off the data buffer's fill ready, which arrives late.
  assign rid         = ID_INDEX_W'(axi_rid);
  assign r_known     = id_busy[rid] && 32'(axi_rid) < READ_IDS;
  assign axi_rready  = !r_known || id_discard[rid] || !slot_valid[slot_tail];
  assign r_handshake = axi_rvalid && axi_rready && r_known;
  assign r_keep      = r_handshake && !id_discard[rid];
  assign r_error     = axi_rresp[1];

  // Drop buffered beats of a read cancelled meanwhile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_head  <= 1'b0;
      slot_tail  <= 1'b0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (slot_pop && (slot_head == 1'(slot))) begin
          slot_valid[slot] <= 1'b0;
        end
        if (r_keep && (slot_tail == 1'(slot))) begin
          slot_valid[slot] <= 1'b1;
        end
      end
      slot_head <= slot_head ^ slot_pop;
      slot_tail <= slot_tail ^ r_keep;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (r_keep && (slot_tail == 1'(slot))) begin
        slot_drop[slot]  <= mrd.cancel && (cancel_trk == id_trk[rid]);
        slot_beat[slot]  <= id_second[rid];
        slot_last[slot]  <= axi_rlast;
        slot_error[slot] <= id_error[rid] || r_error;
        slot_trk[slot]   <= id_trk[rid];
        slot_data[slot]  <= axi_rdata;
      end else if (mrd.cancel && (cancel_trk == slot_trk[slot])) begin
        slot_drop[slot] <= 1'b1;
      end
    end
  end

  // Fill the data buffer from the oldest beat
  assign fill.valid    = slot_valid[slot_head] && !slot_drop[slot_head];
  assign fill.line     = TRK_W'(slot_trk[slot_head]);
  assign fill.beat     = slot_beat[slot_head];
  assign fill.data     = slot_data[slot_head];
  assign slot_pop      = slot_valid[slot_head] && (slot_drop[slot_head] || fill.ready);

  // Report an error once per burst, on its last beat
  assign r_burst_error = r_handshake && axi_rlast && (id_error[rid] || r_error);

  // Track tracker and ID state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      present    <= '0;
      wanted     <= '0;
      live       <= '0;
      id_busy    <= '0;
      id_discard <= '0;
      id_second  <= '0;
      id_error   <= '0;
    end else begin

      // Enter the queue
      if (queue_pop) begin
        present[queue_head] <= 1'b0;
      end
      if (queue_push) begin
        present[issue_trk] <= 1'b1;
      end
      if (mrd.issue) begin
        wanted[issue_trk] <= 1'b1;
      end
      if (mrd.cancel) begin
        wanted[cancel_trk] <= 1'b0;
      end

      // Finish a read on its last beat
      if (r_handshake) begin
        id_second[rid] <= !axi_rlast;
        id_error[rid]  <= axi_rlast ? 1'b0 : id_error[rid] || r_error;
        if (axi_rlast) begin
          id_busy[rid]    <= 1'b0;
          id_discard[rid] <= 1'b0;
          if (live[id_trk[rid]] && live_id[id_trk[rid]] == rid) begin
            live[id_trk[rid]] <= 1'b0;
          end
        end
      end

      // Discard data of a read cancelled after AR
      if (mrd.cancel && live[cancel_trk]) begin
        id_discard[live_id[cancel_trk]] <= 1'b1;
      end

      // Allocate an ID
      if (stage_send) begin
        id_busy[id_free]    <= 1'b1;
        id_discard[id_free] <= stage_hit_cancel;
        id_second[id_free]  <= 1'b0;
        id_error[id_free]   <= 1'b0;
        live[stage_trk]     <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_send) begin
      id_trk[id_free]    <= stage_trk;
      live_id[stage_trk] <= id_free;
    end
  end

  // Report completion one cycle after the last fill beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mrd.done      <= 1'b0;
      read_error    <= 1'b0;
      unexpected_id <= 1'b0;
    end else begin
      mrd.done <= fill.valid && slot_last[slot_head]
          && !(mrd.cancel && (cancel_trk == slot_trk[slot_head])) && fill.ready;
      read_error <= r_burst_error;
      unexpected_id <= axi_rvalid && axi_rready && !r_known;
    end
  end

  always_ff @(posedge clk) begin
    mrd.done_trk <= TRK_W'(slot_trk[slot_head]);
    mrd.done_err <= slot_error[slot_head];
  end

endmodule
