=====================================
Crowthorne-LSU test plan
=====================================

1. Verification environment
===========================

Crowthorne-LSU is verified at its ports by a class-based top-level testbench.
Two hart models drive the hart ports with random gaps, late store data,
delayed commits, squashes and faults, an AXI master drives the DMA port, and
a transaction-level reference model written from the interface specification
checks every load, LR, SC, AMO and DMA read against RVWMO. A scoreboard checks
the response rules of the hart ports, a cycle watchdog ends a test that hangs,
and every test ends by reading back each word it wrote. Bound checkers add
concurrent assertions and cover points inside the units. Five unit
testbenches, proofs on seven units and three Murphi models complete the set.

Every test fills every row of every bank with codewords of random data
through the backdoor of the RAM model before reset ends, unless it asks for
the random power-up contents (``ecc_init_random`` and the tests that
initialize the TCM first). The reference model keeps the error state of
every word (clean, CE, or UE with the syndromes it may read with over time)
and from it expects the faults, SLVERR responses, poisoned words, error
record, counters and interrupt. Bit errors are planted through the
backdoor, which can flip one bit of a row. A partial word of a buffered
store may be filled from the cycle after its acceptance, before its commit,
so the model allows the error such a fill finds without requiring it, also
for a store that is squashed or merged later.

The kinds of check and the make target that runs each are listed below.

.. table:: Kinds of check

   ================== ========================================================== ==============
   Kind               Content                                                    Run by
   ================== ========================================================== ==============
   Top-level          Directed, random and measuring tests of ``crw_top``        ``make test``
   Unit               Testbenches of ``crw_stb``, ``crw_mpu``, ``crw_axs``,      ``make test``
                      ``crw_ecc`` and ``crw_bank``
   Checker            Assertions and cover points bound into the units           ``make test``
   Netlist            Top-level tests of ``dv/gate/crw_gate_tests.list`` on the  ``make synth``
                      synthesized netlist, without the bound checkers
   Formal             Proofs on ``crw_amo``, ``crw_axs``, ``crw_bank``,          ``make formal``
                      ``crw_bxb``, ``crw_ecc_enc`` with ``crw_ecc_dec``,
                      ``crw_ldq`` and ``crw_stb``
   Model              Murphi models of the protocol, of one hart's pipeline and  ``make model``
                      of the fill and write grants at one bank
   ================== ========================================================== ==============

A test is named by ``+TEST`` and listed with its seed in
``dv/tests/tests.list``. A test that fails for a known reason is also listed
in ``dv/tests/known_issues.list`` and is reported without failing the run.
Every failure prints one line with the seed, cycle, hart, tag, op, address,
expected and seen values, and the test ends with ``crw_tb: PASS`` or
``crw_tb: FAIL``.

1.1 Write order per word
------------------------

Besides the value of each byte, the reference model checks that every agent
sees the writes to one aligned 32-bit word in one order (interface
specification, section 5.2). It names the write behind each byte of every
load, LR, AMO and DMA read and keeps a graph per word whose edges are the
orders listed below. An edge that closes a cycle fails the test. The failure
is reported as ``write order goes backwards`` when the orders seen by one
agent close the cycle and as ``write orders of agents cannot be joined`` when
two or more agents are involved.

.. table:: Orders in the write graph

   =============================== ===============================================================
   Source                          Order taken
   =============================== ===============================================================
   Writes of one agent to the word Program order for a hart, beat order for the DMA port
   One hart on one byte            Program order of its retired loads and LRs, its AMOs, its
                                   successful SCs and its committed stores
   The DMA port on one byte        Between two reads or writes only where one ended before the
                                   other began
   Bytes of one word in one read   The write seen in one byte is at or before the write seen in
                                   each other byte it covers
   An AMO and the write it read    The AMO's write directly follows the write it read in all four
                                   bytes, with no other write between (sections 5.3 and 5.6)
   =============================== ===============================================================

A hart that reads its own store sees that write at the place of the read in
program order, also before the store is performed. Bytes that may come from
the reader's own stores are therefore left out of the last row. A load joins
the graph when it retires, so a squashed load adds nothing. A store that a
reset may have dropped is taken out of every agent's view, and it is named
again only when a read returns its value with no other write matching. A
store committed in r + 1 is dropped for certain, because its write is
granted in r + 2 at the earliest. An AMO cut by reset may have written only
the values it computes from the old words it may have read, and the model
lists them.

The agents, the reference model and the scoreboard treat cycles r and r + 1
as ordinary cycles. A request, store data, commit, squash, CSR request or
AXI transfer shown taken there is taken, and a response shown there is
checked. What has not answered at the end of r + 1 is dropped, and every
word keeps its contents unless a write granted by r + 1 may have reached it.
The testbench checks that every ready and valid output is low from r + 2 to
the end of the second cycle after reset. When rst_ni falls late in a cycle,
after every input has settled, a ready or valid output that moves before the
next edge fails the test. A CSR request taken in r + 1 gets no response and
is presented again after reset.

The hart agents and the AXI master drive their inputs 1 ns after the rising
edge, and store data of a request presented in the same cycle follows 1 ns
later. Most tests let rst_ni fall off these instants, and
``reset_with_request`` and ``reset_with_inputs`` let it fall in the instant
of the request drives. The bound assertions A-15 and A-16 (section 3.13)
judge each instant by the inputs that changed in it, so they hold in either
case.

The random tests (``random_private``, ``random_shared``, ``rand_init``,
``reset`` and ``reset_late``) give every store, SC, AMOSWAP and DMA write
bytes that none of the last 256 writes to the same byte address carries,
also when a squashed store is issued again. The value an AMO writes is
computed from the value it read. Where an AMO wrote back the value it read,
a read of that value is narrowed to the AMO and the write it read, and the
graph still orders it. A byte that matches several writes in any other way
adds no edge, and its read counts as not decided. Tests that write repeated
values are checked in the same way but leave more reads undecided. Every
test prints a ``model order`` line with the reads identified, narrowed and
not decided, the order checks made and the order errors, and ``make test``
repeats the line for each test.

2. Test lists
=============

2.1 Top-level tests
-------------------

The top-level tests are listed below with the seed they run at.

