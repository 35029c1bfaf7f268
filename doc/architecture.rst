=====================================
Crowthorne-LSU microarchitecture
=====================================

1. Overview
===========

Crowthorne-LSU is the load-store unit and 128 KiB data TCM of a dual-hart
RV32IMAC MCU. Two hart ports and one 64-bit AXI4 slave port share eight
SRAM banks, which store every 32-bit word with seven check bits of a SECDED
code. Each hart has its own issue pipeline, load queue, store buffer, PMP
checker and writeback. The three agents meet only at the crossbar, which
arbitrates every bank on its own. A shared ECC unit holds the error
registers and drives scrubbing, initialization and error injection. The
ports and what is seen at them are specified in the Crowthorne-LSU interface
specification.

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
                   bank 0 .. bank 7 (3 SRAM macros each) + amo
                                            v
                         return paths to wb 0, wb 1 and axs

   CSR 0, CSR 1 --> ecc --> scrub, init, injection --> banks, bxb
                     |
                     +--> ecc_irq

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
   crw_mpu   hart    32-entry PMP with Smepmp, CSR path, rule registers, check of both
                     words of an access in BK
   crw_ldq   hart    8-entry load queue, replay select, same-word order, waits
   crw_stb   hart    8-entry store buffer, store-data alignment, forwarding, merge,
                     in-order drain of the head and second entry, fill phases and fill
                     registers per slot, fill-ahead candidates, write offers, atomics
                     at the head, dead entries
   crw_ord   hart    FENCE and aq barrier, fault cause
   crw_wb    hart    Return select, forwarding merge, lane select, sign extension,
                     misaligned join, one response per cycle
   crw_bxb   block   Per-bank request select, drain-first rules and own-drain turn,
                     3-agent round robin, effective grant of second entries, DMA fill
                     phases, guard hold, injection select, return routing
   crw_bank  bank    SRAM wrapper control, codewords of every write source formed before
                     the grant, AMO ALUs, decoder, five fill registers and write-back
                     register, scrub and initialization writes, output register
   crw_amo   block   LR/SC reservations and guards of both harts
   crw_axs   block   AXI4 slave, burst address generation, DMA lane, read buffer
   crw_ecc   block   ECC registers, error record and counters, scrubber, initialization,
                     injection registers, interrupt
   ========= ======= ====================================================================

crw_hart holds the units of one hart and crw_top the rest. crw_stb_fwd
(forwarding), crw_stb_fill (fill window and register ownership) and
crw_stb_lane (slot and lane next state) are sub-modules of crw_stb, and
crw_axs_agen of crw_axs. crw_mpu_rules,
crw_mpu_match and crw_mpu_pick of crw_mpu, and crw_amo_alu, the AMO ALU of
which each bank holds one per hart, of crw_bank. The combinational
encoder and decoder (``crw_ecc_enc``, ``crw_ecc_dec``) are modules of their
own used by crw_bank. The SRAM and the reset synchronizer sit behind wrappers
(``crw_ram_4096x39``, ``crw_rst_sync``). The SRAM wrapper of each bank holds
two ``RM_IHPSG13_1P_4096x16_c3_bm_bist`` macros for the data and one
``RM_IHPSG13_1P_4096x8_c3_bm_bist`` for the check bits, whose bit 7 is
written as 0 and not read. The BIST pins are tied off and ``A_DLY`` is tied
high. Every write is a whole codeword, so the bit masks are tied on inside
the wrapper. The area of the macros and of the block is given in section 3
of the synthesis and layout results.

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
   BK     C1     SRAM access and decode, PMP check, forwarding lookup, same-word and
                 barrier checks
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

A half whose byte mask covers its whole 32-bit word, and an SC, is written
with one WRITE grant. A half with one to three bytes, and every AMO, is
written in two phases. The crossbar first requests a FILL, which reads the
word into the fill register of that lane at the bank (section 5.2). From the
second cycle after the FILL grant it requests the writing grant, a MERGE for
a half and an AMO for an atomic. Loads, LRs and DMA read halves are READ
grants. The store buffer of each hart keeps the phase of every half of its
entries (section 6.4), and the crossbar keeps the phase of the DMA halves.
A phase lasts until the writing grant, also across cycles in which the half
is held by a guard or not presented, and reset clears it. ``st_gnt`` and
``dma_gnt`` are raised for a writing grant or a READ and never for a FILL.
The FILL grant of a head half is reported on ``st_fgnt`` and that of a
candidate on ``pf_gnt``, so the AXI slave still sees one grant per half,
and ``wr_gnt`` and ``wr_last`` follow the writing grant of the head.

At each bank every agent offers at most one request. When both lanes of a
hart target the bank, the hart offers its load, except that the drain half,
in either phase, goes first in two cases:

* the store buffer of the hart is full;
* the half has already given way once to its own hart's load at that bank.

A half has given way only in a cycle in which the load was granted at that
bank while the half was presented. A load that was offered and lost to
another agent does not count, because otherwise every buffered entry with a
half in the bank could take one more turn from the same load. The rule keeps
a hart that polls a word in the bank from holding back its own store forever.
The flag is cleared when the half is granted in either phase, so each phase
can give way once.

A half with two phases could take two turns from one waiting load, one with
its FILL and one with its writing grant, and a partial half keeps the store
buffer full after its FILL. The crossbar therefore keeps an own-turn flag
per hart and bank. It is set when a store half of the hart is granted there,
in either phase, while a load of the hart requests the bank, and it is
cleared when a load of the hart is granted there or no load of the hart
requests the bank. While it is set no half goes first. The select of a hart
at a bank is::

   st_first = st_hit & (~ld_hit | ((st_full | gave_way) & ~own_turn))

A load therefore loses at most one turn to its own drain in its whole wait,
whichever phase or half takes it.

The bank then grants round robin among the three agents, and the pointer
moves past the agent granted. A FILL and a writing grant each count as a
grant. A cycle with no grant does not move the pointer. An agent that keeps
requesting a bank, for a FILL or a write, is granted within two grants to
others.

The candidate requests of the store buffers are the latest inputs of the
arbitration. The pointer is therefore decoded one-hot, and the priority of a
hart is split into a term with which it wins alone and a term with which it
wins while the other hart offers no candidate FILL at that bank, so the
candidate bits pass one AND-OR. The grant of each head, DMA and second half
is selected at the bank its address names, and the request fields of a bank
(``req``, ``op``, ``row``, ``freg``, ``wsel``) are AND-ORs of its one-hot
grants.

A 64-bit drain or beat is complete when both halves have been granted, and
the halves may be granted in different cycles. A lane keeps presenting the
same drain or beat until both halves are done, so the writes of one agent
reach every word in their issue order. Writes are single-copy atomic for an
aligned 32-bit word only.

With only the head on the store lane, a hart would write a stream of partial
stores at one store every three cycles at best (FILL, an empty cycle and
MERGE). The writes must stay in program order, but the fills are reads and
may run ahead, and two stores of a hart can be written in one cycle when
they become visible at the same clock edge. The store lane therefore carries
three groups of signals, listed in the table below.

