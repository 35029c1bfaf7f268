=====================================
Crowthorne-LSU known issues
=====================================

1. Open items
=============

The open items of the design and its verification are listed below, one line
and a reason each. Two tests of ``dv/tests/tests.list`` fail at present,
throughput and throughput_widths, both for item 13. They are named in
``dv/tests/known_issues.list``, so that ``make test`` reports them without
failing. The netlist tests of ``make synth`` (``dv/gate/crw_gate_tests.list``)
were not run on the SECDED design (item 14).

None of the items is a data corruption or a hang of the design. Item 13 is a
missed target. Each reason begins with the class of its item. A verification
gap is a case that the tests or checkers do not see or do not reach, and a
proof bound is a proof that holds only to a depth or under assumptions. A
sign-off gap is a check of the netlist or the layout that was not made in
full.

.. table:: Known issues

   ==== ================================================================= =================================================================
   No.  Item                                                              Reason or state
   ==== ================================================================= =================================================================
   1    The load-queue proofs copy the issue-slot rules of crw_agu and    Proof bound. The grant bound follows from the crossbar proof by
        assume a grant within seven offers, and the ready bound restarts  the argument of section 14 of the microarchitecture document, not
        when a load is sent back to wait                                  by a proof. Simulation checks the grant bound and the stage
                                                                          timing but not the slot rules, and waits depend on the hart
   2    Mutants M30 and M37 are waived                                    Verification gap. No proof at the level of the neighbouring unit
                                                                          was run. Each is equivalent only together with that unit (M37:
                                                                          the bank reads the byte mask of a grant only for a MERGE)
   3    The write order check skips reads whose write it cannot name      Verification gap. It leaves a read undecided where values repeat
                                                                          or an AMO result matches the bytes of another write. The count of
                                                                          the release run is given in section 7 of the test plan
   4    The write order check links an AMO's write to the write it read   Verification gap. The model cannot name one write for such an AMO
        only when all four bytes came from that write, does not link a    or SC. It matches the values a cut AMO may have written byte by
        successful SC to its LR, and accepts any value for an AMO cut by  byte, and it accepts any value where the AMO's old word is
        reset whose old word is unknown                                   unknown (power-up contents). The tests of make test cut no AMO of
                                                                          that kind
   5    Merging is not seen at the ports                                  Verification gap. The merge test makes merges possible and checks
                                                                          what readers see, and only the coverage run counts the merges
   6    The wait record of a held two-word hart write or failed SC is     Verification gap. The design ends the record at the last grant
        proved to end at its last grant, but no top-level test builds a   for every write kind (crw_amo a_wait_ends, crw_bxb a_wr_last0 and
        chain of such writes                                              a_wr_last1). In lrsc_write_stream the hart phases passed on the
                                                                          earlier design too, so only the DMA phase shows the chain
   7    The split-store order assertion takes the lower word and byte     Verification gap. A fault in crw_agu that swaps the two parts of
        mask of a store over a 64-bit boundary from the allocation inputs a split store at allocation would not be seen by a_split_order.
        of the store buffer                                               The scoreboard sees the written values
   8    The simulation form of the store-buffer byte property does not    Verification gap. p_byte_order checks every byte that the store
        check the part of a_byte_order0 and a_byte_order1 that looks      lane writes. The cross-word part is proved by the bytes task
        across the two watched words
   9    Throughput is not measured with misaligned accesses               Verification gap. The throughput target of section 7 of the
                                                                          interface specification names uniformly random banks. The latency
                                                                          and load-to-use tests time misaligned loads
   10   The netlist tests run without cell delays and without the bound   Sign-off gap. Timing is left to the path reports, and the
        checkers                                                          checkers bind to units that the flat netlist does not have
   11   The equivalence proof of the routed netlist pairs no registers,   Sign-off gap. Recorded for the release 1.0 layout. A run with
        and checks the form of clock and reset controls on a best-effort  paired registers gave no answer, because constant and unread
        basis only                                                        register bits of the RTL have no partner in the netlist
   12   The merged GDS has been through neither a complete DRC nor LVS,   Sign-off gap. Recorded for the release 1.0 layout, and not part
        and it holds no metal fill                                        of make pnr. See section 14 of the synthesis and layout results
   13   Throughput of a store-only stream with partial stores misses the  Missed target. A partial word takes a fill grant two cycles
        target of 0.85 accesses per cycle per hart: 0.705 and 0.704 with  before its write grant, and a hart writes one store per cycle in
        random store widths, 0.620 and 0.635 with every store partial     program order. Two attempts were made: fills of the next two
        (make test, throughput_widths; throughput measures the same mix)  committed stores made ahead (in the design, from 0.40 to 0.70),
                                                                          and on a copy not in the design two fill registers per lane and
                                                                          bank with four stores ahead, which gave 0.816 and 0.810 (0.770
                                                                          and 0.782 with every store partial). Loads (0.891) and 30% stores
                                                                          (0.913) meet the target. Both tests are in
                                                                          dv/tests/known_issues.list
   14   make synth, make pnr and the netlist tests have not been run on   Sign-off gap. The synthesis script, the layout settings and the
        the SECDED design, so the write-grant path, the C1 decode path    netlist macro models do not yet know the 4096x8 check-bit macro,
        and the C0 encode path have no report (design review S-5)         and the netlist testbench has no backdoor to preload codewords.
                                                                          The layout figures of the README are those of release 1.0
   15   make model was not run for the SECDED change, and the protocol    Verification gap. The ordering and LR/SC protocol the models
        models leave out fill and write grants, fill-ahead and bit errors check is unchanged at the ports, and the top-level tests and
                                                                          proofs cover the new grants
   16   No top-level test reaches a store made whole by a merge after its Verification gap. The bank testbench and the bank proof check the
        fill over an uncorrectable word, the barrier end and slot of an   first, crw_ord's checker the barrier rule, and the throughput
        aq LR or AMO that answers with a UE fault, or the exact write     tests only the rate of the third
        cycle of a store whose fill was made ahead
   17   Fill-ahead candidates behind an LR, SC or AMO at the head are     Verification gap. At the top level a store is committed only
        reached only by the store-buffer unit testbench                   after every older operation answered, so no committed store waits
                                                                          behind an atomic head
   18   The crossbar proof assumes store-buffer behaviour that is not     Proof bound. Read from crw_stb and checked in simulation by
        proved against crw_stb: a candidate mask grows only while no      crw_stb_chk and crw_bxb_chk, not proved
        younger candidate is shown, a filled AMO stays with its address
        and half, and an entry leaves the head only with a grant
   19   The reference model checks the error record, the counters and     Verification gap. A write-back is not seen at the ports, so after
        ecc_irq exactly only where the write-backs cannot change them,    every corrected read the model allows one. Each test prints its
        and gives up exact checks above 2,000 errors or 64 open events on count of exact and loose checks. latency_ecc spreads its stuck
        one word                                                          bits over 16 hot words, and the hot word of the worst case allows
                                                                          but does not require a fault
   20   An initialization neither clears reservations nor is held by a    Specification limit. Section 10.8 of the interface specification.
        guard, so an LR/SC sequence across an initialization can succeed  Software initializes the TCM before it uses it
   21   A fill made ahead for a later store is not held by a guard, so it Found by reasoning. The turn stays within the two-grant bound,
        can take a bank turn from an access of the guarding hart at the   and the fill writes nothing
        granule's banks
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

3. Items closed by the SECDED change
====================================

The items below were open or arose during the SECDED change and are closed by
the test, proof or design change named.

.. table:: Items closed by the SECDED change

   ================================================================= =================================================================
   Item                                                              Closed by
   ================================================================= =================================================================
   Mutant M10 was waived                                             Its line left the design with the two-cycle read-modify-write of
                                                                     the bank, so the row left the table
   The hart-side wait bounds fired during an initialization, in      The bound checkers and properties of crw_agu, crw_ldq and crw_ord
   which the crossbar grants nothing                                 do not count the cycles of an initialization
   A filled half made whole by a later merge was written as a WRITE  A filled half is always written as a MERGE, and a MERGE is
   over an uncorrectable fill and kept its fill register             poisoned only when its mask is partial (crw_bank proof,
                                                                     crw_bank_chk)
   A stream of partial stores drained one store in three cycles      Fills of the next two committed stores are made ahead (design
                                                                     review S-6). Item 13 gives the figure that remains
   ================================================================= =================================================================
