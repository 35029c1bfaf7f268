======================================
Crowthorne-LSU interface specification
======================================

1. Overview
===========

Crowthorne-LSU (``crw_top``) is the load-store unit and 128 KiB data TCM of a
dual-hart RV32IMAC MCU. Two hart ports and one 64-bit AXI4 slave port share
eight 32-bit SRAM banks. Bank ``b`` holds every word whose address bits [4:2]
equal ``b``. The whole block runs on one clock (``clk``) and one active-low
reset (``rst_ni``). The reference implementation runs at 64 MHz on IHP SG13G2.

Everything in this document is seen at the ports of ``crw_top`` and is
sufficient to verify the block. The microarchitecture is described in the
architecture document of the project.

2. Address map
==============

The TCM occupies the window listed below. An access outside the window is
refused with an access fault at a hart port and with DECERR at the AXI port.

.. table:: TCM address map

   ============ ============== ============== ======================================
   Field        Bits of addr   Width          Meaning
   ============ ============== ============== ======================================
   window       31:0           32             ``0x0000_0000`` to ``0x0001_FFFF``
   byte         1:0            2              byte in a 32-bit word
   bank         4:2            3              bank number
   row          16:5           12             row in the bank
   granule      16:3           14             64-bit word, the LR/SC granule
   ============ ============== ============== ======================================

The even half of a 64-bit word (bytes 0 to 3) is held in bank
``{addr[4:3], 0}`` and the odd half (bytes 4 to 7) in bank ``{addr[4:3], 1}``.

3. Ports
========

3.1 Clock and reset
-------------------

The clock and reset ports are listed below.

.. table:: Clock and reset

   ========== ===== ===== ==========================================================
   Port       Dir   Width Description
   ========== ===== ===== ==========================================================
   clk        in    1     Clock of the whole block, rising edge
   rst_ni     in    1     Reset, active low, may be asserted asynchronously
   ========== ===== ===== ==========================================================

3.2 Hart ports
--------------

There are two identical hart ports, prefixed ``h0_`` and ``h1_``. Each has five
channels and a PMP CSR channel. All inputs are sampled at the rising edge of
``clk``. ``X`` stands for ``h0`` or ``h1``.

.. table:: Hart port signals

   ==================== ===== ===== =====================================================
   Port                 Dir   Width Description
   ==================== ===== ===== =====================================================
   X_req_valid          in    1     Request valid
   X_req_ready          out   1     Request accepted in a cycle with valid and ready
   X_req_op             in    5     Operation, table 3
   X_req_tag            in    6     Sequence number of the operation
   X_req_addr           in    32    Byte address (ignored for FENCE)
   X_req_priv           in    1     Privilege of the access, 1 = M, 0 = U
   X_req_aq             in    1     Acquire bit of LR, SC and AMO
   X_req_rl             in    1     Release bit of LR, SC and AMO
   X_req_pred           in    4     FENCE predecessor set {I, O, R, W}
   X_req_succ           in    4     FENCE successor set {I, O, R, W}
   X_sd_valid           in    1     Store data valid
   X_sd_tag             in    6     Tag of the store, SC or AMO the data belongs to
   X_sd_data            in    32    Register value, low bytes first
   X_cmt_valid          in    1     Commit valid
   X_cmt_tag            in    6     Tag of a store, LR, SC or AMO now non-speculative
   X_sq_valid           in    1     Squash valid
   X_sq_from            in    6     Oldest squashed tag
   X_rsp_valid          out   1     Response valid
   X_rsp_tag            out   6     Tag of the answered operation
   X_rsp_data           out   32    Load data, SC result or AMO old value, else 0
   X_rsp_fault          out   1     The operation ended with a fault
   X_rsp_cause          out   4     Exception cause when X_rsp_fault is set, else 0
   X_csr_req_valid      in    1     PMP CSR request valid
   X_csr_req_ready      out   1     CSR request accepted (low only in reset)
   X_csr_req_write      in    1     1 = write, 0 = read
   X_csr_req_addr       in    12    CSR number, section 6
   X_csr_req_wdata      in    32    Write data
   X_csr_rsp_valid      out   1     CSR response, one cycle after the request
   X_csr_rsp_rdata      out   32    Register value before the request
   X_csr_rsp_error      out   1     CSR number not implemented, nothing changed
   ==================== ===== ===== =====================================================

