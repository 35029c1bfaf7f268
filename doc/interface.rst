=====================================
Crowthorne-LSU interface specification
=====================================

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
ready are listed below. In addition, ready is low while the issue slot is taken by an
internal replay or atomic (section 7) and while reset is asserted.

.. table:: Request acceptance

   ================================ ==========================================================
   Operation                        Accepted only when
   ================================ ==========================================================
   Load                             A load-queue entry is free (8 per hart)
   Store within one 64-bit word     One store-buffer slot is free (8 per hart)
   Store crossing a 64-bit word     Two store-buffer slots are free
   LR, SC, AMO                      One store-buffer slot is free, and no barrier is pending
                                    when the op has aq
   FENCE with W in its pred set     The store buffer of the hart is empty
   FENCE with R in its succ set     No earlier barrier is pending
   Other FENCE                      Always
   ================================ ==========================================================

4.3 Store-data channel
----------------------

The data of a store, SC or AMO is given with ``X_sd_valid`` and the tag of
that operation, in the cycle of its request or in any later cycle, and always
before its commit. The value is the register value, and the block aligns it to
the byte lanes of the address. Data for a squashed or unknown tag is ignored.
Data must be given exactly once per operation.

4.4 Commit and squash
---------------------

``X_cmt_valid`` names a store, LR, SC or AMO that is now non-speculative. Commits
arrive in program order. A plain store is committed after its response. LR,
SC and AMO are committed when they are the oldest unretired instruction of
the hart, before their response. Loads and FENCEs are never committed.

``X_sq_valid`` removes the operation with tag ``X_sq_from`` and every younger
uncommitted operation. It takes effect at the end of its cycle. A request
accepted in the cycle of a squash whose tag is at or after ``X_sq_from`` is
squashed with it and gets no response, so the hart presents its first
request after a squash in the following cycle. A commit of an LR, SC or AMO
whose response is a fault is ignored. When commit
and squash arrive in the same cycle the commit takes effect first, and a
squash never removes a committed operation. After a fault response the hart
must squash from the faulting tag before it issues anything younger that
depends on it.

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

A load to banks that are free answers in C2 (load-to-use of 2 cycles). This
holds for misaligned loads whose two words lie in free banks, for loads that
take bytes from the store buffer, and with the PMP check. A load that must
wait (section 5) answers later. Loads complete out of order.

4.6 Faults
----------

A faulting operation answers with zero data and changes no state: a
faulting store never becomes visible, and a faulting load returns no data.
The fault response comes in the cycle in which the data would have come. A
store, SC or AMO answers a fault in C2. A load or LR answers in C2 when its
banks are granted at once, and otherwise two cycles after its replay is
granted. The causes are listed below.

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
stores of one hart become visible in program order. Stores to the same 64-bit
word that are committed back to back may be merged into one write, and the
merged write is visible to other agents as one event. A store that crosses
a 64-bit boundary is performed as two writes, the lower one first.

5.2 Between agents
------------------

Every agent sees the writes to one aligned 32-bit word in one order. Writes
are single-copy atomic for an aligned 32-bit word only, so a 64-bit DMA beat
or a merged store may be seen half done by a load of another agent.

A load of one hart may return any write of another agent to the same bytes
that is allowed by RVWMO, given the order of that agent's writes. The order of
a DMA read and a DMA write in flight to the same address is free, and so is
the order of a hart access and a DMA access that are both in flight.

5.3 Fences and atomics
----------------------

A FENCE whose predecessor set contains W is accepted only while the store
buffer of the hart is empty. Every older store has then been performed, so a
write of the hart outside the block after the FENCE response is ordered after
them. A FENCE whose successor set contains R holds every younger load until
every older store has performed and, when the predecessor set contains R,
until every older load has answered. FENCE.TSO is treated as FENCE RW,RW. A
FENCE is answered in C2.

LR, SC and AMO perform only after their commit and after every older store of
the hart has performed. An operation with aq holds every younger load of the
hart until it has performed. The rl bit is met by the commit rule and needs
no further action.

5.4 LR and SC
-------------

Each hart has one reservation on a 64-bit granule. LR sets it when it
performs. SC succeeds when the reservation of its hart is valid for its
granule when it performs, writes its word and answers 0. Otherwise it writes
nothing and answers 1. Either outcome clears the reservation. A write of the
other hart or of the DMA port to the granule clears the reservation. A write
performed in the same cycle as an LR to the granule is ordered before the LR
and leaves the new reservation valid. Such a write always goes to the other
word of the granule, because the LR occupies the bank of its own word.

