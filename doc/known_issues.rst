=====================================
Crowthorne-LSU known issues
=====================================

1. Open items
=============

The open items of the design and its verification are listed below, one line
and a reason each. No test of ``dv/tests/tests.list`` fails at present, and
``dv/tests/known_issues.list`` names none.

None of the items is a data corruption or a hang of the design, and none is a
missed target. Each reason begins with the class of its item. A verification
gap is a case that the tests or checkers do not see or do not reach, and a
proof bound is a proof that holds only to a depth or under assumptions. A
sign-off gap is a check of the netlist or the layout that was not made in
full, and a specification gap is a behaviour seen at the ports that the
interface specification does not give.

.. table:: Known issues

   ==== ================================================================= =================================================================
   No.  Item                                                              Reason or state
   ==== ================================================================= =================================================================
   1    The load-queue proofs copy the issue-slot rules of crw_agu and    Proof bound. The grant bound follows from the crossbar proof by
        assume a grant within seven offers, and the ready bound restarts  the argument of section 14 of the microarchitecture document, not
        when a load is sent back to wait                                  by a proof. Simulation checks the grant bound and the stage
                                                                          timing but not the slot rules, and waits depend on the hart
   2    Mutant M30 is waived                                              Verification gap. No proof at the level of the neighbouring unit
                                                                          was run. It is equivalent only together with crw_agu, which
                                                                          splits every load whose bytes leave the lower word, so a one-word
                                                                          load never selects the lanes the fault changes. The mutant runner
                                                                          reports a waived row without running it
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
        checkers, and no netlist test makes a DMA, AMO or partial-store   checkers bind to units that the flat netlist does not have. The
        injection or scrubs under traffic                                 five netlist tests of make synth start with an initialization in
                                                                          place of the codeword preload, and ecc_gate injects by stores of
                                                                          both harts and scrubs an idle TCM
   11   The equivalence proof of the routed netlist pairs no registers,   Sign-off gap. Recorded for the release 1.1 layout. A run with
        and checks the form of clock and reset controls on a best-effort  paired registers gave no answer, because constant and unread
        basis only                                                        register bits of the RTL have no partner in the netlist
   12   The merged GDS has been through neither a complete DRC nor LVS,   Sign-off gap. Recorded for the release 1.1 layout, and not part
        and it holds no metal fill                                        of make pnr. See section 14 of the synthesis and layout results
   14   The bank fill model (make model, crw_fill) is cut down: each      Proof bound. The full product did not finish within five minutes.
        start state takes one of three setups (ERRORS, CONTENTION,        Section 16.3 of the microarchitecture document states what each
        SPECULATION), hart 1 and the DMA port have one access and one     setup leaves out. The model never reaches a holder that gives its
        register each, and values are abstracted to freshness per word    register up to an older entry, because removing the give-up
                                                                          leaves the state count unchanged
   16   The crossbar proof assumes the load-lane, full-buffer and DMA-    Proof bound. The store-lane rules it assumes, the pair and the
        lane rules of the units that drive it, and the crossbar's view of fill ownership among them, are proved against crw_stb by the lane
        which fill registers are held is not proved to agree with the     task of make formal. The other rules are read from crw_agu,
        store buffer's                                                    crw_ldq and crw_axs and checked in simulation by the bound
                                                                          checkers, not proved. The wait and fairness bounds restart their
                                                                          count in a cycle in which a half offers nothing, so the one cycle
                                                                          of a head FILL wait (st_fwait) and guard holds lie outside them
   17   The reference model checks the error record, the counters and     Verification gap. A write-back is not seen at the ports, so after
        ecc_irq exactly only where the write-backs cannot change them,    every corrected read the model allows one. Each test prints its
        and gives up exact checks above 2,000 errors or 256 open events   count of exact and loose checks. latency_ecc spreads its stuck
        on one word                                                       bits over 16 hot words, and the hot word of the worst case allows
                                                                          but does not require a fault. The model also folds the error
                                                                          events of a word older than 2,000 cycles, on the assumption that
                                                                          no query looks further back
   18   An initialization neither clears reservations nor is held by a    Specification limit. Section 10.8 of the interface specification.
        guard, so an LR/SC sequence across an initialization can succeed  Software initializes the TCM before it uses it. Test
                                                                          lrsc_across_init checks the outcome the specification gives
   19   A fill made ahead for a later store is not held by a guard, so it Found by reasoning. The turn stays within the two-grant bound,
        can take a bank turn from an access of the guarding hart at the   and the fill writes nothing
        granule's banks
   20   Five of the SECDED cover points are hit by one test at one seed:  Verification gap. ecc_ops_ce and ecc_ops_ue reach them about four
        c_lr_ce, c_sc_over_ue, c_dma_whole_over_ue, c_fwd_load_ue and     times each, so a change to those tests could lose them. make
        c_misaligned_ce                                                   coverage fails if one is lost
   21   The test fill_ahead_write_cycle checks exact write cycles at free Verification gap. A delay of the write by DMA traffic is not
        banks and a delay of one cycle by the other hart only             reached. The grant bound is checked by the crossbar proof and
                                                                          checker
   22   While a store merge cannot yet be decided, the stored-word check, Verification gap. Only the ECC register reads and the load faults
        the DMA read check and the error count of a load take the union   drop the outcome that the design rules out. Beyond the limit the
        of both outcomes, and the reference model tries at most 6 open    oldest merge is taken as not made
        merges per check
   23   The write-back of a CE found by a fill can be placed by the       Verification gap. Such a read is allowed a clean word where an
        reference model after the write of that fill, for a read whose    injected or poisoned word is due. No directed test reads between
        window overlaps the write                                         such a fill and its write
   24   The equivalence check of make pnr writes its reference from the   Sign-off gap. An edit of the RTL between synthesis and the check
        RTL at the time of the check                                      makes the check fail, never pass. The release runs are made on a
                                                                          clean clone
   25   The synthesis result depends on the build mode of the tool. With  Sign-off gap. The synthesis script now leaves the period free and
        the speed goal, synthesis stopped at the clock once the design    trades it against area at 3, the trade of the speed goal, and
        grew past the size at which it builds repeated modules without    make synth meets the clock (synthesis and layout results). The
        further builds, and missed the clock by up to 3.9 ns on this      size at which the tool changes mode is not documented
        design
   26   The throughput of a stream of stores only, every store partial,   Found by measurement. The target of 0.85 is met at every seed
        has the least margin of the throughput mixes: 0.891 / 0.900 at    run. A form of the design in which a candidate filled only from
        the seed of make test and 0.873 to 0.905 over seeds 1 to 6        the cycle after it took its register missed it at four of the six
                                                                          seeds (0.834 to 0.864), so the fill timing of section 5.6 of the
                                                                          interface specification is what holds the margin
   27   The drain planner of pair_timing and fill_ahead_write_cycle has   Verification gap, unreachable at the ports by reasoning, not by a
        no round that reaches a register given up to an older word or the proof. A younger store fills only while every older word of its
        first-cycle FILL wait of the oldest store                         bank that needs a fill holds a register, and the crossbar grants
                                                                          the older candidate first. Both tests print the counts (0).
                                                                          pair_timing reaches an older word waiting for a register (8
                                                                          cycles at each of seeds 820 and 821) and a word written by two
                                                                          stores (24 waiting cycles and 8 merges at each seed)
   28   The store-buffer unit testbench does not reach a filled holder    Verification gap, unreachable by reasoning. The merge at commit
        that gives its register up to an older half, nor a candidate that that makes an older half partial at a filled holder's bank runs
        takes a register holding another half's fill (0 at seeds 1 to 4)  40 times per seed, and its target takes the place of the merging
                                                                          half, so the holder keeps its register. Releases of squashed
                                                                          holders are reached, and the crossbar checker checks every
                                                                          release at the top level. Where no holder keeps its register, the
                                                                          specification leaves open which register a new holder takes, and
                                                                          the unit model takes the register the design names
   29   The PMP unit testbench and the top-level tests share one PMP      Verification gap. Only the MML truth table of the model is
        model                                                             compared with a second version written from the rule text of the
                                                                          Smepmp specification. The proofs of make formal compare the
                                                                          decision of each word with a reference function of the harness
   30   About 23,600 hold buffers are added by the layout, most on short  Found by measurement. The 0.3 ns clock uncertainty of the
        register-to-register paths, and some of them on the data inputs   constraints also applies to hold, and the flow repairs hold to a
        of setup-critical registers and SRAM pins (make pnr)              margin of 0.2 ns, so the feedback of every register with an
                                                                          enable gets a delay cell at its data input. On the bank fill
                                                                          registers and SRAM data inputs such cells add 0.4 to 0.7 ns to
                                                                          the setup paths through the same input. Both settings are
                                                                          unchanged. The clock tree of the present layout has 1.69 to 1.74
                                                                          ns of insertion delay against the 1.3 ns of the port constraints
   32   crw_bxb.v holds some 780 lines of logic and crw_stb_lane.v some   Style. The store buffer is now split into crw_stb, crw_stb_fill
        640, past the size at which the house style splits a unit into    and crw_stb_lane. A split of the crossbar into its offer and
        sub-modules                                                       arbitration part and its lane grant and request part is the
                                                                          natural cut; it was not made in this change
   35   The setup check of make pnr times a reset that asserts through    Found by measurement. A cleared register ignores its data input,
        the flop clears into the data inputs of every register, also of   and no register without a reset is read after reset before it is
        registers whose input has no effect then                          written, so these paths have no function. In the layout before
                                                                          the store-buffer and crossbar rework they set the worst slack
                                                                          (-0.49 ns at the slow corner). The reset paths to the SRAM pins,
                                                                          which keep the TCM contents, are timed on their own. The check is
                                                                          unchanged, and the present layout meets it
   36   No test reaches a fill register released with a granted fill and  Verification gap, unreachable by reasoning, not by a proof. Under
        filled again in the next cycle, so that cover point was taken out the fill rules of section 5.6 of the interface specification a
        of crw_bxb_chk                                                    younger store fills only while every older word of its bank that
                                                                          needs a fill holds a register, and a merge hands its place to the
                                                                          store it merges into. A squash releases a filled register but
                                                                          leaves no older operation to fill it. The test frel_refill builds
                                                                          the nearest case, an AMO committed late with two stores behind
                                                                          it. A release at all is reached (c_frel)
   37   The testbench takes r as the cycle at whose end rst_ni is sampled Verification gap. Every simulation of the project runs without
        low. A fall inside the setup window of an edge may be taken one   delays, the netlist runs included, so a fall before an edge is
        edge later, and the testbench does not allow for that r           always taken at that edge and the case does not arise. It would
                                                                          matter in a timing simulation, which is not run
   38   After a reset the reference model accepts the old value or the    Verification gap. The model does not follow the requests at each
        written one for a committed write whose grant it cannot bound by  bank. The exact outcome is checked only where the bank is kept
        r + 1, also when the bank was idle and the write was certainly    idle, by reset_commit, reset_exact and reset_async_late
        granted
   39   The LR claim of a hart is not ended when the LR that took it      Found by reasoning. The claim ends with the hart's next LR or
        answers with a fault for an uncorrectable word                    write, or after 128 cycles, so the other hart's LRs on that
                                                                          granule arm no guard for at most that long. Section 5.4 of the
                                                                          interface specification states the rule as built
   40   The output and SRAM timing assertions excuse every move that      Verification gap. The assertions cannot tell two causes in one
        shares its instant with an input that may cause it, whatever its  instant apart, and every simulation runs without delays. The
        cause. A move of X_req_ready passes in an instant in which the    testbench drives the inputs of both harts and the AXI port 1 ns
        class or address of its hart's request changes, also when rst_ni, after the edge, so an input change of one port shares its instant
        another input of the request or the other hart caused it, and a   with those of the others, and reset_with_inputs drops rst_ni in
        move of an SRAM input passes in an instant in which any port      that instant. The other resets of make test fall off it, where a
        input changes. Every move in the instant of a rising clock edge   raw rst_ni reaching an output or a macro pin is caught. The raw
        passes                                                            reset check of make synth and make pnr finds every timing path
                                                                          from rst_ni to a macro pin, and it finds none. The testbench
                                                                          never moves rst_ni at a rising edge
   42   No test checks the replay cycle of a load that waits for several  Verification gap. The scoreboard checks the response cycle of
        reasons at one grant                                              stores, fences and faults answered in C2 and judges loads by
                                                                          value and order only. The directed tests slot_busy,
                                                                          fence_r_atomic and ecc_aq_fault_barrier check the replay of one
                                                                          reason each
   43   The interface specification gives a same-cycle dependence of an   Specification gap. a_output_registered takes every other output
        output on an input only for X_req_ready, and does not say that    as registered, as the cycle rules of sections 4.5, 6, 8 and 10.10
        every other output is registered                                  imply, and for the AXI port as the AXI protocol requires. Section
                                                                          4.2 names the class and address of the request, and the checker
                                                                          counts aq, pred and succ as part of the class, as the acceptance
                                                                          table of 4.2 uses them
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
   A commit in the first reset cycle could count as taken in the     Specification, section 9: the ports work as usual in r and r + 1,
   testbench                                                         so the commit is taken. The hart agents take it, test
                                                                     reset_commit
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
                                                                     review S-6). The miss that remained is closed in section 5
   ================================================================= =================================================================