The operation codes are listed below. Loads use ``op[1:0]`` as the size and
``op[2]`` as the unsigned flag, as the RISC-V funct3 field does.

.. table:: Operation codes (X_req_op)

   ====== ============ ===========================================================
   Code   Name         Operation
   ====== ============ ===========================================================
   0x00   LB           Load byte, sign extended
   0x01   LH           Load halfword, sign extended
   0x02   LW           Load word
   0x04   LBU          Load byte, zero extended
   0x05   LHU          Load halfword, zero extended
   0x08   SB           Store byte
   0x09   SH           Store halfword
   0x0A   SW           Store word
   0x0E   FENCE        Fence with X_req_pred and X_req_succ
   0x0F   FENCE.TSO    Treated as FENCE RW,RW
   0x10   LR.W         Load reserved
   0x11   SC.W         Store conditional
   0x12   AMOSWAP.W    Atomic swap
   0x13   AMOADD.W     Atomic add
   0x14   AMOXOR.W     Atomic exclusive or
   0x15   AMOAND.W     Atomic and
   0x16   AMOOR.W      Atomic or
   0x17   AMOMIN.W     Atomic signed minimum
   0x18   AMOMAX.W     Atomic signed maximum
   0x19   AMOMINU.W    Atomic unsigned minimum
   0x1A   AMOMAXU.W    Atomic unsigned maximum
   ====== ============ ===========================================================

Any other code is reserved and must not be issued. The fence set bits are
``W`` = bit 0, ``R`` = bit 1, ``O`` = bit 2 and ``I`` = bit 3.

3.3 AXI4 slave port
-------------------

The AXI4 slave port has the usual five channels with the prefix ``s_axi_``.
The data bus is 64 bits wide and the ID width is the parameter ``AXI_ID_W``
(default 4). The ports are listed below.

.. table:: AXI4 slave signals

   ============================================ ===== ===========================
   Port                                         Dir   Width
   ============================================ ===== ===========================
   s_axi_awid, s_axi_arid                       in    AXI_ID_W
   s_axi_awaddr, s_axi_araddr                   in    32
   s_axi_awlen, s_axi_arlen                     in    8
   s_axi_awsize, s_axi_arsize                   in    3
   s_axi_awburst, s_axi_arburst                 in    2
   s_axi_awlock, s_axi_arlock                   in    1
   s_axi_awcache, s_axi_arcache                 in    4 (ignored)
   s_axi_awprot, s_axi_arprot                   in    3 (ignored)
   s_axi_awvalid, s_axi_arvalid                 in    1
   s_axi_awready, s_axi_arready                 out   1
   s_axi_wdata                                  in    64
   s_axi_wstrb                                  in    8
   s_axi_wlast, s_axi_wvalid                    in    1
   s_axi_wready                                 out   1
   s_axi_bid                                    out   AXI_ID_W
   s_axi_bresp                                  out   2
   s_axi_bvalid                                 out   1
   s_axi_bready                                 in    1
   s_axi_rid                                    out   AXI_ID_W
   s_axi_rdata                                  out   64
   s_axi_rresp                                  out   2
   s_axi_rlast, s_axi_rvalid                    out   1
   s_axi_rready                                 in    1
   ============================================ ===== ===========================

4. Hart port operation
======================

4.1 Tags
--------

The hart assigns a 6-bit tag to every request in program order, one per call.
Every uncommitted or unanswered tag lies within a window of 32, so tag ``a``
is at or after tag ``b`` when ``(a - b) mod 64 < 32``. After a squash the hart
restarts numbering at ``from``. Tags of committed store-buffer entries are
never compared.

4.2 Request channel
-------------------

