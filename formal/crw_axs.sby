# ============================================================================
# crw_axs.sby : AXI slave proofs
# ============================================================================

[tasks]
write
read

[options]
mode bmc
write: depth 18
read: depth 16

[engines]
smtbmc bitwuzla
abc bmc3

[script]
write: read_slang -I include -D CRW_FORMAL_WRITE crw_axs_agen.v crw_axs.v crw_axs_formal.sv --top crw_axs_formal
read: read_slang -I include -D CRW_FORMAL_READ crw_axs_agen.v crw_axs.v crw_axs_formal.sv --top crw_axs_formal
prep -top crw_axs_formal

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
include/crw_axi.vh      ../rtl/include/crw_axi.vh
crw_axs_agen.v          ../rtl/crw_axs_agen.v
crw_axs.v               ../rtl/crw_axs.v
crw_axs_formal.sv
