# ============================================================================
# crw_ecc_code.sby : SECDED code proofs
# ============================================================================
#
# The harness has no state, so the single step covers every data word, every
# single and double flip and every 39-bit word at the decoder input.

[tasks]
prove

[options]
prove: mode prove
prove: depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I include crw_ecc_enc.v crw_ecc_dec.v crw_ecc_code_formal.sv --top crw_ecc_code_formal
prep -top crw_ecc_code_formal

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
include/crw_ecc.vh      ../rtl/include/crw_ecc.vh
include/crw_ecc_ref.svh ../dv/checkers/crw_ecc_ref.svh
crw_ecc_enc.v           ../rtl/crw_ecc_enc.v
crw_ecc_dec.v           ../rtl/crw_ecc_dec.v
crw_ecc_code_formal.sv