A request is accepted in a cycle in which ``X_req_valid`` and ``X_req_ready``
are both high. The hart must hold the request stable while valid is high and
ready is low, except that it may withdraw the request in a cycle in which it
squashes. Ready is computed from registered state and may depend on the
operation class and address of the presented request. The conditions for
ready are listed below. In addition, ready is low while the issue slot is
taken by the block itself (section 4.7) and during reset (section 9).

.. table:: Request acceptance

   ================================ ==========================================================
   Operation                        Accepted only when
   ================================ ==========================================================
   Load                             A load-queue entry is free (8 per hart)
   Store within one 64-bit word     One store-buffer slot is free (8 per hart)
   Store crossing a 64-bit word     Two store-buffer slots are free
   LR, SC, AMO                      One store-buffer slot is free, and no barrier is pending
                                    when the op has aq
   FENCE with W in its pred set     Every store-buffer slot of the hart is free
   FENCE with R in its succ set     No earlier barrier is pending
   Other FENCE                      Always
   ================================ ==========================================================

A FENCE must meet every row that applies to it.

A load-queue entry is free again from the cycle after the response of its
load, or from the cycle after the squash that removes the load. A
store-buffer slot is free again from the cycle after the write of its store
has been granted in every 32-bit word it writes (section 5.6). The slot of an
LR, SC or AMO is free from the cycle after its grant, which is the cycle
before its response. A store merged into an earlier one (section 5.1) frees
its slot together with that store. The slots of a store, LR, SC or AMO that
faulted stay taken until the squash that follows the fault and are free from
the cycle after it.

A barrier is pending from the cycle after the acceptance of a FENCE with R
in its successor set, or of an LR, SC or AMO with aq. It stops being pending
in the cycle listed below, or in the cycle after a squash that removes its
operation.

.. table:: End of a barrier

   ================================ ==========================================================
   Barrier operation                No longer pending from
   ================================ ==========================================================
   LR, SC or AMO with aq            Its response cycle (for a fault response, the cycle after
                                    the squash that follows it)
   FENCE with R in its succ set     The second cycle after the latest of these: its
                                    acceptance, the grant of every older store in every word
                                    it writes and of every older LR, SC and AMO, and, when R
                                    is in its pred set, the response of every older load
   ================================ ==========================================================

A load waits for a barrier only when it is accepted while the barrier is
pending and before its last pending cycle. A load accepted in the last
pending cycle (the cycle before the barrier is no longer pending) does not
wait, because every operation that the barrier orders it after has then been
granted or has answered.

4.3 Store-data channel
----------------------

The data of a store, SC or AMO is given with ``X_sd_valid`` and the tag of
that operation, in the cycle of its request or in any later cycle, and always
before its commit. The value is the register value, and the block aligns it to
the byte lanes of the address. Data for a squashed or unknown tag is ignored.
Data must be given exactly once per operation.

4.4 Commit and squash
---------------------

``X_cmt_valid`` names a store, LR, SC or AMO that is now non-speculative.
Commits arrive in program order. A plain store is committed after its
response, once every older operation of the hart has answered. LR, SC and AMO
are committed when they are the oldest unretired instruction of the hart,
before their response. Loads and FENCEs are never committed.

``X_sq_valid`` removes the operation with tag ``X_sq_from`` and every younger
uncommitted operation. It takes effect at the end of its cycle. A request
accepted in the cycle of a squash whose tag is at or after ``X_sq_from`` is
squashed with it and gets no response, so the hart presents its first
request after a squash in the following cycle. When commit and squash
arrive in the same cycle the commit takes effect first, and a squash never
removes a committed operation.

A commit is given in a cycle after the one in which its operation was
accepted. A commit of an operation whose response is a fault is ignored,
also when it arrives before that response, so such an LR, SC or AMO never
takes the issue slot (section 4.7). After a fault response the hart must
squash from the faulting tag before it issues anything younger that depends
on it.

4.5 Response channel
--------------------

Every accepted operation that is not squashed gets exactly one response. A
response presented in the cycle of a squash is a real response, and the hart
discards it if the tag is squashed. No response appears for a squashed tag
after its squash cycle. At most one response is given per cycle per hart.

