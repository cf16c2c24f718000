// Line data buffer

module shn_dbuf
  import shn_pkg::*;
#(
    parameter int unsigned LINES = DBUF_LINES,
    localparam int unsigned LINE_INDEX_W = (LINES > 1) ? $clog2(LINES) : 1,
    localparam int unsigned EVENTS = 3
) (
    input  logic                          clk,
    input  logic                          rst_n,
           shn_datin_if.dbuf              datin,
           shn_dbw_if.dbuf                fill,
           shn_dbctl_if.dbuf              dbctl,
           shn_dbr_if.dbuf                out_rd,
           shn_dbr_if.dbuf                mem_rd,
           shn_amo_if.dbuf                amo,
    output logic             [EVENTS-1:0] err_events
);

  localparam int unsigned WORDS = BEAT_W / DBUF_WORD_W;
  localparam int unsigned WORD_BYTES = DBUF_WORD_W / 8;
  localparam int unsigned CODE_ROW_W = WORDS * DBUF_CODE_W;
  localparam int unsigned ROW_W = CODE_ROW_W + BEAT_BYTES;
  localparam int unsigned READERS = 5;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);

  // Read port users, arbiter bit order
  localparam int unsigned USER_MERGE = 0;
  localparam int unsigned USER_OUT = 1;
  localparam int unsigned USER_MEM = 2;
  localparam int unsigned USER_AMO = 3;
  localparam int unsigned USER_COPY = 4;

  // Write sources
  localparam int unsigned SOURCE_DATIN = 0;
  localparam int unsigned SOURCE_FILL = 1;
  localparam int unsigned SOURCE_COPY = 2;

  // Event bits
  localparam int unsigned EVENT_CORRECTED = 0;
  localparam int unsigned EVENT_READ_UNCORRECTABLE = 1;
  localparam int unsigned EVENT_MERGE_POISONED = 2;

  // Line copy states
  typedef enum logic [1:0] {
    COPY_IDLE,
    COPY_READ,
    COPY_CAPTURE,
    COPY_WRITE
  } copy_state_e;

  // Beat flags per line
  // The byte mask of a beat sits in its RAM row beside the data. It is valid only while the
  // beat is masked, so a clear resets the flags and leaves the row alone.
  logic        [       LINES-1:0][BEATS_PER_LINE-1:0] masked;
  logic        [       LINES-1:0][BEATS_PER_LINE-1:0] covered;
  logic        [       LINES-1:0][BEATS_PER_LINE-1:0] filled;

  // Write sources
  logic                                               write_valid      [       SOURCES];
  logic        [LINE_INDEX_W-1:0]                     write_line       [       SOURCES];
  logic                                               write_beat       [       SOURCES];
  logic        [      BEAT_W-1:0]                     write_data       [       SOURCES];
  logic        [       WORDS-1:0]                     write_poison     [       SOURCES];
  logic                                               write_agent      [       SOURCES];
  logic        [  BEAT_BYTES-1:0]                     write_be         [       SOURCES];
  logic                                               write_old_masked [       SOURCES];
  logic                                               write_old_covered[       SOURCES];
  logic                                               write_old_filled [       SOURCES];
  logic                                               write_direct     [       SOURCES];
  logic                                               write_skip       [       SOURCES];
  logic                                               write_needs_merge[       SOURCES];
  logic                                               write_open       [       SOURCES];
  logic                                               write_candidate  [       SOURCES];
  logic                                               write_accept     [       SOURCES];
  logic                                               prefer_fill;
  logic                                               fill_late;

  // Line copy engine
  copy_state_e                                        copy_state;
  logic        [LINE_INDEX_W-1:0]                     copy_source;
  logic        [LINE_INDEX_W-1:0]                     copy_target;
  logic                                               copy_beat;
  logic        [      BEAT_W-1:0]                     copy_data;
  logic        [       WORDS-1:0]                     copy_poison;
  logic                                               copy_blocked;
  logic                                               copy_accept;

  // Bank-side wires
  logic                                               merge_request    [BEATS_PER_LINE];
  logic        [    SOURCE_W-1:0]                     merge_source     [BEATS_PER_LINE];
  logic        [     READERS-1:0]                     read_grant       [BEATS_PER_LINE];
  logic                                               out_accept;
  logic                                               mem_accept;
  logic                                               amo_accept;
  logic                                               out_blocked;
  logic                                               mem_blocked;
  logic                                               amo_blocked;
  logic                                               amo_write        [BEATS_PER_LINE];

  // Merge stage per bank
  logic                                               merge_active     [BEATS_PER_LINE];
  logic        [LINE_INDEX_W-1:0]                     merge_line       [BEATS_PER_LINE];
  logic        [      BEAT_W-1:0]                     merge_data       [BEATS_PER_LINE];
  logic                                               merge_agent      [BEATS_PER_LINE];
  logic        [  BEAT_BYTES-1:0]                     merge_be         [BEATS_PER_LINE];
  logic                                               merge_masked     [BEATS_PER_LINE];
  logic                                               merge_filled     [BEATS_PER_LINE];
  logic                                               merge_stale      [BEATS_PER_LINE];
  logic        [       WORDS-1:0]                     merge_poison     [BEATS_PER_LINE];
  logic        [  BEAT_BYTES-1:0]                     merge_enable     [BEATS_PER_LINE];
  logic        [  BEAT_BYTES-1:0]                     merge_mask       [BEATS_PER_LINE];
  logic        [  BEAT_BYTES-1:0]                     merge_keeps_valid[BEATS_PER_LINE];

  // Full-beat write stage per bank
  logic                                               direct_active    [BEATS_PER_LINE];
  logic        [LINE_INDEX_W-1:0]                     direct_line      [BEATS_PER_LINE];
  logic        [      BEAT_W-1:0]                     direct_data      [BEATS_PER_LINE];
  logic                                               direct_masked    [BEATS_PER_LINE];
  logic        [       WORDS-1:0]                     direct_poison    [BEATS_PER_LINE];

  // Decoded bank read data
  logic        [      BEAT_W-1:0]                     bank_data        [BEATS_PER_LINE];
  logic        [  BEAT_BYTES-1:0]                     bank_mask        [BEATS_PER_LINE];
  logic        [       WORDS-1:0]                     bank_single      [BEATS_PER_LINE];
  logic        [       WORDS-1:0]                     bank_double      [BEATS_PER_LINE];
  logic                                               bank_read_used   [BEATS_PER_LINE];

  // Full-beat stage data for a read of the line it writes
  logic                                               bypass_hit       [BEATS_PER_LINE];
  logic        [      BEAT_W-1:0]                     bypass_data      [BEATS_PER_LINE];
  logic                                               bypass_masked    [BEATS_PER_LINE];
  logic        [       WORDS-1:0]                     bypass_poison    [BEATS_PER_LINE];

  // Bank read data as the readers see it, written bytes only
  logic                                               read_filled      [BEATS_PER_LINE];
  logic                                               read_masked      [BEATS_PER_LINE];
  logic        [  BEAT_BYTES-1:0]                     read_bytes       [BEATS_PER_LINE];
  logic        [      BEAT_W-1:0]                     read_data        [BEATS_PER_LINE];
  logic        [       WORDS-1:0]                     read_single      [BEATS_PER_LINE];
  logic        [       WORDS-1:0]                     read_double      [BEATS_PER_LINE];

  // Read responses
  logic                                               out_pending;
  logic                                               out_beat;
  logic                                               mem_pending;
  logic                                               mem_beat;
  logic                                               amo_pending;
  logic                                               amo_beat;

  // Drop a fill that reaches its line outside the tracker's fill window
  // Such a fill comes after the line is final, so it is taken off the memory side and never
  // written. The window select sits beside the byte-flag select of the same line.
  assign fill_late = fill.valid && !dbctl.fill_window[fill.line];

  // Describe the write sources
  // A stray agent beat or an unowed snoop beat is taken off the channel and dropped
  // without touching the line.
  always_comb begin
    write_valid[SOURCE_DATIN] = datin.valid && !htid_is_victim(datin.flit.htid) && !amo.claim &&
        !datin.stray && !datin.discard;
    write_line[SOURCE_DATIN] = LINE_INDEX_W'(datin.flit.htid);
    write_beat[SOURCE_DATIN] = datin.flit.beat;
    write_data[SOURCE_DATIN] = datin.flit.data;
    write_poison[SOURCE_DATIN] = '0;
    write_agent[SOURCE_DATIN] = datin.flit.kind == DATI_WRITE;
    write_be[SOURCE_DATIN] = datin.flit.be;
    write_valid[SOURCE_FILL] = fill.valid && !fill_late;
    write_line[SOURCE_FILL] = LINE_INDEX_W'(fill.line);
    write_beat[SOURCE_FILL] = fill.beat;
    write_data[SOURCE_FILL] = fill.data;
    write_poison[SOURCE_FILL] = '0;
    write_agent[SOURCE_FILL] = 1'b0;
    write_be[SOURCE_FILL] = '0;
    write_valid[SOURCE_COPY] = copy_state == COPY_WRITE;
    write_line[SOURCE_COPY] = copy_target;
    write_beat[SOURCE_COPY] = copy_beat;
    write_data[SOURCE_COPY] = copy_data;
    write_poison[SOURCE_COPY] = copy_poison;
    write_agent[SOURCE_COPY] = 1'b0;
    write_be[SOURCE_COPY] = '0;

    for (int source = 0; source < SOURCES; source++) begin
      write_old_masked[source]  = masked[write_line[source]][write_beat[source]];
      write_old_covered[source] = covered[write_line[source]][write_beat[source]];
      write_old_filled[source]  = filled[write_line[source]][write_beat[source]];
    end

    // Agent bytes go in with their enables, snoop, fill and copied bytes only where unmasked
    // Only a beat that is partly masked, or a partial agent beat, needs the row read first.
    for (int source = 0; source < SOURCES; source++) begin
      if (write_agent[source]) begin
        write_direct[source] = write_be[source] == '1;
        write_skip[source]   = write_be[source] == '0;
      end else begin
        write_direct[source] = !write_old_masked[source];
        write_skip[source]   = write_old_covered[source];
      end
      write_needs_merge[source] = !write_direct[source] && !write_skip[source];
    end
  end

  // Pick one source per bank
  // A copy goes first, because it is rare and its successor waits for it. Fabric data and
  // memory fill aimed at one bank alternate, so neither starves. A merge waits while the
  // full-beat stage still holds a write to its line, because the row read would miss it.
  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      write_open[source] = write_valid[source] && !merge_active[write_beat[source]]
          && !(amo.wr_valid && amo.wr_beat == write_beat[source])
          && !(write_needs_merge[source] && direct_active[write_beat[source]]
               && direct_line[write_beat[source]] == write_line[source]);
    end
    write_candidate[SOURCE_COPY] = write_open[SOURCE_COPY];
    for (int source = SOURCE_DATIN; source < SOURCE_COPY; source++) begin
      write_candidate[source] = write_open[source]
          && !(write_open[SOURCE_COPY] && write_beat[SOURCE_COPY] == write_beat[source]);
    end
    if (write_candidate[SOURCE_DATIN] && write_candidate[SOURCE_FILL]
        && write_beat[SOURCE_DATIN] == write_beat[SOURCE_FILL]) begin
      write_candidate[SOURCE_DATIN] = !prefer_fill;
      write_candidate[SOURCE_FILL]  = prefer_fill;
    end
  end

  // Request the read port for merges
  always_comb begin
    for (int bank = 0; bank < BEATS_PER_LINE; bank++) begin
      merge_request[bank] = 1'b0;
      merge_source[bank]  = '0;
      for (int source = 0; source < SOURCES; source++) begin
        if (write_candidate[source] && write_needs_merge[source] && write_beat[source] == 1'(bank)) begin
          merge_request[bank] = 1'b1;
          merge_source[bank]  = SOURCE_W'(source);
        end
      end
    end
  end

  // Hold a read behind a merge into the same line and beat
  // A read of the line in the full-beat stage goes ahead and takes the stage's data instead.
  assign out_blocked = merge_active[out_rd.beat] && merge_line[out_rd.beat] == LINE_INDEX_W'(out_rd.line);
  assign mem_blocked = merge_active[mem_rd.beat] && merge_line[mem_rd.beat] == LINE_INDEX_W'(mem_rd.line);
  assign amo_blocked = merge_active[amo.rd_beat] && merge_line[amo.rd_beat] == LINE_INDEX_W'(amo.rd_line);
  assign copy_blocked = merge_active[copy_beat] && merge_line[copy_beat] == copy_source;

  for (genvar bank = 0; bank < BEATS_PER_LINE; bank++) begin : g_bank
    logic [     READERS-1:0] read_request;
    logic                    read_enable;
    logic                    read_granted;
    logic [LINE_INDEX_W-1:0] read_line;
    logic [       ROW_W-1:0] read_row;
    logic                    write_enable_bank;
    logic [LINE_INDEX_W-1:0] write_line_bank;
    logic [      BEAT_W-1:0] write_word_data;
    logic [  BEAT_BYTES-1:0] write_mask_bank;
    logic [       ROW_W-1:0] write_row;
    logic [      BEAT_W-1:0] merged;
    logic                    direct_valid;
    logic [    SOURCE_W-1:0] direct_source;

    // Arbitrate the read port
    assign read_request[USER_MERGE] = merge_request[bank];
    assign read_request[USER_OUT] = out_rd.valid && out_rd.beat == 1'(bank) && !out_blocked;
    assign read_request[USER_MEM] = mem_rd.valid && mem_rd.beat == 1'(bank) && !mem_blocked;
    assign read_request[USER_AMO] = amo.rd_valid && amo.rd_beat == 1'(bank) && !amo_blocked;
    assign read_request[USER_COPY]  = copy_state == COPY_READ && copy_beat == 1'(bank) && !copy_blocked;

    shn_rr_arb #(
        .N(READERS)
    ) u_read_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(read_request),
        .advance(1'b1),
        .grant(read_grant[bank]),
        .grant_valid(read_granted)
    );

    // Select the read address
    assign read_enable = read_granted;

    always_comb begin
      read_line = write_line[merge_source[bank]];
      if (read_grant[bank][USER_OUT]) begin
        read_line = LINE_INDEX_W'(out_rd.line);
      end else if (read_grant[bank][USER_MEM]) begin
        read_line = LINE_INDEX_W'(mem_rd.line);
      end else if (read_grant[bank][USER_AMO]) begin
        read_line = LINE_INDEX_W'(amo.rd_line);
      end else if (read_grant[bank][USER_COPY]) begin
        read_line = copy_source;
      end
    end

    // Find a full-beat write for this bank
    always_comb begin
      direct_valid  = 1'b0;
      direct_source = '0;
      for (int source = 0; source < SOURCES; source++) begin
        if (write_candidate[source] && write_direct[source] && write_beat[source] == 1'(bank)) begin
          direct_valid  = 1'b1;
          direct_source = SOURCE_W'(source);
        end
      end
    end

    // Register a full-beat write
    // The write reaches the RAM a cycle after it is accepted, so the SECDED encoder sits
    // behind a flop instead of behind the DAT_IN routing decision.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        direct_active[bank] <= 1'b0;
      end else begin
        direct_active[bank] <= direct_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (direct_valid) begin
        direct_line[bank]   <= write_line[direct_source];
        direct_data[bank]   <= write_data[direct_source];
        direct_masked[bank] <= write_agent[direct_source];
        direct_poison[bank] <= write_poison[direct_source];
      end
    end

    // Merge old and new bytes
    // A beat that is not masked ignores the mask bits of its row, which a clear leaves behind.
    assign bank_mask[bank] = read_row[CODE_ROW_W+:BEAT_BYTES];

    always_comb begin
      logic [BEAT_BYTES-1:0] old_mask;
      old_mask = merge_masked[bank] ? bank_mask[bank] : '0;
      if (merge_agent[bank]) begin
        merge_enable[bank] = merge_be[bank];
        merge_mask[bank]   = old_mask | merge_be[bank];
      end else begin
        merge_enable[bank] = ~old_mask;
        merge_mask[bank]   = old_mask;
      end
      merge_keeps_valid[bank] = ~merge_enable[bank] & (old_mask | {BEAT_BYTES{merge_filled[bank]}});
      for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
        merged[byte_index*8+:8] = merge_enable[bank][byte_index] ? merge_data[bank][byte_index*8+:8]
                                                                 : bank_data[bank][byte_index*8+:8];
      end
    end

    // Choose what the write port writes
    // A merge in its second cycle or a registered full-beat write owns the write port. An
    // atomic result comes next and holds off new writes to its bank until it is written.
    assign amo_write[bank] = amo.wr_valid && amo.wr_beat == 1'(bank) && !merge_active[bank]
        && !direct_active[bank];

    always_comb begin
      if (merge_active[bank]) begin
        write_enable_bank = 1'b1;
        write_line_bank   = merge_line[bank];
        write_word_data   = merged;
        write_mask_bank   = merge_mask[bank];
      end else if (direct_active[bank]) begin
        write_enable_bank = 1'b1;
        write_line_bank   = direct_line[bank];
        write_word_data   = direct_data[bank];
        write_mask_bank   = {BEAT_BYTES{direct_masked[bank]}};
      end else begin
        write_enable_bank = amo_write[bank];
        write_line_bank   = LINE_INDEX_W'(amo.wr_line);
        write_word_data   = amo.wr_data;
        write_mask_bank   = '1;
      end
    end

    for (genvar word = 0; word < WORDS; word++) begin : g_word
      logic [DBUF_CODE_W-1:0] code;
      logic                   poison;

      shn_secded_enc #(
          .DATA_W(DBUF_WORD_W)
      ) u_enc (
          .data(write_word_data[word*DBUF_WORD_W+:DBUF_WORD_W]),
          .code(code)
      );

      shn_secded_dec #(
          .DATA_W(DBUF_WORD_W)
      ) u_dec (
          .code(read_row[word*DBUF_CODE_W+:DBUF_CODE_W]),
          .data(bank_data[bank][word*DBUF_WORD_W+:DBUF_WORD_W]),
          .single_err(bank_single[bank][word]),
          .double_err(bank_double[bank][word])
      );

      // Poison a merged word that kept bytes it could not read
      // Flipping two check bits makes every later read report a double-bit error.
      // An atomic result and a copied word keep the poison of a word that read back uncorrectable.
      always_comb begin
        if (merge_active[bank]) begin
          poison = (bank_double[bank][word] && merge_keeps_valid[bank][word*WORD_BYTES+:WORD_BYTES] != '0)
              || (merge_poison[bank][word] && merge_enable[bank][word*WORD_BYTES+:WORD_BYTES] != '0);
        end else if (direct_active[bank]) begin
          poison = direct_poison[bank][word];
        end else begin
          poison = amo.wr_poison[word];
        end
      end

      assign write_row[word*DBUF_CODE_W+:DBUF_CODE_W] = code ^ {{(DBUF_CODE_W - 3) {1'b0}}, poison, poison, 1'b0};
    end

    assign write_row[CODE_ROW_W+:BEAT_BYTES] = write_mask_bank;

    shn_ram_1r1w #(
        .WIDTH(ROW_W),
        .DEPTH(LINES)
    ) u_ram (
        .clk(clk),
        .rd_en(read_enable),
        .rd_addr(read_line),
        .rd_data(read_row),
        .wr_en(write_enable_bank),
        .wr_addr(write_line_bank),
        .wr_data(write_row)
    );

    // Keep only the written bytes of a read
    // A byte that no agent, fill, snoop or copy wrote since the line was cleared reads as
    // zero, and a word with no such byte reports no error, so a line left without its data
    // never shows what an earlier transaction left in the row. A merge counts only the valid
    // bytes that it keeps, because it overwrites the others or they were never written.
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_filled[bank] <= (read_grant[bank][USER_OUT] && filled[LINE_INDEX_W'(out_rd.line)][bank])
            || (read_grant[bank][USER_MEM] && filled[LINE_INDEX_W'(mem_rd.line)][bank])
            || (read_grant[bank][USER_AMO] && filled[LINE_INDEX_W'(amo.rd_line)][bank])
            || (read_grant[bank][USER_COPY] && filled[copy_source][bank]);
        read_masked[bank] <= (read_grant[bank][USER_OUT] && masked[LINE_INDEX_W'(out_rd.line)][bank])
            || (read_grant[bank][USER_MEM] && masked[LINE_INDEX_W'(mem_rd.line)][bank])
            || (read_grant[bank][USER_AMO] && masked[LINE_INDEX_W'(amo.rd_line)][bank])
            || (read_grant[bank][USER_COPY] && masked[copy_source][bank]);
      end
    end

    // Take a full-beat write that reaches the row in the cycle of the read
    // The row still returns its old content then, so the read takes the stage's copy.
    always_ff @(posedge clk) begin
      if (read_enable) begin
        bypass_hit[bank] <= direct_active[bank] && direct_line[bank] == read_line;
      end
      if (direct_active[bank]) begin
        bypass_data[bank]   <= direct_data[bank];
        bypass_masked[bank] <= direct_masked[bank];
        bypass_poison[bank] <= direct_poison[bank];
      end
    end

    always_comb begin
      logic [BEAT_W-1:0] data;
      logic [BEAT_BYTES-1:0] row_mask;
      logic [WORDS-1:0] single;
      logic [WORDS-1:0] double;
      if (bypass_hit[bank]) begin
        data     = bypass_data[bank];
        row_mask = {BEAT_BYTES{bypass_masked[bank]}};
        single   = '0;
        double   = bypass_poison[bank];
      end else begin
        data     = bank_data[bank];
        row_mask = bank_mask[bank];
        single   = bank_single[bank];
        double   = bank_double[bank];
      end
      if (merge_active[bank]) begin
        read_bytes[bank] = merge_keeps_valid[bank];
      end else if (read_filled[bank]) begin
        read_bytes[bank] = '1;
      end else if (read_masked[bank]) begin
        read_bytes[bank] = row_mask;
      end else begin
        read_bytes[bank] = '0;
      end
      for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
        read_data[bank][byte_index*8+:8] = read_bytes[bank][byte_index] ? data[byte_index*8+:8] : '0;
      end
      for (int word = 0; word < WORDS; word++) begin
        read_single[bank][word] = single[word] && read_bytes[bank][word*WORD_BYTES+:WORD_BYTES] != '0;
        read_double[bank][word] = double[word] && read_bytes[bank][word*WORD_BYTES+:WORD_BYTES] != '0;
      end
    end

    // Register the merge stage
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        merge_active[bank]   <= 1'b0;
        bank_read_used[bank] <= 1'b0;
      end else begin
        merge_active[bank]   <= read_grant[bank][USER_MERGE];
        bank_read_used[bank] <= read_enable;
      end
    end

    always_ff @(posedge clk) begin
      if (read_grant[bank][USER_MERGE]) begin
        merge_line[bank] <= write_line[merge_source[bank]];
        merge_data[bank] <= write_data[merge_source[bank]];
        merge_agent[bank] <= write_agent[merge_source[bank]];
        merge_be[bank] <= write_be[merge_source[bank]];
        merge_masked[bank] <= write_old_masked[merge_source[bank]];
        merge_filled[bank] <= write_old_filled[merge_source[bank]];
        merge_poison[bank] <= write_poison[merge_source[bank]];
        merge_stale[bank]  <= dbctl.clear
            && LINE_INDEX_W'(dbctl.clear_line) == write_line[merge_source[bank]];
      end
    end
  end

  // Accept writes
  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      write_accept[source] = write_candidate[source]
          && (!write_needs_merge[source] || (read_grant[write_beat[source]][USER_MERGE]
                                             && merge_source[write_beat[source]] == SOURCE_W'(source)));
    end
  end

  assign datin.ready_dbuf = write_accept[SOURCE_DATIN]
      || (datin.valid && (amo.claim || datin.stray || datin.discard));
  assign fill.ready = write_accept[SOURCE_FILL] || fill_late;
  assign copy_accept = write_accept[SOURCE_COPY];

  // Accept reads
  assign out_accept = read_grant[out_rd.beat][USER_OUT];
  assign mem_accept = read_grant[mem_rd.beat][USER_MEM];
  assign amo_accept = read_grant[amo.rd_beat][USER_AMO];
  assign out_rd.ready = out_accept;
  assign mem_rd.ready = mem_accept;
  assign amo.rd_ready = amo_accept;
  assign amo.wr_ready = amo.wr_valid && !merge_active[amo.wr_beat] && !direct_active[amo.wr_beat];

  // Update the beat flags
  // A merge marks its beat covered once it is written, and an atomic result covers its beat.
  // A clear at admission wins over a beat of the line's previous transaction in the same
  // cycle, and over a merge of that line accepted in the cycle of the clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      masked  <= '0;
      covered <= '0;
      filled  <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (write_accept[source]) begin
          if (write_agent[source] && write_be[source] != '0) begin
            masked[write_line[source]][write_beat[source]] <= 1'b1;
          end
          if (write_agent[source] && write_be[source] == '1) begin
            covered[write_line[source]][write_beat[source]] <= 1'b1;
          end
          if (!write_agent[source]) begin
            filled[write_line[source]][write_beat[source]] <= 1'b1;
          end
        end
      end
      for (int bank = 0; bank < BEATS_PER_LINE; bank++) begin
        if (merge_active[bank] && merge_agent[bank] && !merge_stale[bank] && merge_mask[bank] == '1) begin
          covered[merge_line[bank]][bank] <= 1'b1;
        end
        if (amo_write[bank]) begin
          masked[LINE_INDEX_W'(amo.wr_line)][bank]  <= 1'b1;
          covered[LINE_INDEX_W'(amo.wr_line)][bank] <= 1'b1;
        end
      end
      if (dbctl.clear) begin
        masked[LINE_INDEX_W'(dbctl.clear_line)]  <= '0;
        covered[LINE_INDEX_W'(dbctl.clear_line)] <= '0;
        filled[LINE_INDEX_W'(dbctl.clear_line)]  <= '0;
      end
    end
  end

  // Alternate on bank conflicts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_fill <= 1'b0;
    end else if (write_valid[SOURCE_DATIN] && write_valid[SOURCE_FILL]
                 && write_beat[SOURCE_DATIN] == write_beat[SOURCE_FILL]) begin
      prefer_fill <= !prefer_fill;
    end
  end

  // Copy a final line, beat by beat, to the successor woken early
  // The copy reads the source through its own read port user and writes like a fill, so
  // bytes that the successor's agent has already written are kept.
  assign dbctl.copy_ready = copy_state == COPY_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_state      <= COPY_IDLE;
      copy_beat       <= 1'b0;
      dbctl.copy_done <= 1'b0;
    end else begin
      dbctl.copy_done <= 1'b0;
      case (copy_state)
        COPY_IDLE: begin
          if (dbctl.copy_valid) begin
            copy_state <= COPY_READ;
            copy_beat  <= 1'b0;
          end
        end
        COPY_READ: begin
          if (read_grant[copy_beat][USER_COPY]) begin
            copy_state <= COPY_CAPTURE;
          end
        end
        COPY_CAPTURE: begin
          copy_state <= COPY_WRITE;
        end
        COPY_WRITE: begin
          if (copy_accept) begin
            copy_beat <= !copy_beat;
            if (copy_beat) begin
              copy_state      <= COPY_IDLE;
              dbctl.copy_done <= 1'b1;
            end else begin
              copy_state <= COPY_READ;
            end
          end
        end
        default: begin
          copy_state <= COPY_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (copy_state == COPY_IDLE && dbctl.copy_valid) begin
      copy_source          <= LINE_INDEX_W'(dbctl.copy_source);
      copy_target          <= LINE_INDEX_W'(dbctl.copy_target);
      dbctl.copy_done_line <= dbctl.copy_target;
    end
    if (copy_state == COPY_CAPTURE) begin
      copy_data   <= read_data[copy_beat];
      copy_poison <= read_double[copy_beat];
    end
  end

  // Track read responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_pending <= 1'b0;
      mem_pending <= 1'b0;
      amo_pending <= 1'b0;
    end else begin
      out_pending <= out_accept;
      mem_pending <= mem_accept;
      amo_pending <= amo_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (out_accept) begin
      out_beat <= out_rd.beat;
    end
    if (mem_accept) begin
      mem_beat <= mem_rd.beat;
    end
    if (amo_accept) begin
      amo_beat <= amo.rd_beat;
    end
  end

  // Return read data
  assign out_rd.rsp_valid = out_pending;
  assign out_rd.rsp_data = read_data[out_beat];
  assign out_rd.rsp_err = out_pending && read_double[out_beat] != '0;
  assign mem_rd.rsp_valid = mem_pending;
  assign mem_rd.rsp_data = read_data[mem_beat];
  assign mem_rd.rsp_err = mem_pending && read_double[mem_beat] != '0;
  assign amo.rd_rsp_valid = amo_pending;
  assign amo.rd_rsp_data = read_data[amo_beat];
  assign amo.rd_rsp_double = amo_pending ? read_double[amo_beat] : '0;

  // Report errors
  always_comb begin
    err_events = '0;
    for (int bank = 0; bank < BEATS_PER_LINE; bank++) begin
      if (bank_read_used[bank] && read_single[bank] != '0) begin
        err_events[EVENT_CORRECTED] = 1'b1;
      end
      if (merge_active[bank] && bank_double[bank] != '0 && merge_keeps_valid[bank] != '0) begin
        err_events[EVENT_MERGE_POISONED] = 1'b1;
      end
    end
    err_events[EVENT_READ_UNCORRECTABLE] = out_rd.rsp_err || mem_rd.rsp_err || amo.rd_rsp_double != '0;
  end

endmodule
