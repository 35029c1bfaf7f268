// ============================================================================
// crw_ecc_dec.v : SECDED decoder with single-bit correction
// ============================================================================

module crw_ecc_dec (
    codeword,
    data,
    ce,
    ue,
    syndrome
);

  `include "crw_geometry.vh"
  `include "crw_ecc.vh"

  // verilog_format: off
  input  wire [CRW_CW_W-1:0]    codeword;
  output wire [CRW_XLEN-1:0]    data;
  output wire                   ce;
  output wire                   ue;
  output wire [CRW_SYND_W-1:0]  syndrome;
  // verilog_format: on

  // ---------------------------------------------------------------- syndrome
  wire [   CRW_XLEN-1:0] stored_data = codeword[CRW_XLEN-1:0];
  wire [CRW_CHECK_W-1:0] stored_check = codeword[CRW_CW_W-1:CRW_XLEN];
  wire [CRW_CHECK_W-1:0] fresh_check;

  crw_ecc_enc u_enc (
      .data (stored_data),
      .check(fresh_check)
  );

  assign syndrome = fresh_check ^ stored_check;

  // ---------------------------------------------------------------- column match
  // Every codeword bit compares the syndrome with its own column in parallel.
  localparam [CRW_SYND_W-1:0] UNIT = 1;

  wire [   CRW_XLEN-1:0] data_hit;
  wire [CRW_CHECK_W-1:0] check_hit;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < CRW_XLEN; bit_index = bit_index + 1) begin : g_data
      assign data_hit[bit_index] = (syndrome == CRW_ECC_COLUMNS[bit_index*CRW_SYND_W+:CRW_SYND_W]);
    end
    for (bit_index = 0; bit_index < CRW_CHECK_W; bit_index = bit_index + 1) begin : g_check
      assign check_hit[bit_index] = (syndrome == (UNIT << bit_index));
    end
  endgenerate

  // ---------------------------------------------------------------- result
  assign data = stored_data ^ data_hit;
  assign ce   = |{data_hit, check_hit};
  assign ue   = (|syndrome) & ~ce;

endmodule
