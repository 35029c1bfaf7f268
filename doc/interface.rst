======================================
Crowthorne-LSU interface specification
======================================

1. Overview
===========

Crowthorne-LSU (``crw_top``) is the load-store unit and 128 KiB data TCM of a
dual-hart RV32IMAC MCU. Two hart ports and one 64-bit AXI4 slave port share
eight SRAM banks of 32-bit words. Every word is stored with seven check bits,
which correct one flipped bit and detect two (section 10). Bank ``b`` holds
every word whose address bits [4:2] equal ``b``. The whole block runs on one
clock (``clk``) and one active-low reset (``rst_ni``). The reference
implementation runs at 64 MHz on IHP SG13G2.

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
channels and a CSR channel, which reaches the PMP registers (section 6) and
the ECC registers (section 10.9). All inputs are sampled at the rising edge of
``clk``. ``X`` stands for ``h0`` or ``h1``.

.. table:: Hart port signals

   ==================== ===== ===== =====================================================
   Port                 Dir   Width Description
   ==================== ===== ===== =====================================================
   X_req_valid          in    1     Request valid
   X_req_ready          out   1     Request accepted in a cycle with valid and ready
   X_req_op             in    5     Operation code (table below)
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
   X_csr_req_valid      in    1     CSR request valid
   X_csr_req_ready      out   1     CSR request accepted (low only in reset)
   X_csr_req_write      in    1     1 = write, 0 = read
   X_csr_req_addr       in    12    CSR number, section 6
   X_csr_req_wdata      in    32    Write data
   X_csr_rsp_valid      out   1     CSR response, one cycle after the request
   X_csr_rsp_rdata      out   32    Register value before the request
   X_csr_rsp_error      out   1     CSR number not implemented, nothing changed,
                                    read data 0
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

3.4 Interrupt
-------------

The interrupt output is listed below.

.. table:: Interrupt

   ========== ===== ===== ==========================================================
   Port       Dir   Width Description
   ========== ===== ===== ==========================================================
   ecc_irq    out   1     An error is recorded and its kind is enabled, registered
                          (section 10.10)
   ========== ===== ===== ==========================================================

4. Hart port operation
======================

4.1 Tags
--------

The hart assigns a 6-bit tag to every request in program order, one per call.
The tags of every operation that has not answered, of every store, LR, SC and
AMO not yet committed, and of every operation whose barrier is pending
(section 4.2) lie within a window of 32, so tag ``a`` is at or after tag ``b``
when ``(a - b) mod 64 < 32``. After a squash the hart restarts numbering at
``from``.

4.2 Request channel
-------------------

A request is accepted in a cycle in which ``X_req_valid`` and ``X_req_ready``
are both high. The hart must hold the request stable while valid is high and
ready is low, except that it may withdraw the request in a cycle in which it
squashes. A request that is presented and not accepted in a squash cycle is
withdrawn in that cycle, so the hart may present a different request in the
next cycle. Ready is computed from registered state and may depend on the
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
answered a fault in C2 (section 4.6) stay taken until the squash that follows
the fault and are free from the cycle after it. A committed LR or AMO that
answers with a fault for an uncorrectable word (section 10.5) has been
granted, and its slot is free from the cycle after its grant like that of
any other LR, SC or AMO.

A barrier is pending from the cycle after the acceptance of a FENCE with R
in its successor set, or of an LR, SC or AMO with aq. It stops being pending
in the cycle listed below, or in the cycle after a squash that removes its
operation.

.. table:: End of a barrier

   ================================ ==========================================================
   Barrier operation                No longer pending from
   ================================ ==========================================================
   LR, SC or AMO with aq            Its response cycle, also when a committed LR or AMO answers
                                    with a fault for an uncorrectable word (10.5). For a fault
                                    answered in C2, the cycle after the squash that follows it
   FENCE with R in its succ set     The second cycle after the latest of these: its
                                    acceptance, the grant of every older store in every word
                                    it writes and of every older LR, SC and AMO, and, when R
                                    is in its pred set, the response of every older load
   ================================ ==========================================================

A load accepted while a barrier is pending waits for it only when a read of
the load is granted before the barrier's last pending cycle (the cycle before
the barrier is no longer pending). A read granted in the last pending cycle
or later does not wait, because every operation that the barrier orders the
load after has then been granted or has answered.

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
accepted. A commit of an operation that answers a fault in C2 (section 4.6)
is ignored, also when it arrives before that response, so such an LR, SC or
AMO never takes the issue slot (section 4.7). After any fault response the
hart must squash from the faulting tag before it issues anything younger that
depends on it. When the faulting operation is an LR or AMO that answered
after its commit (section 10.5), that squash removes only the operations
younger than it, because a squash never removes a committed operation.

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
later, and loads complete out of order. A load, LR or AMO that meets an
uncorrectable word answers with a fault in the cycle in which its data would
have come (section 10.5).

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

An operation that fails its access checks answers with zero data and
changes no state, so a faulting store never becomes visible and a faulting
load returns no data. A store, LR, SC or AMO answers such a fault in C2. A
load answers it two cycles after the first grant of either of its words,
which is C2 when a word is granted at once, and it never waits. A load, LR
or AMO that meets an uncorrectable word answers with a fault as section 10.5
states. The causes are listed below.

.. table:: Fault causes (X_rsp_cause)

   ======================================================= =====
   Case                                                    Cause
   ======================================================= =====
   LR not aligned to 4 bytes                               4
   Load or LR denied by PMP or outside the TCM window      5
   Load or LR taking a byte from a word with a UE (10.5)   5
   SC or AMO not aligned to 4 bytes                        6
   Store, SC or AMO denied by PMP or outside the window    7
   AMO to an uncorrectable word (10.4)                     7
   ======================================================= =====

Misalignment is checked before the access check, so a misaligned LR outside
the window answers with cause 4. Misaligned plain loads and stores never
fault for alignment. They are carried out as two word accesses, and both words
are checked. The operation faults if either word is denied, including the
case in which only the upper word is denied. A load that fails its access
checks answers as such, also when a word it reads holds a UE.

4.7 Issue slot
--------------

Each hart has one issue slot per cycle, shared by new requests and by the
operations that the block issues again on its own. A new request is accepted
only in a cycle in which none of them takes the slot. Each of them takes the
slot in every cycle from the cycle listed below up to and including the cycle
two before its response (R - 2), because its response follows its bank grant
by two cycles. For an AMO that grant is its write grant (section 5.6). Ready
is high again in R - 1 unless another of them takes the slot.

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
slot from the cycle after the squash. An AMO is offered for its fill grant
first and, from the second cycle after that grant, for its write grant, and
it keeps the slot from its first offer to its write grant.

A committed LR, SC or AMO is first offered in the latest of these cycles:

* the cycle after its commit;
* the cycle after the grant of the write of every older store of its hart,
  and after the grant of every older LR, SC or AMO of its hart;
* for an SC or AMO held by a guard of the other hart (section 5.4), the cycle
  after the guard ends.

An SC or AMO does not take the slot while it is held. An AMO whose fill was
granted before it was held keeps that fill and is offered for its write
grant after the hold. For example, an LR, SC or AMO committed in cycle t,
with no older store, LR, SC or AMO of its hart left to write and not held,
takes the slot from t + 1. An LR or SC granted at once answers in t + 3, and
ready is low in t + 1 only for this reason. An AMO whose fill is granted in
t + 1 and whose write is granted in t + 3 answers in t + 5, and ready is low
from t + 1 to t + 3 only for this reason.

Whether a load waits is decided in the cycle after each grant of its reads,
from the state at the end of the grant cycle (g below). A load that waits
drops its read in g + 1 and replays in the cycle listed below, or later while
the slot is taken by an operation of higher priority. It is then granted like
any other load.

.. table:: Replay of a waiting load

   ====================== ====================================== ============================================
   The load waits for     Only when                              It replays in
   ====================== ====================================== ============================================
   Data of an older store The store writes bytes read in g and   Cycle d + 2
                          its data is given after g, in cycle d
   An older load          It is to an overlapping word and, by   The cycle two after that load's last grant,
                          the end of g, has not been granted     its response cycle when it answers then
                          every word it reads since its
                          acceptance or since it last dropped
                          its read
   An older LR, SC or AMO It is to bytes read in g and, by the   The response cycle of that operation, and
                          end of g, has not been granted, for an also cycle d + 2 when the data of that SC
                          AMO its write                          or AMO is given in a cycle d at or after g
                                                                 (the load then waits again unless that
                                                                 operation has been granted, for an AMO its
                                                                 write, before the replay)
   A barrier              As section 4.2 states                  The cycle after the first cycle in which
                                                                 the barrier is no longer pending
   ====================== ====================================== ============================================

