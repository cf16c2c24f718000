// Filter row decoder between registers for layout

module shn_sf_row_dec_flat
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
    input  logic                     clk,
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

  logic    [ROW_CODE_W-1:0] code_q;
  sf_row_t                  row_d;
  logic                     corrected_d;
  logic                     state_lost_d;
  logic                     tag_rebuilt_d;
  logic                     tag_poisoned_d;
  logic                     xor_lost_d;
  logic                     way_in_error_d;
  logic    [     WAY_W-1:0] error_way_d;

  // Register the inputs
  always_ff @(posedge clk) begin
    code_q <= code;
  end

  shn_sf_row_dec #(
      .SETS(SETS)
  ) u_row_dec (
      .code        (code_q),
      .row         (row_d),
      .corrected   (corrected_d),
      .state_lost  (state_lost_d),
      .tag_rebuilt (tag_rebuilt_d),
      .tag_poisoned(tag_poisoned_d),
      .xor_lost    (xor_lost_d),
      .way_in_error(way_in_error_d),
      .error_way   (error_way_d)
  );

  // Register the outputs
  always_ff @(posedge clk) begin
    row          <= row_d;
    corrected    <= corrected_d;
    state_lost   <= state_lost_d;
    tag_rebuilt  <= tag_rebuilt_d;
    tag_poisoned <= tag_poisoned_d;
    xor_lost     <= xor_lost_d;
    way_in_error <= way_in_error_d;
    error_way    <= error_way_d;
  end

endmodule
