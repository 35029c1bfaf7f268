# ============================================================================
# crw_bxb.sby : Crossbar proofs
# ============================================================================

[tasks]
prove

[options]
prove: mode prove

[engines]
abc pdr

[script]
read_slang -I include crw_bxb.v crw_bxb_formal.sv --top crw_bxb_formal
prep -top crw_bxb_formal

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
crw_bxb.v               ../rtl/crw_bxb.v
crw_bxb_formal.sv
