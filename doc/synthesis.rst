=============================================
Crowthorne-LSU synthesis and layout results
=============================================

1. Slow-corner synthesis
========================

Every figure of this document was measured on the design of release 1.0,
before the SECDED change, with 16 SRAM macros. The SECDED design adds eight
``RM_IHPSG13_1P_4096x8_c3_bm_bist`` macros, which the synthesis script, the
layout settings and the netlist macro models do not yet read, so ``make
synth`` and ``make pnr`` have not been run on it (known issues, item 14).

The whole design (``crw_top`` with both harts, the crossbar, eight banks, the
AMO unit and the AXI slave) is synthesized by ``make synth`` at the slow
corner of IHP SG13G2 (1.08 V, 125 C), with the Liberty and LEF views of the
``RM_IHPSG13_1P_4096x16_c3_bm_bist`` macro. The constraints are those of
``syn/crw_top.sdc``: a 15.6 ns clock with 0.3 ns of uncertainty, and maximum
and minimum delays on every input and output, set per port group (hart ports,
CSR ports, AXI slave and reset). Every group has a maximum delay of 4.0 ns, a
minimum input delay of 0.4 ns and a minimum output delay of 0.2 ns. The
constraints hold no timing exception. The build aims for speed rather than
area, so paths are made faster than the clock needs wherever the tool can. The
tool and its options are given in ``tools/``.

2. Sign-off figure
==================

The sign-off figure is the worst setup slack of the path report, timed at the
15.6 ns period of the constraints with ideal clocks and wire loads by fan-out.
``make synth`` fails when this figure is negative or missing. The layout
estimate of the synthesis run (wires from the technology LEF, clock tree and
port buffers) is kept as a second check, and ``make synth`` also fails when
it gives a period longer than the clock.

Note that the slow-corner Liberty view of the macro gives a negative setup
on the data, mask and address inputs (``A_DIN``, ``A_BM`` and ``A_ADDR``,
-0.71 ns to -0.18 ns by input slew) and a setup of 0.31 ns to 0.85 ns on
``A_WEN`` and ``A_MEN``. The path report uses these values, whereas the
architecture budgets 0.85 ns of setup for every macro input.

3. Overall results
==================

The overall results of ``make synth`` are listed below.

.. table:: Overall results (``make synth``)

   ===================================== ============================
   Figure                                Value
   ===================================== ============================
   Cells                                 77,555
   Registers                             7,589
   SRAM macros                           16
   Area, macros included                 5.148 mm2
   Area, standard cells only             1.026 mm2
   Area, macros only                     4.122 mm2
   Worst slack, path report (sign-off)   +2.52 ns
   Total negative slack, path report     0.00 ns
   Shortest period, layout estimate      10.83 ns
   ===================================== ============================

4. Worst slack by stage
=======================

The worst path of each pipeline stage in the path report is listed below.
In C1 the AMO path of the two-cycle read-modify-write comes first, because it
holds the macro clock-to-output (8.97 ns), the AMO ALU and the macro data
setup in one cycle. The AMO path is also the worst path of the groups from
registers to a macro input and from a macro to other registers, so it is
listed once. The CSR rows are the paths of the PMP registers, whose region
bounds are loaded one cycle after a CSR write.

.. table:: Worst slack by stage (``make synth``, path report)

   ===== =============================================================== ==========
   Stage Path                                                            Slack (ns)
   ===== =============================================================== ==========
   C0    ``h0_req_op`` to the read address generator of the AXI slave    +2.69
   C0    ``h0_req_op`` to a macro write enable (bank 0)                  +4.02
   C0    ``h0_req_op`` to ``h0_req_ready``, no register                  +5.04
   C1    AMO: macro output, AMO ALU, macro data input (bank 3)           +4.45
   C1    BK address (``crw_agu``) to the store buffer of hart 1          +3.23
   C1    BK index (``crw_agu``) to the load queue of hart 0              +3.82
   C1    macro output to the bank output register (bank 0)               +5.43
   C2    crossbar registers to ``h1_rsp_data``                           +6.07
   C2    bank output register to ``h1_rsp_data``                         +7.13
   CSR   PMP address to region base register of hart 0 (``crw_mpu``)     +2.52
   CSR   ``h0_csr_req_*`` inputs to the PMP address registers            +5.23
   ===== =============================================================== ==========