The response timing and data are listed below. Cycle C0 is the cycle in
which the request is accepted.

.. table:: Responses

   ================ ===================== ==================================================
   Operation        Response cycle        Data
   ================ ===================== ==================================================
   Load             C2 at best            Loaded value, sign or zero extended
   Store            C2                    0
   FENCE            C2                    0
   LR               After commit, when    Loaded word
                    performed
   SC               After commit, when    0 on success, 1 on failure
                    performed
   AMO              After commit, when    Old value of the word
                    performed
   Any fault        C2 at best            0, with X_rsp_fault and X_rsp_cause
   ================ ===================== ==================================================

A load to free banks answers in C2, also when it is misaligned, takes bytes
from the store buffer or is checked by the PMP. A load that must wait answers
later, and loads complete out of order.

A load returns the TCM contents read in the cycle two before its response. A
misaligned load that spans two words reads each of them in the cycle in which
that word is granted. When both are granted in one cycle, that is the cycle
two before the response, and otherwise the word granted first was read in an
earlier cycle, at C0 or later. A read granted in cycle t returns every write
granted at its bank before t and none granted later (section 5.6). Bytes of
older stores of the same hart whose write had not been granted before the read
are taken from the store buffer instead. A load that waits (section 4.7) drops
what it has read and reads both words again when it replays.

4.6 Faults
----------

A faulting operation answers with zero data and changes no state: a
faulting store never becomes visible, and a faulting load returns no data.
A store, LR, SC or AMO answers a fault in C2. A load answers a fault two
cycles after the first grant of either of its words, which is C2 when a word
is granted at once. A load that faults never waits. The causes are listed
below.

.. table:: Fault causes (X_rsp_cause)

   ======================================================= =====
   Case                                                    Cause
   ======================================================= =====
   LR not aligned to 4 bytes                               4
   Load or LR denied by PMP or outside the TCM window      5
   SC or AMO not aligned to 4 bytes                        6
   Store, SC or AMO denied by PMP or outside the window    7
   ======================================================= =====

Misalignment is checked before the access check, so a misaligned LR outside
the window answers with cause 4. Misaligned plain loads and stores never
fault for alignment. They are carried out as two word accesses, and both words
are checked. The operation faults if either word is denied, including the
case in which only the upper word is denied.

4.7 Issue slot
--------------

Each hart has one issue slot per cycle, shared by new requests and by the
operations that the block issues again on its own. A new request is accepted
only in a cycle in which none of them takes the slot. Each of them takes the
slot in every cycle from the cycle listed below up to and including the cycle
two before its response (R - 2), because its response follows its bank grant
by two cycles. Ready is high again in R - 1 unless another of them takes the
slot.

.. table:: Operations that take the issue slot

   ================================== =====================================================
   Operation                          Takes the slot from
   ================================== =====================================================
   Load that lost arbitration         The cycle after the pass in which it lost (C1 for a
                                      load that loses in C0)
   Committed LR, SC or AMO            The cycle in which it is first offered (below)
   Load that waited and was woken     The cycle in which it replays (below)
   ================================== =====================================================

A load that loses arbitration at any of its banks keeps the slot until the
remaining words are granted. The slot goes first to a load that lost
arbitration, then to the LR, SC or AMO, then to the oldest woken load, and
then to a new request. An operation of lower priority that is waiting for
the slot is offered as soon as the slot is free, so ready stays low until
every one of them has been granted. A load that is squashed gives up the
slot from the cycle after the squash.

A committed LR, SC or AMO is first offered in the latest of these cycles:

* the cycle after its commit;
* the cycle after the grant of the write of every older store of its hart,
  and after the grant of every older LR, SC or AMO of its hart;
* for an AMO, the sixth cycle after the grant of the previous AMO of its
  hart, which is the fourth cycle after that AMO's response;
* for an SC or AMO held by a guard of the other hart (section 5.4), the cycle
  after the guard ends.