.. table:: Store-lane signals of a hart between crw_stb and crw_bxb

   ============================ ========= ==================================================
   Signal                       Direction Content
   ============================ ========= ==================================================
   ``st_valid`` and head fields to xbar   head halves, address, data, mask, kind, function
   ``st_fill``, ``st_ripe``     to xbar   per head half: fill held, fill usable for a write
   ``st_freg``                  to xbar   per head half: fill register of the grant (0 or 1)
   ``st_wo_freg``               to xbar   per head half: fill register the offer merges over
   ``st_fwait``                 to xbar   per head half: no FILL in this cycle
   ``st_frel``                  to xbar   per bank and register of the hart: release
   ``st_gnt``, ``st_fgnt``      to stb    per head half: writing or READ grant, FILL grant
   ``nx_valid``                 to xbar   per half of the second entry: offered for a write
   ``nx_dwaddr``                to xbar   64-bit word address of the second entry
   ``nx_wdata``, ``nx_wmask``   to xbar   data and byte mask of the second entry
   ``nx_fill``, ``nx_freg``     to xbar   per second half: written as a MERGE, its register
   ``nx_gnt``                   to stb    per second half: effective writing grant
   ``pf_valid``                 to xbar   per candidate half: FILL request
   ``pf_dwaddr``, ``pf_freg``   to xbar   per candidate: address, per half: register
   ``pf_gnt``                   to stb    per candidate half: FILL grant
   ============================ ========= ==================================================

The head and second signals to the crossbar are formed without a
multiplexer on the head pointer (section 6.4), except ``st_frel`` and
``st_freg``, which a bank takes only after its grant. The candidate
signals still select their slots by the head pointer.

Up to ``CRW_PF_DEPTH`` (4) entries after the head are fill-ahead
candidates. Entry head + 1 + c is candidate c while every entry from head + 1
up to it is a merged slot or a plain store that is not dead and whose whole
operation has passed its BK-stage checks (PMP of both words and the TCM
window). A candidate need not be committed. An operation that faults never
fills, because a fill can load a write-back register and count an error,
which a faulting access must not cause. A fill made ahead is a read like a
speculative load, and a CE or UE that it finds is recorded like one.

The fill registers of a hart lane at a bank (two, section 5.2) belong to the
two oldest halves, among the head and the candidates, that are unwritten at
that bank and need or hold a fill (a partial mask, an AMO, or a half filled
before a merge made it whole). The head therefore always holds the registers
it needs. When an older half comes to need a register, the youngest holder
gives up its register and its phase, and fills again once it is among the
two oldest. A candidate half of a word that an older half in the window
still needs asks for no register, because it usually merges into the older
entry at commit, which then writes both with one fill. A candidate half
requests a FILL while it holds a register, has a partial mask, has no fill
yet and is not squashed in the cycle, and while no older half of its bank
that holds no register needs a fill (such a half could take the register in
this cycle). It can request in the cycle in which it takes the register,
with the register chosen in that cycle (``pf_freg``), when no half of the
hart at that bank holds a fill in that register at the start of the cycle.
A fill there could be released in this cycle, and no FILL goes to a register
in the cycle of its release. From the next cycle on, the request and
register come from registers of the store buffer and the squash inputs.
The crossbar offers the oldest such candidate of a hart at a bank
when no load or head half of the hart requests that bank, so the FILL of a
candidate is the lowest request of its hart there. In the round robin it is
an ordinary grant of the hart. It is not gated by a guard, because it writes
nothing and the fill register takes every later write to its word.

The head may fill in the cycle in which it takes a register, with the
register chosen in that cycle (``st_freg``). That register can be one that
a younger holder gives up in the same cycle, so in its first cycle as a
holder the store buffer holds back the FILL of a head half (``st_fwait``)
while another half of the hart at that bank holds a fill.

A holder that gives up a register with a FILL granted, because an older
half takes it, because its entry is squashed or because a merge leaves its
fill needless, releases the register at its bank in the cycle of the
give-up (``st_frel``, passed on as ``bank_frel``, section 5.2). A merge
leaves a fill needless only when the entry merged into needs the same word,
which displaces the merging half, so the release is formed from the
ownership and the squash of the cycle and does not wait for the grants. A
fill handed to an older entry by a merge is not released, because that
entry writes it. The request rules above keep every FILL away from a half
that gives up its register in the same cycle and from a register released
in that cycle, so every FILL finds its register empty with no load pending.

The second entry is the entry after the head when both are committed plain
stores that are neither dead nor merged slots, so an atomic at the head
drains alone. The store buffer offers a second half while the head has one
half left, that half can take its writing grant, and the second half itself
needs no fill or holds a usable one. At a bank the crossbar offers the
second half only when no other request is offered there: no request of the
other agents and no load, head half or candidate fill of its own hart. When
the head's last half and a second half need the same bank, only the head is
offered there. When the second entries of both harts are offered at an
otherwise idle bank, that bank's round-robin pointer picks one (hart 1 when
the pointer names hart 1, else hart 0) and does not move. The effective
grant of a second half is its bank's offer and pick, ANDed with the grant of
the head's last half at its own bank::

   nx_won[h][b] = nx_pick[h][b] & |st_gnt[h]

Both stores become visible at the same clock edge, so no agent can see the
second store before the head, and the write order of one hart to every word
stays program order. Every consumer of a grant takes the effective grant:
the macro enable and the write select of the bank, the done bits and so the
forwarding view, the fill-register follow, the write-back register, the
write reports to crw_amo (``wr2_gnt``, ``wr2_dwaddr``), the reservations and
the guard. A second whose halves are not all written becomes the head with
those halves done. The head and the second leave in the same cycle when the
second is complete, so the store buffer frees up to two entries, with the
merged slots behind them, per cycle.

Everything a second needs for its offer comes from registers of the store
buffer and from the request lines of its bank, so the only late term is the
head's grant at another bank, and the AND above is the only cross-bank path.
Because it is known late whether a bank with an offered second stays idle,
such a bank makes no scrub read and no write-back in that cycle
(``bank_hold``).

The write offers of the head and the second (data, mask, AMO function and
the register a filled half merges over) are driven straight from offer
registers of the store buffer (section 6.4), and the crossbar only places
them at every bank. The address and kind of the head and the address of
the second come from copies of the same kind, so the bank requests do not
wait for the head pointer. The banks form the codewords of all offered writes from
them while the arbitration runs (section 5.1). The UE flag that decides
poison and injection for a MERGE or AMO of the head is taken from the
register of the offer, which equals that of the grant for a filled half.

A second half never enters the round robin, never sets the own-turn or
give-way flags and never delays a load, because it is written only at a bank
with no other request. The bounds of the crossbar are therefore those of the
head and the candidate fills, which are ordinary requests. Reset clears
every phase and every register ownership.

While an LR/SC guard is active (section 9), the crossbar holds back writes of
the other agents to the guarded granule. The hold gates the request in both
phases, so a held half neither fills nor writes, and a half that filled
before the guard armed keeps its phase and writes after the guard. A second
entry is not offered while its word or its head is held. A held
write offers no request, so it cannot take priority from loads of its own
hart. The FILL is held as well, so that a held write takes no turn from the
SC that the guard protects at the banks of the granule, and the hold stays a
single gate on the request of the half. The FILL of a fill-ahead candidate
is not gated, so a store can reach the head with its fill already made and
then be held for its writing grant only.

No grant blocks a bank for a second cycle, so the crossbar never refuses an
AMO and a hart issues its AMOs without spacing. The spacing of six cycles between
the AMO grants of a hart (``CRW_AMO_SPACING``) and its counter in crw_stb are
removed.

