// ============================================================================
// crw_amo_alu.v : AMO ALU of one write source
// ============================================================================

module crw_amo_alu (
    func,
    old_value,
    operand,
    result
);

  `include "crw_geometry.vh"
  `include "crw_ops.vh"

  // verilog_format: off
  input  wire [CRW_AMO_FN_W-1:0] func;
  input  wire [CRW_XLEN-1:0]     old_value;
  input  wire [CRW_XLEN-1:0]     operand;
  output reg  [CRW_XLEN-1:0]     result;
  // verilog_format: on

  // ---------------------------------------------------------------- compare
  // The low 31 bits are compared once and the sign bits are folded in after,
  // so the signed and unsigned compares share one comparator.
  wire [CRW_XLEN-1:0] sum = old_value + operand;
  wire low_less = old_value[CRW_XLEN-2:0] < operand[CRW_XLEN-2:0];
  wire same_sign = old_value[CRW_XLEN-1] ~^ operand[CRW_XLEN-1];
  wire less_signed = (old_value[CRW_XLEN-1] & ~operand[CRW_XLEN-1]) | (same_sign & low_less);
  wire less_unsigned = (~old_value[CRW_XLEN-1] & operand[CRW_XLEN-1]) | (same_sign & low_less);

  // ---------------------------------------------------------------- result
  always @* begin
    case (func)
      CRW_AMO_ADD:  result = sum;
      CRW_AMO_XOR:  result = old_value ^ operand;
      CRW_AMO_AND:  result = old_value & operand;
      CRW_AMO_OR:   result = old_value | operand;
      CRW_AMO_MIN:  result = less_signed ? old_value : operand;
      CRW_AMO_MAX:  result = less_signed ? operand : old_value;
      CRW_AMO_MINU: result = less_unsigned ? old_value : operand;
      CRW_AMO_MAXU: result = less_unsigned ? operand : old_value;
      default:      result = operand;
    endcase
  end

endmodule
