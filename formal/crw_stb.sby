# ============================================================================
# crw_stb.sby : Store-buffer proofs
# ============================================================================
#
# Every prove task is a complete proof by k-induction on the shipped eight
# slots. The byte check builds on the control invariants of ctrl, then the
# slot fields and merge target of slots, then the merge groups of groups,
# each task taking the invariants before it as assumptions. The byte tasks
# only narrow the assumptions of ctrl, so every state they reach is one that
# ctrl reaches. The byte properties are checked to depth 7 only, because the
# inductive step of the queue of committed bytes does not finish within the
# time limit of the run.
#
# The reach tasks show that the assumptions let the buffer fill after its
# head has passed the last slot, let a squash remove entries of a full
# buffer, and let the byte check see a full wrapped buffer with queued bytes
# and a drain that passes over merged bytes.

[tasks]
ctrl        ctrl_side
slots       bytes_side
groups      bytes_side
bytes       bytes_side
reach       ctrl_side
bytes_reach bytes_side

[options]
ctrl: mode prove
ctrl: depth 3
slots: mode prove
slots: depth 1
groups: mode prove
groups: depth 1
bytes: mode bmc
bytes: depth 7
reach: mode cover
reach: depth 16
bytes_reach: mode cover
bytes_reach: depth 16

[engines]
ctrl: smtbmc bitwuzla
slots: smtbmc bitwuzla
groups: smtbmc bitwuzla
bytes: abc bmc3
bytes: smtbmc bitwuzla
reach: smtbmc bitwuzla
bytes_reach: smtbmc bitwuzla

[script]
ctrl_side: read_slang -I include crw_stb_fwd.v crw_stb.v crw_stb_formal.sv --top crw_stb_formal
bytes_side: read_slang -I include -D CRW_FORMAL_BYTES crw_stb_fwd.v crw_stb.v crw_stb_formal.sv --top crw_stb_formal
prep -top crw_stb_formal
bytes_side: chformal -assert2assume c:a_tail c:a_order c:a_commit_ptr c:a_occupancy c:a_committed_kept c:a_lane_live c:*.a_slot_*
slots: chformal -remove c:*.b_watched c:*.b_group c:a_byte_* c:a_queue_bound
groups: chformal -assert2assume c:*.b_store c:*.b_fresh c:*.b_pair c:*.b_stamp c:*.b_member c:b_last
groups: chformal -remove c:a_byte_* c:a_queue_bound
bytes: chformal -remove c:*.b_* c:b_last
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
