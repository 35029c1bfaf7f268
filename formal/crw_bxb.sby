# ============================================================================
# crw_bxb.sby : Crossbar proofs
# ============================================================================
#
# Every prove task is a complete proof. The grants task holds the grant,
# fill, ownership, phase-shift, field, return and injection properties and
# proves them by k-induction with the helper invariants of the harness. The
# fair, bound and turn tasks prove the waiting bounds by PDR, each on its own
# properties alone, because PDR does not finish on the whole set. The reach
# task shows that the assumptions let a partial store merge with an
# injection, an AMO past its fill be held, a DMA half be written poisoned, a
# load and a drain half wait their longest, an LR answer with a UE on both
# harts, a second candidate take a fill, and a head write over a fill taken
# while it was a candidate.

[tasks]
grants
fair
bound
turn
reach

[options]
grants: mode prove
grants: depth 3
fair: mode prove
bound: mode prove
turn: mode prove
reach: mode cover
reach: depth 12

[engines]
grants: smtbmc yices
fair: abc pdr
bound: abc pdr
turn: abc pdr
reach: smtbmc yices

[script]
read_slang -I include crw_bxb.v crw_bxb_formal.sv --top crw_bxb_formal
prep -top crw_bxb_formal
grants: chformal -assert -remove c:*a_fair_* c:*a_ld_bound c:*a_st_bound c:*a_own_turn
fair: select -set keep c:*a_fair_*
bound: select -set keep c:*a_ld_bound c:*a_st_bound
turn: select -set keep c:*a_own_turn
fair: chformal -assert -remove @keep %n
bound: chformal -assert -remove @keep %n
turn: chformal -assert -remove @keep %n

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
include/crw_ecc.vh      ../rtl/include/crw_ecc.vh
crw_bxb.v               ../rtl/crw_bxb.v
crw_bxb_formal.sv