A replayed load that finds another reason to wait waits again and replays
again by the same table. When several reasons hold at one grant, the load
replays by the row of the first of these: an older store, LR, SC or AMO (the
youngest in program order of those it waits for), an older load (which one
of several is free, and the replay cycle follows the one taken), a barrier.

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
performs. The reservation of an LR that answers with a fault for an
uncorrectable word (section 10.5) ends in its response cycle. SC succeeds when
the reservation of its hart is valid for its granule when it performs, writes
its word and answers 0. Otherwise it writes nothing and answers 1. Either
outcome clears the reservation. A write of the other hart or of the DMA port
to the granule clears the reservation. A write performed in the same cycle as
an LR to the granule is ordered before the LR and leaves the new reservation
valid. Such a write always goes to the other word of the granule, because the
LR occupies the bank of its own word. A write performed in the same cycle as
an SC to the granule is ordered after the SC.

An LR also arms a guard on its granule when it performs. The guard holds
back every write of the other agents to that granule (a store, SC or AMO of
the other hart, or a DMA write beat, with both of its 32-bit words) in each
cycle from the cycle after the LR's grant, which is the cycle before the LR's
response. A partial write or AMO is held in both of its grants, so neither
its fill nor its write is granted while it is held. The fill of a later
store made ahead of its offer (section 5.6) is not held, because it writes
nothing, so a held store may already have its fill. The guard ends in the
first cycle in which one of these occurs:

* the SC of its hart is granted, whether it succeeds or not;
* any other write, LR or AMO of its hart is granted;
* the LR answers with a fault for an uncorrectable word, in its response
  cycle;
* the 64th cycle of the guard is reached.

A write is still held in the cycle in which the guard ends. With L the
response cycle of the LR and R the response cycle of the SC, LR or AMO that
ends the guard, the guard ends in cycle R - 2, in L when the LR answers with
a fault, or in L + 62 when it runs out.
When a plain store of its hart ends the guard, the end is the first grant of
that store's write, which the ports do not show, and never later than L + 62.

A held write is offered again from the cycle after the guard ends and is then
granted within the bounds of section 5.6, counted from that cycle. A partial
word whose fill was granted before the hold is offered for its write grant
only, so the bound for a partial word, which counts the fill as well, covers
it. With E the cycle in which the guard ends, the worst cases are listed
below. The last column puts E at R - 2 and at L + 62. When the LR answers
with a fault, E is L.

.. table:: Held write after the guard

   ==================================== ============================== ===============
   Held write                           Granted in every word by       Seen from ports
   ==================================== ============================== ===============
   DMA write beat, whole words          E + 3                          R + 1, L + 65
   DMA write beat with a partial word   E + 7                          R + 5, L + 69
   Store of the other hart (one write   E + 6                          R + 4, L + 68
   of section 5.1), whole words
   Store of the other hart with a       E + 13                         R + 11, L + 75
   partial word
   ==================================== ============================== ===============

An LR does not arm a guard in any of these cases:

* a guard is active on the granule and does not end in that cycle;
* a write to the granule counts as waiting (below);
* the other hart holds the claim on the granule (below);
* the LR of the other hart to the same granule performs in the same cycle and
  has the turn.

Hart 0 has the turn first after reset. The turn passes to the other hart
after each cycle in which the LRs of both harts to one granule perform and
both could arm a guard.

An LR that performs and arms no guard gives its hart the claim on its
granule, unless the other hart holds the claim on that granule. When the LRs
of both harts to one granule perform in one cycle, neither arms a guard and
neither hart holds the claim on it, the hart with the turn takes the claim.
A hart holds one claim at most. The claim is held from the cycle after the
LR that took it up to and including the first cycle in which one of these
occurs:

* an LR of its hart performs, to any granule;
* a write or AMO of its hart other than an SC is granted;
* the claim has been held for 128 cycles.

An LR that ends its hart's claim takes a new one under the rule above when
it arms no guard. An SC leaves the claim of its hart, so a hart whose SC
failed after an LR that armed no guard still holds the claim at its next LR.
That LR arms a guard unless the guard of the other hart is still active or a
write to the granule counts as waiting, and the other hart arms no guard on
the granule in between. The guard of the other hart has ended by then when
the SC was held by it. A write held by that guard counts as waiting at most
up to the bounds of the table above.

Take two harts that each run a constrained LR/SC loop on one granule and
perform each LR after the response of the SC before it and within 128 cycles
of the LR before, while no agent other than the DMA port writes the granule.
A hart that takes the claim then arms a guard at its next LR, or at the one
after when a write held by the guard of the other hart still counts as
waiting, and that SC succeeds. A hart therefore fails SCs in a row only while
the other hart holds the claim, which lasts at most two loops of the other
hart, and in two more loops at most. With P the longest time between two
consecutive LRs of one hart, the other hart fails no more SCs in a row than
two plus the largest number of its own LRs that perform in any 2P consecutive
cycles. When both loops take the same time, that is at most four.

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

A hart can write two stores in one cycle (section 5.6). Each is a write of
that hart under the rules above: each clears the reservation of the other
hart on its granule, either ends the guard of its own hart, and both are
ordered as one write is against an LR or SC of the other hart in the same
cycle. The second of a pair is not written while a guard holds a write to
its granule, and it counts as waiting only once it has become the oldest
write of its hart.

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
   Partial write or AMO cut by reset between its grants     9
   Committed LR or AMO answering a fault, and the squash    4.4, 10.5
   Write in the cycle after a fill grant to the word        10.4
   Write between the fill and write grant of another write  10.4
   Partial write or AMO to a poisoned or UE word            10.4, 10.5
   Whole-word write to a poisoned or UE word                10.4
   Store made whole by a merge after its fill, over a UE    10.4
   Fill made ahead and a write or guard on its word         5.4, 5.6, 10.4
   Bit error between a fill read and its write grant        10.4
   LR answering a fault and a write held by its guard       5.4
   Scrub read or write-back and an agent grant at one bank  10.6, 10.7
   Write to a word waiting in the write-back register       10.7
   CE found while the write-back register is taken          10.7
   Initialization and requests of the agents                10.8
   Initialization and a pending partial write or AMO        10.8
   Initialization and a reservation or guard                10.8
   Write of INIT while an initialization runs               10.8
   Both harts writing one ECC register in one cycle         10.9
   CSR write and errors applied in the same cycle           10.10
   Several errors found in one cycle                        10.10
   Injection and the next write of the hart                 10.11
   Both words of a store granted with an injection armed    10.11
   Write of eccinj in the cycle its injection is applied    10.11
   Reset during an initialization                           10.12
   ======================================================== ===========

5.6 Bank arbitration and write timing
-------------------------------------

Each bank grants at most one access per cycle, and every grant takes one
bank cycle, so no bank cycle is ever blocked. A read (a word of a load, an
LR, a word of a DMA read beat) and a whole-word write (section 10.4) take one
grant. A partial write and an AMO take a fill grant and then a write grant,
which is requested from the second cycle after the fill grant. The write
grant of a write is its only grant for a whole word and its second grant
otherwise, and wherever this document speaks of the grant of a write it
means the write grant. A write granted in cycle t is in the TCM at the end
of t, so a read granted at that bank in t + 1 or later returns it.

The three agents are hart 0, hart 1 and the AXI port, in that order. Each
bank serves them round robin, and a fill grant and a write grant each count
as a grant. The agent granted has the lowest priority at that bank from the
next cycle, and the agent after it in that order (hart 1 after hart 0, the
AXI port after hart 1, hart 0 after the AXI port) has the highest. A cycle
without a grant leaves the order unchanged. After reset hart 0 has the
highest priority at every bank. An agent that keeps requesting a bank, for a
fill or for a write, is therefore granted within two grants to the others.

A hart offers one access per bank per cycle. When one of its loads and the
write of its oldest store both need a bank, the load is offered, except that
the write (for either of its grants) is offered in two cases:

* the hart's store buffer is full;
* a load of the hart has been granted at that bank while the write was
  waiting there for its present grant.

Once a write of a hart has been granted at a bank, for its fill or its
write, while a load of that hart requested the bank, no write of the hart is
offered ahead of its loads there until a load of the hart is granted at that
bank or no load of the hart requests it. A load therefore loses at most one
turn to the writes of its own hart while it waits. LR, SC and AMO are first
offered as section 4.7 states, and held writes as section 5.4 states.

