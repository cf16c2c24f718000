// Memory master unit testbench

module shn_mem_tb;
  import shn_pkg::*;

  localparam int unsigned TRACKERS = 16;
  localparam int unsigned VICTIMS = 4;
  localparam int unsigned READ_IDS = 8;
  localparam int unsigned WRITE_IDS = 8;
  localparam int unsigned LINES = 24;
  localparam int unsigned IDS = 2 ** AXI_ID_W;
  localparam int unsigned KEYS = TRACKERS + VICTIMS;
  localparam int unsigned EVENTS = 5;

  // Event bits of the unit's err_events port
  localparam int unsigned EVENT_READ_ERROR = 0;
  localparam int unsigned EVENT_WRITE_ERROR = 1;
  localparam int unsigned EVENT_DATA_ERROR = 2;
  localparam int unsigned EVENT_UNEXPECTED_READ_ID = 3;
  localparam int unsigned EVENT_UNEXPECTED_WRITE_ID = 4;

  // Cycles allowed for a registered report, and for a transaction to finish
  localparam int unsigned REPORT_LIMIT = 3;
  localparam int unsigned FINISH_LIMIT = 6000;

  // Responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  shn_mrd_if mrd ();
  shn_dbw_if fill ();
  shn_mwr_if trk_wr ();
  shn_mwr_if vic_wr ();
  shn_dbr_if mem_rd ();
  shn_datin_if datin ();

  logic                  axi_awvalid;
  logic                  axi_awready;
  logic [  AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [           7:0] axi_awlen;
  logic [           2:0] axi_awsize;
  logic [           1:0] axi_awburst;
  logic [           3:0] axi_awcache;
  logic [           2:0] axi_awprot;
  logic                  axi_wvalid;
  logic                  axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_bvalid;
  logic                  axi_bready;
  logic [  AXI_ID_W-1:0] axi_bid;
  logic [           1:0] axi_bresp;
  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [  AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [           7:0] axi_arlen;
  logic [           2:0] axi_arsize;
  logic [           1:0] axi_arburst;
  logic [           3:0] axi_arcache;
  logic [           2:0] axi_arprot;
  logic                  axi_rvalid;
  logic                  axi_rready;
  logic [  AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [           1:0] axi_rresp;
  logic                  axi_rlast;
  logic [    EVENTS-1:0] err_events;
  logic [    LINE_W-1:0] err_read_line;
  logic [    LINE_W-1:0] err_write_line;

  shn_mem #(
      .TRACKERS (TRACKERS),
      .VICTIMS  (VICTIMS),
      .READ_IDS (READ_IDS),
      .WRITE_IDS(WRITE_IDS)
  ) u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .mrd           (mrd),
      .fill          (fill),
      .trk_wr        (trk_wr),
      .vic_wr        (vic_wr),
      .mem_rd        (mem_rd),
      .datin         (datin),
      .axi_awvalid   (axi_awvalid),
      .axi_awready   (axi_awready),
      .axi_awid      (axi_awid),
      .axi_awaddr    (axi_awaddr),
      .axi_awlen     (axi_awlen),
      .axi_awsize    (axi_awsize),
      .axi_awburst   (axi_awburst),
      .axi_awcache   (axi_awcache),
      .axi_awprot    (axi_awprot),
      .axi_wvalid    (axi_wvalid),
      .axi_wready    (axi_wready),
      .axi_wdata     (axi_wdata),
      .axi_wstrb     (axi_wstrb),
      .axi_wlast     (axi_wlast),
      .axi_bvalid    (axi_bvalid),
      .axi_bready    (axi_bready),
      .axi_bid       (axi_bid),
      .axi_bresp     (axi_bresp),
      .axi_arvalid   (axi_arvalid),
      .axi_arready   (axi_arready),
      .axi_arid      (axi_arid),
      .axi_araddr    (axi_araddr),
      .axi_arlen     (axi_arlen),
      .axi_arsize    (axi_arsize),
      .axi_arburst   (axi_arburst),
      .axi_arcache   (axi_arcache),
      .axi_arprot    (axi_arprot),
      .axi_rvalid    (axi_rvalid),
      .axi_rready    (axi_rready),
      .axi_rid       (axi_rid),
      .axi_rdata     (axi_rdata),
      .axi_rresp     (axi_rresp),
      .axi_rlast     (axi_rlast),
      .err_events    (err_events),
      .err_read_line (err_read_line),
      .err_write_line(err_write_line)
  );

  always #5 clk = ~clk;

  // Run state
  int unsigned errors = 0;
  longint cycle = 0;
  bit reset_hold = 1'b1;
  bit first_after_reset = 1'b0;
  bit was_in_reset = 1'b0;
  bit quiet = 1'b0;

  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] value;
    for (int word = 0; word < BEAT_W / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Traffic mix
  // Each phase of the run sets these, in percent per cycle or in cycles.
  int unsigned p_issue = 30;
  int unsigned p_cancel = 10;
  int unsigned p_read_error = 10;
  int unsigned p_trk_write = 20;
  int unsigned p_vic_write = 20;
  int unsigned p_datin = 50;
  int unsigned p_dbuf_error = 10;
  int unsigned p_write_error = 10;
  int unsigned p_fill_ready = 80;
  int unsigned p_dbuf_ready = 80;
  int unsigned p_arready = 70;
  int unsigned p_awready = 70;
  int unsigned p_wready = 70;
  int unsigned p_stray = 2;
  int unsigned r_latency_min = 2;
  int unsigned r_latency_max = 30;
  int unsigned b_latency_min = 1;
  int unsigned b_latency_max = 20;
  bit check_flow = 1'b0;
  bit check_accept = 1'b0;

  // Line pool
  logic [LINE_W-1:0] line_value[LINES];
  int line_of_value[logic [LINE_W-1:0]];
  int line_reader[LINES];
  bit line_writer[LINES];
  logic [1:0] line_error_plan[LINES];
  int ar_owed[LINES];
  logic [1:0][BEAT_W-1:0] memory[LINES];

  // Reads by tracker
  typedef struct {
    bit wanted;
    int line;
    logic [1:0] filled;
    bit err;
    longint issue_cycle;
    bit ar_seen;
  } read_t;
  read_t reads[TRACKERS];

  // Writes by key: trackers first, then victim slots
  typedef struct {
    bit busy;
    bit accepted;
    bit aw_seen;
    bit w_done;
    int line;
    logic [1:0][BEAT_W-1:0] data;
    logic [1:0] dbuf_error;
    longint start_cycle;
  } write_t;
  write_t writes[KEYS];

  // Write-back buffer contents as written through DAT_IN
  logic [VICTIMS-1:0][1:0][BEAT_W-1:0] slot_data;
  logic [VICTIMS-1:0][1:0] slot_known;

  // Memory model state by AXI ID
  typedef struct {
    bit busy;
    int line;
    logic [1:0] err;
    int sent;
    longint ready_cycle;
  } read_id_t;
  read_id_t read_ids[IDS];

  typedef struct {
    bit busy;
    int key;
    bit w_done;
    longint ready_cycle;
    logic [1:0] resp;
  } write_id_t;
  write_id_t write_ids[IDS];
  int aw_order[$];
  int w_beat = 0;

  // Expected reports
  typedef struct {
    int value;
    bit err;
    longint deadline;
  } report_t;
  report_t trk_done_queue[$];
  report_t vic_done_queue[$];
  report_t read_error_queue[$];
  report_t write_error_queue[$];
  report_t data_error_queue[$];
  report_t stray_read_queue[$];
  report_t stray_write_queue[$];

  // Driven this cycle
  bit issue_now = 1'b0;
  int issue_trk_now = 0;
  bit cancel_now = 1'b0;
  int cancel_trk_now = 0;
  int trk_request = -1;
  int vic_request = -1;
  bit dbuf_rsp_now = 1'b0;
  bit r_stray_now = 1'b0;
  bit b_stray_now = 1'b0;
  bit datin_busy = 1'b0;
  bit datin_store = 1'b0;
  int datin_hold_cycles = 0;
  bit datin_final_discard = 1'b0;
  int r_wait = 0;
  int b_wait = 0;
  int trk_wait = 0;
  int vic_wait = 0;

  // Directed issue and cancel, set at the falling edge for the next cycle
  int directed_issue = -1;
  int directed_cancel = -1;

  // Counts that show each check ran
  int unsigned fills_checked = 0;
  int unsigned read_dones = 0;
  int unsigned read_done_errors = 0;
  int unsigned cancels = 0;
  int unsigned cancels_after_ar = 0;
  int unsigned reissues_after_cancel = 0;
  int unsigned ars_checked = 0;
  int unsigned w_beats_checked = 0;
  int unsigned trk_write_dones = 0;
  int unsigned vic_write_dones = 0;
  int unsigned write_done_errors = 0;
  int unsigned read_error_events = 0;
  int unsigned write_error_events = 0;
  int unsigned data_error_events = 0;
  int unsigned stray_read_events = 0;
  int unsigned stray_write_events = 0;
  int unsigned datin_stored = 0;
  int unsigned datin_dropped = 0;
  int unsigned datin_held = 0;
  int unsigned resets = 0;
  int unsigned first_cycle_accesses = 0;
  int unsigned read_ids_full = 0;
  int unsigned write_ids_full = 0;
  int unsigned interleaved_r = 0;
  int unsigned flow_checked = 0;
  int unsigned both_offered = 0;
  int unsigned sweep_reissues = 0;
  int unsigned reissues_at_pop = 0;
  int unsigned reissues_in_stage = 0;
  int last_r_id = -1;

  // Clear the model on reset
  // The memory keeps its contents, as memory does across a reset of the home.
  function automatic void reset_model();
    for (int line = 0; line < LINES; line++) begin
      line_reader[line] = -1;
      line_writer[line] = 1'b0;
      ar_owed[line] = 0;
    end
    for (int trk = 0; trk < TRACKERS; trk++) begin
      reads[trk].wanted = 1'b0;
      reads[trk].filled = '0;
    end
    for (int key = 0; key < KEYS; key++) begin
      writes[key].busy = 1'b0;
      writes[key].accepted = 1'b0;
    end
    for (int id = 0; id < IDS; id++) begin
      read_ids[id].busy  = 1'b0;
      write_ids[id].busy = 1'b0;
    end
    slot_known = '0;
    aw_order.delete();
    w_beat = 0;
    trk_done_queue.delete();
    vic_done_queue.delete();
    read_error_queue.delete();
    write_error_queue.delete();
    data_error_queue.delete();
    stray_read_queue.delete();
    stray_write_queue.delete();
    trk_request = -1;
    vic_request = -1;
    datin_busy = 1'b0;
    r_wait = 0;
    b_wait = 0;
  endfunction

  // Drive every input idle
  task automatic drive_idle();
    mrd.issue <= 1'b0;
    mrd.cancel <= 1'b0;
    fill.ready <= 1'b0;
    trk_wr.valid <= 1'b0;
    vic_wr.valid <= 1'b0;
    mem_rd.ready <= 1'b0;
    mem_rd.rsp_valid <= 1'b0;
    mem_rd.rsp_err <= 1'b0;
    datin.valid <= 1'b0;
    datin.discard <= 1'b0;
    datin.hold <= 1'b0;
    datin.ready_dbuf <= 1'b0;
    axi_arready <= 1'b0;
    axi_awready <= 1'b0;
    axi_wready <= 1'b0;
    axi_rvalid <= 1'b0;
    axi_bvalid <= 1'b0;
    issue_now = 1'b0;
    cancel_now = 1'b0;
    dbuf_rsp_now = 1'b0;
    r_stray_now = 1'b0;
    b_stray_now = 1'b0;
  endtask

  // Pop one expected report and compare it
  function automatic void take_report(ref report_t queue[$], input string what, input int value, input bit err,
                                      input bit compare_err);
    if (queue.size() == 0) begin
      fail($sformatf("%s reported with none owed", what));
      return;
    end
    if (queue[0].value != value) begin
      fail($sformatf("%s names %0d, expected %0d", what, value, queue[0].value));
    end
    if (compare_err && queue[0].err != err) begin
      fail($sformatf("%s for %0d has error flag %0d, expected %0d", what, value, err, queue[0].err));
    end
    void'(queue.pop_front());
  endfunction

  function automatic void check_deadline(ref report_t queue[$], input string what);
    if (queue.size() != 0 && cycle > queue[0].deadline) begin
      fail($sformatf("%s for %0d not reported by cycle %0d", what, queue[0].value, queue[0].deadline));
      void'(queue.pop_front());
    end
  endfunction

  function automatic int key_htid(input int key);
    return (key < TRACKERS) ? key : NUM_TRK + key - TRACKERS;
  endfunction

  // Check the outputs held low in reset
  function automatic void check_reset_outputs();
    if (axi_arvalid || axi_awvalid || axi_wvalid) fail("AXI valid high in reset");
    if (fill.valid) fail("fill valid high in reset");
    if (mem_rd.valid) fail("data buffer read in reset");
    if (mrd.done || trk_wr.done || vic_wr.done) fail("completion in reset");
    if (datin.ready_wbb) fail("write-back buffer ready in reset");
    if (err_events != '0) fail("error event in reset");
  endfunction

  // Check the fixed fields of an address handshake
  function automatic int address_line(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len, input logic [2:0] size,
                                      input logic [1:0] burst, input logic [3:0] cache, input logic [2:0] prot,
                                      input string what);
    logic [LINE_W-1:0] line;
    if (len != 8'd1 || size != 3'd5 || burst != 2'b01) begin
      fail($sformatf("%s burst len %0d size %0d burst %0d", what, len, size, burst));
    end
    if (cache != 4'b0011 || prot != 3'b000) fail($sformatf("%s cache %b prot %b", what, cache, prot));
    if (addr[LINE_OFFSET_W-1:0] != '0) fail($sformatf("%s address %h not line aligned", what, addr));
    line = addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    if (!line_of_value.exists(line)) begin
      fail($sformatf("%s address %h names no line of the test", what, addr));
      return -1;
    end
    return line_of_value[line];
  endfunction

  // Observe the handshakes of one cycle out of reset
  task automatic observe();
    int trk;
    int line;
    int key;
    int id;
    int beat;
    int count;
    logic [LINE_W-1:0] logged;

    // Check fill beats
    if (fill.valid && fill.ready) begin
      trk  = int'(fill.line);
      beat = int'(fill.beat);
      if (trk >= TRACKERS) begin
        fail($sformatf("fill for tracker %0d out of range", trk));
      end else if (!reads[trk].wanted) begin
        fail($sformatf("fill beat %0d for tracker %0d, which owes no read", beat, trk));
      end else if (reads[trk].filled[beat]) begin
        fail($sformatf("fill beat %0d for tracker %0d written twice", beat, trk));
      end else begin
        if (fill.data != memory[reads[trk].line][beat]) begin
          fail($sformatf(
               "fill beat %0d for tracker %0d line %h carries %h, memory holds %h",
               beat,
               trk,
               line_value[reads[trk].line],
               fill.data,
               memory[reads[trk].line][beat]
               ));
        end
        reads[trk].filled[beat] = 1'b1;
        fills_checked++;
      end
    end

    // Check read completions
    if (mrd.done) begin
      trk = int'(mrd.done_trk);
      if (trk >= TRACKERS) begin
        fail($sformatf("read completion for tracker %0d out of range", trk));
      end else if (!reads[trk].wanted) begin
        fail($sformatf("read completion for tracker %0d, which owes no read", trk));
      end else begin
        if (reads[trk].filled != 2'b11) begin
          fail($sformatf("read completion for tracker %0d before both fill beats (%b)", trk, reads[trk].filled));
        end
        if (mrd.done_err != reads[trk].err) begin
          fail($sformatf(
               "read completion for tracker %0d error flag %0d, expected %0d", trk, mrd.done_err, reads[trk].err));
        end
        reads[trk].wanted = 1'b0;
        line_reader[reads[trk].line] = -1;
        read_dones++;
        if (mrd.done_err) read_done_errors++;
      end
    end

    // Apply the cancel, then the issue, driven this cycle
    if (cancel_now && reads[cancel_trk_now].wanted) begin
      reads[cancel_trk_now].wanted = 1'b0;
      line_reader[reads[cancel_trk_now].line] = -1;
      cancels++;
      if (reads[cancel_trk_now].ar_seen) cancels_after_ar++;
    end
    if (issue_now) begin
      reads[issue_trk_now].wanted = 1'b1;
      reads[issue_trk_now].filled = '0;
      reads[issue_trk_now].issue_cycle = cycle;
      reads[issue_trk_now].ar_seen = 1'b0;
      ar_owed[reads[issue_trk_now].line]++;
    end

    // Check the read address
    if (axi_arvalid && axi_arready) begin
      id   = int'(axi_arid);
      line = address_line(axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot, "AR");
      ars_checked++;
      if (id >= READ_IDS) fail($sformatf("read ID %0d beyond the %0d in use", id, READ_IDS));
      if (read_ids[id].busy) fail($sformatf("read ID %0d reused while outstanding", id));
      if (line >= 0) begin
        if (ar_owed[line] == 0) begin
          fail($sformatf("AR for line %h, which has no read owed", line_value[line]));
        end else begin
          ar_owed[line]--;
        end
        if (line_reader[line] >= 0) reads[line_reader[line]].ar_seen = 1'b1;
        read_ids[id].busy = 1'b1;
        read_ids[id].line = line;
        read_ids[id].err = line_error_plan[line];
        read_ids[id].sent = 0;
        read_ids[id].ready_cycle = cycle + longint'($urandom_range(r_latency_max, r_latency_min));
      end
    end

    // Take read data
    if (axi_rvalid && axi_rready) begin
      id = int'(axi_rid);
      if (r_stray_now) begin
        stray_read_queue.push_back('{id, 1'b0, cycle + REPORT_LIMIT});
      end else begin
        if (last_r_id >= 0 && last_r_id != id && read_ids[last_r_id].busy && read_ids[last_r_id].sent == 1) begin
          interleaved_r++;
        end
        last_r_id = id;
        read_ids[id].sent++;
        if (axi_rlast) begin
          read_ids[id].busy = 1'b0;
          if (read_ids[id].err != '0) begin
            read_error_queue.push_back('{read_ids[id].line, 1'b0, cycle + REPORT_LIMIT});
          end
        end
      end
    end
    if (axi_rvalid && !axi_rready) r_wait++;
    else r_wait = 0;
    if (check_flow && r_wait > 8) fail("R held off for more than 8 cycles while only AR, AW and W stall");

    // Take write requests
    if (trk_wr.valid && trk_wr.ready) begin
      writes[trk_request].accepted = 1'b1;
      trk_request = -1;
    end
    if (vic_wr.valid && vic_wr.ready) begin
      writes[vic_request].accepted = 1'b1;
      vic_request = -1;
    end
    if (check_accept && trk_wr.valid && vic_wr.valid) both_offered++;
    trk_wait = (trk_wr.valid && !trk_wr.ready) ? trk_wait + 1 : 0;
    vic_wait = (vic_wr.valid && !vic_wr.ready) ? vic_wait + 1 : 0;
    if (check_accept && (trk_wait > 64 || vic_wait > 64)) begin
      fail($sformatf(
           "write request waits %0d (tracker) and %0d (victim) cycles while memory is always ready", trk_wait, vic_wait
           ));
    end

    // Answer data buffer reads
    if (dbuf_rsp_now && mem_rd.rsp_err) begin
      data_error_queue.push_back('{0, 1'b0, cycle + REPORT_LIMIT});
    end
    dbuf_rsp_now = 1'b0;
    if (mem_rd.valid && mem_rd.ready) begin
      trk  = int'(mem_rd.line);
      beat = int'(mem_rd.beat);
      if (trk >= TRACKERS || !writes[trk].accepted || writes[trk].w_done) begin
        fail($sformatf("data buffer read of line %0d, which has no memory write waiting", trk));
        mem_rd.rsp_data <= random_beat();
        mem_rd.rsp_err  <= 1'b0;
      end else begin
        mem_rd.rsp_data <= writes[trk].data[beat];
        mem_rd.rsp_err  <= writes[trk].dbuf_error[beat];
      end
      mem_rd.rsp_valid <= 1'b1;
      dbuf_rsp_now = 1'b1;
    end else begin
      mem_rd.rsp_valid <= 1'b0;
      mem_rd.rsp_data  <= random_beat();
      mem_rd.rsp_err   <= chance(50);
    end

    // Check the write address
    if (axi_awvalid && axi_awready) begin
      id   = int'(axi_awid);
      line = address_line(axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot, "AW");
      if (id >= WRITE_IDS) fail($sformatf("write ID %0d beyond the %0d in use", id, WRITE_IDS));
      if (write_ids[id].busy) fail($sformatf("write ID %0d reused while outstanding", id));
      key   = -1;
      count = 0;
      for (int index = 0; index < KEYS; index++) begin
        if (writes[index].accepted && !writes[index].aw_seen && writes[index].line == line) begin
          key = index;
          count++;
        end
      end
      if (line >= 0 && count != 1) begin
        fail($sformatf("AW for line %h matches %0d accepted writes", line_value[line], count));
      end
      if (key >= 0) begin
        writes[key].aw_seen = 1'b1;
        write_ids[id].busy = 1'b1;
        write_ids[id].key = key;
        write_ids[id].w_done = 1'b0;
        aw_order.push_back(id);
      end
    end

    // Check write data, in address order and never ahead of its address
    if (axi_wvalid && aw_order.size() == 0) fail("W valid before its AW");
    if (axi_wvalid && axi_wready && aw_order.size() != 0) begin
      id  = aw_order[0];
      key = write_ids[id].key;
      if (axi_wstrb != '1) fail($sformatf("W strobes %h not all set", axi_wstrb));
      if (axi_wlast != (w_beat == 1)) fail($sformatf("WLAST %0d on beat %0d", axi_wlast, w_beat));
      if (axi_wdata != writes[key].data[w_beat]) begin
        fail($sformatf(
             "W beat %0d of htid %0d line %h carries %h, expected %h",
             w_beat,
             key_htid(
                 key
             ),
             line_value[writes[key].line],
             axi_wdata,
             writes[key].data[w_beat]
             ));
      end
      memory[writes[key].line][w_beat] = axi_wdata;
      w_beats_checked++;
      if (w_beat == 1) begin
        void'(aw_order.pop_front());
        write_ids[id].w_done = 1'b1;
        write_ids[id].ready_cycle = cycle + longint'($urandom_range(b_latency_max, b_latency_min));
        write_ids[id].resp = chance(p_write_error) ?
            (chance(50) ? RESP_SLVERR : RESP_DECERR) : (chance(50) ? RESP_OKAY : RESP_EXOKAY);
        writes[key].w_done = 1'b1;
        w_beat = 0;
      end else begin
        w_beat = 1;
      end
    end

    // Check write completions, owed from an earlier B
    if (trk_wr.done) begin
      take_report(trk_done_queue, "tracker write completion", int'(trk_wr.done_htid), trk_wr.done_err, 1'b1);
      key = int'(trk_wr.done_htid);
      if (key < TRACKERS && writes[key].busy) begin
        writes[key].busy = 1'b0;
        line_writer[writes[key].line] = 1'b0;
      end
      trk_write_dones++;
      if (trk_wr.done_err) write_done_errors++;
    end
    if (vic_wr.done) begin
      take_report(vic_done_queue, "victim write completion", int'(vic_wr.done_htid), vic_wr.done_err, 1'b1);
      key = int'(vic_wr.done_htid) - NUM_TRK + TRACKERS;
      if (key >= TRACKERS && key < KEYS && writes[key].busy) begin
        writes[key].busy = 1'b0;
        line_writer[writes[key].line] = 1'b0;
      end
      vic_write_dones++;
      if (vic_wr.done_err) write_done_errors++;
    end

    // Take write responses
    if (axi_bvalid && axi_bready) begin
      id = int'(axi_bid);
      if (b_stray_now) begin
        stray_write_queue.push_back('{id, 1'b0, cycle + REPORT_LIMIT});
      end else begin
        key = write_ids[id].key;
        write_ids[id].busy = 1'b0;
        if (key < TRACKERS) begin
          trk_done_queue.push_back('{key, axi_bresp[1] || writes[key].dbuf_error != '0, cycle + REPORT_LIMIT});
        end else begin
          vic_done_queue.push_back('{key_htid(key), axi_bresp[1], cycle + REPORT_LIMIT});
        end
        if (axi_bresp[1]) write_error_queue.push_back('{writes[key].line, 1'b0, cycle + REPORT_LIMIT});
      end
    end
    if (axi_bvalid && !axi_bready) b_wait++;
    else b_wait = 0;
    if (check_flow && b_wait > 8) fail("B held off for more than 8 cycles while only AR, AW and W stall");

    // Track write-back buffer beats
    if (datin.hold && datin.ready_wbb) fail("write-back buffer ready while the beat is held");
    if (datin_busy && datin.valid && datin.ready_wbb && htid_is_victim(datin.flit.htid)) begin
      if (!datin.discard) begin
        slot_data[int'(datin.flit.htid)-NUM_TRK][datin.flit.beat]  = datin.flit.data;
        slot_known[int'(datin.flit.htid)-NUM_TRK][datin.flit.beat] = 1'b1;
        datin_stored++;
      end else begin
        datin_dropped++;
      end
      datin_busy = 1'b0;
    end else if (datin_busy && datin.valid && !htid_is_victim(datin.flit.htid) && datin.ready_dbuf) begin
      datin_busy = 1'b0;
    end

    // Check error events
    if (err_events[EVENT_READ_ERROR]) begin
      logged = err_read_line;
      take_report(read_error_queue, "read error event", line_of_value.exists(logged) ? line_of_value[logged] : -1, 1'b0,
                  1'b0);
      read_error_events++;
    end
    if (err_events[EVENT_WRITE_ERROR]) begin
      logged = err_write_line;
      take_report(write_error_queue, "write error event", line_of_value.exists(logged) ? line_of_value[logged] : -1,
                  1'b0, 1'b0);
      write_error_events++;
    end
    if (err_events[EVENT_DATA_ERROR]) begin
      take_report(data_error_queue, "data buffer error event", 0, 1'b0, 1'b0);
      data_error_events++;
    end
    if (err_events[EVENT_UNEXPECTED_READ_ID]) begin
      if (stray_read_queue.size() == 0) fail("unexpected read ID event with no stray R beat");
      else void'(stray_read_queue.pop_front());
      stray_read_events++;
    end
    if (err_events[EVENT_UNEXPECTED_WRITE_ID]) begin
      if (stray_write_queue.size() == 0) fail("unexpected write ID event with no stray B");
      else void'(stray_write_queue.pop_front());
      stray_write_events++;
    end

    check_deadline(trk_done_queue, "tracker write completion");
    check_deadline(vic_done_queue, "victim write completion");
    check_deadline(read_error_queue, "read error event of line index");
    check_deadline(write_error_queue, "write error event of line index");
    check_deadline(data_error_queue, "data buffer error event");
    check_deadline(stray_read_queue, "unexpected read ID event of ID");
    check_deadline(stray_write_queue, "unexpected write ID event of ID");

    // Bound every read and write
    for (int index = 0; index < TRACKERS; index++) begin
      if (reads[index].wanted && cycle - reads[index].issue_cycle > FINISH_LIMIT) begin
        fail($sformatf("read of tracker %0d not completed within %0d cycles", index, FINISH_LIMIT));
        reads[index].wanted = 1'b0;
      end
    end
    for (int index = 0; index < KEYS; index++) begin
      if (writes[index].busy && cycle - writes[index].start_cycle > FINISH_LIMIT) begin
        fail($sformatf("write of htid %0d not completed within %0d cycles", key_htid(index), FINISH_LIMIT));
        writes[index].busy = 1'b0;
      end
    end

    // Count full ID tables
    count = 0;
    for (int index = 0; index < READ_IDS; index++) count += int'(read_ids[index].busy);
    if (count == READ_IDS) read_ids_full++;
    count = 0;
    for (int index = 0; index < WRITE_IDS; index++) count += int'(write_ids[index].busy);
    if (count == WRITE_IDS) write_ids_full++;
  endtask

  // Pick a random entry of a candidate list
  function automatic int pick(ref int list[$]);
    if (list.size() == 0) return -1;
    return list[$urandom_range(list.size()-1)];
  endfunction

  function automatic int free_line();
    int list[$];
    for (int line = 0; line < LINES; line++) begin
      if (line_reader[line] < 0 && !line_writer[line]) list.push_back(line);
    end
    return pick(list);
  endfunction

  function automatic bit slot_locked(input int slot);
    return (writes[TRACKERS+slot].busy && !writes[TRACKERS+slot].w_done) || vic_request == TRACKERS + slot;
  endfunction

  // Drive the inputs of the next cycle
  task automatic stimulate(input bit first);
    int list[$];
    int trk;
    int line;
    int slot;
    int id;
    logic [1:0] plan;

    // Draw speculative reads and cancels
    issue_now  = 1'b0;
    cancel_now = 1'b0;
    if (directed_cancel >= 0) begin
      if (!reads[directed_cancel].wanted) fail($sformatf("directed cancel of idle tracker %0d", directed_cancel));
      cancel_now = 1'b1;
      cancel_trk_now = directed_cancel;
      directed_cancel = -1;
    end else if (!quiet && (first || chance(p_cancel))) begin
      list.delete();
      for (int index = 0; index < TRACKERS; index++) if (reads[index].wanted) list.push_back(index);
      trk = pick(list);
      if (trk >= 0) begin
        cancel_now = 1'b1;
        cancel_trk_now = trk;
      end
    end
    if (directed_issue >= 0 || (!quiet && (first || chance(p_issue)))) begin
      list.delete();
      for (int index = 0; index < TRACKERS; index++) begin
        if (!reads[index].wanted && !writes[index].busy && trk_request != index
            && !(cancel_now && cancel_trk_now == index)) begin
          list.push_back(index);
        end
      end
      trk = pick(list);
      if (directed_issue >= 0) begin
        trk = directed_issue;
        if (reads[trk].wanted || writes[trk].busy) fail($sformatf("directed issue of busy tracker %0d", trk));
        directed_issue = -1;
      end
      line = free_line();
      if (trk >= 0 && line >= 0) begin
        issue_now = 1'b1;
        issue_trk_now = trk;
        reads[trk].line = line;
        plan = chance(p_read_error) ? 2'($urandom_range(3, 1)) : 2'b00;
        line_error_plan[line] = plan;
        reads[trk].err = plan != '0;
        line_reader[line] = trk;
        if (first) first_cycle_accesses++;
      end
    end
    mrd.issue <= issue_now;
    mrd.issue_trk <= TRK_W'(issue_trk_now);
    mrd.issue_line <= issue_now ? line_value[reads[issue_trk_now].line] : LINE_W'({$urandom(), $urandom()});
    mrd.cancel <= cancel_now;
    mrd.cancel_trk <= TRK_W'(cancel_trk_now);
    fill.ready <= chance(p_fill_ready);

    // Draw tracker writes
    if (trk_request < 0 && !quiet && (first || chance(p_trk_write))) begin
      list.delete();
      for (int index = 0; index < TRACKERS; index++) begin
        if (!reads[index].wanted && !writes[index].busy && !(issue_now && issue_trk_now == index)) begin
          list.push_back(index);
        end
      end
      trk  = pick(list);
      line = free_line();
      if (trk >= 0 && line >= 0) begin
        writes[trk] = '{1'b1, 1'b0, 1'b0, 1'b0, line, {random_beat(), random_beat()}, '0, cycle};
        if (chance(p_dbuf_error)) writes[trk].dbuf_error = 2'($urandom_range(3, 1));
        line_writer[line] = 1'b1;
        trk_request = trk;
        if (first) first_cycle_accesses++;
      end
    end
    trk_wr.valid <= trk_request >= 0;
    trk_wr.htid  <= HTID_W'((trk_request >= 0) ? trk_request : $urandom_range(255));
    trk_wr.line  <= (trk_request >= 0) ? line_value[writes[trk_request].line] : LINE_W'($urandom());

    // Draw victim writes
    if (vic_request < 0 && !quiet && chance(p_vic_write)) begin
      list.delete();
      for (int index = 0; index < VICTIMS; index++) begin
        if (slot_known[index] == 2'b11 && !writes[TRACKERS+index].busy
            && !(datin_busy && datin.flit.htid == HTID_W'(NUM_TRK + index))) begin
          list.push_back(index);
        end
      end
      slot = pick(list);
      line = free_line();
      if (slot >= 0 && line >= 0) begin
        writes[TRACKERS+slot] = '{1'b1, 1'b0, 1'b0, 1'b0, line, slot_data[slot], '0, cycle};
        line_writer[line] = 1'b1;
        vic_request = TRACKERS + slot;
      end
    end
    vic_wr.valid <= vic_request >= 0;
    vic_wr.htid  <= HTID_W'((vic_request >= 0) ? key_htid(vic_request) : $urandom_range(255));
    vic_wr.line  <= (vic_request >= 0) ? line_value[writes[vic_request].line] : LINE_W'($urandom());

    // Drive the data buffer read port
    mem_rd.ready <= chance(p_dbuf_ready);

    // Send DAT_IN beats to victims, some dropped or held, and to trackers
    if (datin_busy && datin_hold_cycles > 0) begin
      datin_hold_cycles--;
      if (datin_hold_cycles == 0) begin
        datin.hold <= 1'b0;
        datin.discard <= datin_final_discard;
      end
    end
    if (!datin_busy && (first || (!quiet && chance(p_datin)))) begin
      dat_in_flit_t flit;
      flit = '0;
      flit.src = AGENT_W'($urandom_range(NUM_CA - 1));
      flit.beat = 1'($urandom_range(1));
      flit.kind = DATI_SNOOP;
      flit.dirty = 1'b1;
      flit.be = '1;
      flit.data = random_beat();
      list.delete();
      for (int index = 0; index < VICTIMS; index++) if (!slot_locked(index)) list.push_back(index);
      slot = pick(list);
      datin.hold <= 1'b0;
      datin.discard <= 1'b0;
      if (!first && chance(20)) begin
        // Send a tracker beat with the low bits of a slot
        flit.htid  = HTID_W'($urandom_range(TRACKERS - 1));
        flit.kind  = dat_in_kind_e'($urandom_range(1));
        datin_busy = 1'b1;
      end else if (slot >= 0) begin
        flit.htid  = HTID_W'(NUM_TRK + slot);
        datin_busy = 1'b1;
        if (!first && chance(15)) begin
          datin.discard <= 1'b1;
        end else if (!first && chance(10)) begin
          // Hold a second dirty beat, then keep or drop it
          datin.hold <= 1'b1;
          datin.discard <= 1'b1;
          datin_hold_cycles   = int'($urandom_range(4, 1));
          datin_final_discard = chance(50);
          datin_held++;
        end
      end
      if (datin_busy) begin
        datin.flit <= flit;
        if (first) first_cycle_accesses++;
      end
    end
    datin.valid <= datin_busy;
    datin.ready_dbuf <= chance(60);

    // Drive the memory model's address and data ready
    axi_arready <= chance(p_arready);
    axi_awready <= chance(p_awready);
    axi_wready <= chance(p_wready);

    // Offer read data, held until taken
    if (!(axi_rvalid && !axi_rready) || first) begin
      r_stray_now = 1'b0;
      list.delete();
      for (int index = 0; index < READ_IDS; index++) begin
        if (read_ids[index].busy && read_ids[index].ready_cycle <= cycle + 1) list.push_back(index);
      end
      id = pick(list);
      if (first || (chance(p_stray) && !quiet)) begin
        // Name an ID with nothing outstanding, any ID right after reset
        id = first ? int'($urandom_range(IDS - 1)) : int'($urandom_range(IDS - 1, READ_IDS));
        r_stray_now = 1'b1;
        axi_rvalid <= 1'b1;
        axi_rid <= AXI_ID_W'(id);
        axi_rdata <= random_beat();
        axi_rresp <= RESP_OKAY;
        axi_rlast <= 1'b1;
      end else if (id >= 0) begin
        axi_rvalid <= 1'b1;
        axi_rid <= AXI_ID_W'(id);
        axi_rdata <= memory[read_ids[id].line][read_ids[id].sent];
        axi_rresp <= read_ids[id].err[read_ids[id].sent] ? (chance(
            50
        ) ? RESP_SLVERR : RESP_DECERR) : (chance(
            50
        ) ? RESP_OKAY : RESP_EXOKAY);
        axi_rlast <= read_ids[id].sent == 1;
      end else begin
        axi_rvalid <= 1'b0;
        axi_rid <= AXI_ID_W'($urandom());
        axi_rdata <= random_beat();
        axi_rlast <= 1'($urandom());
      end
    end

    // Offer write responses, held until taken
    if (!(axi_bvalid && !axi_bready) || first) begin
      b_stray_now = 1'b0;
      list.delete();
      for (int index = 0; index < WRITE_IDS; index++) begin
        if (write_ids[index].busy && write_ids[index].w_done && write_ids[index].ready_cycle <= cycle + 1) begin
          list.push_back(index);
        end
      end
      id = pick(list);
      if (first || (chance(p_stray) && !quiet)) begin
        id = first ? int'($urandom_range(IDS - 1)) : int'($urandom_range(IDS - 1, WRITE_IDS));
        b_stray_now = 1'b1;
        axi_bvalid <= 1'b1;
        axi_bid <= AXI_ID_W'(id);
        axi_bresp <= RESP_OKAY;
      end else if (id >= 0) begin
        axi_bvalid <= 1'b1;
        axi_bid <= AXI_ID_W'(id);
        axi_bresp <= write_ids[id].resp;
      end else begin
        axi_bvalid <= 1'b0;
        axi_bid <= AXI_ID_W'($urandom());
        axi_bresp <= 2'($urandom());
      end
    end
  endtask

  // Check the cycle that ends, then drive the next one
  always @(posedge clk) begin
    bit in_reset;
    in_reset = !rst_n;
    if (in_reset) begin
      if (was_in_reset) check_reset_outputs();
      reset_model();
    end else begin
      if (first_after_reset) begin
        if (!axi_rready || !axi_bready) fail("R or B not ready in the first cycle after reset");
      end
      observe();
    end
    was_in_reset = in_reset;
    first_after_reset = in_reset && !reset_hold;
    rst_n <= !reset_hold;
    if (reset_hold) drive_idle();
    else stimulate(first_after_reset);
    cycle++;
  end

  // Set a traffic mix
  task automatic mix(input int unsigned issue, input int unsigned cancel, input int unsigned writes_percent,
                     input int unsigned fill_ready, input int unsigned ar, input int unsigned aw, input int unsigned w,
                     input int unsigned r_min, input int unsigned r_max, input int unsigned b_min,
                     input int unsigned b_max);
    p_issue = issue;
    p_cancel = cancel;
    p_trk_write = writes_percent;
    p_vic_write = writes_percent;
    p_fill_ready = fill_ready;
    p_arready = ar;
    p_awready = aw;
    p_wready = w;
    r_latency_min = r_min;
    r_latency_max = r_max;
    b_latency_min = b_min;
    b_latency_max = b_max;
  endtask

  task automatic run_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_for(input int count);
    int reads_open;
    int writes_open;
    reads_open  = 0;
    writes_open = 0;
    for (int index = 0; index < TRACKERS; index++) reads_open += int'(reads[index].wanted);
    for (int index = 0; index < KEYS; index++) writes_open += int'(writes[index].busy);
    $display("reset for %0d cycles at cycle %0d with %0d reads and %0d writes open", count, cycle, reads_open,
             writes_open);
    reset_hold = 1'b1;
    run_cycles(count);
    reset_hold = 1'b0;
    resets++;
  endtask

  // Wait until every read and write has finished
  task automatic wait_idle(input int limit);
    int busy;
    for (int wait_cycles = 0; wait_cycles < limit; wait_cycles++) begin
      @(posedge clk);
      busy = 0;
      for (int index = 0; index < TRACKERS; index++) busy += int'(reads[index].wanted);
      for (int index = 0; index < KEYS; index++) busy += int'(writes[index].busy);
      for (int index = 0; index < IDS; index++) busy += int'(read_ids[index].busy || write_ids[index].busy);
      busy += int'(datin_busy);
      if (busy == 0 && trk_done_queue.size() == 0 && vic_done_queue.size() == 0) break;
    end
    run_cycles(8);
  endtask

  task automatic drain(input string what);
    quiet = 1'b1;
    mix(0, 0, 0, 100, 100, 100, 100, 1, 4, 1, 4);
    p_dbuf_ready = 100;
    wait_idle(4000);
    for (int index = 0; index < TRACKERS; index++) begin
      if (reads[index].wanted) fail($sformatf("%s: read of tracker %0d left", what, index));
    end
    for (int index = 0; index < KEYS; index++) begin
      if (writes[index].busy) fail($sformatf("%s: write of htid %0d left", what, key_htid(index)));
    end
    if (axi_arvalid || axi_awvalid || axi_wvalid || fill.valid || mem_rd.valid) begin
      fail($sformatf("%s: the unit is not idle after every transaction finished", what));
    end
    if (read_error_queue.size() || write_error_queue.size() || data_error_queue.size()
        || stray_read_queue.size() || stray_write_queue.size()) begin
      fail($sformatf("%s: error events still owed", what));
    end
    $display("%s: drained at cycle %0d, %0d fills and %0d write beats checked so far", what, cycle, fills_checked,
             w_beats_checked);
    quiet = 1'b0;
  endtask

  // Issue a tracker again at every delay after its cancel
  // Every tracker reads while AR stalls, so the cancelled read waits in the queue, and the new
  // issue meets the old entry in the queue, at its pop, in the stage or after its AR.
  task automatic reissue_sweep(input int target);
    quiet = 1'b1;
    for (int delay = 0; delay < 32; delay++) begin
      mix(0, 0, 0, 100, 0, 100, 100, 1, 6, 1, 4);
      for (int trk = 0; trk < TRACKERS; trk++) begin
        @(negedge clk);
        directed_issue = trk;
      end
      @(negedge clk);
      directed_cancel = target;
      @(negedge clk);
      p_arready = 100;
      repeat (delay) @(negedge clk);
      directed_issue = target;
      sweep_reissues++;
      @(negedge clk);
      // Count the meetings from the unit's own queue and stage, for the printout only
      if (u_mem.u_rd.queue_pop && u_mem.u_rd.queue_head == TRK_W'(target)) reissues_at_pop++;
      if (u_mem.u_rd.stage_valid && u_mem.u_rd.stage_trk == TRK_W'(target)) reissues_in_stage++;
      wait_idle(600);
      for (int index = 0; index < TRACKERS; index++) begin
        if (reads[index].wanted) fail($sformatf("reissue sweep delay %0d: read of tracker %0d left", delay, index));
      end
    end
    quiet = 1'b0;
  endtask

  // Stop a run that hangs
  initial begin
    repeat (60000) @(posedge clk);
    $display("FAIL shn_mem unit test: watchdog expired at cycle %0d", cycle);
    $finish;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("shn_mem unit test, seed %0d", seed);

    // Build the line pool and the memory contents
    for (int line = 0; line < LINES; line++) begin
      logic [LINE_W-1:0] value;
      do value = LINE_W'({$urandom(), $urandom()}); while (line_of_value.exists(value));
      line_value[line] = value;
      line_of_value[value] = line;
      memory[line] = {random_beat(), random_beat()};
      line_error_plan[line] = '0;
    end
    for (int key = 0; key < KEYS; key++) writes[key] = '{1'b0, 1'b0, 1'b0, 1'b0, 0, '0, '0, 0};
    for (int trk = 0; trk < TRACKERS; trk++) reads[trk] = '{1'b0, 0, '0, 1'b0, 0, 1'b0};
    reset_model();

    // Reset, with an access in the first cycle after it
    reset_for(4);
    $display("phase mixed traffic");
    run_cycles(4000);

    $display("phase read ID exhaustion and full read queue");
    mix(60, 5, 0, 90, 90, 70, 70, 150, 300, 1, 20);
    run_cycles(2500);

    $display("phase cancel storm under fill back-pressure");
    mix(60, 40, 10, 30, 60, 70, 70, 2, 40, 1, 20);
    run_cycles(2500);

    $display("phase reset in mid-traffic");
    mix(50, 10, 30, 70, 70, 70, 70, 2, 60, 1, 40);
    run_cycles(300);
    reset_for(3);
    run_cycles(1500);

    $display("phase write back-pressure and write ID exhaustion");
    mix(10, 5, 60, 90, 80, 90, 5, 2, 20, 60, 200);
    run_cycles(2000);
    mix(10, 5, 60, 90, 80, 10, 90, 2, 20, 1, 10);
    run_cycles(800);

    $display("phase R and B taken while AR, AW and W stall");
    mix(40, 5, 40, 100, 70, 70, 70, 60, 120, 40, 100);
    run_cycles(300);
    mix(0, 0, 0, 100, 0, 0, 0, 1, 10, 1, 10);
    p_dbuf_ready = 100;
    quiet = 1'b1;
    check_flow = 1'b1;
    run_cycles(300);
    check_flow = 1'b0;
    quiet = 1'b0;
    p_dbuf_ready = 80;
    flow_checked++;

    $display("phase tracker and victim writes offered in every cycle");
    mix(0, 0, 100, 100, 100, 100, 100, 1, 4, 1, 4);
    p_dbuf_ready = 100;
    p_datin = 100;
    run_cycles(100);
    check_accept = 1'b1;
    run_cycles(1000);
    check_accept = 1'b0;
    p_dbuf_ready = 80;
    p_datin = 50;
    $display("%0d cycles offered a tracker and a victim write together", both_offered);

    $display("phase second reset in mid-traffic");
    mix(50, 20, 40, 60, 60, 60, 60, 2, 30, 1, 30);
    run_cycles(700);
    reset_for(1);
    run_cycles(1500);
    drain("after second reset");

    $display("phase issue again after a cancel at every delay");
    reissue_sweep(TRACKERS / 2);
    reissue_sweep(2);
    drain("after reissue sweep");

    $display("phase mixed traffic with errors");
    p_read_error  = 30;
    p_write_error = 30;
    p_dbuf_error  = 30;
    mix(40, 15, 30, 80, 70, 70, 70, 2, 30, 1, 20);
    run_cycles(3000);
    drain("end");

    // Show that every check ran
    $display("%0d fill beats, %0d read completions (%0d flagged), %0d cancels (%0d after AR), %0d ARs", fills_checked,
             read_dones, read_done_errors, cancels, cancels_after_ar, ars_checked);
    $display("%0d W beats, %0d tracker and %0d victim write completions (%0d flagged)", w_beats_checked,
             trk_write_dones, vic_write_dones, write_done_errors);
    $display("events: %0d read error, %0d write error, %0d data error, %0d unexpected R, %0d unexpected B",
             read_error_events, write_error_events, data_error_events, stray_read_events, stray_write_events);
    $display("DAT_IN beats: %0d stored, %0d dropped, %0d held; %0d resets, %0d first-cycle accesses", datin_stored,
             datin_dropped, datin_held, resets, first_cycle_accesses);
    $display("%0d directed issues after a cancel, %0d of them at the old entry's pop and %0d in its stage",
             sweep_reissues, reissues_at_pop, reissues_in_stage);
    $display("%0d cycles with every read ID busy, %0d with every write ID busy, %0d interleaved R beats",
             read_ids_full, write_ids_full, interleaved_r);
    if (fills_checked == 0 || read_dones == 0 || read_done_errors == 0 || cancels == 0
        || cancels_after_ar == 0 || w_beats_checked == 0 || trk_write_dones == 0 || vic_write_dones == 0
        || write_done_errors == 0 || read_error_events == 0 || write_error_events == 0
        || data_error_events == 0 || stray_read_events == 0 || stray_write_events == 0 || datin_stored == 0
        || datin_dropped == 0 || datin_held == 0 || resets < 3 || first_cycle_accesses == 0
        || read_ids_full == 0 || write_ids_full == 0 || interleaved_r == 0 || flow_checked == 0
        || both_offered == 0) begin
      fail("a check or corner case was never reached");
    end
    $display("%0d cycles", cycle);
    if (errors == 0) $display("PASS shn_mem unit test");
    else $display("FAIL shn_mem unit test: %0d errors", errors);
    $finish;
  end

endmodule
