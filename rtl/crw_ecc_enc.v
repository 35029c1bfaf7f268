// ============================================================================
// crw_ecc_enc.v : SECDED check-bit encoder
// ============================================================================

module crw_ecc_enc (
    data,
    check
);

  `include "crw_geometry.vh"
  `include "crw_ecc.vh"

  // verilog_format: off
  input  wire [CRW_XLEN-1:0]    data;
  output wire [CRW_CHECK_W-1:0] check;
  // verilog_format: on

  // ---------------------------------------------------------------- parity trees
  assign check[0] = ^(data & CRW_ECC_ROW0);
  assign check[1] = ^(data & CRW_ECC_ROW1);
  assign check[2] = ^(data & CRW_ECC_ROW2);
  assign check[3] = ^(data & CRW_ECC_ROW3);
  assign check[4] = ^(data & CRW_ECC_ROW4);
  assign check[5] = ^(data & CRW_ECC_ROW5);
  assign check[6] = ^(data & CRW_ECC_ROW6);

endmodule
