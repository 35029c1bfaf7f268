// ============================================================================
// crw_ecc_ref.svh : Reference Hsiao (39,32) SECDED code
// ============================================================================

// The file is included inside a module, once per module, so it has no include
// guard. The code is built from the rule of the specification and takes
// nothing from the RTL or its include files.

// ---------------------------------------------------------------- check matrix
// Data bit i takes the i-th weight-3 column in increasing order, leaving out
// 0x07, 0x38 and 0x49. Check bit j takes the column 1 << j. Local names carry
// an ecc_ prefix so that they hide no signal of the including module.
function automatic logic [39*7-1:0] crw_ecc_ref_columns();
  logic [39*7-1:0] ecc_columns;
  int              ecc_count;
  ecc_columns = '0;
  ecc_count   = 0;
  for (int v = 1; v < 128; v++) begin
    if ($countones(7'(v)) == 3 && v != 'h07 && v != 'h38 && v != 'h49) begin
      ecc_columns[ecc_count*7+:7] = 7'(v);
      ecc_count++;
    end
  end
  for (int j = 0; j < 7; j++) begin
    ecc_columns[(32+j)*7+:7] = 7'(1 << j);
  end
  return ecc_columns;
endfunction

localparam logic [39*7-1:0] CRW_ECC_REF_COLUMNS = crw_ecc_ref_columns();

function automatic logic [6:0] crw_ecc_ref_column(input logic [5:0] ecc_index);
  return CRW_ECC_REF_COLUMNS[ecc_index*7+:7];
endfunction

// ---------------------------------------------------------------- encode
function automatic logic [6:0] crw_ecc_ref_check(input logic [31:0] ecc_data);
  logic [6:0] ecc_sum;
  ecc_sum = '0;
  for (int i = 0; i < 32; i++) begin
    if (ecc_data[i]) ecc_sum = ecc_sum ^ CRW_ECC_REF_COLUMNS[i*7+:7];
  end
  return ecc_sum;
endfunction

function automatic logic [38:0] crw_ecc_ref_encode(input logic [31:0] ecc_data);
  return {crw_ecc_ref_check(ecc_data), ecc_data};
endfunction

// ---------------------------------------------------------------- decode
function automatic logic [6:0] crw_ecc_ref_syndrome(input logic [38:0] ecc_word);
  return crw_ecc_ref_check(ecc_word[31:0]) ^ ecc_word[38:32];
endfunction

// A syndrome equal to one column names the flipped bit. No column is zero.
function automatic logic crw_ecc_ref_ce(input logic [38:0] ecc_word);
  logic [6:0] ecc_syndrome;
  logic       ecc_hit;
  ecc_syndrome = crw_ecc_ref_syndrome(ecc_word);
  ecc_hit      = 1'b0;
  for (int i = 0; i < 39; i++) begin
    if (ecc_syndrome == CRW_ECC_REF_COLUMNS[i*7+:7]) ecc_hit = 1'b1;
  end
  return ecc_hit;
endfunction

function automatic logic crw_ecc_ref_ue(input logic [38:0] ecc_word);
  return crw_ecc_ref_syndrome(ecc_word) != 7'h00 && !crw_ecc_ref_ce(ecc_word);
endfunction

// Data bits with one flipped data bit corrected. Only meaningful without a UE.
function automatic logic [31:0] crw_ecc_ref_data(input logic [38:0] ecc_word);
  logic [6:0]  ecc_syndrome;
  logic [31:0] ecc_fixed;
  ecc_syndrome = crw_ecc_ref_syndrome(ecc_word);
  ecc_fixed    = ecc_word[31:0];
  for (int i = 0; i < 32; i++) begin
    if (ecc_syndrome == CRW_ECC_REF_COLUMNS[i*7+:7]) ecc_fixed[i] = !ecc_fixed[i];
  end
  return ecc_fixed;
endfunction
