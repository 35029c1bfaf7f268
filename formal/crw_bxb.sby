# ============================================================================
# crw_bxb.sby : Crossbar proofs
# ============================================================================
#
# Every prove task is a complete proof. The grants task holds the grant,
# fill, second-write, field, return and injection properties and proves them
# by k-induction. The fair, bound and turn tasks prove the waiting bounds by
# PDR, each on its own properties alone.
#
# The store buffer keeps the fill phases and registers of the hart lanes, and
# the lane task of its proofs shows the lane rules assumed here. A candidate
# fill is an ordinary request of its hart in the round robin. The second entry
# is left free apart from two properties, which are all the bounds need of
# it: it is written only at a bank with no other request, in the cycle in
# which its head leaves, and a bank makes at most one macro access per cycle.
# A head half that needs a FILL may hold it back (st_fwait) in its first
# cycle as a holder only, and a ripe half merges over the register of its
# grant. The store buffer releases only a register that its hart holds with a
# FILL granted, and never one that its head or a candidate asks a FILL into
# or that a filled head or second half names. The lane task proves these
# rules too, and the grants task shows that every release reaches its bank
# and never meets a FILL, MERGE or AMO of the same register.
#
# The reach task shows that the assumptions let a partial store merge with an
# injection, an AMO past its fill be held, a DMA half be written poisoned, a
# load and a drain half wait their longest, an LR answer with a UE on both
# harts, the fourth candidate take a fill, a candidate fill the second
# register while the head holds the first, a second be written as a MERGE
# with its head, the seconds of both harts meet at one bank, and a register
# be released while the other register of the lane at that bank fills.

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
