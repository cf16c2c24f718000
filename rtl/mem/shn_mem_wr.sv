// Memory write engine

module shn_mem_wr
  import shn_pkg::*;
#(
    parameter int unsigned VICTIMS = NUM_VIC,
    parameter int unsigned WRITE_IDS = AXI_WRITE_IDS,
    localparam int unsigned SLOT_W = (VICTIMS > 1) ? $clog2(VICTIMS) : 1,
    localparam int unsigned ID_INDEX_W = (WRITE_IDS > 1) ? $clog2(WRITE_IDS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
           shn_mwr_if.mem                   trk_wr,
           shn_mwr_if.mem                   vic_wr,
           shn_dbr_if.user                  mem_rd,
    output logic                            wbb_rd_en,
    output logic           [    SLOT_W-1:0] wbb_rd_slot,
    output logic                            wbb_rd_beat,
    input  logic           [    BEAT_W-1:0] wbb_rd_data,
    output logic                            axi_awvalid,
    input  logic                            axi_awready,
    output logic           [  AXI_ID_W-1:0] axi_awid,
    output logic           [AXI_ADDR_W-1:0] axi_awaddr,
    output logic           [           7:0] axi_awlen,
    output logic           [           2:0] axi_awsize,
    output logic           [           1:0] axi_awburst,
    output logic           [           3:0] axi_awcache,
    output logic           [           2:0] axi_awprot,
    output logic                            axi_wvalid,
    input  logic                            axi_wready,
    output logic           [AXI_DATA_W-1:0] axi_wdata,
    output logic           [AXI_STRB_W-1:0] axi_wstrb,
    output logic                            axi_wlast,
    input  logic                            axi_bvalid,
    output logic                            axi_bready,
    input  logic           [  AXI_ID_W-1:0] axi_bid,
    // Bit 1 alone tells SLVERR and DECERR from OKAY and EXOKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [           1:0] axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            write_error,
    output logic           [    LINE_W-1:0] error_line,
    output logic                            data_error,
    output logic                            unexpected_id
);

  localparam int unsigned ORDER_W = ID_INDEX_W + HTID_W;
  localparam int unsigned BEAT_QUEUE_DEPTH = 4;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_QUEUE_DEPTH + 1);

  // Fixed burst shape, as for reads
  localparam logic [7:0] BURST_LEN = 8'd1;
  localparam logic [2:0] BURST_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;
  localparam logic [2:0] PROT_DATA = 3'b000;

  // Request selection
  logic                    prefer_victim;
  logic                    pick_victim;
  logic                    request_valid;
  logic [      HTID_W-1:0] request_htid;
  logic [      LINE_W-1:0] request_line;
  logic                    accept;

  // Write ID table
  logic [   WRITE_IDS-1:0] id_busy;
  logic [      HTID_W-1:0] id_htid        [WRITE_IDS];
  logic                    id_available;
  logic [  ID_INDEX_W-1:0] id_free;

  // W order queue
  logic                    order_valid;
  logic [      HTID_W-1:0] order_htid;
  logic [  ID_INDEX_W-1:0] order_id;
  logic [     ORDER_W-1:0] order_entry;
  logic [     ORDER_W-1:0] order_entries  [WRITE_IDS];
  logic [  ID_INDEX_W-1:0] order_head;
  logic [  ID_INDEX_W-1:0] order_tail;
  logic                    order_head_lap;
  logic                    order_tail_lap;
  logic                    order_pop;
  logic                    next_beat;
  // The beat queue is sized for every read in flight, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    beat_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Beat reads in flight and the beat queue
  logic                    read_issue;
  logic                    read_from_wbb;
  logic                    dbuf_pending;
  logic                    wbb_pending;
  logic                    pending_last;
  logic [  ID_INDEX_W-1:0] pending_id;
  logic [   WRITE_IDS-1:0] id_data_error;
  logic                    beat_push;
  logic [        BEAT_W:0] beat_push_data;
  logic [        BEAT_W:0] beat_pop_data;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic                    room;

  // AW and B channels
  logic                    aw_pending;
  logic                    aw_load;
  logic                    aw_spare_valid;
  logic [    AXI_ID_W-1:0] aw_spare_id;
  logic [  AXI_ADDR_W-1:0] aw_spare_addr;
  logic [  ID_INDEX_W-1:0] bid;
  logic                    b_known;
  logic                    b_handshake;

  // Alternate between the two requesters
  assign pick_victim = vic_wr.valid && (!trk_wr.valid || prefer_victim);
  assign request_valid = trk_wr.valid || vic_wr.valid;
  assign request_htid = pick_victim ? vic_wr.htid : trk_wr.htid;
  assign request_line = pick_victim ? vic_wr.line : trk_wr.line;
  assign accept = request_valid && id_available && !aw_spare_valid;
  assign trk_wr.ready = accept && !pick_victim;
  assign vic_wr.ready = accept && pick_victim;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_victim <= 1'b0;
    end else if (trk_wr.valid && vic_wr.valid && accept) begin
      prefer_victim <= !pick_victim;
    end
  end

  // Pick the lowest free write ID
  always_comb begin
    id_available = 1'b0;
    id_free      = '0;
    for (int index = WRITE_IDS - 1; index >= 0; index--) begin
      if (!id_busy[index]) begin
        id_available = 1'b1;
        id_free      = ID_INDEX_W'(index);
      end
    end
  end

  // Drive AW through a spare register
  // A write accepted while AW stalls waits in the spare, so acceptance never waits on AWREADY.
  assign aw_load = !aw_pending || axi_awready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending     <= 1'b0;
      aw_spare_valid <= 1'b0;
    end else if (aw_load) begin
      aw_pending     <= aw_spare_valid || accept;
      aw_spare_valid <= 1'b0;
    end else if (accept) begin
      aw_spare_valid <= 1'b1;
    end
  end

  assign axi_awvalid = aw_pending;

  always_ff @(posedge clk) begin
    if (aw_load) begin
      axi_awid   <= aw_spare_valid ? aw_spare_id : AXI_ID_W'(id_free);
      axi_awaddr <= aw_spare_valid ? aw_spare_addr : {request_line, {LINE_OFFSET_W{1'b0}}};
    end
    if (accept) begin
      aw_spare_id   <= AXI_ID_W'(id_free);
      aw_spare_addr <= {request_line, {LINE_OFFSET_W{1'b0}}};
    end
  end

  assign axi_awlen   = BURST_LEN;
  assign axi_awsize  = BURST_SIZE;
  assign axi_awburst = BURST_INCR;
  assign axi_awcache = CACHE_NORMAL;
  assign axi_awprot  = PROT_DATA;

  // Queue writes in AW order for the W channel
  // A write leaves the queue before its ID is freed, so the queue holds at most one entry per
  // write ID and never fills. It keeps no count, which leaves the late beat read off an adder.
  function automatic logic [ID_INDEX_W-1:0] next_order(input logic [ID_INDEX_W-1:0] position);
    if (position == ID_INDEX_W'(WRITE_IDS - 1)) begin
      return '0;
    end
    return position + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head     <= '0;
      order_tail     <= '0;
      order_head_lap <= 1'b0;
      order_tail_lap <= 1'b0;
    end else begin
      if (accept) begin
        order_tail <= next_order(order_tail);
        if (order_tail == ID_INDEX_W'(WRITE_IDS - 1)) begin
          order_tail_lap <= !order_tail_lap;
        end
      end
      if (order_pop) begin
        order_head <= next_order(order_head);
        if (order_head == ID_INDEX_W'(WRITE_IDS - 1)) begin
          order_head_lap <= !order_head_lap;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      order_entries[order_tail] <= {id_free, request_htid};
    end
  end

  assign order_valid   = order_head != order_tail || order_head_lap != order_tail_lap;
  assign order_entry   = order_entries[order_head];
  assign order_id      = order_entry[ORDER_W-1:HTID_W];
  assign order_htid    = order_entry[HTID_W-1:0];

  // Read beats of the head write
  // Reads are issued only while the beat queue can take every beat in flight.
  assign room          = 32'(beat_count) + 32'(dbuf_pending || wbb_pending) < BEAT_QUEUE_DEPTH - 1;
  assign read_from_wbb = htid_is_victim(order_htid);
  assign mem_rd.valid  = order_valid && !read_from_wbb && room;
  assign mem_rd.line   = TRK_W'(order_htid);
  assign mem_rd.beat   = next_beat;
  assign wbb_rd_en     = order_valid && read_from_wbb && room;
  assign wbb_rd_slot   = SLOT_W'(order_htid);
  assign wbb_rd_beat   = next_beat;
  assign read_issue    = wbb_rd_en || (mem_rd.valid && mem_rd.ready);
  assign order_pop     = read_issue && next_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_beat    <= 1'b0;
      dbuf_pending <= 1'b0;
      wbb_pending  <= 1'b0;
      pending_last <= 1'b0;
    end else begin
      if (read_issue) begin
        next_beat <= !next_beat;
      end
      dbuf_pending <= mem_rd.valid && mem_rd.ready;
      wbb_pending  <= wbb_rd_en;
      pending_last <= next_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      pending_id <= order_id;
    end
  end

  // Mark a write whose buffer data was uncorrectable, so its completion carries the error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_data_error <= '0;
    end else begin
      if (accept) begin
        id_data_error[id_free] <= 1'b0;
      end
      if (dbuf_pending && mem_rd.rsp_err) begin
        id_data_error[pending_id] <= 1'b1;
      end
    end
  end

  // Collect read data into the beat queue
  localparam int unsigned AHEAD_W = $clog2(WRITE_IDS + 1);
  logic               beat_valid;
  logic               beat_take;
  logic [AHEAD_W-1:0] aw_ahead;

  assign beat_push      = dbuf_pending || wbb_pending;
  assign beat_push_data = {pending_last, wbb_pending ? wbb_rd_data : mem_rd.rsp_data};

  shn_fifo #(
      .WIDTH(BEAT_W + 1),
      .DEPTH(BEAT_QUEUE_DEPTH)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(beat_push),
      .push_ready(beat_room),
      .push_data(beat_push_data),
      .pop_valid(beat_valid),
      .pop_ready(beat_take),
      .pop_data(beat_pop_data),
      .count(beat_count)
  );

  // Count address handshakes ahead of finished data bursts
  // A W beat waits for its own AW, because the specification promises W never leads AW.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_ahead <= '0;
    end else begin
      aw_ahead <= aw_ahead + AHEAD_W'(axi_awvalid && axi_awready)
                  - AHEAD_W'(axi_wvalid && axi_wready && axi_wlast);
    end
  end

  assign axi_wvalid  = beat_valid && (aw_ahead != '0);
  assign beat_take   = axi_wvalid && axi_wready;

  assign axi_wdata   = beat_pop_data[BEAT_W-1:0];
  assign axi_wlast   = beat_pop_data[BEAT_W];
  assign axi_wstrb   = '1;

  // Take B and free the ID
  assign axi_bready  = 1'b1;
  assign bid         = ID_INDEX_W'(axi_bid);
  assign b_known     = id_busy[bid] && 32'(axi_bid) < WRITE_IDS;
  assign b_handshake = axi_bvalid && axi_bready && b_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      if (b_handshake) begin
        id_busy[bid] <= 1'b0;
      end
      if (accept) begin
        id_busy[id_free] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      id_htid[id_free] <= request_htid;
    end
  end

  // Keep each write ID's line for the error log
  shn_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(WRITE_IDS)
  ) u_id_line (
      .clk(clk),
      .rd_en(b_handshake && axi_bresp[1]),
      .rd_addr(bid),
      .rd_data(error_line),
      .wr_en(accept),
      .wr_addr(id_free),
      .wr_data(request_line)
  );

  // Report completions and errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk_wr.done   <= 1'b0;
      vic_wr.done   <= 1'b0;
      write_error   <= 1'b0;
      data_error    <= 1'b0;
      unexpected_id <= 1'b0;
    end else begin
      trk_wr.done   <= b_handshake && !htid_is_victim(id_htid[bid]);
      vic_wr.done   <= b_handshake && htid_is_victim(id_htid[bid]);
      write_error   <= b_handshake && axi_bresp[1];
      data_error    <= dbuf_pending && mem_rd.rsp_err;
      unexpected_id <= axi_bvalid && axi_bready && !b_known;
    end
  end

  always_ff @(posedge clk) begin
    if (b_handshake) begin
      trk_wr.done_htid <= id_htid[bid];
      trk_wr.done_err  <= axi_bresp[1] || id_data_error[bid];
      vic_wr.done_htid <= id_htid[bid];
      vic_wr.done_err  <= axi_bresp[1];
    end
  end

endmodule