While an initialization runs (``init_busy``), the crossbar gates every agent
request, so nothing is granted and the round-robin pointers do not move.

For each hart whose injection is armed (``inj_armed``), the crossbar marks
the first writing grant of the head of that hart, a WRITE of a half, a
successful SC, a MERGE or an AMO. The second entry of a pair is never
marked. It raises ``bank_inj`` at that bank and
``inj_used`` to crw_ecc, and when both halves are granted in one cycle it
marks the even half only. An AMO whose fill register holds a UE and a MERGE
whose fill register holds a UE and whose mask is not all ones are passed
over, because they write nothing or poison.

The UE flags of reads travel with the data: ``ld_rue``, ``st_rue`` and
``dma_rue`` two cycles after the grant, and ``lr_ue`` to crw_amo for an LR
that returns a UE. ``dma_poison`` comes with ``dma_gnt`` when the grant is a
MERGE of the DMA lane whose fill register holds a UE and whose mask is not
all ones.

5. Banks and error correction
=============================

5.1 Bank datapath
-----------------

A bank is one ``crw_ram_4096x39`` with one 39-bit codeword per row, which
holds the data in bits 31:0 and the seven check bits of the Hsiao code of
section 10.1 of the interface specification in bits 38:32. Every grant takes
one macro cycle, and the macro edge at the end of the grant cycle t reads or
writes.

A READ or FILL granted in t reads at the end of t. In t+1 the decoder
(``crw_ecc_dec``) sits between the macro output and the bank output register
for a READ, or the fill register named by ``freg`` for a FILL. It corrects
one bit and flags a CE or a UE. The output register takes the corrected word
and the UE flag at the end of t+1, so load-to-use stays at 2 cycles. The
error event of the read (CE, UE, syndrome, row and agent) is registered with
the output register and reaches crw_ecc in t+2, for every READ, FILL and
scrub read.

A bank can be written by five write sources: the head and the second store
entry of each hart and the DMA beat. Every source offers its word at every
bank in every cycle, whether it is granted there or not, and every offer is
driven from registers. The signals that the crossbar drives besides the
request of section 4 are listed below.

.. table:: Grant and write offers at a bank

   ============ ======================= ===============================================
   Signal       Width                   Meaning
   ============ ======================= ===============================================
   freg         CRW_FREG_W              Fill register that a FILL loads and a MERGE or
                                        AMO uses and frees (hart h register r is
                                        2h + r, DMA is 4)
   wsel         CRW_NUM_WSRC            One-hot source of a granted WRITE, MERGE or AMO,
                                        zero otherwise
   wo_data      CRW_NUM_WSRC x 32       Word offered by each source, AMO operand of a
                                        head source
   wo_mask      CRW_NUM_WSRC x 4        Byte mask of each offer
   wo_freg      CRW_NUM_WSRC x 3        Fill register that each offer merges over
   wo_row       CRW_NUM_WSRC x 12       Row that a grant of each offer carries on row
   wo_op        CRW_NUM_WSRC x 3        Operation that a grant of each offer carries
                                        on op
   wo_rel       CRW_NUM_WSRC x 3        Fill register that a grant of each offer
                                        carries on freg and frees
   wo_func      CRW_NUM_HARTS x 4       AMO function of each head source
   hold         1                       A second entry is offered at the bank
   frel         CRW_NUM_FREGS           The holder of each fill register gives it up
   fill_ue      CRW_NUM_FREGS           UE flag of each fill register
   ============ ======================= ===============================================

From these registers the bank forms, for every source, the bytes of the
offer under its mask merged over the fill register of the offer, and the
codeword of that word. For each head source it also computes the AMO result
over the same register with its own ALU (``crw_amo_alu``) and encodes it.
A hart source merges over one of the two registers of its hart and the DMA
source over register 4, so only bit 0 of a hart's ``wo_freg`` is used. A
WRITE offers a whole mask, so its merged word is the offer itself, and one
encoder per source serves both operations.

All seven codewords are ready before the arbitration has finished. The bank
also compares the row of every offer with the rows of its fill registers,
its read row and its write-back row, and decodes the write enable, poison and
register release of every offer, before the grant. The grant (``wsel`` and
``op``) drives only a one-hot multiplexer among the codewords and these
results, and the enables of the macro, so it reaches the fill registers
through one AND-OR. The bank checker asserts that the selected offer carries
the row, operation and register of the grant. Poison and injection then form one mask, which is
XORed into the selected codeword:

* a MERGE whose fill register holds a UE and whose mask is not all ones
  inverts all seven check bits, so the word is written poisoned;
* when ``inj`` is set the injection mask of the hart of the lane is applied,
  which the crossbar does only for the head source of that hart and never
  over a poisoned word.

An AMO whose fill register holds a UE writes nothing. A MERGE whose mask
became whole through a merge into its entry after the FILL stays a MERGE,
because its grant must free the fill register, but it replaces every byte
and is written clean. The poison rule therefore looks at the mask and not
only at the operation. The old value of an AMO and its UE flag pass through
a register, so they are in the output register in t+2 like the word of a
READ.

The cycles of a bank access are listed below.

.. table:: Bank access cycles

   ====== ===================================================================
   Cycle  Work
   ====== ===================================================================
   t-1    Offers and fill registers settle in their registers
   t      Merge, AMO ALUs and encoders of every source from registers, in
          parallel with the arbitration, as are the poison flag of every
          source and the row hits of the fill and write-back registers.
          Codeword select, poison and injection XOR, macro setup, update of
          the fill and write-back registers (writing grant). Arbitration
          and macro setup (READ, FILL)
   t+1    Macro clock-to-output, decoder, output or fill register
   t+2    Return select to WB or the AXI slave, error event to crw_ecc
   ====== ===================================================================

The writing path starts at the fill registers and the offer registers and
runs through the merge or the ALU and the encoder to the codeword select.
The path from the arbitration holds only the select, the XOR and the macro
setup. A second entry's grant depends on the grant of its head at another
bank, so ``req``, ``op`` and ``wsel`` of a second entry arrive late, and the
select is placed after the encoders for that reason. The slack of these
paths in the layout is given in section 9 of the synthesis and layout
results.

5.2 Fill registers
------------------

Each bank has five fill registers: two for the store lane of each hart
(indices 0 and 1 for hart 0, 2 and 3 for hart 1) and one for the DMA lane
(index 4). Each holds a valid bit, the row, the data and a UE flag. A FILL
granted in t loads register ``freg`` at the end of t+1 with the corrected
word and the UE flag of the read, except that a macro write to the same row
in t+1 wins over the read data, because the macro read in t does not yet
see it. While a register is valid every macro write to its row updates it,
whoever makes it (an agent write of any source, a write-back or an
initialization write). The data becomes the word written (after the merge
and before any injection), and the UE flag becomes set for a poisoned write
or an injection that flips two bits, and clear otherwise. The MERGE or AMO
grant that names the register frees it, and reset clears it. ``fill_ue``
shows the UE flag of every valid register.

A holder can also give its register up without a write grant, when an
older entry takes the register, when the entry is squashed or when a merge
makes its fill needless. The crossbar then raises ``frel`` for the register
in that cycle. The release clears the register at the end of the cycle and
wins over the load of a FILL granted in the cycle before, so a load that
arrives after its owner has left is dropped. No FILL into a register is
granted in the cycle of its release, and the FILL of the next owner comes
one cycle later at the earliest. A FILL therefore always finds its register
empty with no load pending.

