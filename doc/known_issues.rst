=====================================
Crowthorne-LSU known issues
=====================================

1. Open items
=============

The open items of the design and its verification are listed below, one line
and a reason each. No test of ``dv/tests/tests.list`` or
``dv/tests/unit.list`` fails at present. A failing test would also be named
in ``dv/tests/known_issues.list``, so that ``make test`` reports it without
failing. The netlist tests of ``make synth`` (``dv/gate/crw_gate_tests.list``)
pass as well. ``dv/tests/known_issues.list`` does not apply to them, so a
failing netlist test would be listed here and would fail ``make synth``.

None of the items is a data corruption or a hang of the design. Each reason
begins with the class of its item. A verification gap is a case that the
tests or checkers do not see or do not reach, and a proof bound is a proof
that holds only to a depth or under assumptions. A sign-off gap is a check of
the netlist or the layout that was not made in full.

.. table:: Known issues

   ==== ================================================================= =================================================================
   No.  Item                                                              Reason or state
   ==== ================================================================= =================================================================
   1    The load-queue proofs copy the issue-slot rules of crw_agu and    Proof bound. The grant bound follows from the crossbar proof by
        assume a grant within seven offers, and the ready bound restarts  the argument of section 14 of the microarchitecture document, not
        when a load is sent back to wait                                  by a proof. Simulation checks the grant bound and the stage
                                                                          timing but not the slot rules, and waits depend on the hart
   2    Mutants M10 and M30 are waived                                    Verification gap. No proof at the level of the neighbouring unit
                                                                          was run. Each is equivalent only together with that unit
   3    The write order check skips reads whose write it cannot name      Verification gap. It leaves a read undecided where values repeat
                                                                          or an AMO result matches the bytes of another write. The count
                                                                          of the release run is given in section 7 of the test plan
   4    The write order check links an AMO's write to the write it read   Verification gap. The model cannot name one write for such an
        only when all four bytes came from that write, does not link a    AMO or SC. It matches the values a cut AMO may have written byte
        successful SC to its LR, and accepts any value for an AMO cut by  by byte, and it accepts any value where the AMO's old word is
        reset whose old word is unknown                                   unknown (power-up contents). The tests of ``make test`` cut no
                                                                          AMO of that kind
   5    Merging is not seen at the ports                                  Verification gap. The merge test makes merges possible and checks
                                                                          what readers see, and only the coverage run counts the merges
   6    The wait record of a held two-word hart write or failed SC is     Verification gap. The design ends the record at the last grant
        proved to end at its last grant, but no top-level test builds a   for every write kind (crw_amo a_wait_ends, crw_bxb a_wr_last0
        chain of such writes                                              and a_wr_last1). In lrsc_write_stream the hart phases passed on
                                                                          the earlier design too, so only the DMA phase shows the chain
   7    The split-store order assertion takes the lower word and byte     Verification gap. A fault in crw_agu that swaps the two parts of
        mask of a store over a 64-bit boundary from the allocation        a split store at allocation would not be seen by a_split_order.
        inputs of the store buffer                                        The scoreboard sees the written values
   8    The simulation form of the store-buffer byte property does not    Verification gap. p_byte_order checks every byte that the store
        check the part of a_byte_order0 and a_byte_order1 that looks      lane writes. The cross-word part is proved by the bytes task
        across the two watched words
   9    Throughput is not measured with misaligned accesses               Verification gap. The throughput target of section 7 of the
                                                                          interface specification names uniformly random banks. The
                                                                          latency and load-to-use tests time misaligned loads
   10   The netlist tests run without cell delays and without the bound   Sign-off gap. Timing is left to the path reports, and the
        checkers                                                          checkers bind to units that the flat netlist does not have
   11   The equivalence proof of the routed netlist pairs no registers,   Sign-off gap. A run with paired registers gives no answer: 66
        and checks the form of clock and reset controls on a best-effort  constant register bits of the RTL, 36 that no output depends on
        basis only                                                        and 2 merged into one have no partner in the netlist. A run
                                                                          against a copy of the reference with its constant and unread
                                                                          bits trimmed gave no answer either, because the trim removed 16
                                                                          bits that the netlist keeps and kept the 36 unread bits
   12   The merged GDS has been through neither a complete DRC nor LVS,   Sign-off gap. Not part of ``make pnr``. The PDK's rule check and
        and it holds no metal fill                                        LVS, run by hand at low priority on a shared machine, were
                                                                          stopped after 1 h 44 min. Nine rule tables found no violation,
                                                                          the density rules found 83 violations because no fill is
                                                                          inserted, and the other tables, the PDK's additional rules and
                                                                          the LVS comparison gave no result. See section 14 of the
                                                                          synthesis and layout results
   ==== ================================================================= =================================================================

2. Items closed for release 1.0
===============================

The items below were open before release 1.0 and are closed by the test,
proof, design change or run named.

.. table:: Closed items

   ================================================================= =================================================================
   Item                                                              Closed by
   ================================================================= =================================================================
   A DMA write stream to a granule with no gap, after one held beat, Design fix. The crossbar reports the grant of the last word of
   kept every new LR from arming a guard, so an LR/SC loop failed    each write, and crw_amo ends the wait record with it. Test
   for as long as the stream lasted                                  lrsc_write_stream, proofs a_wait_ends and a_arm_free
   A write that follows a held write of its agent could be held by   Specification, section 5.4: such a write counts as waiting only
   the next guard, and the specification did not say whether         once a guard holds it, so it is held by one guard at most. Tests
   that is allowed                                                   guard_next_write and guard_write_chain
   The store-buffer byte properties were proved to depth 7 only,     The byte tasks run on a four-entry buffer with squash and failed
   with no squash or failed check                                    checks, and the bytes task is complete by k-induction
   The unit checkers took a request withdrawn by a port reset as     crw_top_chk and the unit checkers assert that a request stays
   legal                                                             until accepted except in a squash cycle or in reset
   A reversed order of the two writes of a store over a 64-bit       Assertion a_split_order in every test
   boundary that lasted under two cycles would not be seen
   The write order check did not require an AMO's write to follow    The model links the two when all four bytes came from one write
   the write it read                                                 (item 4 states the limit)
   The held-write bounds of the guard were never approached          guard_held_worst reaches E + 5 and E + 7
   A commit in the first reset cycle could count as taken in the     The hart agents ignore it, test reset_commit
   testbench
   The reference model accepted any value for a cut AMO              The model lists the values a cut AMO may have written
   Fast-corner hold slack of +0.085 ns, under the 0.2 ns margin of   Hold repaired again on the detailed routes with extracted wires
   the hold repair                                                   (``make pnr``)
   The bound checkers fired at the first edge after a random start   The first reset counts one edge late, and rand_init runs at four
   at some seeds                                                     seeds
   A load accepted in the last pending cycle of a barrier did not    Specification, section 4.2: such a load does not wait. Tests
   wait, against the wording of the specification                    fence_r_atomic and fence_rw_atomic
   ================================================================= =================================================================
