=====================================
Crowthorne-LSU design review
=====================================

1. Findings
===========

The architecture was worked through concrete cases before design work:
operations meeting on one state, full queues, errors and resets in
mid-operation, and the budgets recomputed. A second pass was made over the
fixed plan. Every finding was shown with a failing case and fixed in the
architecture, and the fixes are part of the Crowthorne-LSU microarchitecture
document and the interface specification.

The findings are listed below with their severity, their fix and the test or
run that covers them. Tests are top-level tests of ``make test``, proofs are
tasks of ``make formal``, and model runs are those of ``make model``. Every
test named here is in the top-level test list and passed in the last CI
run, as did the proofs. The timing named here was met in the last runs of
``make synth`` and ``make pnr``, which were made on the present RTL. The
models passed in the last run of ``make model``, which was made on their
present files.

.. list-table:: Design-review findings
   :header-rows: 1
   :widths: 6 40 12 26 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - DR-1
     - A store is committed at the head and a load of its word is granted at
       the bank in C0, ahead of the drain. The drain half is granted in C1
       and its bytes leave the forwarding view in that cycle, so the load's
       lookup in C1 misses them and returns the bank word from before its
       own older store.
     - Data corruption
     - A granted half leaves the forwarding view at the end of its grant
       cycle.
     - Tests ``dr1_drain`` and ``random_shared``; crw_pipeline model,
       ``make model``
   * - DR-2
     - With the AMO read in t, a read-only cycle in t+1 and the write in
       t+2, a load of the same hart to the AMO's word is granted in t+1 and
       reads the old value. An LR of the other hart in t+1 also reads the
       old value, keeps its reservation, and its SC wipes out the AMO.
     - Data corruption
     - The RMW takes exactly two cycles. The ALU works from the macro output,
       the write is at the end of t+1 and the bank grants nothing else in
       t+1.
     - Tests ``amo_lw`` and ``amo_lrsc_counter``; since the SECDED change
       the crw_bank proof of the fill registers (the crw_bxb proof
       ``a_rmw_quiet`` of release 1.0 is gone with the read-modify-write);
       the AMO path is timed by ``make synth``
   * - DR-3
     - A byte store is committed at the head and its even half is granted in
       cycle c. A second byte store to the same word is committed in c and
       merges into the head, whose done bits are still clear. The write
       uses the bytes from before the merge and the merged byte is lost.
     - Data corruption
     - A store merges only into an entry with no half granted in an earlier
       cycle or in the commit cycle.
     - Test ``dr3_merge``; crw_pipeline and crw_protocol models,
       ``make model``
   * - DR-4
     - Hart 1 stores a mailbox flag and then polls an acknowledge byte in the
       same bank every cycle. Its loads go ahead of its own drain at that
       bank, and with round robin against hart 0's polls the drain is never
       granted. Both harts spin forever.
     - Hang
     - A drain half that has given way once to its own hart's load at a bank
       goes first there, so a load loses at most one turn to its own drain.
     - Tests ``dr4_mailbox`` and ``dr4_mailbox_dma`` under the cycle
       watchdog; crw_bxb proof (``a_gave_way``, ``a_st_bound``)
   * - DR-5
     - LRs of hart 0 to x and of hart 1 to x+4 (one granule, two banks) are
       granted in one cycle. Both arm a guard, each holds the other's SC, and
       both wait the full 64 cycles.
     - Missed target
     - At most one guard per granule. Same-cycle LRs to one granule
       alternate the right to arm, and an LR that arms no guard claims the
       next guard on its granule for its hart.
     - Tests ``lr_same_cycle``, ``lrsc_two_harts`` and
       ``lrsc_two_harts_dma``; crw_amo proof (``a_one_guard``,
       ``a_no_arm_claimed``, ``a_arm_claim``); crw_protocol model,
       ``make model``
   * - DR-6
     - Hart 0 polls a lock with ``lr.w`` and ``bnez`` while hart 1's releasing
       store is held by the guard. When the guard expires, hart 0's next LR
       can win the bank and arm again, so the release is held again,
       possibly forever.
     - Hang
     - An LR does not arm a guard while a write held by an earlier guard is
       waiting, and a new LR of the guarding hart ends its guard.
     - Test ``lock_handoff`` under the cycle watchdog; crw_protocol model,
       ``make model``
   * - DR-7
     - A load to a hot bank with the own store buffer full. AMOs of the other
       hart take two bank cycles each, and older own loads woken by late
       store data or a committed atomic take the IS slot ahead of the
       load's replay. The load answers in C9 and later, up to about C28.
     - Missed target
     - A load that lost arbitration keeps the IS slot until granted. An
       atomic held by a guard leaves the rotation. AMO traffic is limited as
       in R2-5. The bound is C7 with plain traffic and C8 with AMOs.
     - Tests ``latency``, ``latency_amo`` and ``r2_amo_window``; crw_bxb
       proof (``a_ld_bound``) and crw_ldq ready proof (``a_ready_bound``)
   * - DR-8
     - A misaligned load takes two IS slots, the second below replays, and its
       halves wait one after the other. It answers in C10 under contention,
       load-to-use to two free banks is 3, and throughput falls below 0.85
       once misaligned accesses pass about 6% of the stream.
     - Missed target
     - Both words go in one IS slot as two bank requests, with two PMP
       lookups in the same BK stage.
     - Tests ``load_to_use`` and ``latency``, which time misaligned loads
   * - DR-9
     - Reset asserts asynchronously while a write's enable and address are
       presented to the SRAM, inside its setup window, and can corrupt a word
       although the TCM contents are kept.
     - Minor
     - First fixed by allowing that word to be undefined, then replaced by
       the synchronous assertion of R2-3, which keeps every word.
     - Tests ``reset``, ``reset_late``, ``r2_reset_write`` and
       ``reset_async_late``; reset path timing of ``make pnr``
   * - DR-10
     - A 32-bit store whose entry has bytes in one half only waits for a
       grant of the empty half. A store-only stream falls to about 0.80
       accesses per cycle.
     - Missed target
     - Halves with no bytes are never presented and are done at allocation.
     - Test ``throughput`` with 30% stores and with stores only
   * - R2-1
     - A FENCE with W in its predecessor set is answered in its WB cycle while
       older stores still wait in the store buffer. A write of the hart
       outside the TCM after the FENCE response (a doorbell) can then be
       seen before those stores reach the TCM.
     - Data corruption
     - A FENCE whose predecessor set contains W is accepted only while the
       store buffer of its hart is empty.
     - Test ``r2_fence_w``; crw_protocol model, ``make model``
   * - R2-2
     - A store whose BK check fails is removed at the end of BK while a
       younger store already holds the next slot. The hole cannot be freed
       in order, and the slot is lost for good.
     - Hang
     - The failed entry is kept and marked dead until the hart's squash. It
       neither forwards, holds any load waiting, nor drains, and the squash
       moves the tail back over it.
     - Tests ``r2_dead_slot`` and ``r2_dead_slot_c2``; crw_pipeline model,
       ``make model``
   * - R2-3
     - Reset asserts asynchronously while the SRAM inputs are changing, and
       words other than the one written can be corrupted.
     - Data corruption
     - The internal reset is asserted and released synchronously through two
       flops, ``rst_ni`` must be held low for 4 cycles, and ``rst_ni``
       reaches nothing but the first of them. The ports are gated with the
       synchronized reset. Every word is kept.
     - Tests ``r2_reset_write`` and ``reset_async_late`` with the settling
       assertion ``a_ram_settled``; raw reset path check and reset path
       timing of ``make synth`` and ``make pnr``
   * - R2-4
     - A hart writes a granule every few cycles while the other hart runs an
       LR/SC loop on it. Each waiting write blocks the LR from arming, so
       the guard never arms and the loop can fail without end.
     - Hang
     - Only a write that was held by an earlier guard blocks arming. Newer
       waiting writes are held by the new guard.
     - Tests ``r2_guard_steady``, ``r2_guard_steady_dma`` and
       ``lrsc_steady``; crw_protocol model, ``make model``
   * - R2-5
     - The crossbar refuses an AMO at a bank where another agent's read has
       lost two grants. Under steady reads of the other agents a new read
       has lost two grants in almost every cycle, so the AMO is refused
       again and again and its hart waits far past the two-grant limit.
     - Missed target
     - The crossbar never refuses an AMO. A hart offers an AMO only 6 or
       more cycles after its previous AMO was granted, so at most one falls
       in the window of another load.
     - Tests ``r2_amo_window`` and ``latency_amo``
   * - M-1
     - Found by the protocol model and by the test ``lrsc_steady``. Hart 1
       stores to the other word of a granule every cycle while hart 0 runs an
       LR/SC loop on it. The store is granted at its own bank in the cycle
       of every LR, is ordered after the LR and clears the new reservation,
       so every SC fails although the guard holds all later stores.
     - Hang
     - A write granted in the same cycle as an LR to its granule is ordered
       before the LR and leaves the reservation valid. Such a write always
       goes to the other word, because the LR holds its own bank.
     - Tests ``lrsc_steady``, ``lrsc_steady_both`` and ``r2_guard_steady``;
       crw_protocol model, ``make model``

