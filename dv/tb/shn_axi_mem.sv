// Salween-HN AXI4 memory model

module shn_axi_mem
  import shn_pkg::*;
  import shn_sb_pkg::*;
#(
  parameter int unsigned READ_LATENCY = 120,
  parameter int unsigned WRITE_LATENCY = 20,
  parameter int unsigned BURST_LEN = BEATS_PER_LINE - 1,
  parameter int unsigned BURST_SIZE = $clog2(BEAT_BYTES),
  parameter bit UNIQUE_IDS = 1'b1
) (
  input logic clk,
  input logic rst_n,

  // Write address
  input  logic                  axi_awvalid,
  output logic                  axi_awready,
  input  logic [  AXI_ID_W-1:0] axi_awid,
  input  logic [AXI_ADDR_W-1:0] axi_awaddr,
  input  logic [           7:0] axi_awlen,
  input  logic [           2:0] axi_awsize,
  input  logic [           1:0] axi_awburst,
  input  logic [           3:0] axi_awcache,
  input  logic [           2:0] axi_awprot,

  // Write data
  input  logic                  axi_wvalid,
  output logic                  axi_wready,
  input  logic [AXI_DATA_W-1:0] axi_wdata,
  input  logic [AXI_STRB_W-1:0] axi_wstrb,
  input  logic                  axi_wlast,

  // Write response
  output logic                axi_bvalid,
  input  logic                axi_bready,
  output logic [AXI_ID_W-1:0] axi_bid,
  output logic [         1:0] axi_bresp,

  // Read address
  input  logic                  axi_arvalid,
  output logic                  axi_arready,
  input  logic [  AXI_ID_W-1:0] axi_arid,
  input  logic [AXI_ADDR_W-1:0] axi_araddr,
  input  logic [           7:0] axi_arlen,
  input  logic [           2:0] axi_arsize,
  input  logic [           1:0] axi_arburst,
  input  logic [           3:0] axi_arcache,
  input  logic [           2:0] axi_arprot,

  // Read data
  output logic                  axi_rvalid,
  input  logic                  axi_rready,
  output logic [  AXI_ID_W-1:0] axi_rid,
  output logic [AXI_DATA_W-1:0] axi_rdata,
  output logic [           1:0] axi_rresp,
  output logic                  axi_rlast,

  output logic [31:0] error_count
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [3:0] CACHE_VALUE = 4'b0011;
  localparam logic [2:0] PROT_VALUE = 3'b000;
  localparam int unsigned MAX_BEATS = 16;

  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  // Accepted read burst
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
    longint unsigned       due;
    logic [1:0]            resp;
    beat_t                 data[MAX_BEATS];
  } read_t;

  // Accepted write address
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
  } write_addr_t;

  // Collected write data burst
  typedef struct {
    int unsigned beats;
    beat_t       data[MAX_BEATS];
    strb_t       strb[MAX_BEATS];
  } write_data_t;

  // Pending write response
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    longint unsigned     due;
    line_t               line;
  } write_resp_t;

  // Memory and error maps, the second for reads only
  line_data_t memory[line_t];
  logic [1:0] error_map[line_t];
  logic [1:0] read_error_map[line_t];

  // Knobs
  // The first R beat of a read comes read_latency + 1 cycles after its AR handshake.
  int unsigned read_latency;
  int unsigned stall_pct;
  int unsigned pace_pct;
  int unsigned error_permille;
  bit block_on_response;
  bit hold_write_data;
  bit hold_write_response;
  logic [1:0] error_resp;

  // Queues
  read_t reads[$];
  write_addr_t write_addrs[$];
  write_data_t write_datas[$];
  write_data_t write_current;
  write_resp_t write_resps[$];
  int unsigned read_ids[logic [AXI_ID_W-1:0]];
  int unsigned write_ids[logic [AXI_ID_W-1:0]];
  int unsigned write_lines[line_t];
  line_t write_line_of_id[logic [AXI_ID_W-1:0]];

  // Burst on the read channel
  bit read_active;
  read_t read_current;
  int unsigned read_beat;

  // Previous cycle's handshake view
  bit ar_waiting;
  bit aw_waiting;
  bit w_waiting;
  logic [AXI_ID_W+AXI_ADDR_W+8+3+2+4+3-1:0] ar_previous;
  logic [AXI_ID_W+AXI_ADDR_W+8+3+2+4+3-1:0] aw_previous;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_previous;

  // Statistics
  longint unsigned cycle;
  int unsigned protocol_errors;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned errors_injected;
  int unsigned reset_cycles;

  // Read knobs
  initial begin
    read_latency = READ_LATENCY;
    stall_pct = 20;
    pace_pct = 20;
    error_permille = 0;
    error_resp = RESP_SLVERR;
    void'($value$plusargs("axi_stall_pct=%d", stall_pct));
    void'($value$plusargs("axi_pace_pct=%d", pace_pct));
    void'($value$plusargs("axi_err_permille=%d", error_permille));
    if ($test$plusargs("axi_err_decerr")) error_resp = RESP_DECERR;

    // Refuse new transfers while a response waits, as a controller with a full response queue would
    block_on_response = $test$plusargs("axi_block_on_response");

    // A test may hold WREADY low, or hold back write responses, for a while
    hold_write_data = 1'b0;
    hold_write_response = 1'b0;
  end

  // Return a line from memory
  function automatic line_data_t read_line(line_t line);
    if (memory.exists(line)) return memory[line];
    return line_init(line);
  endfunction

  // Write bytes of a line into memory
  function automatic void write_line(line_t line, line_data_t data, line_mask_t mask);
    memory[line] = merge_bytes(read_line(line), mask, data);
  endfunction

  // Answer every access to a line with an error response
  function automatic void set_error(line_t line, logic [1:0] resp);
    error_map[line] = resp;
  endfunction

  // Stop answering a line with an error
  function automatic void clear_error(line_t line);
    if (error_map.exists(line)) error_map.delete(line);
  endfunction

  // Answer only the reads of a line with an error response, its writes with OKAY
  function automatic void set_read_error(line_t line, logic [1:0] resp);
    read_error_map[line] = resp;
  endfunction

  function automatic void clear_read_error(line_t line);
    if (read_error_map.exists(line)) read_error_map.delete(line);
  endfunction

  // Stray responses, whose ID has nothing outstanding at the home
  int stray_read_after_reset;
  int stray_write_after_reset;

  initial begin
    stray_read_after_reset = -1;
    stray_write_after_reset = -1;
  end

  // Offer a one-beat R and a B in the first cycle after the reset ends, or -1 for none
  function automatic void arm_stray_after_reset(int read_id, int write_id);
    stray_read_after_reset = read_id;
    stray_write_after_reset = write_id;
  endfunction

  // Queue a one-beat R burst for an ID
  function automatic void send_stray_read(logic [AXI_ID_W-1:0] id);
    read_t entry;
    entry.id = id;
    entry.addr = '0;
    entry.len = 0;
    entry.due = cycle;
    entry.resp = RESP_OKAY;
    entry.data[0] = '0;
    reads.push_back(entry);
  endfunction

  // Queue a B response for an ID
  function automatic void send_stray_write_response(logic [AXI_ID_W-1:0] id);
    write_resps.push_back('{id: id, resp: RESP_OKAY, due: cycle, line: '0});
  endfunction

  // Return the protocol error count
  function automatic int unsigned axi_errors();
    return protocol_errors;
  endfunction

  // Print the totals
  function automatic void axi_report();
    $display("AXI MEM reads %0d writes %0d errors injected %0d protocol errors %0d", reads_done, writes_done,
             errors_injected, protocol_errors);
  endfunction

  // Flag a protocol error
  function automatic void protocol_error(string message);
    protocol_errors++;
    $display("[%0t] AXI PROTOCOL %s", $time, message);
  endfunction

  // Draw true with a percentage
  function automatic bit chance_pct(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Pick the response of an access
  function automatic logic [1:0] pick_resp(line_t line);
    if (error_map.exists(line)) begin
      errors_injected++;
      return error_map[line];
    end
    if (error_permille != 0 && ($urandom % 1000) < error_permille) begin
      errors_injected++;
      return error_resp;
    end
    return RESP_OKAY;
  endfunction

  // Pick the response of a read
  function automatic logic [1:0] pick_read_resp(line_t line);
    if (read_error_map.exists(line)) begin
      errors_injected++;
      return read_error_map[line];
    end
    return pick_resp(line);
  endfunction

  // Check the burst shape of an address
  function automatic void check_address(string channel, logic [AXI_ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                        logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
    if (cache != CACHE_VALUE) protocol_error($sformatf("%s cache 0x%0h expected 0x%0h", channel, cache, CACHE_VALUE));
    if (prot != PROT_VALUE) protocol_error($sformatf("%s prot 0x%0h expected 0x%0h", channel, prot, PROT_VALUE));
    if (burst != BURST_INCR) protocol_error($sformatf("%s burst type %0d is not INCR", channel, burst));
    if (len != 8'(BURST_LEN)) protocol_error($sformatf("%s len %0d expected %0d", channel, len, BURST_LEN));
    if (size != 3'(BURST_SIZE)) protocol_error($sformatf("%s size %0d expected %0d", channel, size, BURST_SIZE));
    if (addr[LINE_OFFSET_W-1:0] != '0) protocol_error($sformatf("%s addr 0x%0h not line aligned", channel, addr));
  endfunction

  // Return the beat address of a burst
  function automatic logic [AXI_ADDR_W-1:0] beat_addr(logic [AXI_ADDR_W-1:0] addr, int unsigned beat);
    return (addr & ~AXI_ADDR_W'(BEAT_BYTES - 1)) + AXI_ADDR_W'(beat * BEAT_BYTES);
  endfunction

  // Apply a write burst to memory
  function automatic void apply_write(write_addr_t address, write_data_t burst);
    logic [AXI_ADDR_W-1:0] addr;
    line_t line;
    line_data_t data;
    line_mask_t mask;
    write_resp_t response;
    if (burst.beats != address.len + 1) begin
      protocol_error($sformatf("write id %0d has %0d W beats for len %0d", address.id, burst.beats, address.len));
    end
    response.id   = address.id;
    response.line = address.addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    response.resp = pick_resp(address.addr[AXI_ADDR_W-1:LINE_OFFSET_W]);
    response.due  = cycle + WRITE_LATENCY;

    // Write the beats unless the access is refused
    for (int beat = 0; beat < burst.beats && beat < MAX_BEATS; beat++) begin
      addr = beat_addr(address.addr, beat);
      line = addr[AXI_ADDR_W-1:LINE_OFFSET_W];
      data = '0;
      mask = '0;
      data[addr[LINE_OFFSET_W-1:0]*8+:AXI_DATA_W] = burst.data[beat];
      mask[addr[LINE_OFFSET_W-1:0]+:AXI_STRB_W] = burst.strb[beat];
      if (response.resp == RESP_OKAY) write_line(line, data, mask);
    end
    write_resps.push_back(response);
    writes_done++;
  endfunction

  // Find the oldest due entry of a randomly chosen ID, or -1
  function automatic int pick_read();
    int candidates[$];
    bit seen[logic [AXI_ID_W-1:0]];
    foreach (reads[index]) begin
      if (!seen.exists(reads[index].id)) begin
        seen[reads[index].id] = 1'b1;
        if (reads[index].due <= cycle) candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  // Find the oldest due response of a randomly chosen ID, or -1
  function automatic int pick_write_resp();
    int candidates[$];
    bit seen[logic [AXI_ID_W-1:0]];
    foreach (write_resps[index]) begin
      if (!seen.exists(write_resps[index].id)) begin
        seen[write_resps[index].id] = 1'b1;
        if (write_resps[index].due <= cycle) candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  // Drop every transfer in flight
  function automatic void clear_flight();
    reads.delete();
    write_addrs.delete();
    write_datas.delete();
    write_resps.delete();
    read_ids.delete();
    write_ids.delete();
    write_lines.delete();
    write_line_of_id.delete();
    write_current.beats = 0;
    read_active = 1'b0;
    read_beat = 0;
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    w_waiting = 1'b0;
  endfunction

  // Run the channels
  always @(posedge clk) begin
    int pick;
    read_t read_entry;
    write_addr_t address;
    write_data_t burst;
    logic [1:0] resp;
    cycle++;

    if (!rst_n) begin
      clear_flight();
      axi_arready <= 1'b0;
      axi_awready <= 1'b0;
      axi_wready <= 1'b0;
      axi_rvalid <= 1'b0;
      axi_bvalid <= 1'b0;
      axi_rid <= '0;
      axi_rdata <= '0;
      axi_rresp <= '0;
      axi_rlast <= 1'b0;
      axi_bid <= '0;
      axi_bresp <= '0;

      // Present the armed stray responses so that the home sees them with the first high rst_n
      if (stray_read_after_reset >= 0) begin
        read_current.id = AXI_ID_W'(stray_read_after_reset);
        read_current.len = 0;
        read_active = 1'b1;
        axi_rvalid <= 1'b1;
        axi_rid <= AXI_ID_W'(stray_read_after_reset);
        axi_rresp <= RESP_OKAY;
        axi_rlast <= 1'b1;
        stray_read_after_reset = -1;
      end
      if (stray_write_after_reset >= 0) begin
        axi_bvalid <= 1'b1;
        axi_bid <= AXI_ID_W'(stray_write_after_reset);
        axi_bresp <= RESP_OKAY;
        stray_write_after_reset = -1;
      end
    end else begin

      // Check that a waiting request holds valid and payload
      if (ar_waiting && (!axi_arvalid || ar_previous != {axi_arid, axi_araddr, axi_arlen, axi_arsize,
                                                          axi_arburst, axi_arcache, axi_arprot})) begin
        protocol_error("AR dropped or changed before ready");
      end
      if (aw_waiting && (!axi_awvalid || aw_previous != {axi_awid, axi_awaddr, axi_awlen, axi_awsize,
                                                          axi_awburst, axi_awcache, axi_awprot})) begin
        protocol_error("AW dropped or changed before ready");
      end
      if (w_waiting && (!axi_wvalid || w_previous != {axi_wdata, axi_wstrb, axi_wlast})) begin
        protocol_error("W dropped or changed before ready");
      end
      ar_waiting  = axi_arvalid && !axi_arready;
      aw_waiting  = axi_awvalid && !axi_awready;
      w_waiting   = axi_wvalid && !axi_wready;
      ar_previous = {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot};
      aw_previous = {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot};
      w_previous  = {axi_wdata, axi_wstrb, axi_wlast};

      // Accept a read address
      if (axi_arvalid && axi_arready) begin
        check_address("AR", axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot);
        if (UNIQUE_IDS && read_ids.exists(axi_arid)) begin
          protocol_error($sformatf("AR id %0d reused while outstanding", axi_arid));
        end
        read_ids[axi_arid] = read_ids.exists(axi_arid) ? read_ids[axi_arid] + 1 : 1;
        read_entry.id = axi_arid;
        read_entry.addr = axi_araddr;
        read_entry.len = (axi_arlen < MAX_BEATS) ? int'(axi_arlen) : MAX_BEATS - 1;
        read_entry.due = cycle + read_latency;
        read_entry.resp = pick_read_resp(axi_araddr[AXI_ADDR_W-1:LINE_OFFSET_W]);
        for (int beat = 0; beat <= read_entry.len; beat++) begin
          logic [AXI_ADDR_W-1:0] addr;
          line_data_t line_data;
          addr = beat_addr(axi_araddr, beat);
          line_data = read_line(addr[AXI_ADDR_W-1:LINE_OFFSET_W]);
          read_entry.data[beat] = line_data[addr[LINE_OFFSET_W-1:0]*8+:AXI_DATA_W];
        end
        reads.push_back(read_entry);
      end

      // Accept a write address
      if (axi_awvalid && axi_awready) begin
        check_address("AW", axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot);
        if (write_lines.exists(axi_awaddr[AXI_ADDR_W-1:LINE_OFFSET_W])) begin
          protocol_error(
              $sformatf(
              "AW line 0x%0h written again while a write is outstanding", axi_awaddr[AXI_ADDR_W-1:LINE_OFFSET_W]));
        end
        write_lines[axi_awaddr[AXI_ADDR_W-1:LINE_OFFSET_W]] = 1;
        if (UNIQUE_IDS && write_ids.exists(axi_awid)) begin
          protocol_error($sformatf("AW id %0d reused while outstanding", axi_awid));
        end
        write_ids[axi_awid] = write_ids.exists(axi_awid) ? write_ids[axi_awid] + 1 : 1;
        address.id = axi_awid;
        address.addr = axi_awaddr;
        address.len = int'(axi_awlen);
        if (write_datas.size() > 0) apply_write(address, write_datas.pop_front());
        else write_addrs.push_back(address);
      end

      // Collect a write data beat
      if (axi_wvalid && axi_wready) begin
        if (write_addrs.size() == 0) protocol_error("W beat ahead of its AW");
        if (axi_wstrb != '1) protocol_error($sformatf("W strobes 0x%08h not all set", axi_wstrb));
        if (write_current.beats < MAX_BEATS) begin
          write_current.data[write_current.beats] = axi_wdata;
          write_current.strb[write_current.beats] = axi_wstrb;
        end
        write_current.beats++;
        if (write_addrs.size() > 0 && !axi_wlast && write_current.beats == write_addrs[0].len + 1) begin
          protocol_error("WLAST missing on the last beat");
        end
        if (write_addrs.size() > 0 && axi_wlast && write_current.beats != write_addrs[0].len + 1) begin
          protocol_error("WLAST on a beat that is not the last");
        end
        if (axi_wlast) begin
          if (write_addrs.size() > 0) apply_write(write_addrs.pop_front(), write_current);
          else write_datas.push_back(write_current);
          write_current.beats = 0;
        end
      end

      // Finish a read beat
      if (axi_rvalid && axi_rready) begin
        read_beat++;
        if (read_beat > read_current.len) begin
          read_active = 1'b0;
          reads_done++;
          if (read_ids[read_current.id] > 1) read_ids[read_current.id]--;
          else read_ids.delete(read_current.id);
        end
      end

      // Offer the next read beat
      if (!axi_rvalid || axi_rready) begin
        if (!read_active) begin
          pick = pick_read();
          if (pick >= 0) begin
            read_current = reads[pick];
            reads.delete(pick);
            read_active = 1'b1;
            read_beat   = 0;
          end
        end
        if (read_active && !chance_pct(pace_pct)) begin
          axi_rvalid <= 1'b1;
          axi_rid <= read_current.id;
          axi_rdata <= read_current.data[read_beat];
          axi_rresp <= read_current.resp;
          axi_rlast <= (read_beat == read_current.len);
        end else begin
          axi_rvalid <= 1'b0;
        end
      end

      // Finish a write response
      if (axi_bvalid && axi_bready) begin
        if (write_line_of_id.exists(axi_bid)) write_lines.delete(write_line_of_id[axi_bid]);
        if (write_ids[axi_bid] > 1) write_ids[axi_bid]--;
        else write_ids.delete(axi_bid);
      end

      // Offer the next write response
      if (!axi_bvalid || axi_bready) begin
        pick = (hold_write_response || chance_pct(pace_pct)) ? -1 : pick_write_resp();
        if (pick >= 0) begin
          axi_bvalid <= 1'b1;
          axi_bid <= write_resps[pick].id;
          axi_bresp <= write_resps[pick].resp;
          write_line_of_id[write_resps[pick].id] = write_resps[pick].line;
          write_resps.delete(pick);
        end else begin
          axi_bvalid <= 1'b0;
        end
      end

      // Draw the address and data readiness
      if (block_on_response && ((axi_rvalid && !axi_rready) || (axi_bvalid && !axi_bready))) begin
        axi_arready <= 1'b0;
        axi_awready <= 1'b0;
        axi_wready  <= 1'b0;
      end else begin
        axi_arready <= !chance_pct(stall_pct);
        axi_awready <= !chance_pct(stall_pct);
        axi_wready  <= !hold_write_data && !chance_pct(stall_pct);
      end
    end
  end

  assign error_count = protocol_errors;

  // Check that the master is quiet in reset
  always @(posedge clk) begin
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    if (!rst_n && reset_cycles > 0 && (axi_arvalid || axi_awvalid || axi_wvalid)) begin
      protocol_error("valid asserted during reset");
    end
  end

endmodule