The update of a register by a write is formed in the same way as the
codeword. The poison flag of every source (its fill register holds a UE and
its mask is not all ones) is formed from registers before the grant. The
row that every source offers (``wo_row``) is compared with the row of every
fill register, the row of the read of t-1 and the row of the write-back
register, and its operation (``wo_op``) is decoded into a write enable, in
parallel with the arbitration. The same rows are compared with the row of
an initialization or write-back write from registers alone. After the grant
only an AND-OR of these bits with ``wsel``, ``op`` and ``inj`` remains before
the UE flag of a fill register and the valid bit of the write-back register.
The valid bit of a fill register depends on the load and the release alone,
never on a write. The register that a MERGE or AMO frees is taken from the
offer (``wo_rel``) and selected by ``wsel`` in the same way, so ``freg`` only
names the register that a FILL loads.

Every valid register holds the value that its word has in the macro,
corrected, and a write grant merges over the word as it is at that grant. An
AMO is atomic at its writing grant, and a write of another agent or of the
other register's entry between the two grants is never lost. A bit error
that appears in the macro between the FILL and the writing grant is not
seen by the register, and the write replaces it.

The bank checker and the bank proof check the following rules for all five
registers:

* a valid register has the UE flag of the decoded macro word at its row
  and, when that flag is clear, its corrected data;
* a FILL is granted only into a register that is not valid, has no load
  pending and is not released in the same cycle;
* a MERGE or AMO names a register that is valid, holds the row of the grant
  and was loaded by a FILL of the same lane two or more cycles before, with
  no release since.

The checker keeps the holding of each register from the grants and releases
alone. It also checks that every register that is not held is empty and
that no register is released in the cycle of a MERGE or AMO that names it. The
proof environment releases any register in any cycle in which it is not
filled, and the unit testbench releases held, loading and free registers at
random and fills a register again in the cycle after its release.

5.3 Write-back register
-----------------------

Each bank has one write-back register (valid, row, data). It is loaded at
the end of t+1 when the read of t (READ, FILL or scrub read) found a CE, the
register is empty and no macro write to that row happens in t+1. It writes
``encode(data)``, with no injection, in a cycle with no agent grant, no
initialization and no ``hold``, before any scrub read. Its codeword is
encoded from the register.

A macro write to its row while it is valid, by an agent or by an
initialization, empties it. Unlike a fill register it does not take the new
value. The write has just stored a fresh codeword, so there is nothing left
to correct, and writing the new value again would remove an error that an
injection has put into the word on purpose. The same holds for the write in
the loading cycle, which is why the register is then not loaded at all.
Because the write-back uses only idle cycles it never delays an access and
no write can be lost behind it.

5.4 Scrub reads, initialization and hold
----------------------------------------

A bank makes a scrub read of ``scrub_row`` in a cycle with no agent grant,
no write-back, no initialization and no ``hold`` when crw_ecc requests one
(``scrub_req``), and it raises ``scrub_ack`` in that cycle. The scrub read
is decoded like a READ and reports its error event with agent 3. It takes
the same macro cycle as the read of an agent would have, so scrubbing never
delays an access.

While ``init_valid`` is set the bank writes the zero codeword at
``init_row`` in every cycle. The crossbar grants nothing then. The fill
registers of that row follow the write (data 0, UE clear), and a write-back
register at that row is emptied.

The crossbar raises ``hold`` at a bank where a second store entry is offered.
Whether that entry is granted is known only late in the cycle, so the bank
then makes neither a write-back nor a scrub read, whether the entry is
granted or not. A held write-back or scrub read is made in the next idle
cycle.

The uses of a bank cycle, in order of priority, are an initialization write,
an agent grant, a write-back and a scrub read. At most one of them takes the
macro in a cycle, which the bank checker and the bank proof check.

5.5 ECC unit
------------

crw_ecc holds the ECC registers of section 10.9 of the interface
specification. crw_top sends a CSR request of a hart whose number has bits
[11:4] equal to ``CRW_CSR_ECC_BLOCK`` (0x7C) to crw_ecc and every other one
to the PMP of the hart. It ORs the two response valids and takes data and
error from crw_ecc when crw_ecc answers. When both harts write one
register in a cycle, the write of hart 0 is applied and then that of hart 1,
and each response carries the value from before the cycle. ``eccinj`` is
kept per hart.

The error events of the eight banks arrive in t+2 of their reads. The
counters add the CEs and UEs of the cycle, saturating, after a CSR write of
the same cycle. The record takes the UE of the lowest bank, or else the CE of
the lowest bank, after a clearing write of the same cycle, and sets the
overflow bit as the interface specification states. ``ecc_irq`` is a
register of the record and the enables.

The scrubber has one interval counter and, per bank, a row pointer, a
pending flag and a wrapped flag. While scrubbing is enabled the counter sets
every pending flag each INTERVAL + 1 cycles, and ``scrub_req`` is the
registered pending flag. ``scrub_ack`` clears the flag of its bank and
advances its pointer. A pointer that wraps from 4095 to 0 sets the wrapped
flag of its bank, and when all eight are set PASSES is incremented and the
flags are cleared. Clearing SCRUB clears the pending flags and the
counter, and the pointers are kept. The counter holds while an
initialization runs, and the INIT write that starts one clears the pending
flags at the end of its cycle. A new INTERVAL is compared with the running
count at once, so a value below the count makes every bank due two cycles
after the write.

A write of INIT sets the registered ``init_busy`` and ``init_row`` for 4096
cycles from the next cycle. The injection outputs (``inj_armed``,
``inj_flip``, ``inj_double``) are taken from the ``eccinj`` register of each
hart. ``inj_flip`` is the 39-bit mask of BIT_A and BIT_B, and ``inj_double``
is set only when the mask holds two bits, because the fill registers take it
as the UE flag of the word written. ``inj_used`` clears ARM and sets DONE,
before a CSR write of the same cycle is applied.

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
   checked      the BK check of the whole operation passed
   fill phase   per half: fill held, fill usable, register held, register
   ============ ===========================================================

Store data carries the register value in bits [31:0]. It arrives by tag on
the store-data port in the cycle of the request or later, and crw_stb aligns
it to the byte lanes from the low address bits of the entry.

6.2 Commit and merge
--------------------

Commit marks the entry committed. At commit a plain store merges into the
youngest committed entry when all of these hold:

* both cover the same 64-bit word;
* that entry has no half granted in an earlier cycle or in the commit cycle,
  as the head or as the second entry;
* no LR, SC or AMO lies between them in program order.

A FENCE with W in its predecessor set needs no rule here, because it is
accepted only with an empty store buffer, so the older store has drained
before the younger one can commit. Other FENCEs do not order two stores.

The merged slot is left empty and is freed when the head passes it. A
merging store that holds a fill in a half where the target holds none hands
its fill, with its phase and register, to the target, which writes the same
word. A fill that the target already holds is kept and the register of the
merging store is freed. Commit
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

A load that overlaps an older entry whose data has not arrived by the end of
its grant cycle, or an older LR, SC or AMO still in the buffer then, waits on
that entry and replays when it changes. Data given in the grant cycle is
forwarded in BK.

6.4 Drain and atomics
---------------------

