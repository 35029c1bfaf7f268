=====================================
Crowthorne-LSU microarchitecture
=====================================

1. Overview
===========

Crowthorne-LSU is the load-store unit and 128 KiB data TCM of a dual-hart
RV32IMAC MCU. Two hart ports and one 64-bit AXI4 slave port share eight
32-bit SRAM banks. Each hart has its own issue pipeline, load queue, store
buffer, PMP checker and writeback. The three agents meet only at the
crossbar, which arbitrates every bank on its own. The ports and what is seen
at them are specified in the Crowthorne-LSU interface specification.

::

   hart 0 port --> agu --> IS --> BK --> WB --> response 0
                   |       ldq / stb / ord / mpu
                   |       +-- load lane ---+
                   |       +-- store lane --+
   hart 1 port --> (second instance) -------+
   AXI4 slave ---> axs --- DMA lane --------+
                                            v
                        bxb: 8 per-bank round-robin arbiters
                                            v
                   bank 0 .. bank 7 (2 x 4096x16 SRAM each) + amo
                                            v
                         return paths to wb 0, wb 1 and axs

The block runs on one clock (``clk``, 64 MHz in the reference flow on IHP
SG13G2). Reset is described in section 13.

The TCM occupies ``0x0000_0000`` to ``0x0001_FFFF``. The address fields used
inside the block are listed below.

.. table:: Address fields

   =============== ============== ======= ===========================================
   Field           Bits           Width   Use
   =============== ============== ======= ===========================================
   bank            addr[4:2]      3       32-bit bank of a word
   row             addr[16:5]     12      SRAM row in every bank
   waddr           addr[16:2]     15      32-bit word address
   dwaddr          addr[16:3]     14      64-bit word address, LR/SC granule
   =============== ============== ======= ===========================================

