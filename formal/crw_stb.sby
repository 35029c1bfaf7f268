# ============================================================================
# crw_stb.sby : Store-buffer proofs
# ============================================================================

[tasks]
ctrl
bytes

[options]
ctrl: mode prove
ctrl: depth 3
bytes: mode bmc
bytes: depth 7

[engines]
ctrl: smtbmc bitwuzla
bytes: abc bmc3
bytes: smtbmc bitwuzla

[script]
ctrl: read_slang -I include crw_stb_fwd.v crw_stb.v crw_stb_formal.sv --top crw_stb_formal
bytes: read_slang -I include -D CRW_FORMAL_BYTES crw_stb_fwd.v crw_stb.v crw_stb_formal.sv --top crw_stb_formal
prep -top crw_stb_formal
bytes: memory_map
bytes: techmap
bytes: opt -fast
bytes: setundef -anyseq

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
crw_stb_fwd.v           ../rtl/crw_stb_fwd.v
crw_stb.v               ../rtl/crw_stb.v
crw_stb_formal.sv