2. Review of the SECDED change
==============================

The SECDED change was reviewed in the same way before its design work, from
the requirements, the released design documents and the first form of the
change. That form made partial writes and AMOs two-cycle read-modify-writes
in the bank, wrote a corrected word again in a third cycle, and allowed one
read-modify-write per bank in seven cycles. Every finding was shown with a
failing case and the change was fixed before design work. The fixes are part
of the interface specification (section 10) and of the Crowthorne-LSU
microarchitecture document (sections 4, 5 and 14).

The findings are listed below with their severity, their fix and the test or
run that covers them. The tests are top-level tests of ``make test``, and
their results are recorded in the test plan and the known-issues list, not
here. ``make synth`` and ``make pnr`` were run on the design of release 1.1
and are recorded in the synthesis and layout results.

.. list-table:: Findings on the SECDED change
   :header-rows: 1
   :widths: 6 40 12 26 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - S-1
     - An AMOADD reads word W with one flipped bit. The corrected old value V
       is loaded into the write-back register of the bank, the AMO writes
       V+1, and the write-back later writes V over it. In a second case a
       load finds a CE in flag F in cycle t, a store to F is granted in t+1,
       the register loads the old F at the same edge and writes it back
       later, so the store is lost and the poller spins.
     - Data corruption
     - A write to the word of the write-back register empties it, and a
       write in its loading cycle keeps it from being loaded, because the
       write stores a fresh codeword. Initialization writes empty it too.
       Fill registers take every write to their word.
     - Tests ``ecc_s1_amo_writeback``, ``ecc_s1_store_loading``,
       ``ecc_s1_init_pending`` and ``ecc_writeback_hit``; the bank proof
       (``make formal``); the bank fill model (``make model``)
   * - S-2
     - An AMO is granted at bank 3 in t. In t+1 no agent requests bank 3, so
       the scrubber reads the macro in the cycle in which the AMO must
       write, and one of the two accesses is lost.
     - Data corruption
     - Every grant takes one macro cycle. Partial writes and AMOs take a
       fill grant and a write grant, and scrub reads and write-backs use
       only cycles in which the bank grants nothing and no initialization
       runs.
     - Tests ``ecc_s2_scrub_after_amo``, ``ecc_s2_scrub_after_fill`` and
       ``ecc_scrub_pass``; the bank fill model (``make model``)
   * - S-3
     - The other hart's partial store meets a CE at the hot bank, its
       read-modify-write blocks the bank for two cycles, and the load of the
       worst case answers in C9. A stuck bit in the hot word makes this
       permanent.
     - Missed target
     - Partial writes and AMOs are split into a fill grant and a write grant
       of one macro cycle each, so a correction never adds a bank cycle. An
       own-turn flag keeps a drain half to one turn ahead of its own hart's
       load over both grants. The bound is C7 with AMOs and bit errors.
     - Test ``latency_ecc``; the derivation in section 14 of the
       microarchitecture document
   * - S-4
     - Hart 0 arms a two-bit injection for a self-test. The next write at any
       bank is a DMA beat to a frame word, which becomes uncorrectable, so
       hart 1's control loop takes load faults and hart 0 never sees its own
       error. Hart 1 writing the register in the same cycle overwrites hart
       0's arming without a trace.
     - Data corruption
     - Each hart has its own injection register, which applies to the next
       write grant of that hart only and reports when it was applied. Writes
       of both harts to one ECC register in a cycle are applied in turn.
     - Tests ``ecc_s4_inject_both``, ``ecc_inject`` and
       ``ecc_csr_same_cycle``
   * - S-5
     - With the correction outside the AMO cycle, the encoder after the ALU
       in the second RMW cycle adds 1.2 to 1.8 ns at the slow corner to a
       path with 0.85 to 1.97 ns of slack.
     - Timing
     - The AMO result is computed in the cycle of the write grant from the
       fill register, so the path starts at registers and holds the ALU, the
       encoder and the macro setup but not the macro clock-to-output.
     - Path reports of ``make synth`` and ``make pnr`` for the write-grant
       path, the C1 decode path and the C0 encode path (synthesis and layout
       results, sections 4 and 9). The layout gives +2.64 ns, +1.33 ns and
       +1.48 ns at the slow corner

