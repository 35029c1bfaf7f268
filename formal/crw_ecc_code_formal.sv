// ============================================================================
// crw_ecc_code_formal.sv : Proof harness for the SECDED encoder and decoder
// ============================================================================

module crw_ecc_code_formal (
    input logic [31:0] data,
    input logic [5:0]  bit_a,
    input logic [5:0]  bit_b,
    input logic [38:0] any_word
);

  `include "crw_ecc.vh"
  `include "crw_ecc_ref.svh"

  // ==========================================================================
  // Reference code
  // ==========================================================================

  // The reference builds its columns from the rule of the specification, not
  // from the RTL include file, so a wrong constant there fails the proof.
  localparam logic [39*7-1:0] COLUMNS = CRW_ECC_REF_COLUMNS;

  function automatic logic [7*32-1:0] build_rows();
    logic [7*32-1:0] rows;
    for (int j = 0; j < 7; j++) begin
      for (int i = 0; i < 32; i++) begin
        rows[j*32+i] = COLUMNS[i*7+j];
      end
    end
    return rows;
  endfunction

  localparam logic [7*32-1:0] ROWS = build_rows();

  function automatic logic [38:0] one_hot(input logic [5:0] index);
    return 39'(1) << index;
  endfunction

  // ==========================================================================
  // Design
  // ==========================================================================

  logic [6:0]  check;
  logic [38:0] clean_word;
  logic [38:0] single_word;
  logic [38:0] double_word;
  logic [38:0] poison_word;

  crw_ecc_enc u_enc (
      .data (data),
      .check(check)
  );

  assign clean_word  = {check, data};
  assign single_word = clean_word ^ one_hot(bit_a);
  assign double_word = clean_word ^ one_hot(bit_a) ^ one_hot(bit_b);
  assign poison_word = {~check, data};

  logic [31:0] clean_data,     single_data,     double_data,     poison_data,     any_data;
  logic        clean_ce,       single_ce,       double_ce,       poison_ce,       any_ce;
  logic        clean_ue,       single_ue,       double_ue,       poison_ue,       any_ue;
  logic [6:0]  clean_syndrome, single_syndrome, double_syndrome, poison_syndrome, any_syndrome;

  crw_ecc_dec u_dec_clean (
      .codeword(clean_word),
      .data    (clean_data),
      .ce      (clean_ce),
      .ue      (clean_ue),
      .syndrome(clean_syndrome)
  );

  crw_ecc_dec u_dec_single (
      .codeword(single_word),
      .data    (single_data),
      .ce      (single_ce),
      .ue      (single_ue),
      .syndrome(single_syndrome)
  );

  crw_ecc_dec u_dec_double (
      .codeword(double_word),
      .data    (double_data),
      .ce      (double_ce),
      .ue      (double_ue),
      .syndrome(double_syndrome)
  );

  crw_ecc_dec u_dec_poison (
      .codeword(poison_word),
      .data    (poison_data),
      .ce      (poison_ce),
      .ue      (poison_ue),
      .syndrome(poison_syndrome)
  );

  crw_ecc_dec u_dec_any (
      .codeword(any_word),
      .data    (any_data),
      .ce      (any_ce),
      .ue      (any_ue),
      .syndrome(any_syndrome)
  );

  // ==========================================================================
  // Reference decode of any 39-bit word
  // ==========================================================================

  logic [6:0]  any_expect_syndrome;
  logic        any_match;
  logic [31:0] any_expect_data;

  always_comb begin
    any_expect_syndrome = crw_ecc_ref_syndrome(any_word);
    any_match           = crw_ecc_ref_ce(any_word);
    any_expect_data     = crw_ecc_ref_data(any_word);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    // ---------------------------------------------------------------- include file
    a_columns:     assert (CRW_ECC_COLUMNS == COLUMNS[32*7-1:0]);
    a_rows:        assert ({CRW_ECC_ROW6, CRW_ECC_ROW5, CRW_ECC_ROW4, CRW_ECC_ROW3,
                            CRW_ECC_ROW2, CRW_ECC_ROW1, CRW_ECC_ROW0} == ROWS);

    // ---------------------------------------------------------------- encoder
    a_encode:      assert (check == crw_ecc_ref_check(data));

    // ---------------------------------------------------------------- no flip
    a_clean:       assert (clean_data == data && !clean_ce && !clean_ue && clean_syndrome == 7'h00);

    // ---------------------------------------------------------------- poison
    a_poison:      assert (poison_ue && !poison_ce && poison_syndrome == 7'h7f);

    // ---------------------------------------------------------------- any word
    a_any_synd:    assert (any_syndrome == any_expect_syndrome);
    a_any_ce:      assert (any_ce == any_match);
    a_any_ue:      assert (any_ue == crw_ecc_ref_ue(any_word));
    a_any_data:    assert (any_ue || any_data == any_expect_data);

    if (bit_a < 6'd39) begin
      // ---------------------------------------------------------------- one flipped bit
      a_single:      assert (single_data == data && single_ce && !single_ue);
      a_single_synd: assert (single_syndrome == crw_ecc_ref_column(bit_a));

      if (bit_b < 6'd39 && bit_b != bit_a) begin
        // ---------------------------------------------------------------- two flipped bits
        a_double:      assert (double_ue && !double_ce);
        a_double_synd: assert (double_syndrome == (crw_ecc_ref_column(bit_a) ^ crw_ecc_ref_column(bit_b)));
      end
    end
  end

endmodule
