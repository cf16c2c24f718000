// Filter row SECDED encode

module shn_sf_row_enc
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
    input  sf_row_t                  row,
    output logic    [ROW_CODE_W-1:0] code
);

  localparam int unsigned TAG_LINE_W = LINE_W - SET_BITS;
  localparam int unsigned PLRU_LSB = SF_WAYS * WAY_CODE_W;
  localparam int unsigned XOR_LSB = PLRU_LSB + PLRU_W;
  localparam int unsigned STATE_XOR_LSB = XOR_LSB + TAG_CODE_W;

  logic [   SF_WAYS-1:0][     TAG_DATA_W-1:0] tag_data;
  logic [   SF_WAYS-1:0][     TAG_CODE_W-1:0] tag_code;
  logic [   SF_WAYS-1:0][SF_STATE_CODE_W-1:0] state_code;
  logic [TAG_DATA_W-1:0]                      xor_data;
  logic [TAG_CODE_W-1:0]                      xor_code;
  logic [SF_STATE_DATA_W-1:0]                 state_xor_data;
  logic [SF_STATE_CODE_W-1:0]                 state_xor_code;
  logic                                       state_unknown;

  for (genvar way = 0; way < SF_WAYS; way++) begin : g_way
    assign tag_data[way] = {
      row.way[way].tag_word.valid,
      row.way[way].tag_word.part,
      row.way[way].tag_word.tag[TAG_LINE_W-1:0]
    };

    shn_secded_enc #(
        .DATA_W(TAG_DATA_W)
    ) u_tag_enc (
        .data(tag_data[way]),
        .code(tag_code[way])
    );

    shn_secded_enc #(
        .DATA_W(SF_STATE_DATA_W)
    ) u_state_enc (
        .data(row.way[way].state),
        .code(state_code[way])
    );

    // Keep a lost word uncorrectable
    // Two flipped bits keep the word detected as lost on the next read, so a way that was busy
    // when its error was found is still evicted once it is idle.
    assign code[way*WAY_CODE_W+SF_STATE_CODE_W+:TAG_CODE_W] =
        tag_code[way] ^ {{(TAG_CODE_W - 2) {1'b0}}, {2{row.way[way].tag_lost}}};
    assign code[way*WAY_CODE_W+:SF_STATE_CODE_W] =
        state_code[way] ^ {{(SF_STATE_CODE_W - 2) {1'b0}}, {2{row.way[way].state_lost}}};
  end

  // Fold the tags into the XOR word
  always_comb begin
    xor_data = '0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      xor_data ^= tag_data[way];
    end
  end

  shn_secded_enc #(
      .DATA_W(TAG_DATA_W)
  ) u_xor_enc (
      .data(xor_data),
      .code(xor_code)
  );

  // Fold the states into their XOR word
  // A lost state word that was not rebuilt holds no real state, so the XOR word is written
  // uncorrectable to keep a later read from rebuilding that word.
  always_comb begin
    state_xor_data = '0;
    state_unknown  = 1'b0;
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      state_xor_data ^= row.way[way].state;
      state_unknown |= row.way[way].state_lost && !row.way[way].state_rebuilt;
    end
  end

  shn_secded_enc #(
      .DATA_W(SF_STATE_DATA_W)
  ) u_state_xor_enc (
      .data(state_xor_data),
      .code(state_xor_code)
  );

  assign code[PLRU_LSB+:PLRU_W]    = row.plru;
  assign code[XOR_LSB+:TAG_CODE_W] = xor_code;
  assign code[STATE_XOR_LSB+:SF_STATE_CODE_W] =
      state_xor_code ^ {{(SF_STATE_CODE_W - 2) {1'b0}}, {2{state_unknown}}};

endmodule