A hart writes its committed stores in program order, the oldest one on its
own and, in the cycle in which the oldest one is completed, possibly the
next one with it (pair write, below). A write
(section 5.1) is first offered in the later of the cycle after its commit and
the cycle after the grant of every word of the hart's previous write, LR, SC
or AMO, and it is offered until every word it writes has been granted. The
AXI port likewise offers one write beat at a time, in the order of its bursts
and beats (section 8), each until every word it writes has been granted. The
worst case from the first offer is listed below, for every traffic the
design allows on the same banks. A write with a partial word counts its fill
as a write with whole words does its only grant, and its write grant is
first requested two cycles after the fill.

.. table:: Worst-case grant of a write

   ======================== ====================== ============================================
   Write                    Every word granted by  Worst case at one bank
   ======================== ====================== ============================================
   Hart store, whole words  6th cycle of offer     Other hart, AXI port, own load, other hart,
                                                   AXI port
   Hart store with a        13th cycle of offer    Fill by the 6th cycle as above, write grant
   partial word                                    requested from the 8th and granted by its
                                                   6th cycle of request
   DMA beat, whole words    3rd cycle of offer     Hart 0, hart 1
   DMA beat with a partial  7th cycle of offer     Fill by the 3rd cycle, write grant requested
   word                                            from the 5th and granted by its 3rd cycle
                                                   of request
   ======================== ====================== ============================================

A plain store committed in cycle t, when every older store, LR, SC and AMO
of its hart has been written or performed and the store is not held by a
guard, is therefore written in t + 1 at the earliest and t + 6 at the latest
when it writes whole words, and in t + 3 at the earliest and t + 13 at the
latest when it writes a partial word. It is written at the earliest when no
other agent and no load of its hart requests its banks in t + 1, and for a
partial word also in t + 3. Every older write of the hart still buffered
comes first and adds up to 6 or 13 cycles of its own, and an older LR, SC or
AMO adds the time to its grant (section 4.7). The bounds of this section do
not apply while an initialization runs (section 10.8).

The store that directly follows the oldest write of a hart in its store
buffer (the second) can be written in the same cycle as the last word of the oldest
write, when both are committed plain stores. A store that was merged into
an earlier store at its commit (section 5.1) leaves its place in the buffer
empty until the oldest write completes, so no second is written while such
a place directly follows the oldest write. The two parts of a store that
crosses a 64-bit boundary are two writes in this sense. A word of the second is
written in a cycle exactly when all of these hold:

* the oldest write has one word left, and that word is granted in the
  cycle, at another bank;
* no other agent requests the bank of the word, and no load, oldest write
  or fill of the own hart requests it;
* the word is whole, or its fill was granted two or more cycles earlier;
* neither the word nor the oldest write is held by a guard (section 5.4);
* no initialization runs.

Both writes are in the TCM at the end of that cycle, so no agent can see
the second before the oldest, and the writes of one hart reach every word
in program order. Such a write takes no turn in the round robin and never
delays a request of another agent or a load of its hart. When the seconds
of both harts meet at a bank at which nothing else is requested, the
round-robin order picks one and stays unchanged. A word of the second that
is not written in that cycle is written later, when the second has become
the oldest write, within the bounds of the table above. A store merged into
an earlier one (section 5.1), an LR, an SC and an AMO are never written as a
second, and no second is written with an LR, SC or AMO.

Fill grants of partial words are made ahead of the write (fill-ahead). The
candidates are the stores in the four store-buffer entries that follow the
entry of the oldest unwritten store, LR, SC or AMO of the hart (section 4.2),
in program order, committed or not, up to the first entry that holds
anything else. A store that crosses a 64-bit boundary takes two entries,
and an entry left empty by a merge keeps its place until the oldest write
completes. A store becomes a candidate in C2, the second cycle after the
cycle C0 in which its request is accepted, once both of its words have
passed the PMP and TCM-window checks, and stops being one when it is
squashed or merged into an earlier store. A store that faults is never a
candidate and never fills. A candidate requests the fill grant of a
32-bit word in which it writes one to three bytes, at the bank of that
word, in a cycle in which all of these hold:

* neither a load of the hart nor the oldest operation of the hart requests
  that bank, and no older candidate requests a fill there;
* the word has no fill yet and holds one of the two fill registers of its
  hart at that bank, taken in an earlier cycle or in this one; a register
  taken in this cycle must hold no fill of another word at the start of
  the cycle;
* no older word of the hart at that bank that held no register at the
  start of the cycle needs a fill (such a word could take the register in
  this cycle); an unwritten
  partial word of an older store and the word of an older AMO count as
  needing a fill whether they are committed or not;
* no older operation of the hart in the window of candidates writes the
  same 32-bit word and needs or holds a fill of it, that is from the
  older operation's entry into the window until its write grant of that
  word, also after its fill was granted, because the candidate usually
  merges into that operation at its commit and then shares its fill;
* the store is not squashed in the cycle;
* no initialization runs.

Neither the commit of the candidate nor the offer of the oldest operation
is needed. A candidate takes a register at the earliest in C2 of its store,
so its fill can be granted from C2. The oldest operation can fill in the
cycle in which it takes a register, except that in that first cycle it
does not fill while another word of the hart at that bank holds a fill.

Each hart has two fill registers at every bank. They belong to the two
oldest operations of the hart, the oldest one included, with an unwritten
word at that bank that needs or holds a fill (a partial word, an AMO, or a
word whose fill was granted before a merge made it whole). A store
counts from its C2 and a candidate from the cycle in which it becomes one.
An AMO counts once it is the oldest operation, from the cycle after the one
in which its commit is presented. Its first cycle as a holder is therefore
the cycle after that commit, and a candidate at its bank fills at the
earliest one cycle later, unless the AMO requests the bank then. When an older
operation comes to need a register that a younger one holds, the youngest
holder gives it up and fills again later. A store merged into an earlier
store of the same 64-bit word at its commit hands its fill over to that
store. A squashed store gives its register up in the squash cycle.

The fill grant of a candidate is the lowest request of its hart at that
bank, so it never delays a load or the oldest operation of its hart. It is
not held by a guard, because it writes nothing. Under the round robin it is
a grant of the hart like any other, so the bound of two grants for every
agent and the worst-case load latency of section 7 stay as they are. The
write grant of the store remains its write and works on the value the word
has at that grant (section 10.4). A fill is a read, so a CE or UE that it
finds is recorded and counted, and a CE loads the write-back register
(section 10.3), also when the store is squashed later.

A store whose fills were all made ahead needs only its write grants when it
is first offered. A write grant is requested from the later of the first
offer and the second cycle after the fill grant of its word, so such a store
can be written in the cycle after the previous write of its hart, or with
it as its second. The worst cases of the table above are unchanged.

6. CSR map and PMP registers
============================

The CSR channel of each hart port reaches the PMP of that hart, with 32
entries, the Smepmp extension and a grain of 4 bytes, and the ECC registers
shared by both harts (section 10.9). The CSR numbers are listed below, those
of the PMP as in the RISC-V privileged specification, section 3.7 (Physical
Memory Protection), and the RISC-V Smepmp specification, version 1.0. That
specification allows 0, 16 or 64 PMP entries, so the CSRs of entries 32 to
63 exist and read as zero, as for entries whose fields are all read-only
zero. The
register header ``sw/crw_lsu_regs.h`` gives the same numbers and fields to
software.

.. table:: CSR map

   =============== ============== =====================================================
   CSR             Number         Content
   =============== ============== =====================================================
   pmpcfg0..7      0x3A0..0x3A7   Four configuration bytes each, entry 4n+k in byte k
   pmpaddr0..31    0x3B0..0x3CF   Address bits [33:2] of the region bound
   pmpcfg8..15     0x3A8..0x3AF   Read as 0, writes are ignored
   pmpaddr32..63   0x3D0..0x3EF   Read as 0, writes are ignored
   mseccfg         0x747          Machine security configuration (MML, MMWP, RLB)
   mseccfgh        0x757          Reads as 0, writes are ignored
   ECC registers   0x7C0..0x7C5   Error correction and scrubbing, section 10.9
   =============== ============== =====================================================

6.1 Registers
-------------

The fields of a configuration byte are listed below.