The review estimated about 0.88 accesses per cycle per hart with every store
partial, for the mix with 30% stores, against the target of 0.85. It found
the encoder in C0 and the decoder in C1 within the clock, by estimate. The
first form would also have let a read-modify-write wait some 17 cycles at a
hot bank, against the rule of two grants, and the split into two grants
removes this as well. A stream of stores only was not part of the review.
The drain writes one store at a time, so such a stream with partial stores
falls far below the target (microarchitecture, section 15).

The fixes of DR-2 and R2-5, and the AMO part of the fix of DR-7, rest on the
two-cycle read-modify-write and the AMO spacing of release 1.0, which this
change removes. Their failing cases are met in the new design by the fill
registers (microarchitecture, section 5.2) and by the bound of S-3, and
their tests stay in the list.

2.1 Found during the design
---------------------------

One further fault of the change was found by computation while the
specification was written, after the review. It is listed below in the same
form.

.. list-table:: Finding during the design of the SECDED change
   :header-rows: 1
   :widths: 6 40 12 26 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - S-6
     - Both harts issue stores only, to uniformly random banks, with byte,
       halfword and word stores in equal shares. A partial word takes a fill
       grant, one empty cycle and a write grant, and the drain writes one
       store at a time, so each hart drains at most one partial store in
       three cycles and accepts about 0.40 accesses per cycle.
     - Missed target
     - Fills of the next two committed stores are made ahead of the
       in-order writes (microarchitecture, section 4). This raises the
       figure to 0.70, still below 0.85. A copy with two fill registers per
       lane and bank and four candidates reached 0.816 / 0.810 and is not
       in the design. The miss is in the known-issues list.
     - Test ``throughput_widths``