With the 0.85 ns setup of the architecture in place of the Liberty value, the
AMO path would keep +3.00 ns.

5. Top paths
============

The worst endpoints of the path report fall into the groups listed below,
worst first. Each line gives the worst endpoint of the group.

.. table:: Top paths (``make synth``, path report)

   ==== ============================================ ================================ ==========
   Rank Start                                        End                              Slack (ns)
   ==== ============================================ ================================ ==========
   1    ``u_hart0.u_mpu.pmpaddr_q``                  ``u_hart0.u_mpu.base_q``         +2.52
   2    ``u_hart1.u_mpu.pmpaddr_q``                  ``u_hart1.u_mpu.base_q``         +2.52
   3    ``h0_req_op``                                ``u_axs.u_rd_agen.addr_q``       +2.69
   4    ``h0_req_op``                                ``u_hart0.u_stb.done_q``         +2.75
   5    ``h0_req_op``                                ``u_amo.guard_dwaddr_q``         +2.85
   6    ``h0_req_op``                                ``u_amo.guard_count_q``          +2.88
   7    ``h0_req_op``                                ``u_hart1.u_stb.done_q``         +2.92
   8    ``u_hart0.u_mpu.pmpaddr_q``                  ``u_hart0.u_mpu.top_q``          +2.95
   9    ``h0_req_op``                                ``u_hart0.u_stb.data_q``         +3.00
   ==== ============================================ ================================ ==========

Path 1 and path 2 differ by less than 2 ps. Paths 3 to 7 and path 9 start
at the operation input of hart 0. Path 3 ends in the read address generator
of the AXI slave, paths 5 and 6 in the wait record of the guard in the AMO
unit, and path 7 in the store buffer of hart 1.

6. Netlist reset check
======================

``make synth`` also simulates the synthesized netlist with the cell models of
the PDK, starting with every register unknown. The reset input is held low
for 4 clock cycles with every valid input low and every other input unknown,
and is then released for 32 cycles. Every ready and valid output (13 in all)
must be low while reset is asserted and known after it is released. The check
passed, with 36 samples taken.

7. Netlist tests
================

After the reset check, ``make synth`` runs the top-level tests of
``dv/gate/crw_gate_tests.list`` on the netlist. The testbench is the one of
``make test``, built from ``dv/gate/crw_gate_tb.f`` without the bound checkers
and proof properties, because the units they bind to are flattened in the
netlist. The testbench does not reach into the design hierarchy. Every
register starts unknown, and the cells switch without delay. Each SRAM macro
is simulated by the model in ``dv/gate``, which takes its inputs as they were
just before the clock edge. An enable or address that is unknown at an edge
turns every word it could write unknown, and the output too if it could read.

A netlist test passes by the rule of ``make test``, and the known-issue list
does not apply to it. The tests and their results are listed below.

.. table:: Netlist tests (``make synth``)

   ================ ===== =============================================== ======== ======
   Test             Seed  Traffic                                         Cycles   Result
   ================ ===== =============================================== ======== ======
   random_shared    37    Both harts with AMOs, LR/SC, fences and         4,750    pass
                          squashes, and DMA bursts, in one shared region
   random_shared    38    The same at another seed                        4,762    pass
   amo_contention   24    AMOs at one bank alone, with DMA, with the      4,063    pass
                          other hart and with both
   reset            32    Reset asserted three times inside traffic       1,648    pass
   ================ ===== =============================================== ======== ======

