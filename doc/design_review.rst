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
test named here is in the top-level test list and passed in the last CI run,
as did the proofs. The timing named here was met in the last runs of
``make synth`` and ``make pnr``. Both models passed in the last run of
``make model``, which was made on their present files.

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
     - Tests ``amo_lw`` and ``amo_lrsc_counter``; crw_bxb proof
       (``a_rmw_quiet``); the AMO path is timed by ``make synth``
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
       alternate the right to arm.
     - Test ``lr_same_cycle``; crw_amo proof (``a_one_guard``);
       crw_protocol model, ``make model``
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
     - Tests ``reset``, ``reset_late`` and ``r2_reset_write``; reset path
       timing of ``make pnr``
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
       flops, ``rst_ni`` must be held low for 4 cycles, and every ready and
       valid output is forced low by ``rst_ni``. Every word is kept.
     - Test ``r2_reset_write``; reset path timing of ``make pnr``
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