.. table:: Top-level tests

   ======================= ===== ===============================================================
   Test                    Seed  What it checks
   ======================= ===== ===============================================================
   model_litmus            10    Reference model accepts allowed and refuses forbidden litmus
                                 outcomes, also an AMO separated from the write it read and a
                                 third value of an AMO cut by reset
   widths_banks            11    Every load and store width at every offset of every bank
   misaligned              12    Misaligned loads and stores across banks, 64-bit words and the
                                 top of the window
   load_to_use             13    Load-to-use of aligned, misaligned and forwarded loads
   fwd_two_stores          14    Loads over two buffered stores of different widths, late data
   dr1_drain               15    Load against the drain of an older same-word store (DR-1),
                                 fails unless a load reads its bank in the cycle before the
                                 drain
   dr3_merge               16    Commit in the head's grant cycle, byte store streams (DR-3),
                                 fails unless a commit meets the head's grant
   dr4_mailbox             17    Mailbox polling in one bank on both harts (DR-4)
   dr4_mailbox_dma         18    The same with DMA writes to the bank
   squash                  19    Squash in C1 to C4, in a commit cycle, and at random
   pmp                     20    PMP CSRs, locks, split access denied in one word, both modes,
                                 errors for numbers outside the CSR map
   fault_busy_bank         42    Denied loads at a busy bank answer when data would have come
   fence                   21    Every fence set behind slow stores, message passing, store
                                 buffering
   amo_lw                  22    Every AMO function followed by same-word loads (DR-2)
   amo_lrsc_counter        23    AMO and LR/SC increments of one counter (DR-2)
   amo_contention          24    AMOs at one bank alone, with DMA, the other hart and both
   lrsc_dma                25    DMA write between LR and SC, inside and after the guard
   lr_same_cycle           26    Same-cycle LRs of both harts to one granule (DR-5), fails
                                 unless both LRs perform in one cycle, and the hart with the
                                 turn arms, seen by its SC answering first
   lock_handoff            27    Lock hand-off polled with LR.aq (DR-6)
   lrsc_steady             28    LR/SC increments while hart 1 writes the granule
   lrsc_steady_dma         29    The same with DMA writes
   lrsc_steady_both        30    The same with both
   full_stb                31    Full store buffer with FENCE and AMO.rl at a hammered bank
   reset                   32    Reset in mid-traffic, access in the first cycle after it
   reset_late              33    Reset in mid-traffic, access three cycles after it
   rand_init               34    Start from random register state
   rand_init               403   The same at another seed
   rand_init               405   The same at another seed
   rand_init               406   The same at another seed
   random_private          35    Random traffic on private regions with DMA bursts
   random_private          36    The same at another seed
   random_shared           37    Random traffic on one shared region with DMA bursts
   random_shared           38    The same at another seed
   latency                 39    Worst-case load latency over 100,000 loads
   latency_amo             40    The same with AMOs of the other hart (DR-7)
   throughput              41    Accesses per cycle: loads, 30% stores, stores only (DR-10),
                                 stores of random width. Prints the figures and a miss, and
                                 fails on no figure
   r2_fence_w              51    FENCE W,W, W,O and TSO wait for the store buffer, later reads
                                 see the stores, also against an LR guard
   r2_dead_slot            52    Store, SC and AMO failing their BK check leave dead slots that
                                 the squash frees, nothing hangs or reaches the TCM
   r2_dead_slot_c2         61    The same with the faulting atomic committed in C2
   r2_reset_write          53    Reset inside a drain and DMA write stream keeps every word
   r2_guard_steady         54    Constrained LR/SC loop within 4 attempts while hart 1 writes
                                 the granule every cycle, exact count
   r2_guard_steady_dma     55    The same with DMA, and with DMA and hart 1
   r2_amo_window           56    AMO at the hot bank answers within 16 cycles of its commit,
                                 loads stay within 8
   squash_with_request     57    Request presented and accepted in a squash cycle
   isa_ldst                58    Replay of the instruction-set simulator's load/store trace
   isa_amo                 59    Replay of the AMO trace
   isa_lrsc                60    Replay of the LR/SC trace
   corr_split_load         62    A split load behind an older load to one of its words, with
                                 another hart writing those bytes in between (CoRR)
   corr_split_load         63    The same at another seed
   axi_wrap                100   WRAP bursts of 2, 4, 8 and 16 beats at every size, started
                                 inside the container, read back as WRAP and as INCR beats
   axi_wrap                110   The same at another seed
   axi_incr_4k             101   INCR bursts over a 4 KiB boundary at every size, aligned and
                                 unaligned, carried out at the addresses they count to
   axi_incr_4k             114   The same at another seed
   axi_slverr              102   FIXED bursts, WRAP of a wrong length or unaligned and bursts
                                 over 16 beats answer SLVERR, take all write data, return zero
                                 data and leave the TCM alone, also outside the window
   axi_slverr              118   The same at another seed
   axi_decerr              103   Bursts that start outside the window or run past its end answer
                                 DECERR with zero data for the outside beats and write no alias
                                 inside
   axi_decerr              122   The same at another seed
   axi_exclusive           104   Exclusive reads and writes answer OKAY and are carried out,
                                 also after a hart store to the same word
   axi_exclusive           126   The same at another seed
   axi_wlast               105   WLAST early, late, on every beat and on no beat, in bursts sent
                                 back to back
   axi_strobes             106   Narrow and full writes with sparse strobes and beats without
                                 strobes, INCR from unaligned addresses and WRAP
   axi_strobes             130   The same at another seed
   axi_stall               107   Six reads offered with RREADY held low for long stretches and
                                 BREADY low, at most four accepted, R and B in order, nothing
                                 lost
   axi_stall               134   The same at another seed
   axi_reset               108   Reset inside write and read bursts, beats not yet transferred
                                 never land, no B or R of a dropped burst after reset
   axi_reset               138   The same at another seed
   axi_reset_first         109   A read queued in reset and offered in the first or second cycle
                                 after it is accepted by the third cycle
   axi_mix                 148   Every AXI case at random, back to back, exclusive at random,
                                 with random backpressure and long RREADY and BREADY stalls
   axi_mix                 149   The same at another seed
   isa_misaligned          150   Replay of the misaligned load and store trace
   ldq_full                151   Eighth load accepted and ninth refused while eight wait for store
                                 data, a store accepted meanwhile, ninth accepted in the cycle
                                 after the first response while the others wait, queue depth on
                                 every load with an entry free from the cycle after its response
   split_store_slots       152   Store over a 64-bit boundary refused with one free slot,
                                 accepted with two, a store inside a word with one
   slot_busy               153   No request accepted while a load holds the slot at a busy bank.
                                 A load woken by store data given in cycle d is answered in d + 4
                                 and refuses requests in d + 2 only. A committed atomic refuses
                                 them from its first offer to R - 2 only. An AMO whose fill and
                                 write are granted at once answers four cycles after its first
                                 offer, and at least 10 AMOs are committed within six cycles of
                                 the previous write grant (4.7)
   pmp_next_cycle          154   Access in the cycle after a PMP CSR write checked against the
                                 new value, for grants, revocations, moves and locks
   guard_own_write         155   Own store, AMO or LR ends the guard, or the guard runs out, and
                                 the held write of hart 1 or DMA is granted after the guard end
                                 by E + 3 and E + 6, SC then fails. An own store committed in t
                                 ends the guard in t + 1 to t + 6, or t + 3 to t + 13 when it
                                 writes a partial word
   barrier_wait            156   Second barrier op (FENCE R in succ, LR.aq, AMO.aq) waits at the
                                 port until the first is released, other ops pass
   split_store_order       157   Hart 1 and DMA never see the upper half of a split store ahead
                                 of its lower half, also with the lower half held by a guard,
                                 for reads granted up to two cycles after the guard ends
   reset_exact             158   Writes held by a guard and writes behind them dropped at reset.
                                 Writes answered before reset, a lone whole-word store committed
                                 by r - 5 and stores ahead of a FENCE W accepted in r - 1 kept.
                                 An AMO whose write is granted in r or r + 1 carried out, one
                                 with only its fill granted by r + 1 dropped, one cut at a busy
                                 bank whole. Every word read exactly (9)
   merged_store_event      159   Back-to-back stores to one word seen by hart 1 and DMA only as
                                 program-order prefixes
   held_atomic_guard       200   SC of hart 1 held by hart 0's guard is granted in the cycle
                                 after hart 0's next LR ends the guard in E, a held AMO has its
                                 fill in E + 1 and its write in E + 3, that LR arms no guard
   reset_commit            210   A store or SC committed in r - 1 or r at a free bank is granted
                                 in the next cycle and carried out, one committed in r + 1 leaves
                                 its word unchanged. An AMO committed in any of the three cycles
                                 has at most its fill granted by r + 1 and leaves its word
                                 unchanged. Every word read back exactly (9)
   guard_held_worst        211   Held DMA beat and held store of hart 1 against the worst-case
                                 write traffic from the end of a guard that runs out, granted
                                 after E and by E + 3 and E + 6, both bounds reached (5.4, 5.6)
   guard_next_write        212   Store of hart 1 behind its own held AMO or SC while hart 0 runs
                                 LR/SC loops, held by the next guard only when granted after
                                 that guard's LR, then granted by E + 6 with the SC answering
                                 0, otherwise by F + 5, always by F + 74 (5.4)
   guard_write_chain       213   Stores of hart 1 over both words of a granule, one a cycle,
                                 behind one held by a guard that ran out in E0, while LR/SC
                                 loops of hart 0 with LRs granted from E0 + 26 never fail twice
                                 in a row (5.4)
   lrsc_write_stream       230   Constrained LR/SC loop of either hart succeeds by its second
                                 attempt while the DMA port streams writes to the granule with
                                 no gap, the other hart streams stores over both words of the
                                 granule, failing SCs, or both (5.4)
   lrsc_write_stream       231   The same at another seed
   lrsc_write_stream       232   The same at another seed
   lrsc_write_stream       233   The same at another seed
   lrsc_write_stream       234   The same at another seed
   lrsc_write_stream       235   The same at another seed
   lrsc_write_stream       236   The same at another seed
   lrsc_write_stream       237   The same at another seed
   lrsc_write_stream       238   The same at another seed
   lrsc_write_stream       239   The same at another seed
   write_same_cycle        240   A DMA beat or a store of hart 1 to the other word of the
                                 granule granted in the cycle of hart 0's LR leaves the
                                 reservation valid, one granted in the cycle of its SC is
                                 ordered after the SC, which succeeds (5.4)
   fence_r_atomic          241   A load behind a FENCE R,R or R,RW that follows an AMO or SC
                                 held by the other hart's guard, placed at 14 points across
                                 the end of the barrier: accepted and read before its last
                                 pending cycle it replays exactly in the cycle after the barrier
                                 ends, accepted in it or later it does not wait, and it returns
                                 the atomic's value. A held AMO has its fill in E + 1 and its
                                 write in E + 3 (4.2, 4.7)
   fence_rw_atomic         242   The same with FENCE RW,RW, FENCE.TSO and FENCE W,R, accepted
                                 in the cycle after the atomic's grant (4.2, 4.7)
   guard_end_lr            243   An LR granted in the cycle the other hart's guard runs out or
                                 is ended by its SC arms a guard that holds a DMA beat until
                                 the LR's SC is granted in E0, the beat then granted by E0 + 3.
                                 An LR granted a cycle earlier arms none (5.4)
   bank_rotation           244   Grant order of hart 0, hart 1 and a DMA beat at one bank in
                                 every cycle from reset, across idle cycles (5.6)
   write_same_cycle        245   The same at another seed
   fence_r_atomic          246   The same at another seed
   fence_rw_atomic         247   The same at another seed
   guard_end_lr            248   The same at another seed
   bank_rotation           249   The same at another seed
   lrsc_two_harts          260   Both harts run a constrained LR/SC loop on their own words of
                                 one granule, each LR two or more cycles after the SC response,
                                 first with a gap of 2 from one cycle and then with a drawn
                                 granule, words, gaps and first cycles, and neither hart fails
                                 more SCs in a row than two plus its LRs in twice the other
                                 hart's longest loop, or ends a phase without a success (5.4)
   lrsc_two_harts_dma      270   The same while the DMA port writes the granule in every cycle
                                 it can, with whole, narrow and strobed beats (5.4)
   lrsc_two_harts          261   The same at another seed
   lrsc_two_harts_dma      271   The same at another seed
   lrsc_two_harts          262   The same at another seed
   lrsc_two_harts_dma      272   The same at another seed
   lrsc_two_harts          263   The same at another seed
   lrsc_two_harts_dma      273   The same at another seed
   ecc_init_random         500   Initialization from random power-up contents: loads and DMA
                                 reads of words never written answer as the decoded row allows,
                                 then every word reads zero with no error (10.2, 10.8)
   ecc_init_traffic        501   Initialization started while both harts and the DMA port have
                                 traffic in flight: requests wait, nothing is granted in the
                                 4096 cycles, every access completes correctly after (10.8)
   ecc_ops_ce              502   One flipped bit at a random data or check position reached by
                                 every operation kind (load, misaligned, partly forwarded, LR,
                                 SC, AMO, partial and whole store, DMA read, partial and whole
                                 DMA write, scrub read): corrected data, no fault, record and
                                 counters from t + 3, interrupt in t + 4, word clean after the
                                 write-back (10.3 to 10.7, 10.10)
   ecc_ops_ue              503   Two flipped bits reached by the same kinds: cause 5 for loads
                                 and LRs, cause 7 for AMOs, none for a fully forwarded load or a
                                 store, SLVERR on R for a read beat and on B for a poisoned
                                 write, poison kept until a whole-word write, record, counters,
                                 interrupt (10.4, 10.5, 10.10)
   ecc_inject              504   Single and double injection by each hart through eccinj,
                                 applied to its next write, DONE and ARM, the word then read
                                 with a CE or a UE (10.11)
   ecc_s4_inject_both      505   Both harts arm an injection in one cycle under DMA write
                                 traffic, each lands in a write of its own hart only (S-4)
   ecc_csr_same_cycle      506   Both harts write one ECC register in one cycle, for every
                                 register: both answers hold the value before the cycle, hart
                                 1's write applied after hart 0's (10.9)
   ecc_s1_amo_writeback    507   AMO over a word with a CE: the write-back register is loaded
                                 with the old corrected value and never writes it over the AMO's
                                 result (S-1)
   ecc_s1_store_loading    508   A load finds a CE in t, a store to the word is granted in t +
                                 1, the loading cycle of the write-back register, and is not
                                 lost (S-1)
   ecc_s1_init_pending     509   A write-back pending when an initialization starts, the word
                                 zero after it (S-1)
   ecc_s2_scrub_after_amo  510   Scrubbing at the shortest interval, a scrub read in the cycle
                                 after an AMO's write grant at an otherwise idle bank, no access
                                 lost (S-2)
   ecc_s2_scrub_after_fill 511   The same after a fill grant (S-2)
   ecc_scrub_pass          512   A whole scrub pass at the shortest interval under random
                                 traffic: planted CEs corrected in the TCM by write-backs, UEs
                                 recorded and left, PASSES counted (10.6, 10.7)
   ecc_writeback_hit       513   A write to the word of the write-back register in its loading
                                 cycle and later, at random timing, empties it (10.7)
   ecc_reset               514   Reset alone, in mid-traffic with fills granted and writes not
                                 (partial stores and AMOs), during an initialization, and an
                                 access in the first cycle after it, ECC registers back to reset
                                 values (9, 10.12)
   latency_ecc             515   Worst-case load latency over 100,000 loads with partial stores
                                 and AMOs of both harts, narrow and sparse DMA writes and a
                                 stuck bit in the hot word (S-3, 7)
   throughput_widths       516   Accesses per cycle with stores of random width: loads, 30%
                                 stores, stores only, and stores only with every store partial.
                                 Fails when a mix misses 0.85 (7)
   ecc_kept_ue             517   A misaligned load whose first word, with two flipped bits, is
                                 granted and kept while its second word loses its bank to the
                                 other hart, faults with cause 5 (10.3)
   ecc_merge_whole_over_ue 700   Partial stores over a word with two flipped bits, merged into a
                                 whole store after its fill, merged but still partial, written
                                 apart, and with an armed injection: fresh codeword or poison
                                 as the rules give, counts, record and faults (5.1, 10.4)
   ecc_aq_fault_barrier    701   LR.aq and AMO.aq answering with a UE fault behind an older
                                 partial store, a younger load at eleven offsets and the squash
                                 early or late: response cycle, barrier end, slot, re-issue
                                 (4.2, 4.6, 10.5)
   fill_ahead_write_cycle  702   Partial stores with fills made ahead at free banks, held heads,
                                 shared banks, a late commit and a bank busy in the first cycle
                                 of a fill: fill grants seen through the error counter, the
                                 write cycle through loads of the other hart and FENCE W against
                                 the drain plan of the reference model, with candidate fills
                                 from C2 and pair writes. Each store has a 64-bit word of its
                                 own, so the ownership cases that the test prints stay at zero
                                 (5.6)
   lrsc_across_init        703   LR and SC across an initialization in five arrangements, with
                                 and without a store of the other hart accepted during it (10.8)
   pair_merge              800   A word store held by an LR guard or waiting at a busy bank, a
                                 byte store behind it in the same 64-bit word as a later
                                 uncommitted byte that merges at its commit, and a byte of the
                                 next row filled before its commit: stored words, reads of all
                                 agents, FENCE W within the write bounds (5.1, 5.6)
   pair_merge              810   The same at another seed
   pair_int8               801   Byte output loops over two words of every bank, in address
                                 order and column by column, with late data and commit delays,
                                 read by hart 1 and DMA meanwhile (5.1, 5.6)
   pair_int8               811   The same at another seed
   pair_lost_half          802   An oldest store over both words of a 64-bit word whose upper
                                 half competes with hart 1 and DMA, and a second at another
                                 bank: the second never seen or written in the RAM before
                                 either half (5.1, 5.6)
   pair_lost_half          812   The same at another seed
   pair_banks              803   Seconds of both harts at one idle bank, whole and partial, an
                                 oldest and a second at one bank, and a partial second whose
                                 bank stays busy until the oldest is written: values, program
                                 order and one write per bank and cycle in the RAM (5.6)
   pair_banks              813   The same at another seed
   pair_guard              804   An oldest store held by the other hart's guard with the second
                                 ready, a second held by the guard, a pair breaking a
                                 reservation after the guard ended, and an SC at random cycles
                                 around the pair: reads, SC results and write cycles in the RAM
                                 (5.4, 5.6)
   pair_guard              814   The same at another seed
   pair_inject             805   An injection armed before two stores, written in one cycle in
                                 the RAM when the oldest is partial, lands on the older store's
                                 word only, record and counters from the later read (10.11)
   pair_inject             815   The same at another seed
   pair_split              806   A store over a 64-bit boundary and the next store: lower write
                                 first, the next store after both, seen by hart 1 and in the
                                 RAM (5.1, 5.6)
   pair_split              816   The same at another seed
   pair_squash_fill        807   A partial store behind a held oldest, squashed after it may
                                 have filled its word, which holds a planted CE: word kept,
                                 count of 0 or 1 with its record, later stores written (5.6,
                                 10.3)
   pair_squash_fill        817   The same at another seed
   pair_fault_fill         808   A U-mode SW to 0x81FE whose upper word is denied by PMP, with
                                 a CE planted at 0x81FC, alone or behind a held store: fault 7,
                                 no count, record or ecc_irq (4.6, 5.6)
   pair_fault_fill         818   The same at another seed
   pair_reset              809   Reset in mid-stream of stores of both harts: words no store
                                 reached keep their codewords, written bytes old or stored, a
                                 load and a store presented in the first cycle after reset
                                 accepted in the third (9)
   pair_reset              819   The same at another seed
   pair_timing             820   Write and fill cycles of two to four stores at idle banks,
                                 with merges, a store over a 64-bit boundary and two byte
                                 stores to one word, and of the seconds of both harts at one
                                 bank, against the drain plan of the reference model, in which
                                 a candidate fills in the cycle it takes a register that holds
                                 no other fill and takes no register while an older store of
                                 the window needs or holds the fill of its word, seen in the
                                 RAM value by value, in ecccnt over planted CEs and through
                                 FENCE W. The byte stores merge, or are written apart behind a
                                 whole oldest store, and a later store at their bank waits for
                                 the shared fill. Fails unless the plans reach a word waiting
                                 for an older store of its word, a merged word and an older
                                 word waiting for a register (5.6)
   pair_timing             821   The same at another seed
   smepmp_modes            720   Every L R W X row in 32 entries under the four MML and MMWP
                                 pairs, both harts with different pairs at once, M and U loads,
                                 stores, LR, SC and AMOs, RLB set refused after the rows lock
   smepmp_split            721   Misaligned word over a bank and region boundary with only the
                                 upper word denied by entry 31, as TOR and as NAPOT, under MML
                                 and under MML with MMWP
   smepmp_tor0             722   TOR at entry 0 with every row, MML clear on hart 0 and set on
                                 hart 1, then pmpaddr0 = 0
   smepmp_two_harts        723,  Random 32-entry configurations and mode bits, different on the
                           724   two harts, with both harts running at once, reset between rounds
   smepmp_locks            725   Locked TOR entry and the pmpaddr below it rewritten under RLB,
                                 RLB cleared and refused, writes dropped, a pmpcfg write with
                                 one refused byte under MML
   smepmp_reset            726   Reset in mid-traffic under MML and MMWP with locked entries,
                                 an M and a U access in the first cycle after reset
   smepmp_next_cycle       727   Access in the cycle after a write of entry 30, entry 31 or
                                 mseccfg, each write changing its outcome
   pmp_upper_entries       728   All-ones writes and reads of pmpcfg8, pmpcfg15, pmpaddr32 and
                                 pmpaddr63 without error, read-back of every PMP register and
                                 accesses that such a write would change if it reached entry
                                 0, 16 or 31, MML clear on one hart and set on the other
   frel_refill             900   An AMO at the head, committed late in c, with two byte stores
                                 behind it at its bank, over all eight banks and six commit
                                 delays. The stores do not fill before c, the AMO fills in
                                 c + 1, the older store in c + 2 and the younger in c + 4, and
                                 the AMO answers in c + 5. The fills are counted in ecccnt over
                                 planted CEs and a UE against the test's own plan in every
                                 cycle (5.6)
   pair_with_lr            901   A store of hart 1 held by hart 0's guard until it runs out in E,
                                 and the next store written with it as the second of a pair into
                                 the other word of the granule of hart 0's LR, granted around
                                 E + 1. Write cycles are read in the RAM, and the SC succeeds
                                 (5.4, 5.6)
   guard_held_lr           902   Hart 0's next LR granted after its guard ran out or was ended by
                                 its own store, before the last word of a held DMA beat or store
                                 of hart 1, whole or partial. The held write is granted by the
                                 bound of the held-write table, and the SC fails when that write
                                 came after the LR and succeeds otherwise (5.4)
   reset_async_late        1101  rst_ni falls 8.5 ns to 9.8 ns into cycle r while hart 0's oldest
                                 store waits at a bank behind its own load granted there in r.
                                 Both harts and the AXI port present requests, store data,
                                 commits, squashes, CSR requests and bursts in r and r + 1. The
                                 waiting store is written in r + 1, a store committed in r - 1 or
                                 r is written and one committed in r + 1 is not, the load's row
                                 and every other word of the rows involved keep their contents,
                                 and each port presents an access in the first cycle after reset
                                 (9, 5.6)
   reset_async_late        1102  The same at another seed
   reset_async_late        1103  The same at another seed
   reset_async_late        1104  The same at another seed
   reset_with_request      1201  Hart 0 or 1 holds eight stores that have answered and are not
                                 committed, and idles with a load that has answered on the
                                 payload while ready is high. In cycle r it presents a store in
                                 the instant in which rst_ni falls. Ready falls in that instant
                                 and stays low while the store is held through r + 1, the store
                                 is not accepted, the eight stores are dropped and every word of
                                 the round keeps its contents. The other hart and the DMA port
                                 are busy in their own regions or idle, each port presents an
                                 access in the first cycle after reset, and both harts are
                                 accepted in the third cycle (4.2, 9)
   reset_with_request      1202  The same at another seed
   reset_with_request      1203  The same at another seed
   reset_with_request      1204  The same at another seed
   reset_with_inputs       1211  Random traffic of both harts, the DMA port and both CSR
                                 channels, with every reset falling 1 ns after an edge, in the
                                 instant of the hart request and CSR drives. Each reset is
                                 placed at an edge after which a hart's ready is expected to
                                 follow its next request, and the test fails unless a ready
                                 output moves in the instant of at least one fall (4.2, 9)
   reset_with_inputs       1212  The same at another seed
   reset_with_inputs       1213  The same at another seed
   reset_with_inputs       1214  The same at another seed
   ======================= ===== ===============================================================

