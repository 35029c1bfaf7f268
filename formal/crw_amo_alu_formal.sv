// ============================================================================
// crw_amo_alu_formal.sv : Proof harness for the AMO ALU
// ============================================================================

module crw_amo_alu_formal (
    input logic [3:0]  func,
    input logic [31:0] old_value,
    input logic [31:0] operand
);

  logic [31:0] result;
  logic [31:0] expect_result;

  crw_amo_alu dut (
      .func     (func),
      .old_value(old_value),
      .operand  (operand),
      .result   (result)
  );

  // ---------------------------------------------------------------- instruction definitions
  // Unused function codes return the operand, as a swap does.
  always_comb begin
    case (func)
      4'd1:    expect_result = old_value + operand;
      4'd2:    expect_result = old_value ^ operand;
      4'd3:    expect_result = old_value & operand;
      4'd4:    expect_result = old_value | operand;
      4'd5:    expect_result = ($signed(old_value) < $signed(operand)) ? old_value : operand;
      4'd6:    expect_result = ($signed(old_value) < $signed(operand)) ? operand : old_value;
      4'd7:    expect_result = (old_value < operand) ? old_value : operand;
      4'd8:    expect_result = (old_value < operand) ? operand : old_value;
      default: expect_result = operand;
    endcase
    a_result: assert (result == expect_result);
  end

endmodule