The head drains a committed plain store by presenting its halves on the store
lane, and frees the entry when both halves are done. A half is done at its
writing grant. The entry after the head is offered as the second entry, and
up to four entries after the head are fill-ahead candidates (section 4), so
their fills can be made before they reach the head. The hart reports the
result of the BK-stage check of every store and atomic, a pass as well as a
failure, and only an entry whose check passed can fill ahead.

The fill phase and the register of every half are kept per slot and not per
position after the head, because merged slots and pair departures move the
positions by more than one. A FILL granted in t sets the phase, the fill is
usable from t + 2, and the writing grant clears it. A half that loses its
register drops its phase and releases the register when a FILL was granted
into it (section 4). A squashed candidate gives its register back in the
squash cycle. A holder keeps its register index, and a new holder takes
the register that the other holder at that bank does not keep. A candidate
that holds a register requests its FILL from the state of the cycle before,
a holding bit and an index per half. A new holder requests with the choice
of the holders made in the cycle, when the register it takes holds no fill
of another half at the start of the cycle (section 4).

The window of the head and the four candidates is formed in crw_stb_fill.
The slot state is rotated into window positions by the head slot, held
one-hot beside the head pointer, rather than by an adder on the pointer, and
the addresses of the slots are compared with each other before the rotation,
so the compares run in parallel with the pointer decode. The register of a
new holder is found from the needs of the other halves at its bank. The
next state of the slots and of the head and second copies is formed in
crw_stb_lane from the state before the late terms, and the grants, the merge
at commit and the departure of the head and second are applied last. The
candidate requests are the latest inputs of the crossbar (section 4).

The store buffer keeps the write offers and the request state of the head
and of the entry after it in offer registers, which it loads at every clock
edge from the next state of the two slots that are the head and the second
after that edge. The store-lane requests (``st_valid``, ``st_fill``,
``st_ripe``, ``st_fwait`` and ``nx_valid``) are formed from these registers,
so no multiplexer on the head pointer lies before the bank arbitration. Only
the atomic slot, the hold and the grants of the cycle act on them as late
terms.
The register index of a half is taken from the state before the edge, so
for a half that takes a new register in the cycle it lags by one cycle,
in which that half has no usable fill.
The three possible next heads (the head stays, the head leaves, the head
and the second leave, each with the merged slots behind them) are formed
from registers, and the grants of the cycle only select among them. The
fill kind of a head or second half is taken from the offer mask, because
only a store half is paired and a partial store half is exactly a half that
needs a fill. A head half that held its register in the cycle before
names it from its slot, a multiplexer that settles long before the grant. A new holder names the register that
its mate at the bank does not keep, where the mate is the first half after
the head that needs a fill and does not wait for an older half of its word.
This matches the choice of the window whenever the head half needs a fill,
which is the only case in which a bank uses the index. The offer registers
are listed below.

.. table:: Offer registers of the store buffer

   ================== ======= =====================================================
   Register           Width   Content
   ================== ======= =====================================================
   wo_head_data_q     64      Data of the head slot, both halves
   wo_head_mask_q     8       Byte mask of the head slot
   wo_head_func_q     4       AMO function of the head slot
   wo_head_freg_q     2       Fill register index of each head half
   wo_next_data_q     64      Data of the slot after the head
   wo_next_mask_q     8       Byte mask of the slot after the head
   wo_next_freg_q     2       Fill register index of each half of that slot
   lane_head_dwaddr_q 14      64-bit word address of the head slot
   lane_head_kind_q   2       Kind of the head slot
   lane_next_dwaddr_q 14      64-bit word address of the slot after the head
   lane_head_done_q   2       Written or empty flag of each head half
   lane_head_live_q   1       Head slot valid, committed and not dead
   lane_head_empty_q  1       Head slot emptied by a merge
   lane_head_dv_q     1       Store data of the head slot present
   lane_head_fdone_q  2       Fill held by each head half
   lane_head_fripe_q  2       Fill of each head half usable for a write
   lane_head_fown_q   2       Fill register owned by each head half
   lane_head_slot_q   8       Head slot, one bit per slot
   lane_next_done_q   2       Written or empty flag of each half of the second
   lane_next_ok_q     1       Second is a valid, committed, live plain store with data
   lane_next_fdone_q  2       Fill held by each half of the second
   lane_next_fripe_q  2       Fill of each half of the second usable for a write
   ================== ======= =====================================================

The store-buffer checker compares the offer registers with the head and
second slots in every cycle, the register index only for a usable fill.

A committed atomic at the head takes an IS slot and performs on the store lane.
An AMO keeps the slot from its FILL to its AMO grant, and the entry of an
atomic is freed at its writing grant.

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
the retrying load can be half done. A load whose BK check finds an older load
to the same word waiting, ready or retrying is held in order behind it. An
older load in flight is not waited for, because its read came first. A waiting
load names what it waits on: a store-buffer entry, an older load or the
barrier of the hart.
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
R, the set of older loads still in the queue. A younger load whose BK check
finds the barrier still set waits in the load queue until the head has passed
the recorded tail and those loads have answered. The barrier is cleared at
the end of the first cycle in which it is satisfied, so a load granted in
that cycle does not wait. A second barrier operation stalls the request port
until the first is satisfied. crw_agu turns FENCE.TSO into the sets of FENCE
RW,RW.

9. Atomics and LR/SC
====================

9.1 ALU and reservations
------------------------

Each bank has one ALU (``crw_amo_alu``) for each head source, for swap, add,
and, or, xor, min, max, minu and maxu (section 5.1). It computes in every
cycle from the fill register of the head's offer and the offered operand,
and the bank encodes the result in parallel with the arbitration and writes
it for an AMO grant. The register of an AMO was filled by its own hart and
not released since (section 5.2), so the old value is the word at the grant. An AMO whose fill register holds a UE writes nothing
but is still reported as a write (``wr_gnt``), so it clears the reservation
of the other hart and ends a guard of its own hart like any write.

crw_amo holds one reservation per hart on a 64-bit granule (``dwaddr``). An
LR sets the reservation of its hart when it is granted. An SC succeeds,
writes and answers 0 when the reservation of its hart is valid for the
granule at the start of its grant cycle, and otherwise answers 1 without a
write. Either outcome clears the reservation. A write of the other hart or
of DMA to the granule clears the reservation. An LR that reads a UE
(``lr_ue``) ends the reservation and the guard of its hart in its response
cycle, so no SC can succeed on it.

A hart can write two stores in one cycle, its head and its second entry. The
writes reported to crw_amo are listed below.

.. table:: Write reports to crw_amo

   ============ ===================== ==================================================
   Signal       Width                 Meaning
   ============ ===================== ==================================================
   wr_valid     CRW_NUM_AGENTS        Head write of each agent presented
   wr_dwaddr    CRW_NUM_AGENTS x 14   Its 64-bit word address
   wr_gnt       CRW_NUM_AGENTS        Effective grant of a word of the head write
   wr_last      CRW_NUM_AGENTS        That grant is of the last word the write offers
   wr2_gnt      CRW_NUM_HARTS         Effective grant of a word of the second entry
   wr2_dwaddr   CRW_NUM_HARTS x 14    Its 64-bit word address
   ============ ===================== ==================================================