The AXI tests keep both harts loading, storing and running atomics on the
banks the DMA port uses. They expect R and B in the order in which the bursts
were accepted and check every word they touched through the reference model.

2.2 Unit tests
--------------

The unit testbenches are listed below. Each compares its unit with its own
model and fails if a required case was never reached.

.. table:: Unit tests

   ================ ========== ============================================================
   Testbench        Seeds      What it checks
   ================ ========== ============================================================
   crw_stb_tb       1 to 4     Allocation, forwarding and waits, merge, drain order, commit,
                               squash, atomics at the head, fill-ahead candidates (also
                               behind an atomic head, moving to the head and in the cycle
                               they take a register), reset. After each phase a directed
                               merge at commit gives the head or the first candidate a
                               partial word at a bank where a younger store already holds
                               its fill, which reaches the head's FILL wait in its first
                               cycle as a holder. The counts of filled holders giving up to
                               an older half and of registers taken with another fill are
                               printed and stay at zero, as the request rules lead one to
                               expect
   crw_mpu_tb       1 to 4     32 entries with TOR, NA4, NAPOT and random rows, both words
                               of a split access, every truth-table row in M and U mode
                               with MML clear and set (the model's table also compared
                               with the rule text), MMWP, RLB, locks, refused bytes,
                               mode bits written between checks, overlapping entry pairs,
                               CSR read-back, timing and errors, reset
   crw_mpu_upper_tb 1 and 2    The same with writes and reads of the CSRs of entries 32 to
                               63, drawn at random and between checks of entries 0, 16 and
                               31 under each pair of MML and MMWP
   crw_axs_tb       1 to 3     INCR and WRAP bursts, sizes, strobes, errors, exclusive
                               accesses, backpressure, reset in a burst, first-cycle access
   crw_ecc_tb       1 to 3     ECC registers against a register model: same-cycle writes of
                               both harts and with an initialization, counter saturation,
                               several errors in one cycle, record replacement and overflow,
                               clear with errors, interrupt, injection of one and two bits,
                               scrub pacing, row wrap and passes, initialization, reset in
                               an initialization, CSR errors
   crw_bank_tb      1 to 3     Bank against a bank model: the code for single and double
                               flips, CE and UE reads, FILL with MERGE (also a whole mask
                               over a UE) and AMO (also over a UE), injection, write in the
                               loading cycle of a fill, fill registers following writes and
                               initialization, write-back loaded, written, cancelled and
                               emptied, scrub reads, backdoor writes and flips, reset with a
                               fill held
   ================ ========== ============================================================

2.3 Proofs
----------

The proof tasks of ``make formal`` are listed below with their mode and
depth. The crw_axs proofs and the crw_stb tasks ctrl, lane, reach and
reach_full run at the shipped queue sizes. The crw_stb byte tasks (bytes_ctrl, slots, groups,
bytes and bytes_reach) run on a store buffer of four entries. A k-induction
task holds in every reachable state, and its depth is the induction length.
The unbounded task is proved by PDR. Every SMT task runs Bitwuzla except
reach_full, which runs Yices. A bounded task holds for the stated number of cycles
after reset only. A cover task shows, by a trace from reset, that the
assumptions of the proofs of its unit let the unit reach the states listed
in section 2.4. In the release run every task finished within the time
limit of 540 s per task of ``make formal`` (section 7). The state of the
tasks for the SECDED change and fill-ahead is given after the table.

.. table:: Proofs

   ============ =========== ============== ====== ===========================================================
   Unit         Task        Mode           Depth  Properties or cover points
   ============ =========== ============== ====== ===========================================================
   crw_amo      prove       k-induction    4      a_one_guard, a_guard_ends, a_no_arm_held, a_sc_reserved,
                                                  a_sc_exact, a_resv_state, a_guard_count, a_held_state,
                                                  a_wait_ends, a_arm_free, a_arm_tie, a_lr_ue_resv,
                                                  a_lr_ue_guard, a_second_end, a_one_claim,
                                                  a_no_arm_claimed, a_arm_claim, a_claim_take,
                                                  a_claim_ends, a_claim_state, a_claim_count,
                                                  a_turn_state
   crw_axs      prove       k-induction    2      a_w_in_burst, a_b_after_data, a_b_order, a_w_outst,
                                                  a_r_in_burst, a_r_order, a_r_last, a_r_outst
   crw_axs      reach       cover          24     c_w_outst, c_w_done, c_wb_full, c_r_outst, c_r_full
   crw_bank     prove       k-induction    3      Fill and write-back registers equal the decoded macro word
                                                  at their row (a_fill_data, a_fill_ue, a_wb_clean,
                                                  a_wb_data), words written (a_write_word, a_merge_word,
                                                  a_merge_poison, a_amo_word, a_amo_no_write, a_wb_word),
                                                  read returns and error events, one macro cycle per grant,
                                                  idle-cycle rules of write-back and scrub reads
   crw_bank     reach       cover          8      c_poison, c_whole_ue, c_amo_ue, c_wb_write,
                                                  c_fill_follow, c_fill_race, c_inj_double, c_init_fill
   crw_bxb      grants      k-induction    3      Grant, phase, field, return and injection properties:
                                                  a_one_grant, a_gnt_op, a_gnt_fields, a_bank_req,
                                                  a_after_fill, a_fill_only, a_fill_agent, a_init_quiet,
                                                  a_gave_way, a_load_first, a_full_first, a_ld_rue,
                                                  a_st_rue, a_dma_rue, a_dma_poison, a_lr_ue, a_inj_*,
                                                  a_wr_valid0, a_wr_valid1, a_wr_last0, a_wr_last1,
                                                  a_wr_last_dma, the held and presented properties, and
                                                  for fill-ahead a_cand_*, a_fill_owned, a_fill_free,
                                                  a_fill_row, a_one_holder0 to 2, a_shift_head,
                                                  a_shift_cand
   crw_bxb      fair        unbounded      --     a_fair_hart0, a_fair_hart1, a_fair_dma
   crw_bxb      bound       unbounded      --     a_ld_bound, a_st_bound
   crw_bxb      turn        unbounded      --     a_own_turn
   crw_bxb      reach       cover          12     c_merge, c_amo_held, c_dma_merge, c_ld_wait, c_own_turn,
                                                  c_st_wait, c_lr_ue, c_cand_fill, c_ahead
   crw_ecc_code prove       k-induction    1      Every single-bit error of every codeword corrected, every
                                                  double-bit error detected, poison detected, columns and
                                                  rows of the matrix (a_single, a_double, a_poison,
                                                  a_columns, a_rows, a_encode, a_clean, a_any_*)
   crw_ldq      order       k-induction    1      a_order_read, a_order_free, a_alloc_free, a_free_once,
                                                  a_occupancy
   crw_ldq      ready       k-induction    1      a_oldest, a_ready_bound
   crw_stb      ctrl        k-induction    3      a_tail, a_order, a_commit_ptr, a_occupancy,
                                                  a_committed_kept, a_lane_live, a_slot_free,
                                                  a_slot_record, a_slot_tag, a_slot_three,
                                                  a_slot_pair, a_pf_record, a_pf_step
   crw_stb      reach       cover          16     c_head_grows, c_amo_back, c_pair, c_cand_both,
                                                  c_two_regs, c_hand_over, c_fwait, c_release
   crw_stb      reach_full  cover          16     c_full, c_squash_full (Yices)
   crw_stb      bytes_ctrl  k-induction    3      The properties of ctrl, at four entries
   crw_stb      slots       k-induction    1      Byte check invariants of the slot fields and the merge
                                                  target, at four entries
   crw_stb      groups      k-induction    1      Byte check invariants of the merge groups, at four
                                                  entries
   crw_stb      bytes       k-induction    1      a_byte_order0, a_byte_order1, a_byte_kept, a_queue_bound,
                                                  b_queue, at four entries
   crw_stb      bytes_reach cover          16     c_byte_full, c_byte_merged, c_byte_squash, at four
                                                  entries
   ============ =========== ============== ====== ===========================================================

The proofs of the SECDED change stand as follows. The crw_ecc_code task,
which runs the encoder and decoder without state, and the crw_bank prove
task, whose harness replaces the RAM wrapper by one watched row of any
address and a free value for every other row, are complete. The crw_amo
task is complete with the properties of an LR that reads a UE. The
crossbar tasks grants, fair, bound and turn were complete by k-induction
or PDR before fill-ahead. Their harness is being extended for fill-ahead,
and this plan records no result of them on the crossbar with fill-ahead,
nor of the crossbar reach task. The crw_ldq and crw_axs tasks are
unchanged. The crw_stb ctrl task adds two properties of the fill-ahead
candidates (a candidate is part of a run of committed plain stores after the
head, and the head moves by at most one entry while candidate 0 is valid),
and the other crw_stb tasks are unchanged.

The load-queue tasks run at the shipped depth of eight entries. The harness
drives ``crw_ldq`` through the issue-slot priority and the bank and writeback
stage registers of the hart pipeline (architecture, section 3.2), with tags
in program order inside the window of 32. A reference queue is kept from the
allocation, writeback and squash calls alone, and ``a_occupancy`` holds the
queue's entries equal to it. Same-word order is checked on 32-bit words, which
implies the byte rule of the interface specification. A bank read that the
load keeps finds every older live load that covers a word read already
performed, and a load freed without a fault leaves no older overlapping load
in the queue. A faulting load may end before an older overlapping load,
because it returns no data.

The ready task assumes that an offered word loses at most six times in a row
and is granted at its seventh offer. This is the worst case of the
architecture's latency section, in which a load first offered in C0 is
granted by C6. Under it the oldest unperformed load that is ready or
retained reaches its banks within 13 counted cycles: up to six behind a
younger retained load and up to seven of its own. A bound of 12 fails. A
cycle in which the slot goes to an atomic at the store-buffer head is not
counted, and the count restarts when the bank stage sends the load back to
wait, because those waits depend on the hart. The ready task takes the
properties of the order task as given. In simulation both assumptions of the
harness are checked as assertions (``p_bank_pass``, ``p_fair_grant0`` and
``p_fair_grant1``).

Planted faults, applied to copies of ``crw_ldq.v``, were found by the
load-queue tasks in bounded runs: an overlap check on the first word only
(``a_order_read``), the youngest instead of the oldest ready load
(``a_oldest``), a free that misses single-word loads and a squash compare on
the wrong tag bit (``a_occupancy``), and a select that prefers a woken load to
the retained one (``h_lost``, a helper of the ready task).

The crw_axs proof runs reads and writes together with an ID width of 4. It
fixes data to zero, addresses to the low 256 bytes and lengths to 16 beats
or fewer, because these change no count or order.

The crw_stb byte check watches two bytes in different 64-bit words on a
store buffer of four entries, set by the parameter DEPTH of crw_stb and
crw_stb_fwd, and runs on plain stores with squash and failed checks allowed.
Atomics are left to the ctrl task and to simulation. The control properties
are proved again at this size by the bytes_ctrl task, the invariants of the
slot fields and the merge target by the slots task, and those of the merge
groups by the groups task. Each takes the invariants of the tasks before it
as assumptions, and the byte tasks only narrow the assumptions of ctrl to
stores. The bytes task proves by k-induction that the queue of committed
bytes kept by the harness equals the watched bytes of the committed slots in
slot order, and with it the byte properties. At four entries a full buffer
after a head wrap is reached at step 9 (section 2.4). In simulation
``p_byte_order`` checks every byte the store lane writes against the
committed stores still waiting, but not the part of ``a_byte_order0`` and
``a_byte_order1`` that looks across the two watched words.

The k-induction proofs of crw_axs and of the crw_stb byte invariants rest on
invariants that tie the queues and slots of the design to the reference kept
by the proof harness. These invariants are checked by the proofs only and
are not bound into simulation.

2.4 Proof reach
---------------

The cover points of the reach tasks are listed below. A queue counts as
wrapped once its head pointer has passed the last entry, so every entry has
been used and freed at least once. The step is the cycle after reset at
which the reach task reached the point.