An SC or AMO does not take the slot while it is held. For example, an LR, SC
or AMO committed in cycle t, with no older store, LR, SC or AMO of its hart
left to write and not held, takes the slot from t + 1. When it is granted at
once it answers in t + 3, and ready is low in t + 1 only for this reason.

A load that waits drops its read in C1 and replays in the cycle listed
below, or later while the slot is taken by an operation of higher priority.
It is then granted like any other load.

.. table:: Replay of a waiting load

   ======================================== ==============================================
   The load waits for                       It replays in
   ======================================== ==============================================
   Store data of an older store, given in   Cycle d + 2
   cycle d
   An older load of the hart to an          The cycle two after that load's last grant,
   overlapping word                         its response cycle when it answers then
   An older LR, SC or AMO to overlapping    The response cycle of that operation, and
   bytes                                    also cycle d + 2 when the data of that SC or
                                            AMO is given in a cycle d at or after the
                                            load's C0 (the load then waits again)
   A barrier                                The cycle after the first cycle in which
                                            the barrier is no longer pending (section 4.2)
   ======================================== ==============================================

A replayed load that finds another reason to wait waits again and replays
again by the same table.

5. Memory ordering
==================

5.1 Single hart
---------------

Loads and stores of one hart observe its program order for the bytes they
touch. A load returns, for each byte, the value of the youngest older store of
the same hart to that byte that has not yet been observed as overwritten by
another agent after it performed, or else the value in the TCM. Loads of one
hart to overlapping bytes perform in program order, so a younger load never
returns an older write of a byte than an older load did.

A store becomes visible to other agents only after it is committed. Committed
stores of one hart are written in program order, one write per store, except
for merged writes. A store that crosses a 64-bit boundary is performed as two
writes, the lower one first. A write that covers both 32-bit words of a
64-bit word writes each word in its own event, in either order and possibly
in different cycles.

A plain store is merged at its commit into the write of the previous store of
its hart when all of these hold:

* both write the same aligned 64-bit word (for a store that crosses a 64-bit
  boundary, its part in that word);
* no LR, SC or AMO of the hart lies between them;
* no part of the earlier write has been granted at its bank in or before the
  commit cycle.

A merged write may join any number of stores. In each 32-bit word it writes,
it changes every byte written by any of its stores in one event, to the value
of the youngest of them. Its two words are written as above, so another agent
may see the bytes of a younger store of the merge in one word while the other
word still holds the value from before an older store of the merge. Every
store of the hart older than the merged write is written in both words before
either word of it, and every younger store after both.

5.2 Between agents
------------------

Every agent sees the writes to one aligned 32-bit word in one order. Writes
are single-copy atomic for an aligned 32-bit word only, so a 64-bit DMA beat
or a hart write that covers both words of a 64-bit word (section 5.1) may be
seen half done by a load of another agent.

A load of one hart may return any write of another agent to the same bytes
that is allowed by RVWMO, given the order of that agent's writes. The order of
a DMA read and a DMA write in flight to the same address is free, and so is
the order of a hart access and a DMA access that are both in flight.

5.3 Fences and atomics
----------------------

When a FENCE with W in its predecessor set is accepted (section 4.2), every
older store, LR, SC and AMO of the hart has performed, so a write of the hart
outside the block after the FENCE response is ordered after them. A FENCE with
R in its successor set and an LR, SC or AMO with aq set the barrier of section
4.2, which younger loads wait for (section 4.7). LR, SC and AMO perform in
program order with the stores of their hart and only after their commit
(section 4.7), which also meets the rl bit.

5.4 LR and SC
-------------

Each hart has one reservation on a 64-bit granule. LR sets it when it
performs. SC succeeds when the reservation of its hart is valid for its
granule when it performs, writes its word and answers 0. Otherwise it writes
nothing and answers 1. Either outcome clears the reservation. A write of the
other hart or of the DMA port to the granule clears the reservation. A write
performed in the same cycle as an LR to the granule is ordered before the LR
and leaves the new reservation valid. Such a write always goes to the other
word of the granule, because the LR occupies the bank of its own word. A
write performed in the same cycle as an SC to the granule is ordered after
the SC.