The two writes of a pair are plain stores in program order, head first, and
both are performed at the same clock edge. Each of them clears the
reservation of the other hart on its granule, and each counts as a write of
its hart that ends the hart's own guard. They may go to different 64-bit
words or to the same one. A hart's own LR or SC is never granted with a
pair, because an atomic at the head drains alone. An LR or SC of the other
hart granted in the same cycle is ordered as section 5.4 of the interface
specification states for any write: both writes of the pair come before the
LR, which keeps its new reservation, and after the SC, whose outcome is
decided by the reservation at the start of the cycle. Both writes go to
banks other than that of the LR's word, because the second entry is written
only at a bank with no other request and the head is granted at its own
bank, so at most one of them writes the other word of the LR's granule. The
crossbar never grants a second entry into a granule guarded by the other
hart, and the wait record of section 9.2 follows the head write only.

A write granted in the same cycle as an LR to the granule is ordered before
the LR and leaves the new reservation valid. Such a write always goes to the
other word of the granule, because the LR occupies the bank of its own word,
so the order is free for RVWMO. The opposite order would let the LR arm a
guard over a reservation already lost, and under a DMA stream that writes
the other word in every LR grant cycle the guarded SC would fail every time
(section 16.1).

9.2 Guard
---------

An LR arms a guard of 64 cycles (``CRW_GUARD_CYCLES``) on its granule, at
most one per granule, in the cases that section 5.4 of the interface
specification gives. While the guard is active the crossbar holds back writes
of other agents to the granule. The guard ends when its hart's SC is granted,
when its hart performs any other write or another LR, when its LR returns a
UE (``lr_ue``), or when the count runs out. A guard that ends in a cycle no
longer counts as active for an LR of that cycle. The turn for same-cycle LRs
alternates between the harts, and it
changes only in a cycle in which one of two same-cycle LRs arms a guard.

Each hart also has one claim, held in the registers listed below, which
gives a hart whose LR was refused a guard the next guard on that granule. An
LR that performs and arms no guard loads the claim of its hart with its
granule, unless the other hart holds the claim on that granule. Of two such
LRs to one granule in one cycle, the hart with the turn takes it, and the
turn does not change. A claim of the other hart on the LR's granule makes the
LR ineligible, like an active guard or a waiting write. That compare uses the
claim registers and the lane address only, so no grant reaches it, and a
claim that ends in the cycle of the LR still counts. The claim ends after 128
cycles (``CRW_CLAIM_CYCLES``), when an LR of its hart performs, or when a
write or AMO of its hart other than an SC has its write grant (``wr_gnt``,
``wr2_gnt``). It never holds a write back, so the bounds on held writes and
the load latency are unchanged.

.. table:: Claim registers of one hart

   ================== ===== ================================================
   Register           Bits  Content
   ================== ===== ================================================
   ``claim_on_q``     1     Claim held
   ``claim_dwaddr_q`` 14    Granule of the claim
   ``claim_count_q``  8     Cycles left, loaded with 127 when the claim is
                            taken (``CRW_CLAIM_CNT_W``)
   ================== ===== ================================================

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

Uncorrectable words are faulted in WB from the UE flags that come with the
bank data. crw_wb faults a load with cause 5 and zero data when a byte it
takes from the bank comes from a word with its ``ld_rue`` set, and bytes
forwarded from the store buffer never fault. A misaligned load whose first
word was granted in an earlier pass keeps the UE flag of that word with the
kept data in the load queue. With ``st_rue`` an LR answers cause 5 and an
AMO cause 7. Such an LR or AMO has left the store buffer at its grant, so the
squash from its tag that the hart sends finds no entry of it and removes only
younger operations. The barrier of an aq LR or AMO ends as for a response
without a fault, when the store-buffer head has passed the tail recorded by
crw_ord, which happens at its grant.

11. PMP
=======

crw_mpu implements 32 entries per hart with a grain of 4 bytes, so NA4 is
available, and the mseccfg register of the Smepmp extension. It holds the
CSR registers and the CSR response, and its sub-modules are listed below.

.. table:: PMP sub-modules

   ================ =============================================================
   Module           Content
   ================ =============================================================
   crw_mpu_rules    Region bounds and data permissions of every entry, loaded
                    one cycle after a CSR write
   crw_mpu_match    BK-stage compare of both words, permission pick, TCM window
   crw_mpu_pick     Lowest-index priority tree over 16 entries with a one-bit
                    result
   ================ =============================================================

11.1 Registers and writes
-------------------------

The configuration bytes are kept in one 256-bit register in entry order, so
pmpcfg n is bits 32n+31 to 32n and a read is a plain word select. The
pmpaddr registers and the three mseccfg bits are kept as written. A write
takes effect at the end of its request cycle and is decided from the
registers before it, byte by byte for pmpcfg, by the rules of section 6.3 of
the interface specification. The response is registered and carries the
value from before the write.

11.2 Rules
----------

Each entry has a rule register, whose fields are listed below. The rules are
computed from the stored registers and loaded one cycle after every CSR
write, including a write of mseccfg, which keeps the CSR input path off the
bound adders and the permission logic. A request accepted in the cycle of a
write is checked in the next cycle with the rules from before the write. A
request accepted in the cycle after the write is checked one cycle later
still and sees the new rules. The permission of an M-mode access that
matches no entry (MMWP clear) is loaded with the rules.

.. table:: Rule of one entry

   ======== ===== ===============================================================
   Field    Bits  Content
   ======== ===== ===============================================================
   below    16    Word below the region, clipped to the TCM window, signed
   last     16    Last word of the region, clipped to the TCM window, signed
   perm     4     Read and write permission in M mode and in U mode
   ======== ===== ===============================================================

Both bounds are one less than the first word and the word after the region,
clipped to the window top before the subtraction. A region that starts at
word 0 has a below field of -1, and an empty region, an OFF entry among
them, has a last field of -1. Every word at or above the window top is
denied anyway, so a 16-bit compare of clipped bounds gives the same answer
as the full one for every word that matters. The permission bits follow the
tables of section 6.2 of the interface specification under the mseccfg
value of the load.

The entries are taken in eight groups of four, the group of pmpcfg n being
entries 4n to 4n+3 and the group of pmpaddr i that of entry i. A write can
change the bounds of its own group and, through the TOR base, of the first
entry of the next group. In the load cycle four shared units compute the
bounds of the group of the write, which are loaded into its four entries. A
fifth subtraction gives the TOR base of the first entry of the next group,
which is loaded only when that entry is TOR. The other entries keep their
bounds, which the write cannot have changed. Permissions and the no-match
permission are loaded for every entry.

11.3 Check
----------

Both words of a split access are compared with all 32 rules in the same BK
stage, against the BK address itself. The first word matches an entry when
below < a <= last, and the second word, one above it, when below <= a <
last, so the address of the second word is never formed. Its carry out of
the TCM window is the all-ones first word. Beside the compare, the
permission of every entry is reduced to one bit for the privilege and the
access kind of the check. Each word then takes its lowest matching entry
from two 16-entry priority trees, for entries 0 to 15 and 16 to 31, which
run in parallel, and a final select that prefers the lower tree. A word with
no match takes the no-match permission. A word outside the TCM window is
denied whatever the rules say, and the access is denied when either word is
denied.

12. AXI slave
=============

crw_axs takes AXI4 with 64-bit data, INCR and WRAP bursts of up to 16 beats,
narrow transfers and write strobes. It accepts up to four read bursts and
returns their data in acceptance order. Write bursts are processed in order
and B is sent when every beat of the burst has been granted. The read and
write engines share the DMA lane one beat at a time. A read beat is issued
only when the read buffer has room for its data, so RREADY low stalls the
engine without loss. A read beat with ``dma_rue`` set on either half returns
SLVERR and zero data for that beat. A write burst gets SLVERR on B when
``dma_poison`` came with the grant of any of its halves, and SLVERR takes
precedence over DECERR as for the other errors.