The four tests ran two at a time, and the reference model reported no order
error in any of them. On the netlist of an earlier RTL revision each test
printed the same lines as on the RTL with the same seed, cycle counts and
reference-model counts included. That comparison with the RTL was not
repeated in the release run, and the run times of the tests and of ``make
synth`` were not reported.

Note that the macros see unknown enables at the first two clock edges of
every test. The two-flop reset synchronizer clears the unit registers at the
second edge, so the macro inputs are known from the third edge on, and the
model makes the macro contents unknown before the first write. Every macro
reported two accesses with an unknown enable or address in each test, and
none after that. With the macro model of the PDK in place of the one in
``dv/gate``, ``random_shared`` at seed 37 printed the same lines on the
netlist of an earlier RTL revision. That run was not repeated.

The netlist also ran every test of ``dv/tests/tests.list`` (46 tests) with
``make synth GATE_TESTS=dv/tests/tests.list``, outside the normal run. All 46
passed in about 4 minutes after synthesis, two at a time, and each printed
the same lines, measured figures included, as in ``make test``. This run was
made on the netlist of an earlier RTL revision and was not repeated on the
final one.

8. Layout
=========

The whole design is placed and routed by ``make pnr`` with the stock
OpenROAD flow scripts and their IHP SG13G2 platform. The flow starts from the
netlist of ``make synth`` and reads the same constraints, with the layout
settings of ``syn/config.mk``. The floorplan is listed below.

.. table:: Floorplan (``make pnr``)

   ===================== ==============================================================
   Item                  Value
   ===================== ==============================================================
   Die                   3600 um x 1940 um (6.98 mm2)
   Core                  20 um inside the die, 6.741 mm2 after snapping to the rows
   Macros                16 ``RM_IHPSG13_1P_4096x16_c3_bm_bist``, two rows of eight,
                         the two macros of a bank side by side
   Lower row             Banks 0 to 3, mirrored (MX) so that the pins face the channel
   Upper row             Banks 4 to 7 (R0), pins facing the channel
   Channel               600 um of standard-cell rows between the rows of macros
   Macro halo            20 um, in which the rows are cut
   Ports                 Left and right die edges beside the channel
   Power grid            Ring, straps and rails of the platform on Metal1, TopMetal1
                         and TopMetal2. Metal5 straps over each macro join its
                         Metal4 pins ``VDD!`` and ``VDDARRAY!`` (to VDD) and ``VSS!``
                         (to VSS), and reach the TopMetal1 straps.
   Signal layers         Metal2 to Metal5
   Corners               slow (1.08 V, 125 C) and fast (1.32 V, -40 C, macro -55 C)
   Hold repair           0.2 ns margin, after clock tree synthesis, on the global
                         routes, and on the detailed routes with extracted wires
   Cell timing           Liberty views of the PDK, as in synthesis
   ===================== ==============================================================

Every bank has its own AMO ALU in ``crw_amo``, and the AMO path (macro
clock-to-output, ALU, macro data setup) holds no register, so the placer is
free to put each ALU in the channel beside its bank. In the routed layout
of the release run the crossbar registers lie in the middle of the channel
(x from 1650 um to 1905 um), the registers of hart 1 to the left and those of
hart 0 to the right. The outer banks lie about 1.5 mm from the crossbar.

The reset synchronizer drives the asynchronous clear of every unit flop.
From clock tree synthesis on, the timer follows the clear arcs of the flops,
so a reset that asserts is timed through the cleared flops to every register
and SRAM pin, and the repair steps see these paths. Before clock tree
synthesis the reset net is unbuffered, and the clear arcs are not followed.
Recovery and removal are checked at every stage. The
first layout, made with the older cell Liberty views of the flow's platform,
did not follow the clear arcs. Timed afterwards with the clear arcs, its reset
net had been buffered as a chain of some thirty buffers (7 ns), and the path
from the synchronizer through a clear to an SRAM address pin missed setup by
1.86 ns at the slow corner. No RTL change was needed.