An LR also arms a guard on its granule when it performs. The guard holds
back every write of the other agents to that granule (a store, SC or AMO of
the other hart, or a DMA write beat, with both of its 32-bit words) in each
cycle from the cycle after the LR's grant, which is the cycle before the LR's
response. The guard ends in the first cycle in which one of these occurs:

* the SC of its hart is granted, whether it succeeds or not;
* any other write, LR or AMO of its hart is granted;
* the 64th cycle of the guard is reached.

A write is still held in the cycle in which the guard ends. With L the
response cycle of the LR and R the response cycle of the SC, LR or AMO that
ends the guard, the guard ends in cycle R - 2, or in L + 62 when it runs out.
When a plain store of its hart ends the guard, the end is the first grant of
that store's write, which the ports do not show, and never later than L + 62.

A held write is offered again from the cycle after the guard ends and is then
granted within the bounds of section 5.6, counted from that cycle. With E the
cycle in which the guard ends, the worst cases are listed below.

.. table:: Held write after the guard

   ==================================== ============================== ===============
   Held write                           Granted in every word by       Seen from ports
   ==================================== ============================== ===============
   DMA write beat                       E + 5                          R + 3, L + 67
   Store of the other hart (one write   E + 7                          R + 5, L + 69
   of section 5.1)
   ==================================== ============================== ===============

An LR does not arm a guard in any of these cases:

* a guard is active on the granule and does not end in that cycle;
* a write to the granule counts as waiting (below);
* the LR of the other hart to the same granule performs in the same cycle and
  has the turn.

Hart 0 has the turn first after reset. The turn passes to the other hart
after each cycle in which the LRs of both harts to one granule perform and
both could arm a guard.

A write counts as waiting from the first cycle in which a guard holds it up to
and including the cycle in which its last 32-bit word is granted. For a held
SC or AMO that is the cycle two before its response, so an LR that performs
after the SC or AMO was first held arms no guard if it answers in or before
that response, and can arm one if it answers later. For a held store or DMA
beat that cycle lies within the bounds of the table above.

A later write of the same agent to the granule, also one offered in the cycle
after that grant, counts only from the first cycle in which a guard holds it,
so an LR that performs after that grant can arm a guard that holds it. Every
write is therefore held by one guard at most, and the table above bounds its
grant.

A constrained LR/SC loop as defined by the RISC-V unprivileged specification
therefore succeeds within a bounded time even when other agents write the
granule every cycle.

5.5 Outcomes where requests meet
--------------------------------

The cases in which requests meet on one address or resource are listed
below, each with the section that gives the outcome or states that the order
is free.

.. table:: Requests on one resource

   ======================================================== ===========
   Case                                                     Section
   ======================================================== ===========
   Load and older own store to the same bytes               4.5, 5.1
   Load and older own store whose data is late              4.7
   Load and older own unperformed LR, SC or AMO             4.7
   Two agents on one bank in one cycle                      5.6
   Writes of two agents to one word                         5.2
   DMA access and hart access in flight to one address      5.2
   Write of another agent and a reservation or guard        5.4
   Write in the cycle of an LR or SC to the granule         5.4
   LRs of both harts to one granule in one cycle            5.4
   Commit of a store and the write it would merge into      5.1
   Request, commit or response in the cycle of a squash     4.4, 4.5
   Two barrier operations                                   4.2
   CSR write and a request of the same hart                 6
   Write granted around a reset                             9
   ======================================================== ===========

5.6 Bank arbitration and write timing
-------------------------------------

Each bank grants at most one access per cycle. A write granted in cycle t is
in the TCM at the end of t, so a read granted at that bank in t + 1 or later
returns it. An AMO reads in its grant cycle t and writes at the end of t + 1,
and its bank grants nothing in t + 1.

The three agents are hart 0, hart 1 and the AXI port, in that order. Each
bank serves them round robin. The agent granted has the lowest priority at
that bank from the next cycle, and the agent after it in that order (hart 1
after hart 0, the AXI port after hart 1, hart 0 after the AXI port) has the
highest. A cycle without a grant leaves the order unchanged. After reset hart 0 has the highest priority at every bank. An
agent that keeps requesting a bank is therefore granted within two grants to
the others.