.. table:: pmpcfg byte

   ===== ====== =============================================================
   Bits  Field  Meaning
   ===== ====== =============================================================
   0     R      Read allowed, or part of a rule encoding when MML is set
   1     W      Write allowed, or part of a rule encoding when MML is set
   2     X      Stored, and part of a rule encoding when MML is set
   4:3   A      0 = OFF, 1 = TOR, 2 = NA4, 3 = NAPOT
   6:5   --     Read as 0
   7     L      Locked, and the M-mode marker of a rule when MML is set
   ===== ====== =============================================================

The fields of mseccfg are listed below. Every other bit of mseccfg reads as
0 and ignores writes.

.. table:: mseccfg

   ===== ====== ======= ======================================================
   Bit   Field  Reset   Access
   ===== ====== ======= ======================================================
   0     MML    0       Set by a write of 1, cleared only by reset
   1     MMWP   0       Set by a write of 1, cleared only by reset
   2     RLB    0       Read and write, with the restriction of section 6.3
   ===== ====== ======= ======================================================

A CSR request is answered one cycle later, with the value the register held
before the request, so a write returns the old value. A number outside the
CSR map answers with ``X_csr_rsp_error`` and changes nothing. Reset clears
mseccfg and returns every PMP entry to OFF, unlocked, with R, W and X clear
and address 0. A new value of pmpcfg, pmpaddr or mseccfg applies to every
request accepted after the cycle of the CSR request: a request accepted in
the cycle of the write is checked with the old value, and a request accepted
in the cycle after it with the new one. The hart writes PMP registers only
while it has no LSU operation in flight.

6.2 Matching and permission
---------------------------

Each entry covers a range of words set by its A field, as in the privileged
specification: TOR covers pmpaddr(i-1) <= word < pmpaddr(i), with 0 below
entry 0, NA4 one word, and NAPOT the naturally aligned range encoded by the
trailing ones of pmpaddr. An OFF entry matches nothing. The lowest numbered
entry that matches a word decides for that word. Both words of a split
access (section 4.2) are checked separately, and the operation faults if
either word is denied. Addresses outside the TCM window fault whatever the
PMP says.

A load and an LR need read permission, a store and an SC write permission,
and an AMO both. X is never needed, because the block sees no instruction
fetch.

With MML clear, the rules of the privileged specification apply. The
permissions of a data access are listed below.

.. table:: Data access with MML clear

   ========================= ====================== ======================
   Matching entry            M mode                 U mode
   ========================= ====================== ======================
   None                      Allowed unless MMWP    Denied
   Unlocked (L = 0)          Allowed                R and W of the entry
   Locked (L = 1)            R and W of the entry   R and W of the entry
   ========================= ====================== ======================

With MML set, the L bit marks an M-mode rule and a clear L bit a U-mode rule,
and the combinations with R = 0, W = 1 encode shared regions. The data
permissions are those of the truth table of the Smepmp specification,
section 2, listed below for every value of L R W X. A dash means denied.

.. table:: Data access with MML set

   ======== =============== =============== ==========================================
   L R W X  M mode          U mode          Rule
   ======== =============== =============== ==========================================
   0 0 0 0  --              --              Inaccessible
   0 0 0 1  --              --              U-mode execute only
   0 0 1 0  Read, write     Read            Shared data, read-only in U mode
   0 0 1 1  Read, write     Read, write     Shared data
   0 1 0 0  --              Read            U-mode read only
   0 1 0 1  --              Read            U-mode read and execute
   0 1 1 0  --              Read, write     U-mode read and write
   0 1 1 1  --              Read, write     U-mode read, write and execute
   1 0 0 0  --              --              Locked inaccessible
   1 0 0 1  --              --              M-mode execute only
   1 0 1 0  --              --              Shared code, execute only
   1 0 1 1  Read            --              Shared code, M-mode read and execute
   1 1 0 0  Read            --              M-mode read only
   1 1 0 1  Read            --              M-mode read and execute
   1 1 1 0  Read, write     --              M-mode read and write
   1 1 1 1  Read            Read            Shared data, read-only
   ======== =============== =============== ==========================================

With MML set and no matching entry, an M-mode access is allowed while MMWP
is clear and denied while it is set, and a U-mode access is denied. MMWP
acts the same way with MML clear, as the first table shows.

6.3 Locks and refused writes
----------------------------

A locked entry (L = 1) ignores writes to its configuration byte and its
pmpaddr, and a locked TOR entry also locks the pmpaddr of the entry below
it. While RLB is set, neither lock applies, so locked entries can be
rewritten and unlocked. A write to pmpcfg treats its four bytes separately,
so a refused byte leaves its entry unchanged and the other bytes of the
write apply.

The combination R = 0, W = 1 is reserved while MML is clear, and a byte
written with it is stored with W cleared. While MML is set it is stored as
written. Bits 6:5 are never stored.

While MML is set and RLB is clear, a pmpcfg byte that would make its entry
a locked rule with execute permission or a locked shared code region (L R W X
equal to 1001, 1010, 1011 or 1101) is refused, and the entry keeps its byte.

A write of mseccfg sets MML and MMWP when it writes them as 1, and never
clears them. It writes RLB, except that while RLB is clear and any of the
32 entries is locked, OFF entries included, RLB stays clear. The other
fields of the same write apply in every case.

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
saturating that bank and the own store buffer full. It also holds with AMOs
and partial stores of either hart, partial DMA writes and bit errors in any
word read at that bank. It does not cover a load waiting for missing store
data, for an overlapping atomic or for a barrier, nor a load that waits while
an initialization runs (section 10.8).

The throughput figure applies with both harts issuing every cycle to
uniformly random banks and DMA at one beat per four cycles.

The figures measured by ``make test`` on the present design are listed
below, for hart 0 and hart 1. The throughput mixes are those of the test
``throughput_widths`` (seed 516), in which the stores are aligned bytes,
halfwords and words in equal shares, or bytes and halfwords only in the
last row. The latency figures are the maxima over 100,000 loads of the
tests named.

.. table:: Measured timing

   ============================================ ======== =============== ==========================
   Figure                                       Target   Measured        Test
   ============================================ ======== =============== ==========================
   Worst-case load latency                      8        7               latency
   Worst-case load latency, AMOs of other hart  8        7               latency_amo
   Worst-case load latency, partial stores,     8        7               latency_ecc
   AMOs, DMA writes and a stuck bit
   Accesses per cycle, loads                    0.85     0.891 / 0.891   throughput_widths
   Accesses per cycle, 30% stores               0.85     0.910 / 0.917   throughput_widths
   Accesses per cycle, stores only              0.85     0.947 / 0.943   throughput_widths
   Accesses per cycle, stores only, every       0.85     0.891 / 0.900   throughput_widths
   store partial
   ============================================ ======== =============== ==========================

The throughput target is met in every mix. A hart writes the next store
together with the last word of its oldest one where the bank allows it, and
fills up to four later stores ahead (section 5.6), so a stream of stores is
limited by the banks and not by the in-order drain.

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
   Read beat that reads a word with a UE (10.5)       SLVERR       Read made, zero data
                                                                   for that beat
   Write burst that wrote a word poisoned (10.4)      SLVERR on B  Every beat written
   Exclusive access (lock)                            OKAY         Normal access
   ================================================== ============ =====================

A burst refused with SLVERR still takes all its write data, and a read burst
refused with SLVERR returns all its beats with zero data. The two cases of
uncorrectable words refuse nothing. Only the beat that read the word returns
SLVERR, and a write burst is carried out in full before its B. SLVERR takes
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

Reset empties every queue, drops every operation in flight without a response,
returns the PMP registers to their reset values (section 6), clears
reservations, guards and claims, and drops AXI transactions in flight. What it
does to the ECC registers, the scrubber and an initialization is stated in
section 10.12. The TCM contents are kept, except after power-up, when they are
undefined.

Cycle r is the first cycle at whose end ``rst_ni`` is low. A fall inside
the setup window of an edge is taken at that edge or at the next, so r is
then either cycle. ``rst_ni`` reaches nothing but the first of the two flops
of the reset synchronizer. The ports therefore work as usual in cycles r and
r + 1, and a transfer there is taken exactly when the port shows it taken.
From r + 2 until the end of the second cycle after reset every ready and
valid output is low, and every request, store data, commit, squash and CSR
request and every AXI transfer is ignored. No port accepts or presents a
transfer while the logic behind it is in reset. After power-up the ready and
valid outputs are undefined until two rising edges of ``clk`` have passed
with ``rst_ni`` low, because the synchronizer has no asynchronous clear.