Hold is repaired to a margin of 0.2 ns at both corners. The stock flow does
this after clock tree synthesis and on the global routes, with wires
estimated from the global routes. In a layout of an earlier RTL revision,
that estimate was about 0.1 ns more favourable on the AXI write data inputs
than the extracted wires of the routed layout at the fast corner, so these
paths ended under the margin (+0.085 ns). A further repair on the global
routes alone, run last in that stage, still gave +0.079 ns after routing.
These two attempts were made on that earlier layout and were not repeated. The layout therefore repairs hold once more
after detailed routing (``syn/route_hold.tcl``). The routed wires are
extracted with the platform's rules, the repair runs on them, the changed
cells are legalized, the changed nets get new global routes, their detailed
wires are removed, and the router runs again. In the release run of
``make pnr`` this step found 194 ends under the margin and added 3,159 hold
buffers, and the router ended with no violation.

9. Layout results
=================

The sign-off of ``make pnr`` requires every net routed, no violation left by
the router, and no negative setup or hold slack at the slow and the fast
corner at the 15.6 ns period, with clocks propagated through the clock tree
and wires extracted from the routed layout. The figures of this document come
from the release run of ``make pnr``, which passed this sign-off. The overall
results of the layout are listed below.

.. table:: Overall layout results (``make pnr``)

   ===================================== ========================================
   Figure                                Value
   ===================================== ========================================
   Routed nets                           103,467
   Unrouted nets                         0
   Router DRC violations                 0
   Core area                             6.741 mm2
   Utilization, macros included          80.2 %
   Cells, macros included                102,868
   Hold buffers added after routing      3,159
   Flow run time (3 threads)             262 s, sum of the flow's stages
   Run time of ``make pnr``              586 s, synthesis and checks included
   ===================================== ========================================

The cell count includes the clock tree, the buffers and the hold buffers
added by the layout, and leaves out fill cells. The run times were measured
on a machine that was running other jobs at the same time. The timing
figures of each corner are listed below.

.. table:: Timing by corner (``make pnr``)

   ===================================== ========== ==========
   Figure                                Slow       Fast
   ===================================== ========== ==========
   Worst setup slack                     +1.97 ns   +5.58 ns
   Total negative setup slack            0.00 ns    0.00 ns
   Worst hold slack                      +0.55 ns   +0.21 ns
   Total negative hold slack             0.00 ns    0.00 ns
   Worst recovery slack                  +8.99 ns   +12.65 ns
   Worst removal slack                   +1.11 ns   +0.26 ns
   ===================================== ========== ==========

The worst hold slack is above the 0.2 ns margin of the hold repair at both
corners.

10. Worst paths by corner
=========================

The three worst paths of each check and corner are listed below.

.. table:: Worst paths (``make pnr``)

   ====== ====== ============================================ ============================================ ==========
   Corner Check  Start                                        End                                          Slack (ns)
   ====== ====== ============================================ ============================================ ==========
   slow   setup  ``g_bank[4]`` macro 1 ``A_DOUT[7]`` (AMO)    ``g_bank[4]`` macro 0 ``A_DIN[0]``           +1.97
   slow   setup  clear of ``u_hart1.u_stb.head_ptr_q[0]``     ``u_hart1.u_agu.bk_kind_q[1]``               +2.02
   slow   setup  ``g_bank[7]`` macro 0 ``A_DOUT[6]`` (AMO)    ``g_bank[7]`` macro 1 ``A_DIN[5]``           +2.04
   fast   setup  ``rst_ni``                                   ``s_axi_rvalid``                             +5.58
   fast   setup  ``rst_ni``                                   ``h1_req_ready``                             +5.64
   fast   setup  ``rst_ni``                                   ``h1_csr_rsp_valid``                         +5.76
   slow   hold   ``s_axi_wdata[45]``                          ``u_axs.wb_data[0][45]``                     +0.55
   slow   hold   ``s_axi_wdata[20]``                          ``u_axs.wb_data[0][20]``                     +0.57
   slow   hold   ``s_axi_wdata[40]``                          ``u_axs.wb_data[0][40]``                     +0.57
   fast   hold   ``u_hart0.u_mpu.pmpaddr_q[6][10]``           ``u_hart0.u_mpu.pmpaddr_q[6][10]``           +0.21
   fast   hold   ``u_axs.awq_addr[2][18]``                    ``u_axs.awq_addr[2][18]``                    +0.21
   fast   hold   ``u_axs.awq_addr[3][31]``                    ``u_axs.awq_addr[3][31]``                    +0.22
   ====== ====== ============================================ ============================================ ==========

