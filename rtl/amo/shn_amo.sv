// Atomic operand store and execution

module shn_amo
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned TRK_INDEX_W = $clog2(TRACKERS),
    localparam int unsigned EVENTS = 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
           shn_datin_if.sink              datin,
           shn_amo_if.amo                 amo,
    output logic             [EVENTS-1:0] err_events
);

  localparam int unsigned WORDS = BEAT_W / DBUF_WORD_W;
  localparam int unsigned WORD_INDEX_W = $clog2(WORDS);
  localparam int unsigned WORD_BYTES = DBUF_WORD_W / 8;
  localparam int unsigned WORD_OFFSET_W = $clog2(WORD_BYTES);
  localparam int unsigned BYTE_INDEX_W = $clog2(BEAT_BYTES);
  localparam int unsigned OPERAND_W = 2 * DBUF_WORD_W;

  // Event bits
  localparam int unsigned EVENT_OPERAND_LAYOUT = 0;

  // Per-tracker request fields
  logic    [     TRACKERS-1:0]                    live;
  amo_op_e [     TRACKERS-1:0]                    trk_op;
  logic    [     TRACKERS-1:0][LINE_OFFSET_W-1:0] trk_offset;

  // Operand capture
  logic    [  TRK_INDEX_W-1:0]                    beat_trk;
  logic    [LINE_OFFSET_W-1:0]                    beat_offset;
  logic    [ WORD_INDEX_W-1:0]                    beat_word;
  logic    [   BEAT_BYTES-1:0]                    expected_be;
  logic    [  DBUF_WORD_W-1:0]                    beat_operand;
  logic    [  DBUF_WORD_W-1:0]                    beat_swap;
  logic                                           layout_error;

  // Execution stages
  logic                                           accept;
  logic    [  TRK_INDEX_W-1:0]                    exec_trk;
  logic                                           issue_valid;
  logic    [  TRK_INDEX_W-1:0]                    issue_trk;
  logic                                           issue_beat;
  logic                                           issue_go;
  logic    [    OPERAND_W-1:0]                    operand_data;
  logic                                           read_valid;
  logic    [  TRK_INDEX_W-1:0]                    read_trk;
  logic    [ WORD_INDEX_W-1:0]                    read_word;
  logic                                           alu_valid;
  logic    [  TRK_INDEX_W-1:0]                    alu_trk;
  amo_op_e                                        alu_op;
  logic    [ WORD_INDEX_W-1:0]                    alu_word;
  logic                                           alu_beat;
  logic    [       BEAT_W-1:0]                    alu_line_beat;
  logic    [        WORDS-1:0]                    alu_double;
  logic    [  DBUF_WORD_W-1:0]                    alu_old;
  logic    [  DBUF_WORD_W-1:0]                    alu_operand;
  logic    [  DBUF_WORD_W-1:0]                    alu_swap;
  logic    [  DBUF_WORD_W-1:0]                    alu_new;
  logic                                           alu_move;
  logic                                           write_valid;
  logic    [  TRK_INDEX_W-1:0]                    write_trk;
  logic                                           write_beat;
  logic    [       BEAT_W-1:0]                    write_data;
  logic    [        WORDS-1:0]                    write_poison;
  logic    [  DBUF_WORD_W-1:0]                    write_old;
  logic                                           write_err;
  logic                                           write_go;

  // Old value return
  logic    [  DBUF_WORD_W-1:0]                    old_value;
  logic    [LINE_OFFSET_W-1:0]                    old_offset;

  // Record every admission; only atomics own their tracker's write beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else if (amo.admit) begin
      live[amo.admit_trk[TRK_INDEX_W-1:0]] <= amo.admit_atomic;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk_op     <= '{default: AMO_ADD};
      trk_offset <= '0;
    end else if (amo.admit && amo.admit_atomic) begin
      trk_op[amo.admit_trk[TRK_INDEX_W-1:0]]     <= amo.admit_op;
      trk_offset[amo.admit_trk[TRK_INDEX_W-1:0]] <= amo.admit_offset;
    end
  end

  // Claim operand beats from the data buffer
  // A beat that the tracker does not expect is stray and leaves the stored operand alone.
  assign beat_trk = datin.flit.htid[TRK_INDEX_W-1:0];
  assign amo.claim = datin.valid && (datin.flit.kind == DATI_WRITE)
                     && (datin.flit.htid < HTID_W'(TRACKERS)) && live[beat_trk] && !datin.stray;

  // Extract the operand and the compare-and-swap value
  assign beat_offset = trk_offset[beat_trk];
  assign beat_word = beat_offset[BYTE_INDEX_W-1:WORD_OFFSET_W];
  assign beat_operand = datin.flit.data[beat_word*DBUF_WORD_W+:DBUF_WORD_W];
  assign beat_swap = datin.flit.data[(32'(beat_word)+32'd1)%WORDS*DBUF_WORD_W+:DBUF_WORD_W];

  // Check the operand layout
  always_comb begin
    expected_be = BEAT_BYTES'({WORD_BYTES{1'b1}});
    if (trk_op[beat_trk] == AMO_CAS) begin
      expected_be = BEAT_BYTES'({2 * WORD_BYTES{1'b1}});
    end
    expected_be = expected_be << beat_offset[BYTE_INDEX_W-1:0];
    layout_error = amo.claim && ((datin.flit.be != expected_be)
                                 || (datin.flit.beat != beat_offset[LINE_OFFSET_W-1]));
  end

  // Store operands by tracker
  shn_ram_1r1w #(
      .WIDTH(OPERAND_W),
      .DEPTH(TRACKERS)
  ) u_operand_ram (
      .clk    (clk),
      .rd_en  (issue_go),
      .rd_addr(issue_trk),
      .rd_data(operand_data),
      .wr_en  (amo.claim),
      .wr_addr(beat_trk),
      .wr_data({beat_swap, beat_operand})
  );

  // Take an atomic when the stages ahead are empty
  // The taken atomic is registered before it asks for its beat, so the tracker's pick does not
  // wait on the data buffer's read grant.
  assign exec_trk       = amo.exec_trk[TRK_INDEX_W-1:0];
  assign amo.exec_ready = !issue_valid && !read_valid && !alu_valid;
  assign accept         = amo.exec && amo.exec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else if (accept) begin
      issue_valid <= 1'b1;
    end else if (issue_go) begin
      issue_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      issue_trk  <= exec_trk;
      issue_beat <= trk_offset[exec_trk][LINE_OFFSET_W-1];
    end
  end

  // Read the addressed beat
  assign amo.rd_valid = issue_valid;
  assign amo.rd_line  = TRK_W'(issue_trk);
  assign amo.rd_beat  = issue_beat;
  assign issue_go     = issue_valid && amo.rd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_trk   <= '0;
    end else begin
      read_valid <= issue_go;
      if (issue_go) begin
        read_trk <= issue_trk;
      end
    end
  end

  // Register the old beat and the operands
  assign read_word = trk_offset[read_trk][BYTE_INDEX_W-1:WORD_OFFSET_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alu_valid <= 1'b0;
    end else if (amo.rd_rsp_valid) begin
      alu_valid <= 1'b1;
    end else if (alu_move) begin
      alu_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (amo.rd_rsp_valid) begin
      alu_trk <= read_trk;
      alu_op <= trk_op[read_trk];
      alu_word <= read_word;
      alu_beat <= trk_offset[read_trk][LINE_OFFSET_W-1];
      alu_line_beat <= amo.rd_rsp_data;
      alu_double <= amo.rd_rsp_double;
      alu_old <= amo.rd_rsp_data[read_word*DBUF_WORD_W+:DBUF_WORD_W];
      alu_operand <= operand_data[DBUF_WORD_W-1:0];
      alu_swap <= operand_data[OPERAND_W-1:DBUF_WORD_W];
    end
  end

  // Execute
  shn_amo_alu u_alu (
      .op        (alu_op),
      .old_value (alu_old),
      .operand   (alu_operand),
      .swap_value(alu_swap),
      .new_value (alu_new)
  );

  // Merge the result into the beat and hold it for the write port
  assign write_go = write_valid && amo.wr_ready;
  assign alu_move = alu_valid && (!write_valid || write_go);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else if (alu_move) begin
      write_valid <= 1'b1;
    end else if (write_go) begin
      write_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (alu_move) begin
      write_trk                                     <= alu_trk;
      write_beat                                    <= alu_beat;
      write_data                                    <= alu_line_beat;
      write_data[alu_word*DBUF_WORD_W+:DBUF_WORD_W] <= alu_new;
      write_poison                                  <= alu_double;
      write_old                                     <= alu_old;
      write_err                                     <= alu_double[alu_word];
    end
  end

  assign amo.wr_valid  = write_valid;
  assign amo.wr_line   = TRK_W'(write_trk);
  assign amo.wr_beat   = write_beat;
  assign amo.wr_data   = write_data;
  assign amo.wr_poison = write_poison;

  // Report execution once the result is in the data buffer
  assign amo.done      = write_go;
  assign amo.done_trk  = TRK_W'(write_trk);
  assign amo.done_err  = write_err;

  // Keep old values for the answer
  shn_ram_1r1w #(
      .WIDTH(DBUF_WORD_W),
      .DEPTH(TRACKERS)
  ) u_old_ram (
      .clk    (clk),
      .rd_en  (amo.old_read),
      .rd_addr(amo.old_read_trk[TRK_INDEX_W-1:0]),
      .rd_data(old_value),
      .wr_en  (write_go),
      .wr_addr(write_trk),
      .wr_data(write_old)
  );

  always_ff @(posedge clk) begin
    if (amo.old_read) begin
      old_offset <= trk_offset[amo.old_read_trk[TRK_INDEX_W-1:0]];
    end
  end

  // Place the old value at its offset
  always_comb begin
    amo.old_data = '0;
    amo.old_data[old_offset[BYTE_INDEX_W-1:WORD_OFFSET_W]*DBUF_WORD_W+:DBUF_WORD_W] = old_value;
  end
  assign amo.old_beat = old_offset[LINE_OFFSET_W-1];

  // Report events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_events <= '0;
    end else begin
      err_events[EVENT_OPERAND_LAYOUT] <= layout_error;
    end
  end

endmodule