The even half of a 64-bit word sits in bank ``{dwaddr[1:0], 1'b0}`` and the
odd half in bank ``{dwaddr[1:0], 1'b1}``, both at row ``dwaddr[13:2]``.

2. Units
========

The units and their boundaries are fixed. A file past about 600 lines of
logic is split into sub-modules of its unit. The units are listed below.

.. table:: Units

   ========= ======= ====================================================================
   Unit      Per     Role
   ========= ======= ====================================================================
   crw_agu   hart    Request port, slot select, address decode, split of misaligned
                     accesses into two word requests, IS, BK and WB stage registers
   crw_mpu   hart    PMP registers and CSR path, check of both words of an access in BK
   crw_ldq   hart    8-entry load queue, replay select, same-word order, waits
   crw_stb   hart    8-entry store buffer, store-data alignment, forwarding, merge,
                     in-order drain, atomics at the head, dead entries
   crw_ord   hart    FENCE and aq barrier, fault cause
   crw_wb    hart    Return select, forwarding merge, lane select, sign extension,
                     misaligned join, one response per cycle
   crw_bxb   block   Per-bank request select, drain-first rules, 3-agent round robin,
                     guard hold, RMW blocking, return routing
   crw_bank  bank    SRAM wrapper control, byte masks, RMW sequencing, output register
   crw_amo   block   AMO ALU per bank, LR/SC reservations and guards of both harts
   crw_axs   block   AXI4 slave, burst address generation, DMA lane, read buffer
   ========= ======= ====================================================================

crw_hart holds the units of one hart and crw_top the rest. crw_stb_fwd and
crw_axs_agen are sub-modules of crw_stb and crw_axs. The SRAM and the reset
synchronizer sit behind wrappers (``crw_ram_4096x32``, ``crw_rst_sync``). The
SRAM wrapper of each bank holds two ``RM_IHPSG13_1P_4096x16_c3_bm_bist``
macros side by side, with the BIST pins tied off and ``A_DLY`` tied high. The
bit mask of the macro gives byte writes without a read.

3. Per-hart pipeline
====================

3.1 Stages
----------

Each hart pipeline has three stages with one operation per stage. Their work
is listed below.

.. table:: Pipeline stages

   ====== ====== ======================================================================
   Stage  Cycle  Work
   ====== ====== ======================================================================
   IS     C0     Slot select, address decode, bank request, LDQ or STB allocation,
                 fence registration
   BK     C1     SRAM access, PMP check, forwarding lookup, same-word and barrier checks
   WB     C2     Return select, forwarding merge, lane select and sign extension,
                 response
   ====== ====== ======================================================================

A load granted in C0 has its bank output register loaded at the end of C1 and
answers in C2, so load-to-use is 2 cycles. PMP and forwarding run in BK beside
the SRAM read and add no cycle. The bank request in C0 is not gated by the BK
checks. A read whose BK checks find a hazard is discarded and the load waits
in the load queue. Stage registers carry the tag and a valid bit. A squash
drops an operation in IS or BK, but a response already in WB is given. Bank
data has no authority of its own and is dropped when its WB stage is invalid.

3.2 Issue slot
--------------

The IS slot goes to one operation per cycle in this priority:

1. A load that lost bank arbitration in its last pass. It keeps the slot
   every cycle until it is granted, so at most one such load exists per hart.
2. A committed atomic at the store-buffer head. An atomic whose write is
   held by the other hart's guard leaves the rotation until the hold drops.
3. The oldest load woken from a wait.
4. The new request of the hart.

The response slot in WB belongs to the operation that held IS two cycles
earlier, so the response port needs no arbitration. Store drains use the
store lane without an IS slot because they produce no response. The request
port is ready only when the slot is free for a new request and the request
finds room (a load-queue entry for a load, one or two store-buffer entries
for a store). Ready is computed from registered state.

3.3 Tags
--------

Tags follow section 4.1 of the interface specification, and every unit
compares two tags by the sign bit of their 6-bit difference. Committed
store-buffer entries are older than every new operation and are never
compared by tag.

3.4 Misaligned accesses
-----------------------

Misaligned plain loads and stores never fault for alignment. crw_agu splits
one into two word requests to ``waddr`` and ``waddr + 1``, which fall in
adjacent banks. Both words are carried in one IS slot and checked by two PMP
lookups in the same BK stage. A misaligned load to two free banks therefore
answers in C2. If one word is granted and the other loses, the granted bytes
are kept in the load queue and the other word replays alone. A store
within one 64-bit word uses one store-buffer entry and a store that crosses a
64-bit boundary uses two entries with the same tag.

4. Lanes and crossbar
=====================

Each hart presents a load lane and a store lane. The load lane carries one or
two 32-bit bank requests. The store lane carries a 64-bit drain split into an
even-bank half and an odd-bank half, or one atomic. The DMA lane carries one
64-bit beat split the same way. Halves with no bytes are never presented and
are done at allocation.

At each bank every agent offers at most one request. When both lanes of a
hart target the bank, the hart offers its load, except that the drain half
goes first in two cases:

* the store buffer of the hart is full;
* the half has already given way once to its own hart's load at that bank.

A half has given way only in a cycle in which the load was granted at that
bank while the half was presented. A load that was offered and lost to
another agent does not count, because otherwise every buffered entry with a
half in the bank could take one more turn from the same load. The rule keeps
a hart that polls a word in the bank from holding back its own store forever,
and costs a load at most one turn.

The bank then grants round robin among the three agents, and the pointer
moves past the agent granted. A cycle with no grant does not move the
pointer. An agent that keeps requesting a bank is granted within two grants
to others.

A 64-bit drain or beat is complete when both halves have been granted, and
the halves may be granted in different cycles. A lane keeps presenting the
same drain or beat until both halves are done, so the writes of one agent
reach every word in their issue order. Writes are single-copy atomic for an
aligned 32-bit word only.

While an LR/SC guard is active (section 9), the crossbar holds back writes of
the other agents to the guarded granule. A held write offers no request, so
it cannot take priority from loads of its own hart.

A hart offers a read-modify-write AMO on its store lane only 6 or more cycles
(``CRW_AMO_SPACING``) after its previous AMO was granted. The crossbar never
refuses an AMO to protect a load.

5. Banks and read-modify-write
==============================

A bank is two 4096 x 16 macros side by side. Byte writes use the bit mask.
A read granted in cycle t uses the macro edge at the end of t, and the word
is loaded into the output register at the end of t+1.

An AMO holds its bank for a two-cycle read-modify-write. The read is granted
in t. In t+1 the ALU in crw_amo computes from the macro output, the new value
is written at the end of t+1, and the bank grants nothing else in t+1. The
old value is loaded into the output register at the end of t+1 and returns
in WB like a load. This path holds the SRAM clock-to-output of 8.97 ns at the
slow corner, a 32-bit ALU and the data setup of the macro in one cycle, so it
is the first path checked in synthesis. LR and SC use one bank cycle.

6. Store buffer
===============

6.1 Entries
-----------

The store buffer is a circular FIFO of eight entries with head, commit and
tail pointers. Entries from head to commit are committed and drain in order.
Entries from commit to tail are speculative. An entry covers one aligned
64-bit word and holds the following fields.

.. table:: Store-buffer entry

   ============ ===========================================================
   Field        Content
   ============ ===========================================================
   dwaddr       64-bit word address
   data, mask   8 data bytes and their byte mask
   low address  byte offset of the store, for store-data alignment
   tag          tag of the store (two entries of a crossing store share it)
   kind         store, LR, SC or AMO, with the AMO function
   valid        the slot is allocated
   committed    the entry has been committed
   dv           store data has arrived
   done         one bit per half, set when the half is granted
   empty        the store was merged into an earlier entry
   dead         the BK check of the operation failed
   ============ ===========================================================

Store data carries the register value in bits [31:0]. It arrives by tag on
the store-data port in the cycle of the request or later, and crw_stb aligns
it to the byte lanes from the low address bits of the entry.

6.2 Commit and merge
--------------------

Commit marks the entry committed. At commit a plain store merges into the
youngest committed entry when all of these hold:

* both cover the same 64-bit word;
* that entry has no half granted in an earlier cycle or in the commit cycle;
* no LR, SC or AMO lies between them in program order.

A FENCE with W in its predecessor set needs no rule here, because it is
accepted only with an empty store buffer, so the older store has drained
before the younger one can commit. Other FENCEs do not order two stores.

The merged slot is left empty and is freed when the head passes it. Commit
and squash in the same cycle apply the commit first, and squash never
removes a committed entry.

6.3 Forwarding
--------------

A load forwards byte by byte. For each byte it takes the youngest entry older
than the load that writes the byte, and it takes the bank for the rest. The
entries older than a load are those from the head to the tail recorded at the
load's issue. Dead entries and merged slots never forward.

A drain half leaves the forwarding view at the end of its grant cycle. A load
granted one cycle earlier has read the bank before the write and still
forwards the bytes in its BK stage. A load granted later reads the written
bank and must not forward them, because another agent may have overwritten
the word in between.

A load that overlaps an older entry whose data has not arrived, or an older
unperformed LR, SC or AMO, waits on that entry and replays when it changes.

6.4 Drain and atomics
---------------------

The head drains a committed plain store by presenting its halves on the store
lane, and frees the entry when both halves are done. A committed atomic at the
head takes an IS slot and performs on the store lane, and its entry is freed
when it is granted.

6.5 Dead entries and squash
---------------------------

A store, LR, SC or AMO whose BK check fails (PMP, TCM window or atomic
alignment) answers with a fault in its WB cycle. Its entry (one or two slots)
is kept and marked dead at the end of BK. A dead entry neither forwards, holds
any load waiting, nor drains. A commit of a dead entry is ignored, also in
the cycle in which its check fails, so the entry stays uncommitted for the
squash. Removing it at once would leave a hole in the
FIFO behind younger entries allocated in the meantime.

After a fault response the hart squashes from the faulting tag. Squash takes
effect at the end of its cycle. It moves the tail back to the oldest
uncommitted entry whose tag is at or after the squash tag, which removes the
dead entry with every younger one.

7. Load queue
=============

The load queue has eight entries per hart. The entry index travels with a load
through the BK and WB stage registers, and the crossbar returns read data by
hart and word. An entry records the operation, the address, the store-buffer
tail at issue and a state of free, waiting, ready, retrying or in flight. The
first word of a split load is kept in one buffer of the queue, because only
the retrying load can be half done. A load is held in order behind every
older unperformed load that overlaps the same word. A waiting load names what
it waits on: a store-buffer entry, an older load or the barrier of the hart.
Replay selects the oldest ready entry. Loads complete out of order, and an
entry is freed in the WB cycle that produces its response.

8. Ordering and barrier
=======================

RVWMO is kept by the following rules. Stores of one hart perform in program
order because the store buffer drains in order. A store is committed only
after every older operation has answered, so younger stores never pass older
loads. A load may pass older stores to other bytes and forwards from older
stores to the same bytes. Overlapping loads perform in program order. An
atomic performs only when committed and at the store-buffer head, so every
older store has drained and every older load has answered, which also meets
rl.

crw_agu holds a FENCE whose predecessor set contains W at the request port
until ``stb_empty`` is set, and every FENCE answers in its own WB cycle.

crw_ord holds one barrier per hart. A FENCE whose successor set contains R,
or an atomic with aq, sets the barrier. It records the store-buffer tail
(including the atomic itself) and, for a FENCE whose predecessor set contains
R, the set of older loads still in the queue. Younger loads wait in the load
queue until the head has passed the recorded tail and those loads have
answered. A second barrier operation stalls the request port until the first
is satisfied. crw_agu turns FENCE.TSO into the sets of FENCE RW,RW.

9. Atomics and LR/SC
====================

9.1 ALU and reservations
------------------------

crw_amo has one ALU per bank for swap, add, and, or, xor, min, max, minu and
maxu. It holds one reservation per hart on a 64-bit granule (``dwaddr``). An
LR sets the reservation of its hart when it is granted. An SC succeeds,
writes and answers 0 when the reservation of its hart is valid for the
granule at the start of its grant cycle, and otherwise answers 1 without a
write. Either outcome clears the reservation. A write of the other hart or of
DMA to the granule clears the reservation.

A write granted in the same cycle as an LR to the granule is ordered before
the LR and leaves the new reservation valid. Such a write always goes to the
other word of the granule, because the LR occupies the bank of its own word,
so the order is free for RVWMO. The opposite order would let the LR arm a
guard over a reservation already lost, and under a DMA stream that writes the
other word in every LR grant cycle the guarded SC would fail every time
(section 16.1).

9.2 Guard
---------

An LR arms a guard of 64 cycles (``CRW_GUARD_CYCLES``) on its granule, at
most one per granule, in the cases that section 5.4 of the interface
specification gives. While the guard is active the crossbar holds back writes
of other agents to the granule. The guard ends when its hart's SC is granted,
when its hart performs any other write or another LR, or when the count runs
out. A guard that ends in a cycle no longer counts as active for an LR of
that cycle. The turn for same-cycle LRs alternates between the harts, and it
changes only in a cycle in which one of two same-cycle LRs arms a guard.

crw_amo keeps a wait record per agent with the granule of its blocking
write. A write blocks new guards while a guard holds it and, after the guard,
while its agent presents it with the record set, so every write is held by
one guard at most. The crossbar reports the grant of the last word that each
agent's write still offers (``wr_last``), and for a failed SC the grant of
its slot. crw_amo registers that grant and masks the record with it in the
next cycle, so the record ends with the write for every agent and write kind,
and a following write of the agent counts only once a guard holds it. The
record is also cleared when the agent presents no write to the granule.
Because the grant ends at a flop, the record adds no logic behind the
arbitration.

A held SC or AMO is kept off the store lane, and after the hold it may still
wait for its issue slot. The store buffer therefore reports a ready atomic at
its head to the crossbar on its own (``st_atom``), and the crossbar counts it
as a write of its hart for the guards in every cycle until it is granted,
like a held store on the lane.

10. Responses and faults
========================

Every response leaves from WB, in the slot of the operation that held IS two
cycles earlier. A load answers when its data is complete. A plain store, a
FENCE and every fault answer in their own WB cycle (C2). An LR, SC or AMO
that passed its check answers from its perform pass at the store-buffer head,
with the word read by the bank or the SC result. crw_ord ranks the
misalignment of an atomic above an access fault when it picks the cause.
Response cycles, data and causes are given in sections 4.5 and 4.6 of the
interface specification.

11. PMP
=======

crw_mpu implements 16 entries per hart with a grain of 4 bytes, so NA4 is
available. Each region is kept as a pair of word bounds, computed from the
stored registers and loaded one cycle after a CSR write, which keeps the CSR
input path off the bound adders. A request accepted in the cycle after the
write is checked one cycle later still and sees the new regions. Both words
of a split access are matched against every entry in the same BK stage, and
the lowest-numbered match of each word decides by the rules of section 6 of
the interface specification.

12. AXI slave
=============

crw_axs takes AXI4 with 64-bit data, INCR and WRAP bursts of up to 16 beats,
narrow transfers and write strobes. It accepts up to four read bursts and
returns their data in acceptance order. Write bursts are processed in order
and B is sent when every beat of the burst has been granted. The read and
write engines share the DMA lane one beat at a time. A read beat is issued
only when the read buffer has room for its data, so RREADY low stalls the
engine without loss.

13. Reset
=========

``rst_ni`` is the raw active-low reset. crw_rst_sync takes it through two
flops with no asynchronous clear, on assertion and on release, so the SRAM
inputs never change inside a setup window. The synchronized reset is the
active-low asynchronous reset of every unit flop. It reaches the units two
edges after ``rst_ni`` is first sampled low, so the units run on for two
cycles. A write granted in those cycles is made at its grant edge, but an AMO
granted in the second loses its write, because ``rmw_active_q`` of the bank
is cleared before the write edge. Every ready and valid output of
``crw_top``, and every valid input, is gated with both the raw and the
synchronized reset, so the ports are closed from the moment ``rst_ni`` falls
until the units have left reset. The SRAM contents are not reset.

14. Worst-case load latency
===========================

The bound holds for a load that waits on nothing but its bank, with the other
hart requesting the same bank every cycle, DMA saturating that bank and the
own store buffer full. Latency is counted from issue in C0. The load keeps
the IS slot until granted (section 3.2), so no other operation of its own
hart can take the bank from it except a drain half. The two words of a
misaligned load wait in parallel at their own banks and follow the same
bound.

With plain traffic the worst order of grants at the bank is listed below. The
round-robin pointer starts past the hart, so both other agents go first.

.. table:: Worst case with plain traffic

   ====== ================ ===================================================
   Cycle  Granted          Reason
   ====== ================ ===================================================
   C0     other hart       Store buffer full, own drain half offered instead
   C1     DMA              Round robin
   C2     own drain half   The hart is next, and its half goes first
   C3     other hart       Buffer no longer full, load offered, pointer past
                           the hart
   C4     DMA              Round robin
   C5     load             The hart is next
   ====== ================ ===================================================

The own drain can take only one turn. After its half is granted the entry
frees once its other half is done, the buffer stays below full because the
load holds the IS slot and no store can enter, and the next half in the bank
has not given way, because the load was never granted ahead of it. The load
is granted by C5 and answers in C7.

An AMO of the other hart adds one cycle, because the bank grants nothing in
the second cycle of the RMW. The AMO uses the grant the other hart would have
had, so it costs no further turn. A hart offers an AMO only 6 or more cycles
after its previous AMO was granted, so at most one AMO falls in the six
cycles C0 to C5. The load is then granted by C6 and answers in C8, which
meets the specification's limit of 8 cycles.

The bound does not cover a load that waits for missing store data, an
overlapping atomic or a barrier, because those waits depend on the hart. The
latency is measured by ``make test`` (tests ``latency`` and ``latency_amo``).
The figures above are derived and were not measured for this document.

15. Throughput estimate
=======================

Throughput is set by the IS slot. A hart loses a slot for each replay and
each atomic. With both harts issuing aligned accesses to uniformly random
banks and DMA at one beat per four cycles, a load meets another request at
its bank with a probability near 0.2:

* the other hart, 1/8;
* DMA, 1/4 of the cycles with two of eight banks, 1/16;
* its own drains, a small share that grows with the store fraction.

A load loses about half of these meetings, so it replays with a probability
near 0.1 and a hart sustains about 1/1.1, or 0.9, accesses per cycle. Stores
enter the store buffer at issue without a bank request and never replay, so
with 30% stores the replays fall to about 0.07 per access and the rate rises
to about 0.93. The specification's target is 0.85. These are estimates and
were not measured for this document. The measurement is ``make test`` (test
``throughput``).

16. Protocol models
===================

Two Murphi models check the store-buffer, LR/SC and aq/rl protocol and the
per-hart pipeline. ``make model`` generates them with rumur, compiles the
checkers and runs them outside CI. A model fails if the checker reports an
error, its run does not end with the verified message, or it takes more than
five minutes.

16.1 Message model
------------------

``dv/model/crw_protocol.m`` has two harts, two store-buffer entries, two load
entries and two addresses, which are the two words of one 64-bit granule in
two banks. Harts, store buffers, load queues and the banks exchange messages
(request, store data, commit, response and bank grants), and a message that
its receiver does not expect in its state is an error. The banks grant in
cycles, so LRs of both harts and writes to the granule can meet in one cycle,
and the choice among offers at a bank is free. Every start state runs one
program pair. The programs and the checks are listed below.

.. table:: Message-model checks

   ============================= ===================================================
   Program pair                  Check
   ============================= ===================================================
   MP, fence w,w and fence r,r   Flag read as new and data as old never occurs
   SB, fence rw,rw               Both loads old never occurs
   CoRR, own store and load      Second load never older than the first; own load
                                 forwards its store; the last store is kept
   2+2W, fence w,w               Final x = 1 and y = 1 never occurs
   MP through amoswap.rl and     Flag new and data old never occurs
   amoor.aq
   FENCE w,w, then a doorbell    DMA read after the FENCE response sees the store
   SC without LR, then a load    The load does not see the failed SC's data
   LR/SC loops on one word,      Both increments kept; an SC under its own guard
   DMA writes the other word     never fails
   Two LR/SC loops on the two    Four increments kept; at most one guard; a hart
   words                         that lost a same-cycle tie wins the next
   Lock poll (lr.w, bnez)        Lock released; no write held by a second guard
   against a releasing store
   All                           Every program finishes from every state reached
   ============================= ===================================================

The writer had to decide the following:

* The timeout of a guard is free while its hart is outside an LR/SC sequence
  and never fires between its LR and its SC, which models a constrained loop
  that fits in 64 cycles. A guard that held its own hart's SC would therefore
  show as a hang.
* A hart commits a store only after its store data has been delivered, and
  the model reports a commit that overtakes its data. The port rule is that a
  store's data must arrive before its commit.
* The turn for same-cycle LRs changes only when one of them arms.
* A half has given way to its own load only when that load was granted
  (section 4).

The model found that an LR granted in the same cycle as a DMA write to the
other word of its granule armed a guard although the write had already
cleared its reservation, so the guarded SC failed. The write is now ordered
before the LR (section 9.1). The directed case is
``dv/tests/cases/model_lr_same_cycle_write.txt``. Planted faults, applied to
copies of the model, showed that each check can fail: merge into an entry
with a half granted in the commit cycle, both same-cycle LRs arming, no
alternation, LR arming while a held write waits, no load barrier, a FENCE w
that does not wait for the empty buffer, no forwarding, writes after the LR
in the same cycle, no guard hold, commit before data, and a load that does
not wait for an older atomic. The last one survived until the pair of an SC
without LR and a load was added for it. One planted fault survives and shows
what the model cannot see. Without the same-word load order, loads still
leave in order, because the oldest ready load is chosen and the model has no
byte lanes. The model measures no latency, so the give-way rule of section 4
is not checked by it.

The model leaves out squash, faults and dead entries, misaligned and
byte-sized accesses, the two-cycle RMW (an AMO performs in one step), IS-slot
competition with woken loads beyond the stated priority, PMP and the AXI
protocol. It checks progress as reachability of the end of every program,
not as a bound, and the choice at a bank is free rather than round robin.

16.2 Pipeline model
-------------------

``dv/model/crw_pipeline.m`` models one hart cycle by cycle: the IS, BK and WB
stage registers, two load-queue entries, two store-buffer entries and the two
banks of one 64-bit word with two byte lanes each. Every cycle the hart may
send a request, store data, a commit and a squash, and each bank is granted
to the hart's offer or to another agent. Only the stalls and bypasses of this
document are modelled: the IS priority, the retained load, the drain-first
rules, the forwarding view, the waits on missing data and on older same-word
loads, merge at commit, dead entries and squash.

A lane value is the number of the own store that wrote it, counted from the
lane's last own drain, and a reference kept beside the pipeline holds the
number of the youngest live own store of each lane. A write by another agent
keeps the lane's number, because it follows the last own drain. The model
checks the following:

* every load returns, for each byte, the youngest older own store or a bank
  value written at or after the last own drain of that byte (loads younger
  than a dead entry are squashed and not checked);
* from every state reached, the pipeline can drain to empty;
* the store-buffer pointers agree with the valid entries after every squash.

The writer had to decide that a store's data may arrive in its request cycle
and is seen by a BK lookup from the next cycle, that a load whose IS slot
offer was replaced by a drain half counts as having lost, that the other agent
may win a bank in any cycle, and that after two fault responses the hart
squashes from the older faulting tag. Tags are counted back from the next tag
in the stored states, so the modular compare is exercised only inside a window
of three.

The model found no fault of the architecture. Its two counterexamples during
writing were faults of the model itself (the reference was not renumbered on a
drain, and a second fault response replaced the first squash tag). Planted
faults, applied to copies of the model, were caught: a half that leaves the
view at its grant (DR-1), merge in the head's grant cycle (DR-3), forwarding
from an entry without data, squash keeping a dead entry and squash removing a
committed entry. A dead entry that still forwards survives, because every load
younger than it is squashed and its value is never checked. The directed
cases of DR-1 and DR-3 are in
``dv/tests/cases/model_dr1_drain_after_load.txt`` and
``dv/tests/cases/model_dr3_merge_in_grant_cycle.txt``.

The model leaves out atomics, the barrier, misaligned accesses, loads of
byte 0 (stores to it are kept), byte accesses to the odd word, faults of
loads, PMP and more than one hart. The other agent's accesses are abstract,
so coherence between loads is left to the message model.

16.3 Results
------------

The results of one run of ``make model`` on the build machine (eight
hardware threads) are listed below. The time is that of the checker alone,
including the liveness proof, without generation and compilation.

.. table:: Model results

   ============== ========== ============ ======== ================
   Model          States     Rules fired  Time     Result
   ============== ========== ============ ======== ================
   crw_protocol   87 273     243 887      25 s     No error found
   crw_pipeline   113 489    1 834 269    152 s    No error found
   ============== ========== ============ ======== ================