The first and third setup paths at the slow corner are the AMO write of the
second RMW cycle. The clock-to-output of the macro takes 8.95 ns of the
13.89 ns of the worst path, which runs from output bit 7 of macro 1 to data
input bit 0 of macro 0 in bank 4. A hold delay cell of 0.65 ns lies on this
path. The AMO path kept
+4.45 ns in the path report of synthesis, with ideal clocks and wire loads by
fan-out. The second path is a reset that asserts, timed from the reset
synchronizer through the clear of a store-buffer pointer of hart 1. The worst
setup paths at the fast corner run from the reset input to outputs. The worst
hold paths at the slow corner run from the AXI write data inputs to the write
buffer of the AXI slave. At the fast corner they are hold loops, each from a
register back to itself, in the PMP address registers of hart 0 and in the
AXI write address queue. No AXI write data path is among the worst hold paths
of the fast corner.

11. Hold on macro pins
======================

Hold is checked on each of the 752 address, data, mask and enable pins of
the 16 macros (47 a macro) at both corners. ``make pnr`` fails when a pin is
missing from the report. The worst hold slack of each pin group is listed
below.

.. table:: Hold slack on macro pins (``make pnr``)

   ========== ====== ========== ==========
   Pins       Count  Slow (ns)  Fast (ns)
   ========== ====== ========== ==========
   ``A_DIN``  256    +0.90      +0.22
   ``A_ADDR`` 192    +0.89      +0.23
   ``A_BM``   256    +0.94      +0.24
   ``A_MEN``  16     +1.24      +0.29
   ``A_WEN``  16     +1.07      +0.23
   ``A_REN``  16     +1.11      +0.26
   ========== ====== ========== ==========

12. Reset path
==============

The path from the reset synchronizer through the flop clears to the SRAM
pins is reported on its own, with setup at both corners and hold at both
corners. Recovery and removal are checked at the clear of every flop. The
worst paths are listed below.

.. table:: Reset timing (``make pnr``)

   ============================== ====== ============================================== ==========
   Check                          Corner Worst path                                     Slack (ns)
   ============================== ====== ============================================== ==========
   Reset to SRAM pins, setup      slow   clear of ``u_hart1.u_stb.head_ptr_q`` to       +2.35
                                         ``g_bank[3]`` macro 0 ``A_ADDR[11]``
   Reset to SRAM pins, setup      fast   clear of ``u_hart1.u_stb.head_ptr_q`` to       +9.78
                                         ``g_bank[3]`` macro 0 ``A_ADDR[11]``
   Reset to SRAM pins, hold       slow   clear of ``u_hart0.u_ldq.need_q`` to           +3.36
                                         ``g_bank[1]`` macro 1 ``A_ADDR[9]``
   Reset to SRAM pins, hold       fast   clear of ``u_hart0.u_ldq.need_q`` to           +1.20
                                         ``g_bank[1]`` macro 1 ``A_ADDR[9]``
   Recovery                       slow   ``u_hart1.u_ldq.addr_q``                       +8.99
   Recovery                       fast   ``u_hart1.u_ldq.addr_q``                       +12.65
   Removal                        slow   ``u_hart0.u_mpu.pmpaddr_q``                    +1.11
   Removal                        fast   ``u_hart0.u_mpu.pmpaddr_q``                    +0.26
   ============================== ====== ============================================== ==========