4. Items closed for release 1.1
===============================

The items below were open after the SECDED change or were found while release
1.1 was prepared, and are closed by the test, proof, design change or run
named.

.. table:: Items closed for release 1.1

   ================================================================= =================================================================
   Item                                                              Closed by
   ================================================================= =================================================================
   make synth, make pnr and the netlist tests had not been run on    Runs of release 1.1: make synth and make pnr with 24 SRAM macros,
   the SECDED design                                                 the netlist tests with a model of the check-bit macro and the new
                                                                     test ecc_gate (synthesis and layout results)
   make model had not been run for the SECDED change, and the        make model of release 1.1 with the third model crw_fill, which
   protocol models left out fill and write grants, fill-ahead and    holds the fill and write grants, fill registers, write-back,
   bit errors                                                        scrub reads, initialization, fill-ahead and bit errors at one
                                                                     bank (item 14 gives its limits)
   No top-level test reached a store made whole by a merge after its Test ecc_merge_whole_over_ue, with the reference model taking a
   fill over an uncorrectable word                                   merged write as one write
   No top-level test reached the barrier end and slot of an aq LR or Tests ecc_aq_fault_barrier and fill_ahead_write_cycle
   AMO that answers with a UE fault, or the exact write cycle of a
   store whose fill was made ahead
   The crossbar proof assumed store-buffer rules not proved against  The lane task of the store-buffer proofs (make formal), complete
   crw_stb: a candidate mask grows only while no younger candidate   by k-induction, and the same properties in simulation
   is shown, a filled AMO stays with its address and half, and an
   entry leaves the head only with a grant
   A scrub read fell due early after SCRUB was cleared and set       Design fix. The count clears while SCRUB is clear (interface
   again, because the interval count was held while SCRUB was clear  specification, section 10.6), and the crw_ecc unit testbench
                                                                     checks it
   The specification did not give the scrub timing around an         Specification, sections 10.4 and 10.6, which now state them
   initialization and an INTERVAL write, or the effect of a write-
   back between the fill and write grants of a partial write, as
   built
   The specification gave the fill register of a lane to the         Specification, section 5.6 (needs or holds a fill), found by a
   earliest entry that needs a fill, which a head made whole by a    planted fault in the bank fill model
   merge after its fill no longer does
   ================================================================= =================================================================