A hart offers one access per bank per cycle. When one of its loads and the
write of its oldest store both need a bank, the load is offered, except that
the write is offered when the hart's store buffer is full, or when one of the
hart's loads has already been granted at that bank while that write was
waiting there. LR, SC and AMO are first offered as section 4.7 states, and
held writes as section 5.4 states.

A hart writes its committed stores one at a time in program order. A write
(section 5.1) is first offered in the later of the cycle after its commit and
the cycle after the grant of every word of the hart's previous write, LR, SC
or AMO, and it is offered until every word it writes has been granted. The
AXI port likewise offers one write beat at a time, in the order of its bursts
and beats (section 8), each until every word it writes has been granted. The
worst case from the first offer is listed below, for every traffic the
design allows on the same banks.

.. table:: Worst-case grant of a write

   ================ ====================== ============================================
   Write            Every word granted by  Worst case at one bank
   ================ ====================== ============================================
   Hart store       7th cycle of offer     Other hart, AXI port, own load, other hart,
                                           AXI port, with one AMO of the other hart
   DMA write beat   5th cycle of offer     Hart 0 and hart 1, each with an AMO
   ================ ====================== ============================================

A plain store committed in cycle t, when every older store, LR, SC and AMO
of its hart has been written or performed and the store is not held by a
guard, is therefore written in cycle t + 1 at the earliest and t + 7 at the
latest. It is written in t + 1 when in t + 1 no other agent and no load of
its hart requests its banks and no AMO was granted at them in t. Every
older write of the hart still buffered comes first and adds up to 7 cycles
of its own, and an older LR, SC or AMO adds the time to its grant (section
4.7).

6. PMP registers
================

Each hart port has its own PMP with 16 entries and a grain of 4 bytes. The
CSR numbers are those of the RISC-V privileged specification and are listed
below. The register header ``sw/crw_lsu_regs.h`` gives the same numbers and
fields to software.

.. table:: PMP CSR map

   =============== ============== =====================================================
   CSR             Number         Content
   =============== ============== =====================================================
   pmpcfg0..3      0x3A0..0x3A3   Four configuration bytes each, entry 4n+k in byte k
   pmpaddr0..15    0x3B0..0x3BF   Address bits [33:2] of the region bound
   =============== ============== =====================================================

The fields of a configuration byte are listed below.

.. table:: pmpcfg byte

   ===== ====== =============================================================
   Bits  Field  Meaning
   ===== ====== =============================================================
   0     R      Read allowed
   1     W      Write allowed
   2     X      Stored, not used by the block
   4:3   A      0 = OFF, 1 = TOR, 2 = NA4, 3 = NAPOT
   6:5   --     Read as 0
   7     L      Locked
   ===== ====== =============================================================

The rules are those of the RISC-V privileged specification. The lowest
numbered matching entry decides. A locked entry ignores writes to its
configuration and address, and a locked TOR entry also locks the address
register below it. In U mode an access with no match is denied. In M mode the
matching entry applies only when it is locked, so an access with no match or
with an unlocked match is allowed. The combination R = 0, W = 1 is reserved
and is stored as R = 0, W = 0. LR needs R, SC needs W, and an AMO needs R and
W.

A CSR request is answered one cycle later, with the value the register held
before the request, so a write returns the old value. A number outside the
table answers with ``X_csr_rsp_error`` and changes nothing. Reset clears every
entry to OFF, unlocked, with address 0. A new value applies to every request
accepted after the cycle of the CSR request. The hart writes PMP registers
only while it has no LSU operation in flight.

7. Latency and throughput
=========================

Latencies are counted from the cycle C0 in which a request is accepted. The
figures that verification measures are listed below.

.. table:: Timing targets

   ======================================================= ========== =============
   Figure                                                  Target     Measured by
   ======================================================= ========== =============
   Load-to-use to a free bank, also forwarded, misaligned  2 cycles   make test
   Worst-case load latency, issue to data                  8 cycles   make test
   Accesses per cycle per hart, random banks               0.85       make test
   ======================================================= ========== =============

