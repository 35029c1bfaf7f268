# ============================================================================
# crw_axs.sby : AXI slave proofs
# ============================================================================
#
# The write and read tasks are complete proofs by k-induction on the shipped
# queue sizes. The reach tasks show that the assumptions allow every queue to
# fill after its head pointer has wrapped: four write bursts outstanding, four
# responses waiting, a full beat buffer, four read bursts outstanding and a
# full read buffer.

[tasks]
write       write_side
read        read_side
write_reach write_side
read_reach  read_side

[options]
write: mode prove
write: depth 2
read: mode prove
read: depth 2
write_reach: mode cover
write_reach: depth 24
read_reach: mode cover
read_reach: depth 16

[engines]
smtbmc bitwuzla

[script]
write_side: read_slang -I include -D CRW_FORMAL_WRITE crw_axs_agen.v crw_axs.v crw_axs_formal.sv --top crw_axs_formal
read_side: read_slang -I include -D CRW_FORMAL_READ crw_axs_agen.v crw_axs.v crw_axs_formal.sv --top crw_axs_formal
prep -top crw_axs_formal

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
include/crw_axi.vh      ../rtl/include/crw_axi.vh
crw_axs_agen.v          ../rtl/crw_axs_agen.v
crw_axs.v               ../rtl/crw_axs.v
crw_axs_formal.sv