3. Review of the pair drain and of Smepmp
=========================================

The plan of the wider drain (pair write, fill-ahead from the BK stage and two
fill registers per hart lane and bank) and of Smepmp with 32 PMP entries was
reviewed as the earlier plans were. The five findings below were shown with
a failing case and fixed in the plan before the design work, and the fixes
are part of the microarchitecture document and the interface specification.
No fault was found in the Smepmp rules or CSR numbers. The findings are
listed below with the test or run that covers them.

.. list-table:: Findings on the pair drain
   :header-rows: 1
   :widths: 6 40 12 26 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - P-1
     - The head H is a ``sw`` to bank 4 that waits. Committed E is
       ``sb 0x8104`` (bank 1). Uncommitted N = ``sb 0x8100`` and
       C = ``sb 0x8120`` fill both bank-0 registers from allocation. N
       commits and merges into E, which now needs a bank-0 fill while N, an
       empty slot, still holds a register and never writes. C loses its
       register with its phase still filled and merges over the word of
       0x8100, or two such words strand both registers and the next partial
       store at bank 0 never fills. A phase array that moves one place per
       departure also breaks on merged slots and pair departures.
     - Data corruption or hang
     - Fill phases and register ownership are kept per store-buffer slot. A
       merging store hands its fill to the store it merges into, a register
       no longer needed is released to the bank, and when an older
       operation needs a register the youngest holder gives it up.
     - Tests ``pair_merge`` (this case) and ``pair_int8`` (byte stores over
       two words of every bank); store-buffer checker of unique ownership
       and of a MERGE over its own row; bank check that a FILL goes only
       into a free register; the bank fill model (``make model``)
   * - P-2
     - The head's last half at bank 2 loses to hart 1's load in t while the
       second entry S at idle bank 5 is offered, and only its macro enable
       is gated. S is marked done and leaves the forwarding view, hart 1's
       fill register takes its data, the write-back register is emptied and
       hart 1's reservation is broken. Seconds of both harts at bank 5 could
       both be written in one macro cycle.
     - Data corruption
     - One effective grant, the bank's offer AND the grant of the head's
       last half, drives every consumer: macro enable, done bits,
       forwarding, fill follow, write-back, write reports, reservations,
       guard and injection. Seconds of both harts at one bank are picked by
       the round-robin order, one per cycle. No scrub read or write-back at
       a bank where a second is offered.
     - Test ``pair_lost_half`` (this case) and ``pair_banks``; crossbar
       checker and proof of one macro access per bank and cycle and of a
       second written only with its head; the cross-bank paths in
       ``make synth`` and ``make pnr``
   * - P-3
     - The C0 encode path kept +1.36 ns in synthesis and +0.61 ns in layout
       in release 1.1. An encoder behind the grant of a pair projects a
       negative layout slack.
     - Timing
     - The codeword of every offered write, merges and AMO results
       included, is formed from registers in parallel with the arbitration,
       and the grant drives only the codeword select and the enables.
     - Path reports of the C0 write path and the cross-bank grant paths in
       ``make synth`` and ``make pnr``
   * - P-4
     - A proof built on fills granted only at idle banks would leave out
       real traces, because a candidate fill is an ordinary grant of its
       hart and can beat the other hart's load.
     - Missed target or unsound proof
     - Candidate fills stay ordinary hart requests in the round robin and
       are modeled in the fairness proofs. The idle-bank property applies
       to second entries only.
     - The crossbar proof tasks of ``make formal``
   * - P-5
     - A U-mode ``sw`` to 0x81FE with PMP allowing 0x81FC and denying
       0x8200 fills 0x81FC ahead before the store is marked dead, so a CE
       there loads a write-back, counts an error and can raise
       ``ecc_irq`` for a faulting store.
     - Minor
     - A store becomes a fill-ahead candidate only once its whole operation
       has passed the BK-stage checks, and never while it is dead.
     - Test ``pair_fault_fill``