The block goes on for cycles r and r + 1, and from r + 2 it grants nothing
until reset ends. Operations taken in r and r + 1 are handled like any other,
so a commit taken in r can let its store be granted in r + 1. Every
operation still in flight at r + 2 is dropped without a response. A write
granted at its bank in r or r + 1 completes (section 5.6), and a write not
granted by r + 1 is dropped, each 32-bit word on its own, so a store or DMA
beat can be left half written. Both writes of a pair (section 5.6) granted in
r or r + 1 complete. For a partial word or an AMO the write grant counts. One
whose write grant falls in r or r + 1 completes, although its fill was
granted earlier, so an AMO whose write is granted in r + 1 is carried out.
One whose fill was granted but whose write was not granted by r + 1 writes
nothing and leaves its word unchanged. Every word that no write granted by
r + 1 addresses keeps its contents. A committed store is certainly written
when section 5.6 puts its grant at r + 1 or earlier. Examples are a store
followed by an accepted FENCE with W in its predecessor set, and a store that
was not held, had no older write, LR, SC or AMO of its hart left and was
committed in r - 5 or earlier, or in r - 12 or earlier when it writes a
partial word.

The first cycle after reset is the one that ends at the first rising edge of
``clk`` after ``rst_ni`` rises. A rise inside the setup window of that edge
can be taken one edge later, and every cycle named here then moves with it.
Any port may present a request from the first cycle, and a request is accepted
from the third cycle on, as section 4.2 states.

10. Error correction and scrubbing
==================================

10.1 Code
---------

Every 32-bit word of the TCM is stored as a 39-bit codeword of a Hsiao
(39,32) code, which corrects one flipped bit and detects two. Codeword bits
31:0 hold the data and bits 38:32 hold check bits 0 to 6. Every codeword bit
has a 7-bit column. The column of check bit ``j`` has only bit ``j`` set. The
columns of the data bits are the 32 values of weight 3 in increasing order,
without 0x07, 0x38 and 0x49. The columns of all 39 bits are listed below.

.. table:: Check matrix by codeword bit

   ===== ======== ===== ======== ===== ======== ===== ======== ===== ========
   Bit   Column   Bit   Column   Bit   Column   Bit   Column   Bit   Column
   ===== ======== ===== ======== ===== ======== ===== ======== ===== ========
   0     0x0B     8     0x1C     16    0x32     24    0x52     32    0x01
   1     0x0D     9     0x23     17    0x34     25    0x54     33    0x02
   2     0x0E     10    0x25     18    0x43     26    0x58     34    0x04
   3     0x13     11    0x26     19    0x45     27    0x61     35    0x08
   4     0x15     12    0x29     20    0x46     28    0x62     36    0x10
   5     0x16     13    0x2A     21    0x4A     29    0x64     37    0x20
   6     0x19     14    0x2C     22    0x4C     30    0x68     38    0x40
   7     0x1A     15    0x31     23    0x51     31    0x70
   ===== ======== ===== ======== ===== ======== ===== ======== ===== ========

Check bit ``j`` is the even parity of the data bits whose column has bit
``j`` set. Read by rows, the matrix gives the data bits of each check bit as
the masks listed below.

.. table:: Data bits of each check bit

   ========= ============= ============
   Check bit Codeword bit  Data mask
   ========= ============= ============
   0         32            0x088C_965B
   1         33            0x1135_2AAD
   2         34            0x225A_4D36
   3         35            0x4460_71C7
   4         36            0x8783_81F8
   5         37            0xF803_FE00
   6         38            0xFFFC_0000
   ========= ============= ============

A read computes the check bits again from the data bits read. The syndrome
is the computed check bits XOR the stored check bits, and it decides the
result as listed below.

.. table:: Syndromes

   ================================ ===== ==================================================
   Syndrome                         Class Result of the read
   ================================ ===== ==================================================
   0                                Clean Data as stored
   Column of data bit ``i``         CE    Data with bit ``i`` inverted (corrected)
   Column of check bit ``j``        CE    Data as stored
   Any other value                  UE    No usable data (section 10.5)
   ================================ ===== ==================================================

The UE syndromes are the 63 nonzero values of even weight, the three unused
values of weight 3 and the 22 values of weight 5 or 7. One flipped bit is
therefore always corrected and two flipped bits are always detected.

A poisoned word is written with the check bits of its data inverted in all
seven positions. As long as it is not written again it reads with syndrome
0x7F, and with one more flipped bit it still reads as a UE. The zero codeword
(all 39 bits 0) holds data 0 and reads clean.

10.2 Storage and power-up
-------------------------

Each row of a bank holds one codeword. After power-up the TCM contents are
undefined and most rows are not codewords. A read of a word that has not
been written since power-up may therefore return any data, with or without a
CE, or find a UE. Software initializes the TCM (section 10.8) before it
relies on its contents. Reset keeps the contents (section 9).

The simulation model of the RAM wrapper powers up with random rows. For the
testbench it can read and write all 39 bits of a row and flip one bit of a
row, through tasks that exist only in simulation.

10.3 Reads
----------

Every read that a bank makes is decoded. These are the reads of loads, LRs and
DMA read beats, the fill reads of partial writes and AMOs (section 10.4) and
the scrub reads (section 10.6). A read is made in the cycle of its grant, and
a scrub read in the cycle in which the bank takes it. A CE is corrected in the
data that the read passes on. Every read that finds a CE or a UE is counted
and offered to the error record (section 10.10), also when its data is not
used, as for a load that waits and reads again (section 4.5) or bytes that a
load takes from the store buffer. A read leaves the stored word as it is. A CE
stays in the TCM until a write-back (section 10.7) or a write replaces the
word.

A load or LR answers with a load access fault (cause 5) and zero data when
its response would take any byte from a bank word whose read found a UE. The
fault is answered in the cycle in which the data would have come, which is
C2 for a free bank. The words that count are those of the reads the response
is built from (section 4.5). Bytes taken from the store buffer are not bank
bytes, so a load whose bytes all come from the store buffer never faults for
a UE, and either word of a misaligned load can cause the fault.

An LR that answers with this fault has performed, and its reservation and
guard end as section 5.4 states.

A DMA read beat reads only the 32-bit words that hold its byte lanes. When
the read of either of them finds a UE, the beat returns SLVERR and zero in
all 64 bits of ``s_axi_rdata`` (section 8), and the other beats of the burst
are not affected.

10.4 Writes
-----------

A whole-word write is one grant at its bank. It is a 32-bit word of a store
or DMA write beat with all four bytes written, or an SC. It writes a fresh
codeword over whatever the word held, a UE or a poisoned word included.

A write of one to three bytes of a word (a partial write) and every AMO take
two grants at the bank:

* the fill grant, which reads the word for the writing agent;
* the write grant, at the earliest in the second cycle after the fill grant,
  which merges the new bytes over the word, or computes the AMO result from
  it, and writes the result as a fresh codeword.

The write grant is the write. Visibility, the write order of section 5.2,
reservations and guards (section 5.4), the grant bounds (section 5.6) and
the response of an AMO all refer to it. The fill grant takes a turn in the
arbitration and reports an error found by its read, and has no other effect
at the ports. Each grant takes one bank cycle.

The write grant works on the value that the word has at that grant. Every
write granted to the word before it is included, also a write of any agent
granted in the cycle after the fill grant or between the two grants. The
word is uncorrectable for the write grant in these cases:

* the fill read found a UE and no write to the word was granted between the
  fill grant and the write grant;
* the last write to the word granted between them wrote a poisoned word, or
  a codeword with two bits flipped by an injection (section 10.11).

A change of the stored bits between the fill read and the write grant that
is not a write, such as a bit error, is not seen by the write grant. Writes
of an initialization count as writes of the zero word here (section 10.8),
and a write-back between the two grants (section 10.7) counts as a write of
the corrected word it holds, so a UE found by the fill after the write-back
register was loaded is replaced by that word.

A partial write to an uncorrectable word writes the merged word poisoned, so
its new bytes are stored and the word keeps reading as a UE until a
whole-word write replaces it. What counts is the set of bytes that the write
has in the word at its write grant. A store whose fill was granted while it
had one to three bytes of the word, and which became whole through a merge
at the commit of a later store (section 5.1), keeps its two grants but
writes all four bytes. It writes a fresh codeword, as a whole-word write
does, also over an uncorrectable word. An AMO to an uncorrectable word
writes nothing.
It still counts as a write of its hart for reservations and guards, and it
answers as section 10.5 states. Otherwise the write grant uses the corrected
value of the word, and an AMO returns that value as its old value two cycles
after its write grant.

