# ============================================================================
# crw_amo.sby : Reservation and guard proofs
# ============================================================================

[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
smtbmc yices

[script]
read_slang -I include crw_amo.v crw_amo_formal.sv --top crw_amo_formal
prep -top crw_amo_formal

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
crw_amo.v               ../rtl/crw_amo.v
crw_amo_formal.sv