The steps of crw_axs and of the first five points of crw_stb were recorded
by an earlier run of ``make formal``. Every other step was read from a
single run of the reach tasks of crw_stb, crw_bank and crw_bxb, called with
sby as ``make formal`` calls them, on the present harnesses. The four tasks
ran side by side and passed in 59 s to 208 s each. In that run ``c_full``
and ``c_squash_full`` were reached at step 9 and ``c_byte_full`` at step 8,
one step before the recorded figures. The crossbar point ``c_ahead`` was taken
out of its harness with the pair write and is no longer listed.

.. table:: Proof reach

   ========== ============== ===== ================================================================
   Unit       Cover point    Step  State reached
   ========== ============== ===== ================================================================
   crw_axs    c_w_outst      14    Four write bursts outstanding after the address and response
                                   queues wrapped
   crw_axs    c_w_done       20    Four write responses waiting after the response queue wrapped
   crw_axs    c_wb_full      7     Beat buffer full while the lane holds a write
   crw_axs    c_r_outst      10    Four read bursts outstanding after the address queue wrapped
   crw_axs    c_r_full       12    Read buffer full with RREADY low after the buffer wrapped
   crw_stb    c_full         10    All eight slots in use after the head wrapped
   crw_stb    c_squash_full  10    Squash that removes entries of a full buffer after the head
                                   wrapped
   crw_stb    c_byte_full    9     Full four-entry buffer after the head wrapped, with two or
                                   more watched bytes committed and not yet drained
   crw_stb    c_byte_merged  5     Drain of a watched byte that passes over an older value merged
                                   into the same slot
   crw_stb    c_byte_squash  8     Squash that removes entries next to a dead entry, after the
                                   head wrapped, with watched bytes queued
   crw_stb    c_byte_pair    4     Pair write that drains both watched bytes in one cycle
   crw_stb    c_head_grows   5     Head shown on the lane takes merged bytes
   crw_stb    c_amo_back     6     Held AMO shown on the lane again after an idle cycle
   crw_stb    c_pair         4     Second entry written without leaving the buffer
   crw_stb    c_cand_both    5     First and fourth fill-ahead candidates shown together
   crw_stb    c_two_regs     6     Filling head half names the second register of its bank while
                                   a fill is held
   crw_stb    c_hand_over    5     Store that merges at commit hands its fill to its target
   crw_stb    c_fwait        6     Head half holds back its FILL
   crw_stb    c_release      4     Fill register released
   crw_bank   c_drop_load    2     Register released in its loading cycle at the watched row,
                                   with a write to the row
   crw_bank   c_fill_race    2     Write to the watched row in the loading cycle of a fill
   crw_bank   c_poison       3     MERGE with a partial mask over a UE written to the watched row
   crw_bank   c_whole_ue     3     MERGE with a whole mask over a UE, with an injection
   crw_bank   c_amo_ue       3     AMO grant over a UE at the watched row
   crw_bank   c_wb_write     3     Write-back to the watched row
   crw_bank   c_hold_wb      3     Write-back to the watched row held back by hold in an idle
                                   cycle
   crw_bank   c_inj_double   3     Fill register of lane 1 takes a write with a two-bit injection
   crw_bank   c_init_fill    3     Fill register of lane 2 takes an initialization write
   crw_bank   c_fill_follow  4     Fill register of lane 0 takes a DMA MERGE to its row
   crw_bank   c_second       4     MERGE of the second entry of hart 1 to the watched row, with
                                   both registers of hart 1 holding it
   crw_bank   c_refill       6     MERGE without a UE to the watched row over a register filled
                                   again after a release while loaded
   crw_bxb    c_merge        1     MERGE of hart 0 that takes the injection
   crw_bxb    c_cand_fill    1     FILL of the odd half of candidate 3 of hart 1, at bank 3
   crw_bxb    c_cand_reg     1     Candidate FILL into register 1 at bank 2 while the even head
                                   half of hart 0 fills with register 0
   crw_bxb    c_pair         1     Second write of the odd half of hart 0 as a MERGE, with the
                                   even head half granted
   crw_bxb    c_amo_held     2     AMO of hart 1 past its FILL held by a guard, hart 0 buffer full
   crw_bxb    c_pair_both    2     Second entries of both harts offered at bank 4, the even half
                                   of hart 1 written and not that of hart 0
   crw_bxb    c_release      2     Release of register 0 of hart 0 at bank 2 in the cycle of a
                                   FILL into register 1 there
   crw_bxb    c_dma_merge    3     Poisoned DMA half granted with the other half
   crw_bxb    c_lr_ue        3     LRs of both harts answer with a UE in one cycle
   crw_bxb    c_own_turn     5     Load granted after its own drain took its one turn
   crw_bxb    c_ld_wait      7     Load granted at its longest wait
   crw_bxb    c_st_wait      7     Drain half in its second phase granted at its longest wait
   ========== ============== ===== ================================================================

2.5 Protocol models
-------------------

The Murphi models and their properties are listed below.

.. table:: Protocol models

   ============== ====================================================================
   Model          Properties
   ============== ====================================================================
   crw_protocol   MP with fences, SB with fences, CoRR, no store lost, fence w,w
                  orders older stores, own store forwarded, 2+2W with fences, MP
                  through aq and rl, atomic LR/SC increments on one and two words,
                  lock released, at most one guard per granule, every program
                  finishes, and in the endless LR/SC loops (with and without DMA
                  writes) no hart fails three SCs in a row whose LRs performed
                  outside the other hart's claim, no claim lasts more than two
                  LRs of its hart, and each hart can always complete another loop
   crw_pipeline   Store-buffer pointers agree, squash leaves the buffer contiguous,
                  pipeline drains
   crw_fill       Stored word, fill registers and write-back register hold the last
                  written value, poison rule, fill-register ownership, grant bounds
                  (section 2.6)
   ============== ====================================================================

The endless LR/SC loops model the claim of section 5.4 of the interface
specification and check its progress bound for each hart. A failed SC
counts only when its LR performed while the other hart held no claim, and
a hart may perform one LR under its own claim without arming a guard, but
not two. The 128-cycle limit of the claim is taken as never reached while a
hart runs its loop, so a claim runs out only once its hart's program has
ended. In the endless loops an LR is not granted while a held SC of the
other hart still waits, which the round robin of section 5.6 of the
interface specification gives. These abstractions, what the model leaves
out and the decisions of its writer are given in section 16.1 of the
Crowthorne-LSU microarchitecture.

crw_protocol passes in ``make model`` (section 7.2). Two copies, each with
one change, show that each count can fail. The copies were generated and
compiled as in ``make model`` and run on one thread on a machine with 8
cores. The results are listed below.

.. table:: Runs of crw_protocol and its copies

   =================================== ========== ============ ======== ======================
   Model or copy                       States     Rules fired  Time     Result
   =================================== ========== ============ ======== ======================
   crw_protocol, ``make model``        401,155    1,349,249    97 s     No error found
   Release 1.3 guard rule (no claim)   126,541    363,377      3 s      Third counted failed
                                                                        SC of hart 1 in the
                                                                        loops without DMA,
                                                                        trace of 117 rules
   No held SC ahead of the next LR     168,996    482,767      3 s      Second LR of hart 1
                                                                        under its own claim
                                                                        that arms no guard,
                                                                        trace of 125 rules
   =================================== ========== ============ ======== ======================

In the copy with the release 1.3 rule hart 0 arms the guard at each of its
LRs. Each LR of hart 1 performs under that guard and arms none, hart 0's SC
clears the reservation of hart 1, and hart 1 fails three SCs in a row. In
the copy without the held SC rule hart 1 arms a guard that holds the SC of
hart 0, and after its own SC ends the guard it performs three more LRs
while the held SC is never granted. Each of them arms no guard because the
held SC still counts as waiting, so hart 1 takes the claim and renews it
twice. In the design the round robin grants the held SC before the next LR
of hart 1 is offered.
The state count at the stop and the trace length change from run to run
with the order of the search (117, 139 and 153 rules in three runs of the
first copy).

2.6 Bank fill model
-------------------

``dv/model/crw_fill.m`` models one bank cycle by cycle with the arbitration,
write timing, fill registers, write-back register, scrub reads and
initialization of sections 5.6 and 10.3 to 10.8 of the interface
specification. Hart 0 has a load and a store buffer of a head and one
fill-ahead candidate, and hart 1 and the DMA port each have one access at a
time. A value is abstracted to freshness: every write of an agent or of an
initialization gives its word a new value, and each copy of a word carries
one bit that says whether it still holds the value of the last write. Each
start state picks one of two setups, because their product does not finish
within the limit of five minutes:

* ERRORS, with bit errors (a word turns correctable, then uncorrectable),
  scrub reads in idle cycles and initializations, for hart 0 and the DMA
  port;
* CONTENTION, with hart 0, hart 1 and the DMA port, in which one request at
  a time, chosen freely, is timed from its first lost cycle to its grant.

The checks are listed below.

.. table:: Fill-model checks

   ==================== ===============================================================
   Check                Property
   ==================== ===============================================================
   Stored word          Every readable word and every read hold the value of the last
                        write granted to that word
   Fill register        A loaded fill register holds the value of its word unless it
                        flags a UE, its UE flag is the one that section 10.4 gives the
                        write grant, and it belongs to the access whose fill it holds
   Write grant          A MERGE or AMO finds the fill register of its lane loaded at
                        its row. A partial write over an uncorrectable word is written
                        poisoned, a whole one fresh, and an AMO over one writes nothing
   Write-back           The write-back register never holds or writes a stale value
   Fill-ahead           A FILL never takes a fill register that is in use
   Grant bounds         In each phase a hart write or load is granted by its 6th cycle
                        of request and a DMA access by its 3rd, unless an
                        initialization runs
   ==================== ===============================================================

``make model`` runs the model after the other two. One run of its script,
on one core, found no error in 957,339 states with 6,416,944 rules fired, in
66 s. Probes on copies of the model showed that poisoned words, a loaded
write-back register, a FILL made ahead behind an AMO head, an initialization
over a loading fill register and every grant bound at its limit are reached.

Planted faults, applied to copies of the model, were each caught: a fill
register that does not follow a write, or not in its loading cycle, a write
that does not empty the write-back register, a write-back register loaded
after a write in its loading cycle, a candidate FILL that ignores the owner
of the register, a candidate run that does not end at a merged slot, a
partial write over a UE not poisoned, a whole write poisoned, a write grant
one cycle after its FILL, no own-turn flag, no give-way flag and a candidate
FILL offered ahead of a load. A candidate FILL made while an AMO head is not
offered survives, because the only reason modelled for that is a waiting
load, which stops fill-ahead by itself. Program order of the writes of hart
0 holds by construction, since only the head is offered for a write.

The model leaves out the other bank of each 64-bit word (a hart-0 entry may
have its word elsewhere, and its other half is granted in any cycle), byte
values, a second fill-ahead candidate, fill-ahead and loads of hart 1, LR,
SC and guards, injection, reset, the scrub interval and row order, and every
row but two. Only hart 0 reaches the second row. Bit errors, hart 1 and the
timing of requests never meet in one state.

3. Features and their tests
===========================

Each feature of the interface specification is listed with the checks that
cover it. Every top-level test also applies the scoreboard rules of the
hart ports (one response per tag, none for a squashed tag, response cycles)
and the reference model, so those are named only where a test aims at the
feature. A dash means no check of that kind.

3.1 Address map and operations
------------------------------

The address map and operation features are listed below.

.. table:: Address map and operations

   ===== ============================================== =============================== ========== ================ ============
   No.   Feature (specification section)                Top-level                       Unit       Formal           Model
   ===== ============================================== =============================== ========== ================ ============
   F-01  Bank interleave and 64-bit word halves (2)     widths_banks, misaligned,       --         --               --
                                                        isa_misaligned
   F-02  Access outside the window faults or gets       misaligned, pmp                 crw_axs_tb --               --
         DECERR (2)
   F-03  Every load and store width and sign extension  widths_banks, isa_ldst          --         --               --
         (3.2)
   F-04  Every AMO function (3.2)                       amo_lw, isa_amo                 --         --               --
   F-05  FENCE set bits and FENCE.TSO (3.2, 5.3)        fence, r2_fence_w               --         --               --
   ===== ============================================== =============================== ========== ================ ============

3.2 Request acceptance
----------------------

The acceptance rules of the request channel are listed below.

.. table:: Request acceptance

   ===== ============================================== =============================== ========== ================ ============
   No.   Feature (specification section)                Top-level                       Unit       Formal           Model
   ===== ============================================== =============================== ========== ================ ============
   F-06  Load accepted only with a free load-queue      ldq_full                        --         crw_ldq          --
         entry (4.2)
   F-07  Store accepted only with one or two free slots r2_dead_slot, split_store_slots crw_stb_tb --               --
         (4.2)
   F-08  FENCE with W in pred only with an empty buffer r2_fence_w                      --         --               crw_protocol
         (4.2, 5.3)
   F-09  Barrier op waits for an earlier barrier (4.2,  barrier_wait                    --         --               --
         5.5)
   F-10  Request withdrawn in a squash cycle (4.2)      squash, squash_with_request     --         --               --
   F-11  Tags renumbered from the squashed tag (4.1)    squash, r2_dead_slot            --         --               --
   F-92  Ready low while a replay or atomic takes the   slot_busy, ldq_full             --         --               --
         issue slot, and in no other cycle (4.2, 4.7)
   ===== ============================================== =============================== ========== ================ ============

3.3 Store data, commit and squash
---------------------------------

The store-data, commit and squash features are listed below.

.. table:: Store data, commit and squash

   ===== ============================================== =============================== ========== ================ ============
   No.   Feature (specification section)                Top-level                       Unit       Formal           Model
   ===== ============================================== =============================== ========== ================ ============
   F-12  Store data in the request cycle or later,      fwd_two_stores, random_*        crw_stb_tb --               --
         aligned to its lanes (4.3)
   F-13  Commits in program order, stores after the     every test                      crw_stb_tb crw_stb          --
         response, atomics before (4.4)
   F-14  Squash removes the tag and every younger       squash, random_*                crw_stb_tb crw_ldq          crw_pipeline
         uncommitted op (4.4)
   F-15  Commit and squash in one cycle, commit first   squash                          crw_stb_tb --               crw_pipeline
         (4.4)
   F-16  Request accepted in a squash cycle gets no     squash_with_request             --         --               --
         response (4.4)
   F-17  Commit of a faulting LR, SC or AMO is ignored  r2_dead_slot, r2_dead_slot_c2   --         --               --
         (4.4)
   F-18  Failing store, SC or AMO leaves nothing behind r2_dead_slot                    --         --               --
         after the squash (4.6)
   ===== ============================================== =============================== ========== ================ ============