10.5 Outcome by operation
-------------------------

The outcome of every operation kind when a word it reads has a CE or a UE is
listed below. Every read counts as section 10.3 states, and the agent in the
error record is the hart of the operation, the DMA port or the scrubber.

.. table:: Outcomes of bit errors

   ======================== ========================================= ================================================
   Operation                Word read with a CE                       Word read with a UE
   ======================== ========================================= ================================================
   Load                     Corrected data                            Load access fault (5), zero data
   Misaligned load          Corrected data                            Fault (5) when a byte comes from either word
                                                                      with a UE
   Partly forwarded load    Corrected bank bytes                      Fault (5) when a byte comes from that word
   Fully forwarded load     Forwarded data                            Forwarded data, no fault
   LR                       Corrected word                            Fault (5), zero data, reservation and guard
                                                                      end in the response cycle (section 5.4)
   SC                       No read, fresh codeword written           No read, fresh codeword written
   AMO                      Corrected old value returned, result      Nothing written, store/AMO access fault (7),
                            computed from it                          zero data, counts as a write
   Partial store            Merged over the corrected word            Written poisoned, no fault
   Whole store              No read, fresh codeword written           No read, fresh codeword written
   DMA read beat            Corrected data, OKAY                      SLVERR and zero data for that beat
   DMA partial write beat   Merged over the corrected word            Written poisoned, SLVERR on B of the burst
   DMA whole write beat     No read, fresh codeword written           No read, fresh codeword written
   Scrub read               Corrected word written back when the      Recorded and left in place
                            write-back register is free (10.7)
   ======================== ========================================= ================================================

For the AMO and the partial writes, the UE column applies when the word is
uncorrectable for the write grant (section 10.4). A partial store that a
merge made whole after its fill is written as a whole store. A store never
answers with a fault for a UE, because it answers in C2, before its write.

An LR or AMO that answers with a fault for a UE has been committed and has
performed. The squash that follows it is described in section 4.4, and the
end of its barrier in section 4.2.

10.6 Scrubbing
--------------

While SCRUB (``eccctl``) is set, a scrub read falls due at every bank every
INTERVAL + 1 cycles (``eccscrub``). A bank makes a due scrub read in the
first cycle in which it makes no access for an agent (the grant of a failed
SC makes none), has no write-back to make
(section 10.7) and no initialization runs. Scrubbing therefore never delays
an access, and a bank that grants an access in every cycle is not scrubbed
until it has an idle cycle. At most one scrub read is due per bank, so a read
that falls due while the previous one has not been made is not added.

Each bank reads its rows in order, from row 0 after reset to row 4095 and
then from row 0 again. Clearing SCRUB drops the due reads and clears the
interval count, and the rows reached are kept. The first scrub read after
a request in cycle c that sets SCRUB falls due in cycle c + INTERVAL + 2, and
the next ones every INTERVAL + 1 cycles after it.

A new INTERVAL applies at once to the running count. A scrub read falls due
in the cycle after the count reaches the new value, so after a request in
cycle w that writes INTERVAL with a value that the count has already reached
or passed, the next scrub read falls due in cycle w + 2.

An initialization drops the due reads, and the interval count holds while it
runs and goes on from its held value after it. A scrub read that was due when
the initialization started is not made.

PASSES (``eccscrub``) counts the completed passes. It is incremented when
every bank has read its row 4095 since the last increment, or since reset
for the first one, and a CSR request in the second cycle after the scrub
read that completes the pass, or later, returns the new count. It saturates
at 0xFFFF.

A scrub read that finds a CE loads the write-back register like any other
read. A UE found by a scrub read is recorded and counted and stays in the
TCM.

10.7 Write-back
---------------

Each bank has a write-back register for one word. When a read made in cycle
``t`` (of an agent, a fill or a scrub read) finds a CE, the corrected
word is loaded into the register at the end of ``t + 1``, provided that the
register holds no word in ``t + 1`` and no write to the word is made in
``t + 1``. A CE found while the register is taken stays in the TCM.

The register writes its word back as a fresh codeword in the first cycle
from ``t + 2`` on in which the bank makes no access for an agent and no
initialization runs. The write-back goes before a due scrub read. A read of
the word made after the write-back finds no error.

A write to the word while the register holds it empties the register without
a write-back. This covers a write grant of any agent and an initialization
write, but not an AMO to an uncorrectable word, which writes nothing
(section 10.4) and leaves the register as it is. The write stores a fresh codeword, so the stale value is never
written back and an error injected by the write (section 10.11) stays in
place. A write-back does not change the value of the word. It is not a
write in the sense of section 5, so it clears no reservation, is not held by
a guard and takes no part in the arbitration.

10.8 Initialization
-------------------

Software starts an initialization by writing 1 to INIT (``eccctl``). With
the CSR request in cycle ``c``, every bank writes the zero codeword to row
``k`` in cycle ``c + 1 + k``, for ``k`` from 0 to 4095, so the
initialization runs from ``c + 1`` to ``c + 4096``. A CSR request in these
cycles reads INIT as 1, and a write of 1 to INIT in them is ignored.

While the initialization runs the crossbar grants nothing to an agent, and
no write-back and no scrub read is made. The ports keep their flow control.
Requests, store data, commits and AXI transfers are accepted as sections 4
and 8 allow, and what was accepted waits. The bounds of sections 5.4, 5.6
and 7 do not apply to a request that waits while an initialization runs. The
CSR channels work as usual.

A partial write or AMO whose fill was granted before an initialization
merges over zero (section 10.4), and an initialization write empties a
write-back register that holds a word of its row. An initialization write is
not a write of an agent. It clears no reservation, is not held by a guard
and takes no place in the write order of section 5.2.

10.9 ECC registers
------------------

The ECC registers are reached from the CSR channel of either hart with the
protocol of section 6. A request is answered one cycle later with the value
the register held before the request, and a new value applies from the
cycle after the request. Any other number with bits [11:4] equal to 0x7C
answers with ``X_csr_rsp_error`` and changes nothing. A write to a field
marked RO is ignored and answers without an error, and bits not listed read
as 0. The ECC registers may be written at any time, also while operations
are in flight. The registers are listed below.

.. table:: ECC CSR map

   ======= ========== =============================================================
   CSR     Name       Content
   ======= ========== =============================================================
   0x7C0   eccctl     Scrub enable, interrupt enables, initialization
   0x7C1   eccscrub   Scrub interval and completed passes
   0x7C2   eccrec     Error record
   0x7C3   eccaddr    Address of the recorded word
   0x7C4   ecccnt     CE and UE counters
   0x7C5   eccinj     Error injection, one register per hart
   ======= ========== =============================================================

When both harts write one register in the same cycle, the write of hart 0 is
applied first and then the write of hart 1, and each response returns the
value from before that cycle. The two writes to ``eccinj`` go to the two
harts' own registers, so both apply in full. A write in the same cycle as
an event of the block is ordered as sections 10.10 and 10.11 state.

In the field tables below, RW fields are read and written, RO fields are
read only, a W1S field is set by writing 1 and a W1C field is cleared by
writing 1. The fields of ``eccctl`` are listed below.

.. table:: eccctl (0x7C0)

   ===== ========== ====== ======= ==========================================================
   Bits  Field      Access Reset   Meaning
   ===== ========== ====== ======= ==========================================================
   0     SCRUB      RW     0       Scrubbing enabled (section 10.6)
   1     CEIE       RW     0       ``ecc_irq`` enabled for a recorded CE
   2     UEIE       RW     0       ``ecc_irq`` enabled for a recorded UE
   31    INIT       W1S    0       Writing 1 starts an initialization unless one runs.
                                   Writing 0 has no effect. Reads 1 while an
                                   initialization runs (section 10.8)
   ===== ========== ====== ======= ==========================================================

The fields of ``eccscrub`` are listed below.

.. table:: eccscrub (0x7C1)

   ===== ========== ====== ======= ==========================================================
   Bits  Field      Access Reset   Meaning
   ===== ========== ====== ======= ==========================================================
   15:0  INTERVAL   RW     0x03FF  Cycles between two scrub reads of a bank, minus one
   31:16 PASSES     RO     0       Completed scrub passes, saturating at 0xFFFF
   ===== ========== ====== ======= ==========================================================

