// Atomic doubleword ALU

module shn_amo_alu
  import shn_pkg::*;
(
    input  amo_op_e                   op,
    input  logic    [DBUF_WORD_W-1:0] old_value,
    input  logic    [DBUF_WORD_W-1:0] operand,
    input  logic    [DBUF_WORD_W-1:0] swap_value,
    output logic    [DBUF_WORD_W-1:0] new_value
);

  logic [DBUF_WORD_W-1:0] sum;
  logic                   old_below_unsigned;
  logic                   old_below_signed;

  // Compare and add
  assign sum                = old_value + operand;
  assign old_below_unsigned = old_value < operand;
  assign old_below_signed   = $signed(old_value) < $signed(operand);

  // Select the new value
  always_comb begin
    case (op)
      AMO_ADD:  new_value = sum;
      AMO_SMIN: new_value = old_below_signed ? old_value : operand;
      AMO_SMAX: new_value = old_below_signed ? operand : old_value;
      AMO_UMIN: new_value = old_below_unsigned ? old_value : operand;
      AMO_UMAX: new_value = old_below_unsigned ? operand : old_value;
      AMO_SWAP: new_value = operand;
      AMO_CAS:  new_value = (old_value == operand) ? swap_value : old_value;
      default:  new_value = old_value;
    endcase
  end

endmodule