An LR also arms a guard on its granule for 64 cycles. While the guard is
active, writes of the other agents to that granule are held back. The guard
ends when the SC of its hart performs, when its hart performs any other write
or another LR, or after 64 cycles. A held write is performed within a few
cycles after the guard ends. An LR does not arm a guard in any of these cases:

* a guard is already active on the granule;
* a write that was held by an earlier guard on the granule is still waiting;
* the LR of the other hart to the same granule performs in the same cycle and
  has the turn (the harts alternate).

A constrained LR/SC loop as defined by the RISC-V unprivileged specification
therefore succeeds within a bounded time even when other agents write the
granule every cycle.

5.5 Outcomes where requests meet
--------------------------------

The outcome, or that the order is free, where requests meet on one address
or resource is listed below.

.. table:: Requests on one resource

   ============================================= =============================================================
   Case                                          Outcome
   ============================================= =============================================================
   Load and older own store to the same bytes    The load returns the store's bytes, whether the store is
                                                 still buffered, being written, or written
   Load and older own store, store data late     The load waits for the data, then answers
   Load and older own unperformed LR, SC, AMO    The load waits until the atomic has performed
   to overlapping bytes
   Two harts on one bank in one cycle            Round robin, order free between the harts
   DMA and hart write to one word                Order free; every agent sees the same order
   DMA write and a hart's LR/SC on the granule   The DMA write clears the reservation unless held by the guard
   Other hart's store to a guarded granule       Held until the guard ends
   Commit of a store and drain of the entry it   The store is not merged into an entry with a half already
   would merge into                              written; it is written separately, after it
   Commit and squash in one cycle                Commit first; the committed entry is never removed
   Squash and response in one cycle              The response is real
   Two barrier operations                        The second waits at the request port for the first
   ============================================= =============================================================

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
configuration and address and applies in M mode as well. A locked TOR entry
also locks the address register below it. In U mode an access with no match
is denied. In M mode an access is checked only against locked entries and is
allowed when none matches. The combination R = 0, W = 1 is reserved and is
stored as R = 0, W = 0. LR needs R, SC needs W, and an AMO needs R and W.

A CSR request is answered one cycle later, with the value the register held
before the request, so a write returns the old value. A number outside the table
answers with ``X_csr_rsp_error`` and changes nothing. Reset clears every entry
to OFF, unlocked, with address 0. A new value applies to every request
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
data, for an overlapping atomic or for a barrier. A load that loses
arbitration at its bank keeps the issue slot of its hart until it is
granted, so no other operation of the hart is accepted in that time.

The throughput figure holds with both harts issuing every cycle to uniformly
random banks and DMA at one beat per four cycles.

8. AXI4 slave operation
=======================

The AXI4 slave accepts INCR and WRAP bursts of 1 to 16 beats with sizes of
1 to 8 bytes. Narrow transfers use the byte lanes of their address. Write
strobes select the bytes written. A beat without strobes writes nothing.

Up to four read bursts are accepted and their data is returned in the order
in which the bursts were accepted, so responses are in order per ID. Write
bursts are processed in order, and B is sent when every beat of the burst has
been written. The read and write engines share one path to the banks. RREADY
and BREADY may be held low for any time without loss.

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
lanes of a narrow beat are ignored. An INCR burst that crosses a 4 KiB boundary breaks the AXI rule and
is carried out at the addresses it counts to. WLAST is not used to end a
burst, because the length decides it.

9. Reset
========

The block is reset by asserting ``rst_ni`` low for at least 4 cycles of a
running clock. The assertion is synchronized inside the block, so the SRAM
inputs never change close to a clock edge. While ``rst_ni`` is low every ready
and valid output is low, so no port accepts or presents a transfer.

Reset empties every queue, drops every operation in flight without a
response, clears every PMP entry to OFF, clears reservations and guards, and
drops AXI transactions in flight. The TCM contents are kept, except after
power-up, when they are undefined. A write that was
already granted at its bank completes, and a write that was not yet granted
is dropped. After ``rst_ni`` rises, the first request is accepted in the third
cycle at the latest, and any port may present a request in the first cycle.
The first cycle is the one that ends at the first rising edge of ``clk``
after ``rst_ni`` rises.