The fields of ``eccrec`` are listed below. A write with bit 0 set clears the
whole record and ``eccaddr``, and a write with bit 0 clear changes nothing.

.. table:: eccrec (0x7C2)

   ===== ========== ====== ======= ==========================================================
   Bits  Field      Access Reset   Meaning
   ===== ========== ====== ======= ==========================================================
   0     VALID      W1C    0       An error is recorded
   1     UE         RO     0       The recorded error is a UE (0 = CE)
   2     OVF        RO     0       A further error was found while VALID was set
   4:3   AGENT      RO     0       Agent of the read: 0 hart 0, 1 hart 1, 2 DMA port,
                                   3 scrubber
   14:8  SYNDROME   RO     0       Syndrome of the recorded read
   ===== ========== ====== ======= ==========================================================

The fields of ``eccaddr`` are listed below.

.. table:: eccaddr (0x7C3)

   ===== ========== ====== ======= ==========================================================
   Bits  Field      Access Reset   Meaning
   ===== ========== ====== ======= ==========================================================
   16:2  ADDR       RO     0       Address bits 16:2 of the recorded word, so the register
                                   reads as its byte address
   ===== ========== ====== ======= ==========================================================

The fields of ``ecccnt`` are listed below.

.. table:: ecccnt (0x7C4)

   ===== ========== ====== ======= ==========================================================
   Bits  Field      Access Reset   Meaning
   ===== ========== ====== ======= ==========================================================
   15:0  CECOUNT    RW     0       Reads that found a CE, saturating at 0xFFFF
   31:16 UECOUNT    RW     0       Reads that found a UE, saturating at 0xFFFF
   ===== ========== ====== ======= ==========================================================

Each hart sees its own ``eccinj`` at 0x7C5. Its fields are listed below.

.. table:: eccinj (0x7C5)

   ===== ========== ====== ======= ==========================================================
   Bits  Field      Access Reset   Meaning
   ===== ========== ====== ======= ==========================================================
   5:0   BIT_A      RW     0       Codeword bit flipped
   13:8  BIT_B      RW     0       Second codeword bit flipped when DOUBLE is set
   16    DOUBLE     RW     0       Flip BIT_B as well
   30    DONE       RO     0       Set when the injection is applied, cleared by any write
                                   of ``eccinj``
   31    ARM        RW     0       Writing 1 arms the injection and writing 0 disarms it.
                                   Reads 1 until the injection is applied
   ===== ========== ====== ======= ==========================================================

10.10 Error record, counters and interrupt
------------------------------------------

An error found by a read made in cycle ``t`` is applied to the record and
the counters at the end of ``t + 2``, so a CSR request in ``t + 3`` or later
sees it. A CSR write in ``t + 2`` is applied before it, both for a clearing
write of ``eccrec`` and for a write of ``ecccnt``. The agent of a read is
the hart for its loads, its LRs and the fill reads of its stores and AMOs,
the DMA port for its read beats and the fill reads of its write beats, and
the scrubber for scrub reads. The address recorded is the byte address of
the word read.

Every read that finds an error adds one to CECOUNT or UECOUNT, so the reads
of several banks in one cycle add several. The record takes one error at a
time by the rules listed below. Of the errors applied in one cycle, the UE of
the lowest-numbered bank is the candidate, or the CE of the lowest-numbered
bank when there is no UE.

.. table:: Error record update

   ====================================== ===================================================
   Record before the update               Result
   ====================================== ===================================================
   VALID = 0                              The candidate is recorded (VALID, UE, AGENT,
                                          SYNDROME and ``eccaddr``). OVF is set when more
                                          than one error is applied in the cycle
   VALID = 1 with a CE, candidate is a UE The candidate replaces the record, and OVF is set
   VALID = 1, any other case              The record is kept, and OVF is set
   ====================================== ===================================================

``ecc_irq`` is registered. It is high in cycle ``n + 1`` exactly when in
cycle ``n`` VALID is set and the enable of the recorded kind is set (CEIE for
a CE, UEIE for a UE). With the enable set, an error found by a read made in
``t`` raises ``ecc_irq`` in ``t + 4``, and a clearing write of ``eccrec``
in cycle ``c`` lowers it in ``c + 2``.

10.11 Injection
---------------

The injection of a hart flips chosen codeword bits of one write of that
hart, so that software can test its error handlers on its own data. The flip
mask holds bit BIT_A, and bit BIT_B when DOUBLE is set. A bit number over 38
flips nothing, and BIT_A equal to BIT_B flips one bit.

While ARM is set, the mask is applied to the first write grant of the hart
in a cycle after the request that set ARM, with the fields as they are in
that cycle. The write grants of a hart are those of a whole word of a store,
of a successful SC, of a partial word of a store and of an AMO. A write
that is written poisoned and an AMO to an uncorrectable word (section 10.4)
do not take the injection and leave it armed. A store made whole by a merge
after its fill writes a fresh codeword and takes it. The codeword written
has the mask bits inverted, so a read of the word finds a CE when one bit
was flipped and returns the data written, and finds a UE when two were. When
both words of a store are granted in one cycle, the even word (the lower
address) takes the injection. When two stores of the hart are written in
one cycle (section 5.6), only the older store can take it. Writes of the other hart and of the DMA port
never take it.

In the cycle of the write grant that takes the injection, ARM is cleared and
DONE is set. A write of ``eccinj`` by the hart in that cycle is applied after
the injection.

10.12 Reset
-----------

Reset returns the ECC registers of section 10.9 to their reset values, for
``eccinj`` of both harts too. It clears the record and the counters, returns
the scrub of every bank to row 0 with no read due, and drops a word waiting
in a write-back register, which keeps its CE in the TCM. What reset leaves of
a partial write or AMO between its two grants is stated in section 9.

Reset stops an initialization. Its writes in cycles up to and including
``r + 1`` are made and the rows not yet written keep their contents, so
with the start request in cycle ``c`` rows 0 to ``r - c`` hold the zero
codeword. Reset does not start an initialization. ``ecc_irq`` is low from
``r + 2`` until an error is recorded after reset.

11. Unit interfaces
===================

This section fixes the signals between the units that the SECDED change
adds or alters. They are not seen at the ports of ``crw_top``. Widths come
from the include files (``crw_geometry.vh``, ``crw_ops.vh``,
``crw_ecc.vh``, ``crw_csr.vh``). Buses over several banks or lanes are packed
with bank or lane 0 in the lowest bits. Every signal is valid in the cycle
named, and ``t`` is the grant cycle.

11.1 Bank request
-----------------

The crossbar drives one request per bank and cycle. The operation codes are
``CRW_BOP_*`` and are listed below.

.. table:: Bank operations

   ========= ======================================================================
   Operation Meaning
   ========= ======================================================================
   READ      Read for a load, LR or DMA read beat. Data and UE flag in the output
             register in t + 2.
   FILL      Read into fill register ``bank_freg``. Loaded at the end of t + 1.
   WRITE     Whole-word write of the word offered by source ``bank_wsel``.
   MERGE     Write of the masked bytes offered by source ``bank_wsel`` over fill
             register ``bank_freg``. Written with every check bit inverted (poison)
             when the fill register holds a UE and the mask is not all ones. Frees
             the fill register.
   AMO       Write of the ALU result over fill register ``bank_freg`` and the word
             offered by the head source of hart ``bank_lane``. Nothing is written
             when the fill register holds a UE. The old value and its UE flag are
             in the output register in t + 2. Frees the fill register.
   ========= ======================================================================

Each bank has five fill registers: two per hart lane (index 2h + r for
register r of hart h) and one for the DMA lane (index 4). The write sources
of a bank are the head and the second entry of the store lane of each hart
and the DMA beat, in the order hart 0 head, hart 0 second, hart 1 head,
hart 1 second, DMA (``CRW_WSRC_*`` in ``crw_ecc.vh``). Every source presents
its word at every bank from registers, offered or not, with the row,
operation and fill register that a grant of it carries. The bank forms the
codeword of each, and its row compares and write enable, in parallel with
the arbitration, so the grant drives only the select among them and the
macro enables. When ``bank_wsel`` names a source, ``bank_row``, ``bank_op``
and ``bank_freg`` equal that source's offer.