13. Reset
=========

``rst_ni`` is the raw active-low reset. crw_rst_sync takes it through two
flops with no asynchronous clear, on assertion and on release, so the SRAM
inputs never change inside a setup window. The synchronized reset is the
active-low asynchronous reset of every unit flop. It reaches the units two
edges after ``rst_ni`` is first sampled low, so the units run on for two
cycles. A write granted in those cycles is made at its grant edge, a MERGE
or AMO grant included, because every grant writes at its own edge. A half
whose FILL was granted and whose writing grant was not loses its phase and
its fill register at reset and writes nothing. crw_ecc is reset with the
other units, so an initialization stops after its write of the second cycle,
and a pending write-back is dropped. Every ready and valid output of
``crw_top``, and every valid input, is gated with the synchronized reset
alone. The ports therefore work as usual in the two cycles in which the units
run on, and are closed from the third until the units have left reset.
``rst_ni`` reaches nothing but the first flop of crw_rst_sync, so a fall late
in a cycle cannot move an SRAM input. The SRAM contents are not reset.

14. Worst-case load latency
===========================

The bound holds for a load that waits on nothing but its bank, with the other
hart requesting the same bank every cycle, DMA saturating that bank and the
own store buffer full. Latency is counted from issue in C0. The load keeps
the IS slot until granted (section 3.2), so no other operation of its own
hart can take the bank from it except a drain half, and no AMO of its own
hart can be offered. The two words of a misaligned load wait in parallel at
their own banks and follow the same bound.

Every grant takes one bank cycle. A FILL and a writing grant are grants like
a READ or a WRITE, so a partial store or AMO of the other hart, or a partial
DMA write, uses the turn its agent would have had in the round robin and
costs no further cycle. A bit error costs no cycle either. A CE is corrected
in C1 of the read, and write-backs and scrub reads use only cycles in which
the bank grants nothing. The worst order of grants at the bank, with AMOs,
partial writes and bit errors, is listed below. The round-robin pointer
starts past the hart, so both other agents go first.

.. table:: Worst case at the load's bank

   ====== ================ ===================================================
   Cycle  Granted          Reason
   ====== ================ ===================================================
   C0     other hart       Store buffer full, own drain half offered instead
                           (a load, FILL, WRITE, MERGE or AMO of the other
                           hart)
   C1     DMA              Round robin (a READ, FILL, WRITE or MERGE)
   C2     own drain half   The hart is next, and its half goes first in
                           either phase, which sets the own-turn flag
   C3     other hart       Own-turn flag set, load offered, pointer past the
                           hart
   C4     DMA              Round robin
   C5     load             The hart is next
   ====== ================ ===================================================

The own drain takes only one turn. A partial half keeps its entry, and so the
full buffer, after its FILL, and its MERGE is requested from C4. The
own-turn flag set in C2 keeps that MERGE, and every other half of the hart
at the bank, behind the load until the load is granted. The load is granted
by C5 and answers in C7, with or without AMOs, partial writes and bit
errors. This meets the specification's limit of 8 cycles with one cycle to
spare, where release 1.0 needed C8 with AMOs of the other hart.

The bound does not cover a load that waits for missing store data, an
overlapping atomic or a barrier, because those waits depend on the hart, nor
a load that waits while an initialization runs, because the crossbar grants
nothing then. A FILL of a fill-ahead candidate changes none of this,
because it is requested only when neither a load nor the head of its hart
requests the bank and it is a grant of its hart like any other.

``make test`` measured a worst case of C7 (7 cycles) in each of the tests
``latency``, ``latency_amo`` and ``latency_ecc``, against the
specification's limit of 8. The grant order of the table above is derived
and was not traced in simulation.

15. Throughput
==============

15.1 Loads and mixed traffic
----------------------------

Throughput is set by the IS slot as long as the store buffer drains as fast
as stores arrive. A hart loses a slot for each replay and each atomic. With
both harts issuing aligned accesses to uniformly random banks and DMA at one
beat per four cycles, a load meets another request at its bank with a
probability near 0.2:

* the other hart, 1/8;
* DMA, 1/4 of the cycles with two of eight banks, 1/16;
* its own drains, a small share that grows with the store fraction.

A load loses about half of these meetings, so it replays with a probability
near 0.1 and a hart sustains about 1/1.1, or 0.9, accesses per cycle. Stores
enter the store buffer at issue without a bank request and never replay, so
with 30% stores the replays fall and the rate rises a little. A partial
store takes two grants at its bank, which raises the share of cycles in
which a load meets another request, and the estimate for 30% stores, every
one partial, is about 0.88.

15.2 Streams of stores
----------------------

A partial word takes a fill grant and a write grant, and a hart writes its
stores in program order. With both harts issuing stores to uniformly random
banks, each hart needs about 1.7 grants per cycle when every store is
partial, the banks are about half busy, and a head that writes one store per
cycle tops out near 0.8 stores per cycle. The drain therefore does three
things (section 4):

* the second entry is written in the cycle of the head's last half, at a
  bank where nothing else is requested, so a hart can write two stores in a
  cycle;
* up to four entries after the head fill ahead from the cycle in which they
  take a register, committed or not, once their checks passed;
* each hart lane has two fill registers at every bank, so two entries with
  partial words at one bank can both fill ahead.

The rates measured by ``make test`` are listed below, for hart 0 and
hart 1. The mixes are those of the test ``throughput_widths`` (seed 516),
in which the stores are aligned bytes, halfwords and words in equal shares,
or bytes and halfwords only in the last row. Release 1.1 wrote one store per
cycle with two candidates and one register per lane and bank. The
specification's target is 0.85 accesses per cycle per hart.

.. table:: Measured throughput (``make test``)

   ================================= ================= ==================
   Mix                               Release 1.1       Pair drain
   ================================= ================= ==================
   Loads                             0.891 / 0.891     0.891 / 0.891
   30% stores                        0.913 / 0.911     0.910 / 0.917
   Stores only                       0.705 / 0.704     0.947 / 0.943
   Stores only, every store partial  0.620 / 0.635     0.891 / 0.900
   ================================= ================= ==================

The stream with every store partial has the least margin. Over seeds 1 to 6
of the same test it measured 0.873 to 0.905 accesses per cycle per hart. A
form of the design in which a candidate filled only from the cycle after it
took its register measured 0.834 to 0.864 over those seeds and missed the
target at four of them.

16. Protocol models
===================

Three Murphi models check the store-buffer, LR/SC and aq/rl protocol, the
per-hart pipeline, and the fill and write grants at one bank (the bank fill
model, section 16.3). ``make model`` generates them with rumur, compiles the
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
   Endless LR/SC loops on one    No hart fails three SCs in a row whose LRs
   word                          performed outside the other hart's claim; no
                                 claim lasts more than two LRs of its hart; each
                                 hart can always complete another loop
   Endless LR/SC loops on one    As above
   word, DMA writes the other
   word without end
   Lock poll (lr.w, bnez)        Lock released; no write held by a second guard
   against a releasing store
   All                           Every program finishes from every state reached
   ============================= ===================================================

The writer had to decide the following:

