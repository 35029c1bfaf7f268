# ============================================================================
# crw_axs.sby : AXI slave proofs
# ============================================================================
#
# The prove task is a complete proof by k-induction on the shipped queue
# sizes, with reads and writes running together. The reach task shows that
# the assumptions let every queue fill after its head pointer has wrapped:
# four write bursts outstanding, four responses waiting, a full beat buffer,
# four read bursts outstanding and a full read buffer.

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -I include crw_axs_agen.v crw_axs.v crw_axs_formal.sv --top crw_axs_formal
prep -top crw_axs_formal

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
include/crw_axi.vh      ../rtl/include/crw_axi.vh
crw_axs_agen.v          ../rtl/crw_axs_agen.v
crw_axs.v               ../rtl/crw_axs.v
crw_axs_formal.sv