.. table:: crw_bxb to crw_bank (per bank)

   ============ ====== ============================= =========================================
   Signal       Dir    Width                         Meaning
   ============ ====== ============================= =========================================
   bank_req     out    1                             An agent access is granted in t
   bank_op      out    CRW_BOP_W                     Operation
   bank_lane    out    CRW_LANE_W                    Agent lane of the access (0, 1 hart, 2 DMA)
   bank_agent   out    CRW_ERR_AGENT_W               Agent of the access, for the error record
   bank_row     out    CRW_ROW_W                     Row
   bank_freg    out    CRW_FREG_W                    Fill register of FILL, MERGE and AMO
   bank_wsel    out    CRW_NUM_WSRC                  One-hot write source of WRITE, MERGE, AMO
   bank_wo_data out    CRW_NUM_WSRC*CRW_XLEN         Word offered by each source
   bank_wo_mask out    CRW_NUM_WSRC*CRW_WORD_BYTES   Byte mask of each offered word
   bank_wo_freg out    CRW_NUM_WSRC*CRW_FREG_W       Fill register each offered word merges over
   bank_wo_row  out    CRW_NUM_WSRC*CRW_ROW_W        Row that a grant of each offer carries on
                                                     bank_row
   bank_wo_op   out    CRW_NUM_WSRC*CRW_BOP_W        Operation that a grant of each offer
                                                     carries on bank_op
   bank_wo_rel  out    CRW_NUM_WSRC*CRW_FREG_W       Fill register that a grant of each offer
                                                     carries on bank_freg and frees
   bank_wo_func out    CRW_NUM_HARTS*CRW_AMO_FN_W    AMO function of each hart's head
   bank_inj     out    1                             Apply the injection of hart ``lane`` to this
                                                     write, which is a head-source write
   bank_hold    out    1                             A second entry is offered at the bank, so no
                                                     scrub read and no write-back in t
   bank_frel    out    CRW_NUM_FREGS                 The holder of each fill register gives it up
                                                     in t
   bank_rdata   in     CRW_XLEN                      Output register (t + 2), corrected
   bank_rue     in     1                             Output register holds an uncorrectable word
   bank_fill_ue in     CRW_NUM_FREGS                 Each fill register holds a UE (registered)
   ============ ====== ============================= =========================================

A FILL into a register is followed by its MERGE or AMO at the earliest in
t + 2. The crossbar keeps a fill register busy from the FILL grant to the
MERGE or AMO grant, or until its owner gives it up (section 5.6). A holder
that gives up a register with a FILL granted, because an older operation
takes it, because it is squashed or because a merge makes it needless,
raises ``bank_frel`` for that register in the cycle it gives it up. The
bank then clears the register at the end of that cycle, and drops the load
of a FILL granted into it in the cycle before. No FILL into a register is
granted in the cycle of its release, and no register is released in the
cycle of a MERGE or AMO that names it, so a FILL is granted only into a
register that is free and has no load pending, and a MERGE or AMO only
names a register that its own operation filled. A failed SC raises no
``bank_req``.

11.2 AMO ALU
------------

Each bank holds two AMO ALUs (crw_amo_alu), one for the head source of each
hart. Each computes every cycle from the fill register that its head word
merges over and the offered word, so the AMO result is formed from
registers like every other codeword. crw_amo keeps the reservations and the
guards. It takes the write of each hart's head as ``wr_valid``, ``wr_gnt``,
``wr_last`` and ``wr_dwaddr``, and the effective grant of each hart's second
entry as ``wr2_gnt`` with its 64-bit word address ``wr2_dwaddr``.

11.3 Lane returns and flags
---------------------------

The crossbar returns the UE flag of every read with its data, two cycles after
the grant, and the poison of a DMA MERGE with the grant.

.. table:: crw_bxb to the harts and crw_axs

   ============ ====== ==================== ==================================================
   Signal       Dir    Width                Meaning
   ============ ====== ==================== ==================================================
   ld_rue       out    CRW_NUM_HARTS*2      UE flag with ``ld_rdata``, per hart and word
   st_rue       out    CRW_NUM_HARTS        UE flag with ``st_rdata`` (LR or AMO)
   dma_rue      out    CRW_DW_WORDS         UE flag with ``dma_rdata``, per half
   dma_poison   out    CRW_DW_WORDS         With ``dma_gnt``: this half was written poisoned
   lr_ue        out    CRW_NUM_HARTS        To crw_amo: the LR read returned now holds a UE
   ============ ====== ==================== ==================================================

``st_gnt`` is raised for the grant that writes (WRITE, MERGE, AMO), reads
an LR or ends a failed SC, never for a FILL, so the store buffer sees one
grant per half as before. ``dma_gnt`` likewise. ``wr_gnt`` and ``wr_last``
follow the writing grant, and an AMO whose old word is uncorrectable still
counts as a write for reservations and guards. crw_amo ends the reservation
and the guard of a hart in a cycle with its ``lr_ue``.

11.4 ECC unit
-------------

crw_ecc holds the ECC registers and drives the scrubber, the initialization
and the injection.

.. table:: crw_ecc signals

   ================ ====== =========================== =============================================
   Signal           Dir    Width                       Meaning
   ================ ====== =========================== =============================================
   csrN_req_valid   in     1                           CSR request of hart N in the ECC block
   csrN_req_write   in     1                           1 = write
   csrN_req_addr    in     CRW_CSR_ADDR_W              CSR number
   csrN_req_wdata   in     CRW_XLEN                    Write data
   csrN_rsp_valid   out    1                           Response, one cycle after the request
   csrN_rsp_rdata   out    CRW_XLEN                    Value before the request, 0 when not valid
   csrN_rsp_error   out    1                           Number not implemented
   err_ce           in     CRW_NUM_BANKS               Bank output register holds a corrected read
   err_ue           in     CRW_NUM_BANKS               Bank output register holds a UE read
   err_syndrome     in     CRW_NUM_BANKS*CRW_SYND_W    Syndrome of that read
   err_row          in     CRW_NUM_BANKS*CRW_ROW_W     Row of that read
   err_agent        in     CRW_NUM_BANKS*2             Agent of that read (CRW_ERR_*)
   scrub_req        out    CRW_NUM_BANKS               A scrub read is due at the bank (registered)
   scrub_row        out    CRW_NUM_BANKS*CRW_ROW_W     Row of the scrub read (registered)
   scrub_ack        in     CRW_NUM_BANKS               The bank reads ``scrub_row`` in this cycle
   init_busy        out    1                           Initialization runs, the crossbar grants nothing
   init_row         out    CRW_ROW_W                   Row every bank writes with zero in this cycle
   inj_armed        out    CRW_NUM_HARTS               Injection of hart N armed
   inj_flip         out    CRW_NUM_HARTS*CRW_CW_W      Codeword bits to flip
   inj_double       out    CRW_NUM_HARTS               The flip has two bits
   inj_used         in     CRW_NUM_HARTS               The injection of hart N was applied in this cycle
   ecc_irq          out    1                           Top-level interrupt
   ================ ====== =========================== =============================================

The err signals of a bank are registered with its output register, so an
error found by a read granted in t is seen by crw_ecc in t + 2. A scrub read
is made by the bank only in a cycle with no ``bank_req``, no pending
write-back and no initialization, and ``scrub_ack`` is combinational. The
crossbar raises ``inj_used`` for the first writing grant of the hart's store
lane while ``inj_armed`` is high (the even word when both words are granted
in one cycle), and ``bank_inj`` at that bank, except for an AMO whose fill
register holds a UE and for a MERGE whose fill register holds a UE and whose
mask is not all ones. ``dma_poison`` follows the same rule.

11.5 Hart side
--------------

crw_hart takes ``ld_rue_wb`` (two bits) with ``ld_rdata_wb`` and ``st_rue_wb``
with ``st_rdata_wb``. The CSR port of the top level is split by number in
crw_top: numbers whose bits [11:4] equal ``CRW_CSR_ECC_BLOCK`` go to crw_ecc,
the others to the hart. The response valids are ORed, and data and error
are taken from crw_ecc in a cycle in which it answers. crw_axs takes
``dma_rue`` with ``dma_rvalid`` and ``dma_poison`` with ``dma_gnt``.

11.6 Store lane
---------------

Each store buffer presents its head, its second entry and up to
``CRW_PF_DEPTH`` (4) fill-ahead candidates to the crossbar. It keeps the fill
phase and the fill register of every half per slot, so the crossbar needs
no state of its own for the hart lanes. The signals, their timing and the
rules by which the store buffer forms them are given in the Crowthorne-LSU
microarchitecture document, section 4. crw_hart passes them out unchanged,
and crw_top joins the two harts into the crossbar inputs, hart 0 in the low
bits.
