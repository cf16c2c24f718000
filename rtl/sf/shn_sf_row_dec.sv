// Filter row SECDED decode and tag rebuild

module shn_sf_row_dec
  import shn_pkg::*;
  import shn_sf_pkg::*;
#(
    parameter int unsigned SETS = SF_SETS,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned TAG_DATA_W = 1 + PART_W + LINE_W - SET_BITS,
    localparam int unsigned TAG_CODE_W = secded_code_w(TAG_DATA_W),
    localparam int unsigned WAY_CODE_W = TAG_CODE_W + SF_STATE_CODE_W,
    localparam int unsigned ROW_CODE_W = SF_WAYS * WAY_CODE_W + PLRU_W + TAG_CODE_W + SF_STATE_CODE_W
) (
    input  logic    [ROW_CODE_W-1:0] code,
    output sf_row_t                  row,
    output logic                     corrected,
    output logic                     state_lost,
    output logic                     tag_rebuilt,
    output logic                     tag_poisoned,
    output logic                     xor_lost,
    output logic                     way_in_error,
    output logic    [     WAY_W-1:0] error_way
);

  localparam int unsigned TAG_LINE_W = LINE_W - SET_BITS;
  localparam int unsigned PLRU_LSB = SF_WAYS * WAY_CODE_W;
  localparam int unsigned XOR_LSB = PLRU_LSB + PLRU_W;
  localparam int unsigned STATE_XOR_LSB = XOR_LSB + TAG_CODE_W;

  logic [   SF_WAYS-1:0][     TAG_DATA_W-1:0] tag_data;
  logic [   SF_WAYS-1:0][SF_STATE_DATA_W-1:0] state_data;
  logic [   SF_WAYS-1:0]                      tag_single;
  logic [   SF_WAYS-1:0]                      tag_double;
  logic [   SF_WAYS-1:0]                      state_single;
  logic [   SF_WAYS-1:0]                      state_double;
  logic [   SF_WAYS-1:0]                      ways_in_error;
  logic [TAG_DATA_W-1:0]                      xor_data;
  logic                                       xor_single;
  logic                                       xor_double;
  logic [TAG_DATA_W-1:0]                      others_xor;
  logic [TAG_DATA_W-1:0]                      rebuilt;
  logic                                       many_lost;
  logic                                       can_rebuild;
  logic [SF_STATE_DATA_W-1:0]                 state_xor_data;
  logic                                       state_xor_single;
  logic                                       state_xor_double;
  logic [SF_STATE_DATA_W-1:0]                 state_others_xor;
  logic [SF_STATE_DATA_W-1:0]                 state_rebuilt_data;
  logic                                       state_can_rebuild;

  // Decode every way
  for (genvar way = 0; way < SF_WAYS; way++) begin : g_way
    shn_secded_dec #(
        .DATA_W(TAG_DATA_W)
    ) u_tag_dec (
        .code      (code[way*WAY_CODE_W+SF_STATE_CODE_W+:TAG_CODE_W]),
        .data      (tag_data[way]),
        .single_err(tag_single[way]),
        .double_err(tag_double[way])
    );

    shn_secded_dec #(
        .DATA_W(SF_STATE_DATA_W)
    ) u_state_dec (
        .code      (code[way*WAY_CODE_W+:SF_STATE_CODE_W]),
        .data      (state_data[way]),
        .single_err(state_single[way]),
        .double_err(state_double[way])
    );
  end

  // Decode the tag XOR word
  shn_secded_dec #(
      .DATA_W(TAG_DATA_W)
  ) u_xor_dec (
      .code      (code[XOR_LSB+:TAG_CODE_W]),
      .data      (xor_data),
      .single_err(xor_single),
      .double_err(xor_double)
  );

  // Rebuild one lost tag from the others
  always_comb begin
    others_xor = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      if (!tag_double[way]) begin
        others_xor ^= tag_data[way];
      end
    end
    rebuilt = xor_data ^ others_xor;
  end

  assign many_lost   = (tag_double & (tag_double - 1'b1)) != '0;
  assign can_rebuild = !many_lost && !xor_double;

  // Rebuild one lost state word from the others
  // Only the pool index of a full-map entry is taken from it, so the vector can be released.
  shn_secded_dec #(
      .DATA_W(SF_STATE_DATA_W)
  ) u_state_xor_dec (
      .code      (code[STATE_XOR_LSB+:SF_STATE_CODE_W]),
      .data      (state_xor_data),
      .single_err(state_xor_single),
      .double_err(state_xor_double)
  );

  always_comb begin
    state_others_xor = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      if (!state_double[way]) begin
        state_others_xor ^= state_data[way];
      end
    end
    state_rebuilt_data = state_xor_data ^ state_others_xor;
  end

  assign state_can_rebuild = ((state_double & (state_double - 1'b1)) == '0) && !state_xor_double;

  // Assemble the data-form row
  // A way whose tag cannot be rebuilt stays valid in poisoned mode, keeping the partition from
  // its state word when that word is readable.
  always_comb begin
    sf_tag_word_t tag_word;
    sf_state_t    state;
    row.plru = code[PLRU_LSB+:PLRU_W];
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      tag_word.valid            = tag_data[way][TAG_DATA_W-1];
      tag_word.part             = tag_data[way][TAG_LINE_W+:PART_W];
      tag_word.tag              = SF_TAG_MAX_W'(tag_data[way][TAG_LINE_W-1:0]);
      state                     = sf_state_t'(state_data[way]);
      row.way[way].poison_new   = 1'b0;
      row.way[way].poison_empty = 1'b0;
      row.way[way].tag_lost     = 1'b0;
      row.way[way].state_lost   = state_double[way];
      row.way[way].state_rebuilt = state_double[way] && state_can_rebuild;
      if (state_double[way] && state_can_rebuild) begin
        state = sf_state_t'(state_rebuilt_data);
      end

      // Use the rebuilt tag
      if (tag_double[way] && can_rebuild) begin
        tag_word.valid        = rebuilt[TAG_DATA_W-1];
        tag_word.part         = rebuilt[TAG_LINE_W+:PART_W];
        tag_word.tag          = SF_TAG_MAX_W'(rebuilt[TAG_LINE_W-1:0]);
        row.way[way].tag_lost = rebuilt[TAG_DATA_W-1];
      end

      // Poison a tag that cannot be rebuilt
      if (tag_double[way] && !can_rebuild) begin
        tag_word.valid            = 1'b1;
        tag_word.part             = state_double[way] ? '0 : state.part;
        tag_word.tag              = '0;
        state                     = '0;
        state.mode                = MODE_POISON;
        state.part                = tag_word.part;
        row.way[way].state_lost   = 1'b0;
        row.way[way].state_rebuilt = 1'b0;
        row.way[way].poison_new   = 1'b1;
        row.way[way].poison_empty = !state_double[way] && state_data[way] == '0;
      end

      // Clean an invalid way
      if (!tag_word.valid) begin
        state                   = '0;
        row.way[way].state_lost = 1'b0;
        row.way[way].state_rebuilt = 1'b0;
      end

      row.way[way].tag_word = tag_word;
      row.way[way].state    = state;
    end
  end

  // Name the lowest way with an error
  assign ways_in_error = tag_single | tag_double | state_single | state_double;
  assign way_in_error = ways_in_error != '0;
  assign error_way = lowest_way(ways_in_error);

  // Report
  // A lost tag XOR word alone is reported with the rebuilt tags, and the next row write
  // recomputes it.
  assign corrected    = (tag_single != '0) || (state_single != '0) || xor_single || state_xor_single;
  assign state_lost   = state_double != '0;
  assign tag_rebuilt  = ((tag_double != '0) && can_rebuild) || (xor_double && (tag_double == '0));
  assign tag_poisoned = (tag_double != '0) && !can_rebuild;

  // Flag a lost XOR word, which only a row write recomputes
  assign xor_lost = xor_double || state_xor_double;

endmodule
