# ============================================================================
# crw_mpu.sby : PMP decision, lock and sticky-bit proofs
# ============================================================================
#
# word0 and word1 prove the decision of each word of a check against the
# reference of crw_mpu_ref.svh over all 32 entries, with the registers of the
# cycle before. a_bounds_current and a_rules_current, proved in both, carry
# the induction over the rule registers. lock proves that a locked entry
# holds while RLB is clear and that MML and MMWP stay set. Every task is a
# k-induction proof.

[tasks]
word0
word1
lock

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
word0: read_slang -I include crw_mpu_pick.v crw_mpu_match.v crw_mpu_rules.v crw_mpu.v crw_mpu_formal.sv --top crw_mpu_formal
word1: read_slang -I include -D CRW_FORMAL_WORD1 crw_mpu_pick.v crw_mpu_match.v crw_mpu_rules.v crw_mpu.v crw_mpu_formal.sv --top crw_mpu_formal
lock: read_slang -I include -D CRW_FORMAL_LOCK crw_mpu_pick.v crw_mpu_match.v crw_mpu_rules.v crw_mpu.v crw_mpu_formal.sv --top crw_mpu_formal
prep -top crw_mpu_formal

[files]
include/crw_geometry.vh   ../rtl/include/crw_geometry.vh
include/crw_ops.vh        ../rtl/include/crw_ops.vh
include/crw_csr.vh        ../rtl/include/crw_csr.vh
include/crw_mpu_ref.svh   crw_mpu_ref.svh
crw_mpu_pick.v            ../rtl/crw_mpu_pick.v
crw_mpu_match.v           ../rtl/crw_mpu_match.v
crw_mpu_rules.v           ../rtl/crw_mpu_rules.v
crw_mpu.v                 ../rtl/crw_mpu.v
crw_mpu_formal.sv