5. Items closed for releases 1.2 and 1.3
========================================

The items below were open after release 1.1 or arose during the pair drain
and the Smepmp change, and are closed by the test, proof, design change or
run named.

.. table:: Items closed for releases 1.2 and 1.3

   ================================================================= =================================================================
   Item                                                              Closed by
   ================================================================= =================================================================
   Throughput of a store-only stream with partial stores missed the  Design change. Pair write, four fill-ahead candidates from the BK
   target of 0.85 accesses per cycle per hart (0.697 / 0.715 with    check and two fill registers per hart lane and bank
   random widths, 0.620 / 0.635 with every store partial)            (microarchitecture, sections 4 and 15). Tests throughput and
                                                                     throughput_widths meet the target in every mix (make test)
   With 32 PMP entries and with the pair drain, make synth missed    Design changes (PMP bounds from four shared units and signed
   the clock (up to -3.9 ns)                                         compares, write offers and lane requests from registers, bank
                                                                     fill registers updated ahead of the grant) and the synthesis
                                                                     script's trade-off in place of the speed goal. make synth meets
                                                                     the clock
   A bank check allowed a FILL to reload a fill register still held, Interface change. The crossbar releases a register given up with
   because the store lane takes registers back from younger or       a FILL granted (bank_frel), and the bank checker, unit testbench
   squashed entries                                                  and proof again require a FILL into a free register with no load
                                                                     pending
   The CSRs of PMP entries 32 to 63 answered with an error, although Specification, section 6: they read as zero and ignore writes.
   the privileged specification numbers 64 entries                   Test pmp_upper_entries and the unit build crw_mpu_upper_tb
   The layout missed setup at the slow corner: -0.49 ns on bank      Design change, second attempt on the pair drain. The store-buffer
   fill-register inputs and -0.23 ns on the reset path to the SRAM   fill window and lane next state were rebuilt with shallow
   pins (make pnr)                                                   requests and late grants (crw_stb_fill, crw_stb_lane), and every
                                                                     write offer carries its row, operation and freed register, so the
                                                                     bank forms its compares before the grant. make pnr meets setup
                                                                     and hold at both corners, with +0.66 ns of setup slack at the
                                                                     slow corner and +0.83 ns on the reset path to the SRAM pins
   Fill-ahead candidates behind an LR, SC or AMO at the head were    Test frel_refill: an AMO at the head committed late, two byte
   reached by no directed top-level test                             stores behind it at its bank, fills checked cycle by cycle
                                                                     against section 5.6 of the interface specification over all eight
                                                                     banks
   Mutant M43 was waived, because no test granted the guarding       Test guard_held_lr, which reaches that window in 26 of 48 rounds
   hart's LR after its guard ended and before the last word of the   and kills M43
   write the guard held
   No test granted an LR of one hart and the second write of a pair  Test pair_with_lr (12 of 24 rounds) and the restored cover point
   of the other hart to the same granule in one cycle                c_pair_with_lr of crw_amo_chk
   Section 5.6 of the interface specification did not say whether a  Specification: a candidate waits while an older operation of its
   candidate waits behind an older store of its word whose fill was  word needs or holds a fill, an older AMO or partial word holds
   granted, nor from which cycle an uncommitted AMO at the head      candidates back whether committed or not, and an AMO at the head
   holds back candidates and holds a register                        holds a register from the cycle after its commit. The design
                                                                     behaved so; the test plans of pair_timing, crw_stb_tb and
                                                                     frel_refill follow the text
   ================================================================= =================================================================