* The timeout of a guard is free while its hart is outside an LR/SC sequence
  and never fires between its LR and its SC, which models a constrained loop
  that fits in 64 cycles. A guard that held its own hart's SC would therefore
  show as a hang. In the finite programs the timeout may also fire while the
  SC is still in its request, so those pairs also see an SC that comes after
  its guard has run out. In the endless loops it never fires before the SC
  has been granted.
* The 128-cycle limit of the claim is modelled as a free expiry once its
  hart's program has ended. The endless loops never end, so their claims end
  only by an LR or a write of their own hart, as a loop that stays within the
  128 cycles does.
* In the endless loops an LR is not granted while an SC of the other hart
  that its own guard held is still waiting. This follows from section 5.4 of
  the interface specification, by which a held write is offered again from
  the cycle after the guard ends, and from the round robin of section 5.6,
  by which the agent granted has the lowest priority at that bank from the
  next cycle. The SC that ended the guard was granted in that cycle, so at
  most one DMA grant comes before the held SC, and the held SC is granted
  by the second cycle after the end of the guard. The next LR of the hart
  whose guard ended is committed after its SC's response and first offered
  in the third cycle (section 4.7). With a free choice at the bank the LR
  would find the held SC still waiting, arm no guard and renew its claim in
  every loop, and a copy of the model without this rule fails the claim
  check in that way.
* The SC of the endless loops stores a constant, because only the
  reservations decide its outcome and the values would multiply the states.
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

Both endless pairs check the progress bound of section 5.4 of the interface
specification for each hart in two counts. The first counts the failed SCs
of the hart in a row, and a third is an error. A failure whose LR performed
while the other hart held the claim neither counts nor clears the count,
and a success clears it. The second counts the LRs of the hart that perform
while it already holds the claim and arm no guard. It is cleared when the
hart arms a guard or its claim ends otherwise, and a second such LR is an
error, because a claim lasts at most two loops of its hart. The model has no
cycle count, so it checks the bound in loops and not the figure in cycles
of P.

With the claim both pairs find no error. In the pair with DMA writes the
model still reaches a hart that holds the claim and takes no further step,
while each SC of the other hart fails to a DMA write. Those failures follow
LRs performed under the claim, so they do not count, and in the design the
128-cycle limit of the claim bounds them. A copy of the model with the guard
rule of release 1.3, in which an LR refused by the other hart's guard gets
no claim, fails the first count on the pair without DMA. Hart 0 arms every
guard, and hart 1 performs each LR under that guard, loses its reservation
to hart 0's SC and fails three SCs in a row, none of them excused by a
claim. The runs are given in section 2.5 of the Crowthorne-LSU test plan.

The model leaves out squash, faults and dead entries, misaligned and
byte-sized accesses, the fill and writing grants (an AMO performs in one
step), fill-ahead, bit errors, scrubbing and initialization, IS-slot
competition with woken loads beyond the stated priority, PMP and the AXI
protocol. It checks progress of the finite programs as reachability of
their end, and of the endless loops as the two counts above and as
reachability of a completed loop for each hart, never as a bound in cycles.
The choice at a bank is free rather than round robin, except for the held SC
of the endless loops stated above.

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

16.3 Bank fill model
--------------------

``dv/model/crw_fill.m`` models one bank cycle by cycle with the arbitration,
the fill and writing grants, the fill registers, the write-back register,
scrub reads, initialization and bit errors. Hart 0 has a load and a store
buffer of three entries, the head and two entries behind it, with the two
fill registers of its lane at the bank. Hart 1 and the DMA port each have one
access at a time and one register. Values are abstracted to freshness.
Every write of an agent or of an initialization gives its word a new value,
and each copy of a word carries one bit that says whether it still holds the
value of the last write.

An entry of hart 0 is allocated unchecked and uncommitted, and it may then
pass or fail its check, commit, merge into the entry before it or be
squashed. A store behind the head is a fill-ahead candidate once its check
has passed, committed or not. The two oldest entries with an unwritten word
at the bank that needs or holds a fill own the two registers, and a holder
that is no longer one of them gives its register and phase up. A store that
merges at its commit hands its fill to the entry it merges into, or frees it
when that entry has a fill of its own, and a squashed entry frees its
register. The model lets a candidate behind an atomic that is not the head
fill, and it does not hold back a younger store to a word that an older
entry still needs, so it allows more fills than the store buffer makes.

The second entry follows a plain store head into which no store has merged,
and is a committed plain store itself. Its word at the bank is written only
in a cycle in which the bank has no other request, the head has no word left
at the bank, and the head's last half is granted at its own bank (an input
of the cycle). A cycle in which a second entry is offered makes no
write-back and no scrub read, whether it writes or not, and the
round-robin pointer does not move.

The full product of agents, bit errors, speculation and bound counters does
not finish in the time limit, so each start state picks one of the setups
listed below.

.. table:: Fill-model setups

   ============ ========================================= ====================================
   Setup        Agents                                    Left out in this setup
   ============ ========================================= ====================================
   ERRORS       Hart 0 with its load, DMA port, bit       Speculation (entries are committed
                errors, scrub reads, initialization       at allocation), a third entry
   CONTENTION   Hart 0 with its load, hart 1, DMA port,   Speculation, row 1 for hart 0
                one request timed against its bound
   SPECULATION  Hart 0, DMA writes                        Loads, DMA reads, bit errors, timing
   ============ ========================================= ====================================

The checks of section 2.6 of the test plan apply to the registers of both
lanes and to the second entry. The checks added for the pair write and the
two registers are listed below.

.. table:: Fill-model checks of the pair write and the fill ownership

   ==================== ===============================================================
   Check                Property
   ==================== ===============================================================
   Write order          A store of hart 0 is written only when no older store has an
                        unwritten word at its row, and a store behind the head only
                        in the cycle in which the head leaves
   Register owner       No register of hart 0 is held by two entries, and every holder
                        is one of the two oldest entries that need or hold a fill
   Checked fill         No entry holds a fill before its check has passed
   ==================== ===============================================================

Planted faults, applied to copies of the model, were caught: a second entry
written without the head's last half, a fill not handed over at a merge, a
fill kept by a squashed entry, a candidate that fills before its check, and
a merged store that keeps its register when its target has a fill. Removing
the give-up leaves the model with the same number of states, so no state of
the model has a holder that is not one of the two oldest entries. The
give-up is therefore not checked by this model.

The model leaves out the other bank of each 64-bit word (a hart-0 entry may
have its word elsewhere, and its other half is granted in any cycle), byte
values, a third and fourth candidate, merged slots (a merged store leaves
the buffer at its commit), fill-ahead and the second register of hart 1,
loads of hart 1, LR, SC and guards, injection, reset, the scrub interval and
row order, and every row but two. Only hart 0 reaches the second row. Bit
errors, speculation and the timing of requests never meet in one state.

16.4 Results
------------

The results of the last run of ``make model``, on a machine with 8 cores,
are listed below. The time is that of the checker alone, including the
liveness proof, without generation and compilation. The whole target took
284 s.

.. table:: Model results

   ============== ========== ============ ======== ================
   Model          States     Rules fired  Time     Result
   ============== ========== ============ ======== ================
   crw_protocol   401 155    1 349 249    97 s     No error found
   crw_pipeline   113 489    1 834 269    124 s    No error found
   crw_fill       1 186 840  6 519 561    10 s     No error found
   ============== ========== ============ ======== ================