At the slow corner the clear of the worst recovery path is reached 7.08 ns
after the clock edge, against 8.90 ns for the latest clear in the first
layout.

13. Routed netlist checks
=========================

The routed netlist is proved equal to the RTL by the equivalence checker,
with the 16 macros compared at their pins. The reference is the RTL with
``SYNTHESIS`` defined, and only exit status 0 of the checker passes. In the
release run the check passed (exit 0) in 73 seconds. What the pass claims is listed below.

.. table:: Claims of the equivalence check (``make pnr``)

   ============================== ==============================================================
   Item                           Claim
   ============================== ==============================================================
   Outputs                        From each power-up state of the netlist, equal to the RTL
                                  started in some power-up state, for every input sequence
   Registers                      Not paired one to one, so merged, copied or moved
                                  registers are allowed
   Unknown values of the RTL      The netlist agrees whatever value an x of the RTL holds
   Macros                         Compared at their pins alone, 16 in all
   Clock and reset controls       Their form and logic that cancels are not checked, and the
                                  glitch guard is a best-effort check
   ============================== ==============================================================

A proof with registers paired one to one was tried once, outside ``make
pnr``, on the synthesized netlist of an earlier RTL revision. It was not
repeated on the release netlist. Paired as it stands, the reference has 66
constant register bits, 36 that no output depends on and 2 that synthesis
merged into one, and none of them has a partner in the netlist, so the
checker gave no answer. The checker's option for registers that nothing
reads works only with registers unpaired. The attempt therefore trimmed a
copy of the reference (not the RTL) with Yosys: flip-flops split into bits,
constant bits replaced by their constants, and flip-flops outside the input
cone of the outputs removed. That took the reference from 7,690 to 7,605
register bits, but the checker again gave no answer (exit 2). The trim found
16 bits constant that the netlist still holds as registers, the cone step
removed none of the 36 unread bits, and one merged pair was left. The paired
proof was not run on the routed netlist.

The netlist reset check of section 6 is also run on the routed netlist, with
the same testbench. In the release run it passed, with 36 samples taken.

14. Checks not run
==================

The following checks were not run:

- A complete design rule check and LVS of the merged GDS. The router reports
  no violation, and the power grid analysis of the flow finds every shape of
  VDD and VSS connected. The PDK's own KLayout rule check (its rule tables,
  its additional rules and its density rules, in deep mode, with the macros
  as the PDK provides them) and its LVS were started by hand with
  ``syn/drc_lvs.py`` on the merged GDS of an earlier layout, made from an
  earlier RTL revision before the hold repair on the detailed routes was
  added. They were not repeated on the layout of the release run. Both ran at the lowest priority on a shared machine, and both were stopped
  after 1 h 44 min. The LVS netlist is the routed netlist written as CDL by
  the flow, with the PDK's cell and macro netlists.
- The LVS had extracted every device of the layout and had not finished the
  comparison when it was stopped, so it gave no result.
- The additional rules of the PDK were stopped after 41 minutes without a
  result, so that the rule tables could start. Nine rule tables finished
  (Activ, Activ filler, ContBar, GatPoly, GatPoly filler, NPN substrate tie,
  NWell, PWell block and Schottky diode), all with no violation. Cont and
  ThickGateOx were running when the check was stopped, and the others were
  not reached. The density rules finished with 83 violations, all of the
  kind expected with no fill inserted: the global density of Activ, Metal1
  to Metal5, TopMetal1 and TopMetal2 (one each), and the local density of
  Metal2 to Metal5 (75).
- Crosstalk, and IR drop with switching activity.
- A top-level test with traffic on the routed netlist. The netlist tests of
  section 7 run on the synthesized netlist, and the reset check is the only
  simulation of the routed netlist.
- The bound checkers and proof properties on a netlist, and a netlist
  simulation with cell or wire delays.
