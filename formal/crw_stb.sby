# ============================================================================
# crw_stb.sby : Store-buffer proofs
# ============================================================================
#
# ctrl, lane, reach and reach_full run on the shipped eight slots. The byte tasks run on
# four slots, where a full buffer after a head wrap with queued bytes is
# reached at step 9, and allow squash and failed checks. They take stores
# only, so they narrow the assumptions of ctrl and nothing else. Every prove
# task is a complete proof by k-induction. The byte check builds on the
# control invariants of bytes_ctrl, then the slot fields and merge target of
# slots, then the merge groups of groups, each task taking the invariants
# before it as assumptions. The bytes task proves the queue of committed bytes
# and the byte properties on top of all of them.
#
# The lane task proves the store-lane rules that the crossbar proof assumes of
# each hart, with the control invariants of ctrl as assumptions. An entry
# leaves the head only with a grant and its mask only grows, an AMO shown on
# the lane keeps its address and half up to its grant, a store half stays
# until granted, a granted half stays off while the other waits, an atomic
# uses one half, and a fill phase belongs to a store or AMO and ripens a cycle
# after its fill. The task also proves the pair write and the fill ownership.
# The second entry is the slot after the head, both are committed plain stores
# that are neither dead nor merged, and it is shown only while the head has
# one half left. The two oldest halves in the window that need a fill register
# at a bank own one, no register is owned by two slots, a holder keeps its
# register, and a store that merges at commit hands its fill to its target. A
# candidate asks for a FILL only with the register it held since the cycle
# before, or with one it takes in this cycle that holds no fill at its bank.
# The head holds back its FILL for one cycle at most, a ripe head half offers
# the register of its grant, and a release names only a register held with a
# FILL, never one that a FILL request, a filled head half or a filled second
# half names. The byte tasks watch the writes of the head and the
# second in program order, so the bytes task shows that the write order of the
# hart to every word stays program order with the pair write.
#
# The reach tasks show that the assumptions let the buffer fill after its head
# has passed the last slot, let a squash remove entries of a full buffer, let
# a shown head take merged bytes, let a held AMO come back to the lane, let a
# second be written without leaving, let the first and fourth candidates be
# shown together, let the head hold the second register, let a merge hand a
# fill over, let a head half hold back its FILL, let a register be released,
# and let the byte check see a full wrapped buffer with queued bytes, a drain
# that passes over merged bytes, a pair that writes both watched bytes in one
# cycle, and a squash next to a dead entry while bytes are queued. The two
# covers of a full wrapped buffer need nine steps, so they run in reach_full
# on their own and the other covers of the eight slots in reach. Yices finds
# those two traces in well under a minute, where Bitwuzla takes several.

[tasks]
ctrl        ctrl_side
reach       ctrl_side
reach_full  ctrl_side
lane        ctrl_side
bytes_ctrl  bytes_side
slots       bytes_side
groups      bytes_side
bytes       bytes_side
bytes_reach bytes_side

[options]
ctrl: mode prove
ctrl: depth 3
reach: mode cover
reach: depth 16
reach_full: mode cover
reach_full: depth 16
lane: mode prove
lane: depth 3
bytes_ctrl: mode prove
bytes_ctrl: depth 3
slots: mode prove
slots: depth 1
groups: mode prove
groups: depth 1
bytes: mode prove
bytes: depth 1
bytes_reach: mode cover
bytes_reach: depth 16

[engines]
~reach_full: smtbmc bitwuzla
reach_full: smtbmc yices

[script]
ctrl_side: read_slang -I include crw_stb_fwd.v crw_stb_fill.v crw_stb_lane.v crw_stb.v crw_stb_formal.sv --top crw_stb_formal
bytes_side: read_slang -I include -D CRW_FORMAL_BYTES -G DEPTH=4 crw_stb_fwd.v crw_stb_fill.v crw_stb_lane.v crw_stb.v crw_stb_formal.sv --top crw_stb_formal
prep -top crw_stb_formal
ctrl: chformal -remove c:a_head_* c:a_amo_* c:a_nx_* c:*.a_head_* c:*.a_nx_* c:*.a_cand_* c:*.a_own_* c:*.a_hand_*
ctrl: chformal -remove c:*.a_fill_live c:h_* c:*.h_* c:a_rel_* c:*.a_rel_* c:a_fwait_* c:a_wo_*
reach: chformal -assert -remove c:a_head_* c:a_amo_* c:a_nx_* c:*.a_head_* c:*.a_nx_* c:*.a_cand_* c:*.a_own_* c:*.a_hand_*
reach: chformal -assert -remove c:*.a_fill_live c:h_* c:*.h_* c:a_rel_* c:*.a_rel_* c:a_fwait_* c:a_wo_*
reach: chformal -cover -remove c:c_full c:c_squash_full
reach_full: chformal -assert -remove c:a_head_* c:a_amo_* c:a_nx_* c:*.a_head_* c:*.a_nx_* c:*.a_cand_* c:*.a_own_* c:*.a_hand_*
reach_full: chformal -assert -remove c:*.a_fill_live c:h_* c:*.h_* c:a_rel_* c:*.a_rel_* c:a_fwait_* c:a_wo_*
reach_full: chformal -cover -remove c:c_head_grows c:c_amo_back c:c_pair c:c_cand_both c:c_two_regs c:c_hand_over c:c_fwait c:c_release
lane: chformal -assert2assume c:a_tail c:a_order c:a_commit_ptr c:a_lane_slot c:a_occupancy c:a_committed_kept c:a_lane_live c:a_pf_* c:*.a_slot_*
bytes_ctrl: chformal -remove c:*.b_* c:b_last c:b_queue c:a_byte_* c:a_queue_bound
slots: chformal -assert2assume c:a_tail c:a_order c:a_commit_ptr c:a_lane_slot c:a_occupancy c:a_committed_kept c:a_lane_live c:a_pf_* c:*.a_slot_*
slots: chformal -remove c:*.b_watched c:*.b_group c:b_queue c:a_byte_* c:a_queue_bound
groups: chformal -assert2assume c:a_tail c:a_order c:a_commit_ptr c:a_lane_slot c:a_occupancy c:a_committed_kept c:a_lane_live c:a_pf_* c:*.a_slot_*
groups: chformal -assert2assume c:*.b_store c:*.b_fresh c:*.b_pair c:*.b_stamp c:*.b_member c:b_last
groups: chformal -remove c:b_queue c:a_byte_* c:a_queue_bound
bytes: chformal -assert2assume c:a_tail c:a_order c:a_commit_ptr c:a_lane_slot c:a_occupancy c:a_committed_kept c:a_lane_live c:a_pf_* c:*.a_slot_*
bytes: chformal -assert2assume c:*.b_* c:b_last
bytes_reach: chformal -assert2assume c:a_tail c:a_order c:a_commit_ptr c:a_lane_slot c:a_occupancy c:a_committed_kept c:a_lane_live c:a_pf_* c:*.a_slot_*

[files]
include/crw_geometry.vh ../rtl/include/crw_geometry.vh
include/crw_ops.vh      ../rtl/include/crw_ops.vh
crw_stb_fwd.v           ../rtl/crw_stb_fwd.v
crw_stb_fill.v          ../rtl/crw_stb_fill.v
crw_stb_lane.v          ../rtl/crw_stb_lane.v
crw_stb_formal.sv
crw_stb.v               ../rtl/crw_stb.v
