# ============================================================================
# crw_ldq.sby : Load-queue proofs
# ============================================================================

[tasks]
order
ready

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
order: read_slang -I include crw_ldq.v crw_ldq_formal.sv --top crw_ldq_formal
ready: read_slang -I include -D CRW_FORMAL_READY crw_ldq.v crw_ldq_formal.sv --top crw_ldq_formal
prep -top crw_ldq_formal

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
crw_ldq.v               ../rtl/crw_ldq.v
crw_ldq_formal.sv