3.4 Responses and faults
------------------------

The response and fault features are listed below.

.. table:: Responses and faults

   ===== ============================================== =============================== ========== ================ ============
   No.   Feature (specification section)                Top-level                       Unit       Formal           Model
   ===== ============================================== =============================== ========== ================ ============
   F-19  Exactly one response per unsquashed tag (4.5)  every test                      --         --               --
   F-20  Response in a squash cycle is real (4.5)       squash, squash_with_request     --         --               --
   F-21  Response cycles and data of every op class     every test                      --         --               --
         (4.5)
   F-22  Loads complete out of order (4.5)              random_*, latency               --         --               --
   F-23  Fault causes 4 to 7, zero data, no state       pmp, misaligned, r2_dead_slot   --         --               --
         change (4.6)
   F-24  Split access faults when either word is denied pmp                             crw_mpu_tb --               --
         (4.6)
   F-25  Misalignment checked before the access check   pmp                             --         --               --
         (4.6)
   F-26  Denied load answers when its data would have   fault_busy_bank                 --         --               --
         come (4.6)
   ===== ============================================== =============================== ========== ================ ============

3.5 Memory ordering
-------------------

The ordering features are listed below.

.. table:: Memory ordering

   ===== ============================================== =============================== ========== ================ ============
   No.   Feature (specification section)                Top-level                       Unit       Formal           Model
   ===== ============================================== =============================== ========== ================ ============
   F-27  Byte-wise forwarding from the youngest older   fwd_two_stores, dr1_drain       crw_stb_tb --               crw_protocol
         store (5.1)
   F-28  Overlapping loads of one hart in program order random_*, corr_split_load       --         crw_ldq          crw_protocol
         (5.1)
   F-29  Stores visible after commit, in program order  fence, dr4_mailbox              crw_stb_tb crw_stb          crw_protocol
         (5.1)
   F-30  Merge of back-to-back stores to one 64-bit     dr3_merge, merged_store_event   crw_stb_tb --               --
         word, seen as one event (5.1)
   F-93  Store over a 64-bit boundary performed lower   split_store_order               --         --               --
         half first (5.1)
   F-31  One write order per 32-bit word for all agents random_shared                   --         --               crw_protocol
         (5.2)
   F-32  FENCE with R in succ holds younger loads (5.3) fence, fence_r_atomic,          --         --               crw_protocol
                                                        fence_rw_atomic
   F-33  Atomics perform after commit and older stores, amo_lw, full_stb, lock_handoff  --         --               crw_protocol
         aq holds younger loads (5.3)
   ===== ============================================== =============================== ========== ================ ============

3.6 LR/SC and the guard
-----------------------

The LR/SC features are listed below.

.. table:: LR/SC and the guard

   ===== ============================================== =============================== ========== ================ ============
   No.   Feature (specification section)                Top-level                       Unit       Formal           Model
   ===== ============================================== =============================== ========== ================ ============
   F-34  Reservation set by LR, SC answers 0 or 1,      isa_lrsc, lrsc_dma              --         crw_amo          crw_protocol
         either clears it (5.4)
   F-35  Write of another agent clears the reservation  lrsc_dma, random_shared         --         crw_amo          crw_protocol
         (5.4)
   F-36  Write in the cycle of the LR is ordered before write_same_cycle                --         crw_amo          --
         it, in the cycle of the SC after it (5.4)
   F-37  Guard of 64 cycles holds the writes of other   lrsc_dma, r2_fence_w            --         crw_amo, crw_bxb crw_protocol
         agents (5.4)
   F-38  Guard ended by own SC, own write, own LR or    r2_fence_w, lock_handoff,       --         crw_amo          --
         expiry (5.4)                                   guard_own_write
   F-97  Held write granted after the guard end, by     guard_own_write,                --         --               --
         E + 3 for DMA and E + 6 for a store (5.4)      guard_held_worst
   F-99  Write behind a held write of its agent held by guard_next_write,               --         crw_amo          --
         one guard at most (5.4)                        guard_write_chain,
                                                        lrsc_write_stream
   F-100 LR in the cycle in which the other guard ends  guard_end_lr                    --         crw_amo          --
         arms its own guard (5.4)
   F-39  No arming over an active guard or a held       lr_same_cycle, lock_handoff,    --         crw_amo          crw_protocol
         write, same-cycle LRs alternate (5.4)          held_atomic_guard
   F-40  Constrained LR/SC loop succeeds within a bound lrsc_steady*, r2_guard_steady*, --         --               crw_protocol
         (5.4)                                          lrsc_write_stream,
                                                        lrsc_two_harts*
   ===== ============================================== =============================== ========== ================ ============

3.7 Requests on one resource
----------------------------

The outcomes of section 5.5 of the interface specification are listed below.

.. table:: Requests on one resource

   ===== ============================================== =============================== ========== ================ ============
   No.   Case                                           Top-level                       Unit       Formal           Model
   ===== ============================================== =============================== ========== ================ ============
   F-41  Load and older own store to the same bytes     dr1_drain, fwd_two_stores       crw_stb_tb --               crw_protocol
   F-42  Load and older own store with late data        fwd_two_stores                  crw_stb_tb --               crw_pipeline
   F-43  Load and older own unperformed atomic          amo_lw                          --         --               --
   F-44  Two harts on one bank in one cycle             latency, throughput,            --         crw_bxb          --
                                                        bank_rotation
   F-45  DMA and hart write to one word                 random_shared                   --         --               crw_protocol
   F-46  DMA write against a hart's LR/SC               lrsc_dma, lrsc_steady_dma       --         crw_amo          crw_protocol
   F-47  Other hart's store to a guarded granule        lrsc_steady, r2_fence_w         --         crw_bxb          crw_protocol
   F-48  Commit against the drain of the entry it would dr3_merge                       --         --               --
         merge into
   F-49  Commit and squash in one cycle                 squash                          crw_stb_tb --               crw_pipeline
   F-50  Squash and response in one cycle               squash, squash_with_request     --         --               --
   F-51  Two barrier operations                         barrier_wait                    --         --               --
   ===== ============================================== =============================== ========== ================ ============

3.8 PMP
-------

The PMP features are listed below.

.. table:: PMP

   ===== ============================================== =============================== ================ ================ ============
   No.   Feature (specification section)                Top-level                       Unit             Formal           Model
   ===== ============================================== =============================== ================ ================ ============
   F-52  TOR, NA4 and NAPOT, lowest entry decides       pmp, smepmp_modes,              crw_mpu_tb       --               --
         (6.2)                                          smepmp_two_harts
   F-53  Locked entries and the locked TOR below (6.3)  pmp, smepmp_locks               crw_mpu_tb       --               --
   F-54  U mode denied without a match, M mode only by  pmp, smepmp_modes               crw_mpu_tb       --               --
         locked entries, MML clear (6.2)
   F-55  Reserved R = 0, W = 1 stored without W while   pmp, smepmp_modes               crw_mpu_tb       --               --
         MML is clear (6.3)
   F-56  LR needs R, SC needs W, AMO needs both (6.2)   pmp, r2_dead_slot, smepmp_modes crw_mpu_tb       --               --
   F-57  CSR answer one cycle later with the old value, pmp, smepmp_*,                  crw_mpu_tb       --               --
         error for numbers outside the map (6.1)        pmp_upper_entries
   F-94  New PMP value applies from the request after   pmp_next_cycle,                 crw_mpu_tb       --               --
         the CSR request (6.1)                          smepmp_next_cycle
   F-58  Reset clears every entry and mseccfg (6.1, 9)  reset, smepmp_reset             crw_mpu_tb       --               --
   F-126 32 entries, entry 31 deciding a split access,  smepmp_split, smepmp_tor0       crw_mpu_tb       --               --
         TOR at entry 0 (6.2)
   F-127 mseccfg fields, MML and MMWP sticky until      smepmp_modes, smepmp_reset      crw_mpu_tb       --               --
         reset, mseccfgh reads 0 (6.1)
   F-128 MMWP denies M mode without a match (6.2)       smepmp_modes, smepmp_split,     crw_mpu_tb       --               --
                                                        smepmp_next_cycle
   F-129 Data access with MML set, every row of the     smepmp_modes, smepmp_tor0       crw_mpu_tb       --               --
         truth table in M and U mode (6.2)
   F-130 R = 0, W = 1 stored as written under MML (6.3) smepmp_modes, smepmp_next_cycle crw_mpu_tb       --               --
   F-131 RLB lifts both locks, RLB set refused while an smepmp_locks, smepmp_modes      crw_mpu_tb       --               --
         entry is locked (6.3)
   F-132 Refused pmpcfg byte under MML without RLB,     smepmp_locks                    crw_mpu_tb       --               --
         the other bytes of the write apply (6.3)
   F-133 Separate PMP state of the two harts (6)        smepmp_modes, smepmp_two_harts  --               --               --
   F-134 CSRs of entries 32 to 63 read as 0, ignore     pmp_upper_entries               crw_mpu_upper_tb --               --
         writes and answer without error, other numbers
         outside the map answer with an error (6.1)
   ===== ============================================== =============================== ================ ================ ============

3.9 Latency and throughput
--------------------------

The timing figures are listed below. Each measuring test prints a ``MEASURE``
line with the figure and its target.

.. table:: Latency and throughput

   ===== ============================================== =============================== ========== ================ ============
   No.   Feature (specification section)                Top-level                       Unit       Formal           Model
   ===== ============================================== =============================== ========== ================ ============
   F-59  Load-to-use of 2, also forwarded and           load_to_use                     --         --               --
         misaligned (7)
   F-60  Worst-case load latency of 8 (7)               latency, latency_amo,           --         crw_bxb          --
                                                        latency_ecc, r2_amo_window
   F-61  A waiting load keeps the issue slot (7)        latency, slot_busy              --         crw_ldq          --
   F-62  0.85 accesses per cycle per hart (7), every    throughput, throughput_widths   --         --               --
         mix including stores only with partial stores
   ===== ============================================== =============================== ========== ================ ============

3.10 AXI slave
--------------

The AXI slave features are listed below.

.. table:: AXI slave

   ===== ============================================== =============================== ========== ================ ============
   No.   Feature (specification section)                Top-level                       Unit       Formal           Model
   ===== ============================================== =============================== ========== ================ ============
   F-63  INCR and WRAP bursts of 1 to 16 beats, sizes 1 random_*, axi_wrap,             crw_axs_tb crw_axs          --
         to 8, INCR over a 4 KiB boundary, WLAST unused axi_incr_4k, axi_wlast
         (8)
   F-64  Narrow transfers and write strobes (8)         random_*, r2_guard_steady_dma,  crw_axs_tb --               --
                                                        axi_strobes, axi_wrap
   F-65  Four reads in order, writes in order, B after  random_*, axi_stall, axi_mix    crw_axs_tb crw_axs          --
         the last beat (8)
   F-66  RREADY and BREADY low without loss (8)         random_*, axi_stall, axi_mix    crw_axs_tb --               --
   F-67  SLVERR and DECERR cases, zero read data (8)    axi_slverr, axi_decerr,         crw_axs_tb --               --
                                                        axi_mix
   F-68  Exclusive access answered OKAY (8)             axi_exclusive                   crw_axs_tb --               --
   ===== ============================================== =============================== ========== ================ ============

3.11 Reset
----------

The reset features are listed below.

.. table:: Reset

   ===== ============================================== =============================== ========== ================ ============
   No.   Feature (specification section)                Top-level                       Unit       Formal           Model
   ===== ============================================== =============================== ========== ================ ============
   F-69  Every ready and valid output low from r + 2 to every test                      crw_axs_tb --               --
         the end of the second cycle after reset (9)
   F-70  Queues emptied, ops dropped without a response reset, reset_late, axi_reset    crw_stb_tb --               --
         (9)
   F-71  TCM contents kept across a reset in mid-write  r2_reset_write, reset,          crw_axs_tb --               --
         (9)                                            axi_reset
   F-95  Write granted at reset completes, ungranted    reset_exact, reset_commit,      --         --               --
         write dropped, commit in r taken (9)           reset_async_late
   F-135 Transfers shown taken in r and r + 1 taken,    reset_async_late, reset_commit  --         --               --
         responses there real (9)
   F-96  AMO granted in r carried out, in r + 1 dropped reset_exact                     --         --               --
         whole (9)
   F-136 rst_ni falling in the instant of a request     reset_with_request,             --         --               --
         that moves ready, the ports working on in r    reset_with_inputs
         and r + 1 (3.1, 4.2, 9)
   F-72  First request accepted by the third cycle, a   reset, axi_reset_first          crw_axs_tb --               --
         request may come in the first cycle (9)
   F-73  Start from random register state (9)           rand_init                       --         --               --
   ===== ============================================== =============================== ========== ================ ============

3.12 Requirements and design review cases
-----------------------------------------

The invariants and corner cases of the requirements and the cases DR-1 to
DR-10 of the design review are listed below. For DR-9 the last column names
``make pnr``, which times the reset path through the flop clears to the SRAM
pins.

.. table:: Requirements and design review cases

   ===== ========================================================= ==================================== ===============
   No.   Case                                                      Top-level                            Other
   ===== ========================================================= ==================================== ===============
   F-74  Every tag answered once, denied access returns no data    every test                           --
   F-75  One write order per word for every agent                  random_*, rand_init, model_litmus    crw_protocol
   F-76  No committed store lost or duplicated, no squashed store  closing read-back of every test      crw_stb,
         in a bank                                                                                      crw_protocol
   F-77  Misaligned word over a bank and PMP boundary, upper       pmp, smepmp_split                    crw_mpu_tb
         half denied
   F-78  Halfword load over two buffered stores of two widths      fwd_two_stores                       crw_stb_tb
   F-79  Squash in the cycle a store is committed                  squash                               crw_stb_tb
   F-80  DMA write to the granule between LR and SC                lrsc_dma                             crw_protocol
   F-81  Full store buffer with FENCE and AMO.rl, bank hammered    full_stb                             --
   F-82  DR-1 load against the drain of its own older store        dr1_drain, random_shared             crw_pipeline
   F-83  DR-2 read and write of an AMO around other grants           amo_lw, amo_lrsc_counter             crw_bank
   F-84  DR-3 commit in the head's grant cycle                     dr3_merge                            crw_pipeline,
                                                                                                        crw_protocol
   F-85  DR-4 own drain behind own polling loads                   dr4_mailbox, dr4_mailbox_dma         crw_bxb
   F-86  DR-5 same-cycle LRs to one granule                        lr_same_cycle                        crw_amo,
                                                                                                        crw_protocol
   F-87  DR-6 lock hand-off under the guard                        lock_handoff                         crw_protocol
   F-98  Held SC or AMO against repeated LRs of the guard's hart   held_atomic_guard                    crw_amo
   F-88  DR-7 latency with AMOs of the other hart                  latency, latency_amo, r2_amo_window  crw_bxb,
                                                                                                        crw_ldq
   F-89  DR-8 misaligned load in one issue slot                    load_to_use, latency                 --
   F-90  DR-9 words kept across reset in mid-traffic               r2_reset_write, reset, reset_late,   ``make pnr``
                                                                   reset_async_late
   F-91  DR-10 store-heavy throughput                              throughput, throughput_widths        --
   ===== ========================================================= ==================================== ===============

