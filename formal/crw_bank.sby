# ============================================================================
# crw_bank.sby : Bank copy-register proofs
# ============================================================================
#
# The harness replaces the RAM wrapper by a model that keeps one arbitrary
# row and reads a free value from every other row, so the proof holds for
# every row of the shipped bank and for any contents of the others. All
# five fill registers and all five write sources are free, within the rules
# of the crossbar, and any register may be released in any cycle in which
# it is not filled. The prove task is a complete proof by k-induction. The
# reach task shows that the assumptions let a watched fill register see a
# poisoning merge, an AMO over a UE, a write-back, a write in its loading
# cycle, a two-bit injection, an initialization write and a merge of a
# second source with both registers of its hart at the watched row, a
# write-back held back by an offered second entry, a load dropped by a
# release and a merge over a register filled again after a release.

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -I include crw_ecc_enc.v crw_ecc_dec.v crw_amo_alu.v crw_bank.v crw_bank_formal.sv --top crw_bank_formal
prep -top crw_bank_formal

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
include/crw_ecc.vh      ../rtl/include/crw_ecc.vh
crw_ecc_enc.v           ../rtl/crw_ecc_enc.v
crw_ecc_dec.v           ../rtl/crw_ecc_dec.v
crw_amo_alu.v           ../rtl/crw_amo_alu.v
crw_bank.v              ../rtl/crw_bank.v
crw_bank_formal.sv