The worst-case load latency holds for a load that waits on nothing but its
banks, with the other hart accessing the same bank every cycle, the DMA port
saturating that bank and the own store buffer full, and with AMOs of the
other hart to that bank. It does not cover a load waiting for missing store
data, for an overlapping atomic or for a barrier.

The throughput figure holds with both harts issuing every cycle to uniformly
random banks and DMA at one beat per four cycles.

8. AXI4 slave operation
=======================

The AXI4 slave accepts INCR and WRAP bursts of 1 to 16 beats with sizes of
1 to 8 bytes. Narrow transfers use the byte lanes of their address. Write
strobes select the bytes written. A beat without strobes writes nothing.

Up to four read bursts are accepted and their data is returned in the order
in which the bursts were accepted, so responses are in order per ID. Write
bursts are processed in order. B of a burst that writes the TCM is presented
in the cycle after the grant of its last write (section 5.6), or later while
an earlier B waits for BREADY. The read and write engines share one path to
the banks. RREADY and BREADY may be held low for any time without loss.

The error responses are listed below.

.. table:: AXI error responses

   ================================================== ============ =====================
   Case                                               Response     TCM access
   ================================================== ============ =====================
   FIXED burst or the reserved burst type 3           SLVERR       None
   WRAP with length not 2, 4, 8 or 16, or unaligned   SLVERR       None
   Length over 16 beats                               SLVERR       None
   Size over 8 bytes                                  SLVERR       None
   Beat outside the TCM window                        DECERR       None for that beat
   Exclusive access (lock)                            OKAY         Normal access
   ================================================== ============ =====================

A burst refused with SLVERR still takes all its write data, and a read burst
refused with SLVERR returns all its beats with zero data. SLVERR takes
precedence over DECERR, and an exclusive burst with an error is answered as
any other. A burst that is partly outside the window is carried out for its
beats inside the window. A read beat outside the window returns DECERR with
zero data while the other beats of the burst return OKAY, and a write burst
with any beat outside the window gets DECERR on B. Strobes outside the byte
lanes of a narrow beat are ignored. An INCR burst that crosses a 4 KiB
boundary breaks the AXI rule and is carried out at the addresses it counts
to. WLAST is not used to end a burst, because the length decides it.

9. Reset
========

The block is reset by asserting ``rst_ni`` low for at least 4 cycles of a
running clock. The assertion is synchronized inside the block, so the SRAM
inputs never change close to a clock edge.

Reset empties every queue, drops every operation in flight without a
response, returns the PMP registers to their reset values (section 6), clears
reservations and guards, and drops AXI transactions in flight. The TCM
contents are kept, except after power-up, when they are undefined.

Cycle r is the first cycle at whose end ``rst_ni`` is low. Every request,
store data, commit, squash and CSR request and every AXI transfer presented
from cycle r until reset ends is ignored. Because the reset is synchronized,
the block goes on for cycles r and r + 1 with what it already holds, and from
r + 2 it grants nothing until reset ends. A write granted at its bank in r or
r + 1 completes (section 5.6), and a write not granted by r + 1 is dropped,
each 32-bit word on its own, so a store or DMA beat can be left half written.
An AMO writes in the cycle after its grant, so an AMO granted in r is carried
out, and an AMO granted in r + 1 is dropped whole and leaves its word
unchanged. A committed store is therefore certainly written when section 5.6
puts its grant at r + 1 or earlier. Examples are a store followed by an
accepted FENCE with W in its predecessor set, and a store committed in r - 6
or earlier that was not held and had no older write, LR, SC or AMO of its
hart left.

The first cycle after reset is the one that ends at the first rising edge of
``clk`` after ``rst_ni`` rises. Every ready and valid output is low while
``rst_ni`` is low and in the first two cycles after reset, so no port accepts
or presents a transfer while the logic behind it is in reset. Any port may
present a request from the first cycle, and a request is accepted from the
third cycle on, as section 4.2 states.