3.13 Bound assertions
---------------------

The handshake, queue and reset assertions of the bound checkers are listed
below. Each failed on a one-line fault planted in a copy of the RTL, or of
the testbench where the testbench drives the signal, in the test named, and
the copies were not kept. The checkers count the first reset after a random
start one edge late, because a disable condition reads the reset after the
clock edge while the properties sample the state before it.

.. table:: Bound assertions

   ===== ================================== ================================================ ==========================
   No.   Checker and assertions             Rule (specification section)                     Planted fault seen in
   ===== ================================== ================================================ ==========================
   A-01  crw_top_chk a_req_stays            Hart request held with its payload until         random_private (testbench
                                            accepted, withdrawn only in a squash cycle or in fault)
                                            reset (4.2, 9)
   A-02  crw_top_chk a_req_closed,          No request, CSR request or AXI transfer accepted reset, axi_reset_first
         a_axi_closed                       while the synchronized reset is low (9)
   A-03  crw_top_chk a_hart_quiet,          Every ready and valid output low while the       reset, reset_late,
         a_axi_quiet                        synchronized reset is low (9)                    reset_exact, axi_reset
   A-04  crw_top_chk a_ar_stays,            AXI address and write data held until accepted,  axi_stall (testbench
         a_aw_stays, a_w_stays              except in reset (8, 9)                           fault)
   A-05  crw_agu_chk a_req_stays,           Request withdrawn at the unit only by a squash   random_private, reset
         a_req_closed                       or the unit reset two cycles later, nothing
                                            accepted in unit reset
   A-06  crw_axs_chk m_ar_stays,            AXI request withdrawn only when the unit reset   axi_stall (testbench
         m_aw_stays, m_w_stays              follows                                          fault)
   A-07  crw_agu_chk a_lane_stays           Load word offered until granted unless squashed  latency
                                            or waiting (4.7)
   A-08  crw_agu_chk a_atom_slot_stays      Committed atomic keeps the slot until granted or latency_amo
                                            held (4.7)
   A-09  crw_stb_chk a_lane_stays,          Store half offered until granted with its        random_private
         a_lane_stable, a_lane_bytes,       address, bytes change only by a merge (5.1, 5.6)
         a_atom_stays
   A-10  crw_stb_chk a_split_order          Upper write of a store over a 64-bit boundary    split_store_order
                                            granted after every word of the lower write
                                            (5.1)
   A-11  crw_bxb_chk a_reset_quiet          No lane offer, grant or bank request in reset    axi_reset
                                            (9)
   A-12  crw_bxb_chk a_rr_legal,            Round robin per bank (5.6)                       random_shared
         a_rr_moves, a_rr_keeps
   A-13  crw_ldq_chk a_free_idx             Free index names a free entry                    ldq_full
   A-14  crw_axs_chk a_arq_*, a_awq_*,      Queue counts and pointers agree, no overflow or  axi_mix, axi_stall,
         a_wbuf_*, a_rbuf_*, a_bq_*,        underflow, outstanding bursts within limits (8)  axi_strobes, crw_axs_tb
         a_rd_outst, a_wr_outst
   A-15  crw_ram_chk a_ram_settled          An SRAM input of a bank changes only in the      reset, reset_async_late
                                            instant of a rising clock edge or of a change of (rst_ni gating a bank
                                            a port input other than rst_ni (9)               request)
   A-16  crw_top_chk a_raw_reset_output,    An output moves only in the instant of a rising  reset_async_late, reset
         a_output_registered                clock edge, and X_req_ready also in an instant   (rst_ni gating a ready),
                                            in which the op, address, aq, pred or succ of    squash (squash gating a
                                            its hart's request changes. The first assertion  response valid), axi_mix
                                                                                             (AWVALID path to AWREADY)
                                            judges the instants of a fall or rise of rst_ni,
                                            the second every other instant (3.1, 4.2, 9)
   ===== ================================== ================================================ ==========================

3.14 Error correction and fill-ahead
------------------------------------

The features of the SECDED change and of fill-ahead are listed below. The
crossbar proofs named here were complete before fill-ahead and are being
extended for it (section 2.3). Every top-level test also checks the error
state of every word it reads through the reference model.

.. table:: Error correction and fill-ahead

   ===== ============================================== =============================== =========== ================ ============
   No.   Feature (specification section)                Top-level                       Unit        Formal           Model
   ===== ============================================== =============================== =========== ================ ============
   F-101 SECDED code, one flipped bit corrected, two    ecc_ops_ce, ecc_ops_ue          crw_bank_tb crw_ecc_code     --
         detected, poison read as a UE (10.1)
   F-102 Load and misaligned load over a CE or a UE,    ecc_ops_ce, ecc_ops_ue,         --          crw_bxb          --
         fault 5 with zero data (10.3, 10.5)            ecc_kept_ue
   F-103 Partly and fully forwarded load over a CE or a ecc_ops_ce, ecc_ops_ue          --          --               --
         UE (10.5)
   F-104 LR over a CE or a UE, reservation and guard    ecc_ops_ce, ecc_ops_ue          --          crw_amo, crw_bxb --
         end in its response cycle (5.4, 10.5)
   F-105 SC and whole store over a CE or a UE write a   ecc_ops_ce, ecc_ops_ue          crw_bank_tb crw_bank         --
         fresh codeword (10.4)
   F-106 AMO over a CE returns the corrected old value, ecc_ops_ce, ecc_ops_ue          crw_bank_tb crw_bank,        --
         over a UE writes nothing, faults 7 and counts                                              crw_amo
         as a write (10.4, 10.5)
   F-107 Partial store over a CE merged, over a UE      ecc_ops_ce, ecc_ops_ue          crw_bank_tb crw_bank         --
         written poisoned and kept until a whole-word
         write (10.4)
   F-108 Store made whole by a merge after its fill     ecc_merge_whole_over_ue         crw_bank_tb crw_bank         --
         written clean over a UE (10.4)
   F-109 DMA read beat over a CE or a UE, SLVERR and    ecc_ops_ce, ecc_ops_ue          crw_axs_tb  crw_bxb          --
         zero data for that beat (8, 10.3)
   F-110 DMA partial and whole write beats over a UE,   ecc_ops_ue                      crw_axs_tb  crw_bxb          --
         poison and SLVERR on B (8, 10.4)
   F-111 Fill and write grants, write grant from the    latency_ecc, guard_held_worst,  crw_bank_tb crw_bxb,         --
         second cycle after the fill, each within two   slot_busy,                                  crw_bank
         grants to others (5.6, 10.4)                   ecc_s2_scrub_after_fill
   F-112 Write between the fill and the write grant     random_shared,                  crw_bank_tb crw_bank         --
         included in the write (10.4)                   ecc_s1_store_loading
   F-113 Scrub reads in idle bank cycles, interval, row ecc_scrub_pass,                 crw_ecc_tb, crw_bank         --
         order, PASSES (10.6)                           ecc_s2_scrub_after_amo,         crw_bank_tb
                                                        ecc_s2_scrub_after_fill
   F-114 Write-back of a corrected word in an idle      ecc_s1_amo_writeback,           crw_bank_tb crw_bank         --
         cycle, emptied by a write to its word or in    ecc_s1_store_loading,
         its loading cycle (10.7)                       ecc_s1_init_pending,
                                                        ecc_writeback_hit, ecc_ops_ce
   F-115 Initialization of 4096 rows, nothing granted,  ecc_init_random,                crw_ecc_tb, crw_bxb,         --
         requests wait, INIT read and write while it    ecc_init_traffic,               crw_bank_tb crw_bank
         runs (10.8)                                    ecc_s1_init_pending
   F-116 Undefined power-up contents read as data, CE   ecc_init_random                 --          --               --
         or UE (10.2)
   F-117 Injection per hart on its next write, DONE and ecc_inject, ecc_s4_inject_both  crw_ecc_tb, crw_bxb,         --
         ARM, even word, none on a poisoned write or an                                 crw_bank_tb crw_bank
         AMO over a UE (10.11)
   F-118 ECC registers, fields, access, error for       ecc_csr_same_cycle, ecc_ops_ce  crw_ecc_tb  --               --
         unused numbers, both harts writing in one
         cycle (10.9)
   F-119 Error record and counters from t + 3, lowest   ecc_ops_ce, ecc_ops_ue,         crw_ecc_tb  --               --
         bank, UE over CE, OVF, write applied first     ecc_scrub_pass
         (10.10)
   F-120 Interrupt ecc_irq from t + 4, lowered two      ecc_ops_ce, ecc_ops_ue          crw_ecc_tb  --               --
         cycles after a clear (3.4, 10.10)
   F-121 Reset of the ECC state, a write granted in r   ecc_reset, reset_exact,         crw_ecc_tb, --               --
         or r + 1 completes, a fill without its write   reset_commit                    crw_bank_tb
         dropped, initialization stopped (9, 10.12)
   F-122 Barrier and slot of a committed LR or AMO that ecc_aq_fault_barrier            --          --               --
         answers with a UE fault (4.2)
   F-123 Fill-ahead FILL of a later committed store,    throughput_widths, random_*     crw_stb_tb  crw_bxb          --
         lowest request of its hart, not held by a
         guard (5.6)
   F-124 Store whose fill was made ahead written in the fill_ahead_write_cycle,         --          crw_bxb          --
         cycle after the previous write of its hart     throughput_widths
         (5.6)
   F-125 Candidates behind an LR, SC or AMO at the head frel_refill                     crw_stb_tb  crw_bxb          --
         (5.6)
   F-126 Second store written with the last word of the pair_timing, pair_lost_half,    --          --               --
         oldest at another idle bank, never seen before pair_split
         it (5.6)
   F-127 Seconds of both harts at one bank, a second at pair_banks, pair_timing         --          --               --
         the oldest's bank or without its fill (5.6)
   F-128 Fill made ahead of the commit, kept as a read  pair_squash_fill, pair_merge,   --          --               --
         after a squash, none for a faulting store      pair_fault_fill
         (5.6, 10.3)
   F-129 Second of a pair held by a guard, a pair       pair_guard                      --          --               --
         clearing a reservation (5.4)
   F-130 Injection on the older store of a pair (10.11) pair_inject                     --          --               --
   F-131 Both writes of a pair at reset, access in the  pair_reset                      --          --               --
         first cycle after reset (9)
   ===== ============================================== =============================== =========== ================ ============

4. Cover points
===============

The cover points are the ``cover property`` statements of the eleven bound
checkers and of the PMP unit testbench ``crw_mpu_tb``. There are 171
statements, 134 in the checkers and 37 in the testbench. The top-level build
holds 605 instances of the checker statements, and ``crw_mpu_tb`` holds one
instance of each of its own. A checker bound into a per-hart unit has two
instances and the bank checker eight. A statement inside a generate loop has
one instance per loop value, so a crossbar point in the bank and hart loops
has 16. The testbench has no covergroups, and the proof harnesses hold their
own cover points (section 2.4).

The simulator of ``make test`` does not report cover hits, so they are
counted by ``make coverage``, which fails if a statement is never hit. A
statement counts as hit when any instance of it is hit in any build of the
run. The AXI slave, bank, store-buffer, ECC and PMP unit testbenches bind the
same checkers as the top level, and their hits count as well. The PMP unit
testbench also fails by itself if one of its points is never reached.

The last run of ``make coverage`` of record is that of section 7.1. Its
checkers held the 171 statements of the table below, and it hit every one
of them, C-118 (``c_pair_with_lr``), C-143 (``c_claim_arms``) and C-144
(``c_claim_blocks``) included. The point ``c_frel_refill`` (a fill register
filled again in the cycle after its release) has been taken out of the
crossbar checker, because no sequence under the fill rules of section 5.6 of
the interface specification reaches it (section 6). The two lines of
``rtl/`` that the run did not reach are the default arm of the class ready
select in crw_agu, which only an operation code outside the table of
section 3.2 selects, and the
turn between two LR claims taken in one cycle in crw_amo, which the crw_amo
proof (``a_claim_take``) covers.

C-128 (``c_refill``) is the same event seen at the bank. In the top-level
build it is not expected to be hit for the reasons of section 6, and the
bank unit testbench, which drives releases and fills directly, is the only
known source of its hits. Rows C-26, C-27 and C-67 named ``c_fill_late``,
``c_shift_filled`` and ``c_pf_head_leaves``, which were taken out of the
checkers with the per-slot fill registers, and their numbers are left
unused. The cover points are listed below.

.. table:: Cover points

   ===== ============ ====================== ===== =============================================================
   No.   Checker      Cover point            Inst. Event
   ===== ============ ====================== ===== =============================================================
   C-01  crw_agu_chk  c_split_load           2     New misaligned load granted at both banks at once
   C-02  crw_agu_chk  c_half_granted         2     One word of a split load granted, the other replays
   C-03  crw_agu_chk  c_retry                2     A load replays three cycles in a row
   C-04  crw_agu_chk  c_atom_slot            2     Issue slot given to a committed atomic
   C-05  crw_agu_chk  c_fault                2     Fault response
   C-06  crw_agu_chk  c_squash_response      2     Response in the cycle of a squash that removes its tag
   C-07  crw_amo_chk  c_tie                  1     LRs of both harts to one granule granted in one cycle
   C-08  crw_amo_chk  c_same_cycle_write     1     LR of hart 0 and a DMA write to its granule in one cycle
   C-09  crw_axs_chk  c_rready_low           1     Read data stalled by RREADY with the read buffer full
   C-10  crw_axs_chk  c_both_halves_split    1     DMA beat with both halves offered and one granted
   C-11  crw_axs_chk  c_read_ue              1     Read beat answered SLVERR for a UE
   C-12  crw_axs_chk  c_write_poison         1     B answered SLVERR for a poisoned write
   C-13  crw_bank_chk c_fill_merge           8     FILL followed two cycles later by its MERGE
   C-14  crw_bank_chk c_fill_amo             8     FILL followed two cycles later by its AMO
   C-15  crw_bank_chk c_write_in_load        8     Write to the row of a FILL in the cycle after it
   C-16  crw_bank_chk c_poison               8     MERGE written poisoned
   C-17  crw_bank_chk c_whole_over_ue        8     MERGE with a whole mask over a fill with a UE
   C-18  crw_bank_chk c_amo_ue               8     AMO over a fill with a UE
   C-19  crw_bank_chk c_wb_write             8     Write-back made
   C-20  crw_bank_chk c_wb_cancel            8     Write-back register emptied by a write to its row
   C-21  crw_bank_chk c_scrub                8     Scrub read made
   C-22  crw_bank_chk c_init_follow          8     Initialization write while a fill register is valid
   C-23  crw_bank_chk c_inj                  8     Write with a two-bit injection
   C-24  crw_bank_chk c_read_after_w         8     Read of a row in the cycle after a write to it
   C-25  crw_bxb_chk  c_fill_write           6     Half written two cycles after its FILL
   C-28  crw_bxb_chk  c_cand_fill            16    FILL granted to a fill-ahead candidate
   C-29  crw_bxb_chk  c_give_way             16    Drain half waits while the own load is granted
   C-30  crw_bxb_chk  c_own_turn             16    Load passes the drain half of a full buffer after its turn
   C-31  crw_bxb_chk  c_three_way            8     All three agents offer at one bank
   C-32  crw_bxb_chk  c_init_offer           8     Agent offer at a bank during an initialization
   C-33  crw_bxb_chk  c_inj                  2     Injection of a hart applied
   C-34  crw_bxb_chk  c_lr_ue                2     LR returns a UE
   C-35  crw_bxb_chk  c_held_store           1     Store-lane write held by a guard
   C-36  crw_bxb_chk  c_held_dma             1     DMA write held by a guard
   C-37  crw_bxb_chk  c_poison               1     DMA half written poisoned
   C-38  crw_ecc_chk  c_scrub_wrap           8     Scrub read of row 4095
   C-39  crw_ecc_chk  c_inj_applied          2     Injection applied
   C-40  crw_ecc_chk  c_inj_write_same_cycle 2     Injection applied in the cycle of an eccinj write
   C-41  crw_ecc_chk  c_init_done            1     Initialization ends
   C-42  crw_ecc_chk  c_both_writes          1     Both harts write one ECC register in one cycle
   C-43  crw_ecc_chk  c_several_err          1     Errors of several banks in one cycle
   C-44  crw_ecc_chk  c_clear_and_err        1     Clearing write of eccrec and an error in one cycle
   C-45  crw_ecc_chk  c_irq                  1     ecc_irq high
   C-46  crw_ecc_chk  c_ce_saturated         1     CE found with CECOUNT saturated
   C-47  crw_ldq_chk  c_full                 2     All eight load-queue entries in use
   C-48  crw_ldq_chk  c_wait_load            2     Load waits on an older load after a BK hazard
   C-49  crw_ldq_chk  c_two_ready            2     Two or more loads ready to replay
   C-50  crw_ldq_chk  c_keep                 2     Granted word kept for a split load
   C-51  crw_mpu_chk  c_upper_only           2     Split access with only the upper word denied
   C-52  crw_mpu_chk  c_lower_only           2     Split access with only the lower word denied
   C-53  crw_mpu_chk  c_m_denied_inside      2     M-mode access denied inside the window
   C-54  crw_mpu_chk  c_u_allowed            2     U-mode access allowed
   C-55  crw_mpu_chk  c_csr_error            2     CSR answer with error
   C-56  crw_ord_chk  c_fence_loads          2     FENCE R barrier set with loads in the queue
   C-57  crw_ord_chk  c_block                2     Load held by the barrier
   C-58  crw_ord_chk  c_release              2     Barrier released
   C-59  crw_stb_chk  c_merge                2     Committed store merged
   C-60  crw_stb_chk  c_merge_run            2     Three merges in a row
   C-61  crw_stb_chk  c_split_drain          2     Drain halves granted in two cycles
   C-62  crw_stb_chk  c_commit_and_squash    2     Commit and squash in one cycle
   C-63  crw_stb_chk  c_squash_dead          2     Squash with a dead slot in the buffer
   C-64  crw_stb_chk  c_full                 2     Full buffer with the store lane busy
   C-65  crw_stb_chk  c_fwd_wait             2     Load waits on a store entry
   C-66  crw_stb_chk  c_pf_all               2     Both fill-ahead candidates valid
   C-68  crw_stb_chk  c_pf_after_atomic      2     Candidate 0 valid behind an atomic head
   C-69  crw_stb_chk  c_amo_follows_amo      2     AMO on the lane one or two cycles after an AMO grant
   C-70  crw_wb_chk   c_two_word_load        2     Split load answered without fault
   C-71  crw_wb_chk   c_split_sources        2     Split load with bank data and forwarded bytes
   C-72  crw_wb_chk   c_load_ue              2     Load answered with a fault for a UE
   C-73  crw_wb_chk   c_kept_ue              2     Split load faulted by the UE of its kept word
   C-74  crw_wb_chk   c_ue_forwarded         2     Load over a UE word with every byte forwarded
   C-75  crw_wb_chk   c_amo_ue               2     AMO answered with a fault for a UE
   C-76  crw_bank_chk c_scrub_ce             8     Scrub read finds a CE (ecc_scrub_pass)
   C-77  crw_bank_chk c_scrub_ue             8     Scrub read finds a UE (ecc_scrub_pass)
   C-78  crw_bank_chk c_wb_loaded            8     Write-back register loaded (ecc_writeback_hit)
   C-79  crw_bxb_chk  c_whole_store_over_ce  4     Whole store written over a word with a CE (ecc_ops_ce)
   C-80  crw_bxb_chk  c_whole_store_over_ue  4     Whole store written over a UE (ecc_ops_ue)
   C-81  crw_bxb_chk  c_sc_over_ce           4     SC written over a word with a CE (ecc_ops_ce)
   C-82  crw_bxb_chk  c_sc_over_ue           4     SC written over a UE (ecc_ops_ue)
   C-83  crw_bxb_chk  c_partial_store_ce     4     Partial store merged after a fill with a CE (ecc_ops_ce)
   C-84  crw_bxb_chk  c_partial_store_ue     4     Partial store merged over a fill with a UE (ecc_ops_ue)
   C-85  crw_bxb_chk  c_amo_ce               4     AMO written after a fill with a CE (ecc_ops_ce)
   C-86  crw_bxb_chk  c_dma_read_ce          2     DMA read half finds a CE (ecc_ops_ce)
   C-87  crw_bxb_chk  c_dma_whole_over_ce    2     Whole DMA half written over a word with a CE (ecc_ops_ce)
   C-88  crw_bxb_chk  c_dma_whole_over_ue    2     Whole DMA half written over a UE (ecc_ops_ue)
   C-89  crw_bxb_chk  c_dma_partial_write_ce 2     Partial DMA half merged after a fill with a CE (ecc_ops_ce)
   C-90  crw_bxb_chk  c_hart_fill_vs_hart    16    FILL of a hart, other hart offers a write there (latency_ecc)
   C-91  crw_bxb_chk  c_hart_fill_vs_dma     16    FILL of a hart, DMA port offers a write there (latency_ecc)
   C-92  crw_bxb_chk  c_hart_write_vs_hart   16    Hart write grant, other hart offers a write (latency_ecc)
   C-93  crw_bxb_chk  c_hart_write_vs_dma    16    Hart write grant, DMA port offers a write (latency_ecc)
   C-94  crw_bxb_chk  c_dma_fill_vs_hart     8     DMA FILL while a hart offers a write there (latency_ecc)
   C-95  crw_bxb_chk  c_dma_write_vs_hart    8     DMA write grant while a hart offers a write (latency_ecc)
   C-96  crw_ecc_chk  c_scrub_pass           1     Every bank has read row 4095, a pass ends (ecc_scrub_pass)
   C-97  crw_ecc_chk  c_passes_read          1     eccscrub read with PASSES above 0 (ecc_scrub_pass)
   C-98  crw_ecc_chk  c_inj_single_hart0     1     Single-bit injection of hart 0 applied (ecc_inject)
   C-99  crw_ecc_chk  c_inj_double_hart0     1     Two-bit injection of hart 0 applied (ecc_inject)
   C-100 crw_ecc_chk  c_inj_single_hart1     1     Single-bit injection of hart 1 applied (ecc_inject)
   C-101 crw_ecc_chk  c_inj_double_hart1     1     Two-bit injection of hart 1 applied (ecc_inject)
   C-102 crw_wb_chk   c_load_ce              2     Load answered with a corrected word (ecc_ops_ce)
   C-103 crw_wb_chk   c_misaligned_ce        2     Split load answered with a corrected word (ecc_ops_ce)
   C-104 crw_wb_chk   c_misaligned_ue        2     Split load answered with a fault for a UE (ecc_ops_ue)
   C-105 crw_wb_chk   c_fwd_load_ce          2     Partly forwarded load with a corrected word (ecc_ops_ce)
   C-106 crw_wb_chk   c_fwd_load_ue          2     Partly forwarded load faulted by a UE (ecc_ops_ue)
   C-107 crw_wb_chk   c_lr_ce                2     LR answered with a corrected word (ecc_ops_ce)
   C-108 crw_mpu_chk  c_mml_set              2     Access checked with MML set
   C-109 crw_mpu_chk  c_mmwp_m_denied        2     M-mode access denied with MMWP set
   C-110 crw_mpu_chk  c_rlb_locked           2     RLB set while entry 0 is locked
   C-111 crw_mpu_tb   c_mml_m_0000 to 1111   1     Check decided under MML by an entry of each L R W X value in
                                                   M mode, one statement per value
   C-112 crw_mpu_tb   c_mml_u_0000 to 1111   1     The same in U mode
   C-113 crw_mpu_tb   c_mmwp_deny            1     M-mode check without a match denied by MMWP
   C-114 crw_mpu_tb   c_rlb_unlock           1     Write to a locked entry or the pmpaddr below a locked TOR
                                                   applied under RLB
   C-115 crw_mpu_tb   c_rlb_refused          1     mseccfg write of RLB = 1 refused with an entry locked
   C-116 crw_mpu_tb   c_refused              1     pmpcfg byte refused under MML without RLB
   C-117 crw_mpu_tb   c_split31              1     Split access with a word decided by entry 31
   C-118 crw_amo_chk  c_pair_with_lr         1     LR of hart 0 and the second of a pair of hart 1 to its granule
                                                   granted in one cycle (pair_with_lr)
   C-119 crw_amo_chk  c_pair_breaks          1     Second write of a pair of hart 1 to the granule reserved by
                                                   hart 0
   C-120 crw_bank_chk c_two_regs_h0          8     Both fill registers of hart 0 valid
   C-121 crw_bank_chk c_two_regs_h1          8     Both fill registers of hart 1 valid
   C-122 crw_bank_chk c_second_write         8     Write of a second entry
   C-123 crw_bank_chk c_second_merge         8     Second entry written as a MERGE
   C-124 crw_bank_chk c_hold_wb              8     Pending write-back kept out of an idle cycle by hold
   C-125 crw_bank_chk c_hold_scrub           8     Due scrub read kept out of an idle cycle by hold
   C-126 crw_bank_chk c_release_held         8     Release of a fill register that holds a fill
   C-127 crw_bank_chk c_release_load         8     Release of a fill register in the cycle its fill loads
   C-128 crw_bank_chk c_refill               8     FILL into a register released in the cycle before
   C-129 crw_bxb_chk  c_frel                 32    Release of a fill register of a hart
   C-130 crw_bxb_chk  c_both_seconds         16    Second entries of both harts offered at one bank
   C-131 crw_bxb_chk  c_both_one_written     16    Second entries of both harts offered at one bank, one written
   C-132 crw_bxb_chk  c_second_busy_bank     16    Second entry at a bank with an agent offer when its head ends
   C-133 crw_bxb_chk  c_pair_written         2     Second write of a hart granted
   C-134 crw_bxb_chk  c_pair_split           2     Both halves of a second entry granted in one cycle
   C-135 crw_stb_chk  c_release              2     Register given up with a fill released
   C-136 crw_stb_chk  c_pair_written         2     Second entry written with the head
   C-137 crw_stb_chk  c_pair_both_freed      2     Second entry written with both its halves then done
   C-138 crw_stb_chk  c_pair_second_left     2     Second entry written with a half still to drain
   C-139 crw_stb_chk  c_fill_before_commit   2     Candidate FILL granted before its store commits
   C-140 crw_stb_chk  c_fill_handover        2     Store merged at commit holds a fill that its target lacks
   C-141 crw_stb_chk  c_youngest_gives_up    2     Youngest holder gives up its fill register
   C-142 crw_stb_chk  c_squash_holder        2     Squash of an entry that holds a fill register
   C-143 crw_amo_chk  c_claim_arms           1     LR of hart 0 to the granule it claims, with no active guard of
                                                   hart 1 and no waiting write on it
   C-144 crw_amo_chk  c_claim_blocks         1     LR of hart 1 to a granule that hart 0 claims
   ===== ============ ====================== ===== =============================================================

5. Features without a test
==========================

The features of sections 3.1 to 3.13 have a check that aims at them. Of
section 3.14 the following has no top-level test that aims at it:

* The round-robin order at a bank after a pair write, and the choice
  between the seconds of both harts at one bank. A pair write takes no turn,
  which the ports show only through the grants of later requests at that
  bank, and ``pair_banks`` checks the values and the write bounds of such
  rounds but not which hart was written first.
* The fill registers given up by a younger store to an older one and the
  fill handed over by a store merged at its commit. The ports show a fill
  only through the error it finds, and ``pair_merge`` plants no error. The
  rounds of ``pair_timing`` with two stores to one word plant errors, but
  there the later store takes no register, so nothing is handed over. A
  younger store at a bank fills only while every older word there that
  needs a fill holds a register, and the crossbar grants the older
  candidate of a bank first. By that reasoning, which no proof backs,
  neither a register given up with its fill to an older word nor the
  first-cycle FILL wait of the oldest store occurs at the ports. The drain
  plans of both planner tests count these cases and found none.
* The upper half of an oldest store written after its lower half, with the
  second in the upper half's cycle, at the ports. ``pair_lost_half`` reads
  the write cycles from the RAM and requires the case there, but the
  misaligned loads of hart 1, which would show it at the ports, saw it in
  no round.

6. Known failures
=================

No test is listed in ``dv/tests/known_issues.list``, and the three protocol
models pass (section 2.5). The test
``frel_refill`` was listed while its plan read section 5.6 of the interface
specification as letting the stores behind a late-committed AMO fill ahead
before its commit. The section now states that the word of an older AMO
needs a fill whether it is committed or not, and that the AMO holds a fill
register from the cycle after its commit. Under that text the test passes
at seed 900 with the fills in c + 1, c + 2 and c + 4 in all 24 rounds.

The tests ``throughput`` and ``throughput_widths`` were listed there while
their mixes of stores only missed the throughput target of section 7 of the
interface specification. On the design with the pair write and fill-ahead
both pass at their listed seeds with every checker and simulation property
bound, and they were taken out of the list. Both tests, and ``latency``,
``latency_amo`` and ``latency_ecc``, fail when a figure misses its target.

7. Runs behind this plan
========================

7.1 Release 1.4.1 run
---------------------

Release 1.4.1 (the output and SRAM timing assertions judged by instant, the
AXI master driving 1 ns after the edge, and the tests of a reset in the
instant of a request) was run on a machine with 8 cores. ``.ci/run`` ran the
six CI targets side by side on a clean clone of the release commit with an
empty HOME and only the search path in the environment, in 723 s in all.
``make synth`` ran on the same commit for its netlist tests, which build the
testbench of ``dv/tb``. The RTL, constraints, layout settings, proofs and
models are those of release 1.4, so ``make pnr`` and ``make model`` were not
run again, and their figures are those of section 7.2. The result of each
target is listed below.

.. table:: Release 1.4.1 run

   ================= =============================================================== ==========
   Target            Result                                                          Time
   ================= =============================================================== ==========
   ``make lint``     Passed                                                          35 s
   ``make elab``     Passed                                                          1 s
   ``make test``     199 of 199 tests passed (180 top-level, 19 unit), none listed   371 s
                     as a known failure, no order error
   ``make formal``   26 of 26 tasks passed, each within its limit of 540 s           417 s
   ``make coverage`` Lines 99.9 % (2,271 of 2,273) and branches 99.7 % (1,982 of     723 s
                     1,988) of ``rtl/``, 171 of 171 cover points
   ``make mutants``  40 of 41 rows killed, 1 waived (M30)                            194 s
   ``make synth``    Worst slack +0.59 ns at the slow corner, 147,932 cells, no      53 s
                     timing path from ``rst_ni`` to an SRAM pin, netlist reset check
                     and the five netlist tests passed
   ================= =============================================================== ==========

In ``make test`` the reference model named the write behind 1,369,669
reads in 9,312,764 order checks, with no order error, and left 1,925 reads
undecided. The worst-case load latency was 7 cycles in ``latency``,
``latency_amo`` and ``latency_ecc``, and the throughput figures were those
of the README, each above the target of section 7 of the interface
specification.

7.2 Release 1.4 run
-------------------

Release 1.4 (the LR claim and the port gating by the synchronized reset) was
run on a machine with 8 cores. ``.ci/run`` ran the six CI targets side by
side on a clean clone with an empty HOME and only the search path in the
environment, in 744 s in all. ``make pnr``, which runs
``make synth`` first, ran on a clean clone of an earlier commit with the
same RTL, constraints, layout settings and tool scripts. The commits between
them change checkers, tests and documents only, and the commits after the CI
run change documents and the protocol model only. ``make model``, which
runs outside CI, ran on the later commit with the progress bound of the
protocol model (section 2.5). The result of each target is listed below.

.. table:: Release 1.4 run

   ================= =============================================================== ==========
   Target            Result                                                          Time
   ================= =============================================================== ==========
   ``make lint``     Passed                                                          37 s
   ``make elab``     Passed                                                          1 s
   ``make test``     191 of 191 tests passed (172 top-level, 19 unit), none listed   411 s
                     as a known failure, no order error
   ``make formal``   26 of 26 tasks passed, each within its limit of 540 s           434 s
   ``make coverage`` Lines 99.9 % (2,271 of 2,273) and branches 99.7 % (1,982 of     744 s
                     1,988) of ``rtl/``, 171 of 171 cover points
   ``make mutants``  40 of 41 rows killed, 1 waived (M30)                            229 s
   ``make model``    crw_protocol passed with 401,155 states, crw_pipeline with      284 s
                     113,489 states and crw_fill with 1,186,840 states, each within
                     its limit of 300 s
   ``make synth``    Worst slack +0.59 ns at the slow corner, 147,932 cells, no      with pnr
                     timing path from ``rst_ni`` to an SRAM pin, netlist reset check
                     and the five netlist tests passed
   ``make pnr``      Every net routed, no router DRC violation, setup and hold met   436 s
                     at both corners (+0.505 and +0.391 ns slow, +5.313 and +0.160
                     ns fast), reset to the SRAM pins +0.510 ns, no timing path
                     from ``rst_ni`` to an SRAM pin at either corner, equivalence
                     proved (exit 0), routed reset check passed
   ================= =============================================================== ==========

In ``make test`` the reference model named the write behind 1,346,448
reads in 9,301,290 order checks, with no order error, and left 1,913 reads
undecided. The worst-case load latency was 7 cycles in ``latency``,
``latency_amo`` and ``latency_ecc``, and the throughput figures were those
of the README, each above the target of section 7 of the interface
specification.

7.3 Release 1.3 run
-------------------

Release 1.3 (Smepmp with 32 PMP entries) and release 1.2 (the pair drain)
were run together on one commit, on a machine with 8 cores. ``.ci/run`` ran
the six CI targets side by side on a clean clone of the release commit with
an empty HOME and only the search path in the environment, in 1,058 s in
all. ``make pnr``, which runs ``make synth`` first, ran on a clean clone of
an earlier commit with the same RTL, constraints, layout settings and tool
scripts, and ``make model`` on another. The commits between them change
tests, proofs, CI scripts and documents only, and the commits after the CI
run change documents only. The result of each target is listed below.

.. table:: Release 1.3 run

   ================= =============================================================== ==========
   Target            Result                                                          Time
   ================= =============================================================== ==========
   ``make lint``     Passed                                                          75 s
   ``make elab``     Passed                                                          1 s
   ``make test``     179 of 179 tests passed (160 top-level, 19 unit), none listed   605 s
                     as a known failure, no order error
   ``make formal``   26 of 26 tasks passed, each within its limit of 540 s           732 s
   ``make coverage`` Lines 100.0 % (2,244 of 2,245) and branches 99.9 % (1,970 of    1,058 s
                     1,972) of ``rtl/``, 169 of 169 cover points
   ``make mutants``  40 of 41 rows killed, 1 waived (M30)                            315 s
   ``make model``    crw_protocol passed with 87,273 states, crw_pipeline with       200 s
                     113,489 states and crw_fill with 1,186,840 states, each within
                     its limit of 300 s
   ``make synth``    Worst slack +0.26 ns at the slow corner, 148,218 cells, netlist with pnr
                     reset check and the five netlist tests passed
   ``make pnr``      Every net routed, no router DRC violation, setup and hold met   with synth
                     at both corners (+0.27 and +0.46 ns slow, +4.61 and +0.17 ns
                     fast), reset to the SRAM pins +0.27 ns, equivalence proved
                     (exit 0), routed reset check passed
   ================= =============================================================== ==========

In ``make test`` the reference model named the write behind 1,302,123
reads in 9,046,068 order checks, with no order error. The worst-case load
latency was 7 cycles in ``latency``, ``latency_amo`` and ``latency_ecc``,
and the throughput figures were those of section 7 of the interface
specification. In the coverage run the latency tests run a quarter of their
100,000 loads, because there they count coverage only. The mutant runner
reports the waived row M30 without running it.

7.4 Release 1.1 run
-------------------

Every target was run on the release commit of release 1.1, on a machine with
8 cores. ``.ci/run`` ran the six CI targets side by side on a clean clone
with an empty HOME, the coverage and mutant runs at a lower priority, and
all passed in 1,284 s. ``make pnr``, which runs ``make synth`` first, and
then ``make model`` ran on a second clean clone of the same commit while the
CI run was under way, and both passed. The commits after the release run
change documents only. The result of each target is listed below.

.. table:: Release 1.1 run

   ================= =============================================================== ==========
   Target            Result                                                          Time
   ================= =============================================================== ==========
   ``make lint``     Passed                                                          24 s
   ``make elab``     Passed                                                          1 s
   ``make test``     139 of 141 tests passed (126 top-level, 15 unit), throughput    190 s
                     and throughput_widths failed as listed known failures, no
                     order error
   ``make formal``   21 of 21 tasks of section 2.3 passed, each within its limit     207 s
                     of 540 s
   ``make coverage`` Lines 99.9 % (1,522 of 1,523) and branches 99.8 %               1,284 s
                     (1,294 of 1,296) of ``rtl/``, 107 of 107 cover points hit
   ``make mutants``  32 of 37 rows killed, 3 equivalent by their proofs              1,193 s
                     (M13, M19, M35), 2 waived (M30, M37)
   ``make model``    crw_protocol passed with 87,273 states, crw_pipeline with       253 s
                     113,489 states and crw_fill with 957,339 states, each within
                     its limit of 300 s
   ``make synth``    Worst slack +0.85 ns at the slow corner, 93,863 cells, netlist  with pnr
                     reset check and the five netlist tests passed
   ``make pnr``      Every net routed, no router DRC violation, worst setup and hold 345 s
                     slack positive at both corners, hold on all 672 timed macro
                     inputs, equivalence proved (exit 0), routed reset check passed
   ================= =============================================================== ==========

In ``make test`` the reference model named the write behind 1,274,520 reads,
narrowed 590 reads to an AMO and the write it read, and left 1,777 reads
undecided, in 9,060,628 order checks, with no order error. The worst-case
load latency was 7 cycles in ``latency``, ``latency_amo`` and
``latency_ecc``, and the throughput figures were those of section 7 of the
interface specification. The netlist tests of ``make synth`` were
``random_shared`` (seeds 37 and 38), ``amo_contention``, ``reset`` and
``ecc_gate``, each started with an initialization of the TCM. The layout
figures are given in the synthesis and layout results and in the README.

The following were not run for release 1.1:

- The whole top-level list on the netlist, and netlist simulation with cell
  delays.
- Seeds other than the listed ones, apart from those run while the tests of
  release 1.1 were written (``ecc_merge_whole_over_ue`` at seeds 704 and 705,
  ``ecc_aq_fault_barrier``, ``fill_ahead_write_cycle`` and
  ``lrsc_across_init`` at seeds 704 to 706, ``ecc_gate`` at four seeds).
- A complete rule check and LVS of the merged layout (known issues).

7.5 Release 1.0 run
-------------------

Every target was run on the release commit of release 1.0, on a machine with
8 cores, and all passed. The results are listed below.

.. table:: Release 1.0 run

   ================= =============================================================== ==========
   Target            Result                                                          Time
   ================= =============================================================== ==========
   ``make lint``     Passed                                                          35 s
   ``make elab``     Passed                                                          < 1 min
   ``make test``     113 of 113 tests passed (104 top-level, 9 unit), none listed    181 s
                     as a known failure, no order error
   ``make formal``   13 of 13 tasks of section 2.3 passed, each within its limit     225 s
                     of 540 s
   ``make coverage`` Lines 99.9 % (1,056 of 1,057) and branches 99.9 % (893 of 894)  1,779 s
                     of ``rtl/``, 39 of 39 cover points hit
   ``make mutants``  25 of 30 rows killed, 3 equivalent by their proofs, 2 waived    1,322 s
   ``make model``    crw_protocol passed with 87,273 states, crw_pipeline with       551 s
                     113,489 states, each within its limit of 300 s
   ``make synth``    Worst slack +2.52 ns at the slow corner, 77,555 cells, netlist  with pnr
                     reset check and the four netlist tests passed
   ``make pnr``      Every net routed, no router DRC violation, worst setup and hold 586 s
                     slack positive at both corners, equivalence proved (exit 0),
                     routed reset check passed
   ================= =============================================================== ==========

In ``make test`` the reference model named the write behind 974,549 of
975,923 reads, narrowed 25 reads to an AMO and the write it read, and left
1,349 reads undecided, 1 of them in the random tests, in 6,010,111 order
checks, with no order error. The layout figures of release 1.0 are given in
the README.

7.6 Other runs of release 1.0
-----------------------------

The netlist reset check and the netlist tests passed on the synthesized
netlist in ``make synth``, run by ``make pnr``.

The bound checks of ``slot_busy``, ``guard_own_write``, ``reset_exact``,
``ldq_full`` and ``split_store_order`` each failed on a copy of the test with
one bound, cycle or operation changed, and the copies were not kept. The test
``held_atomic_guard`` failed in each of its six rounds on the RTL from before
a held SC or AMO was counted as a waiting write.

The tests added for release 1.0 (``reset_commit`` to ``guard_write_chain``,
``lrsc_write_stream``, ``write_same_cycle`` to ``bank_rotation``) were run at
their listed seeds and at three to five further seeds each, and their checks
each failed on a copy of the test or of the expected rule with one
expectation changed. ``lrsc_write_stream`` failed at all ten of its seeds on
the RTL from before the wait record ended with the held write. The counts
added to ``dr1_drain``, ``dr3_merge`` and ``lr_same_cycle`` each failed on a
copy of the test whose sweep never reached its case. The bound assertions of
section 3.13 each failed on the planted fault named there.

The following were not run for the release commit:

- The whole top-level list on the netlist. It last ran with
  ``make synth GATE_TESTS=dv/tests/tests.list`` on the netlist of an earlier
  RTL revision, when the list held 46 tests, and all passed.
- Seeds other than the listed ones, apart from the runs named above, which
  were made while the tests were added.
- A complete rule check and LVS of the merged layout (known issues).
