=============================================
Crowthorne-LSU synthesis and layout results
=============================================

1. Slow-corner synthesis
========================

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
   Cells                                 78,145
   Registers                             7,586
   SRAM macros                           16
   Area, macros included                 5.147 mm2
   Area, standard cells only             1.025 mm2
   Area, macros only                     4.122 mm2
   Worst slack, path report (sign-off)   +1.88 ns
   Total negative slack, path report     0.00 ns
   Shortest period, layout estimate      10.79 ns
   ===================================== ============================

4. Worst slack by stage
=======================

The worst path of each pipeline stage in the path report is listed below.
In C1 the AMO path of the two-cycle read-modify-write comes first, because it
holds the macro clock-to-output (8.97 ns), the AMO ALU and the macro data
setup in one cycle. The CSR rows are the paths of the PMP registers, whose
region bounds are loaded one cycle after a CSR write.

.. table:: Worst slack by stage (``make synth``, path report)

   ===== =============================================================== ==========
   Stage Path                                                            Slack (ns)
   ===== =============================================================== ==========
   C0    ``h1_req_op`` to the store-buffer state of hart 0               +3.00
   C0    request inputs to a macro write enable (bank 2)                 +4.09
   C0    registers to a macro address input (bank 2)                     +4.57
   C0    ``h1_req_op`` to ``h1_req_ready``, no register                  +4.73
   C1    AMO: macro output, AMO ALU, macro data input (bank 6)           +4.58
   C1    BK address (``crw_agu``) to the store buffer of hart 0          +3.15
   C1    BK index (``crw_agu``) to the load queue of hart 1              +3.61
   C1    macro output to the bank output register (bank 5)               +5.42
   C2    crossbar registers to ``h1_rsp_data``                           +5.89
   C2    bank output register to ``h0_rsp_data``                         +7.05
   CSR   PMP address to region base register of hart 1 (``crw_mpu``)     +1.88
   CSR   ``h1_csr_req_*`` inputs to the PMP address registers            +5.93
   ===== =============================================================== ==========

With the 0.85 ns setup of the architecture in place of the Liberty value, the
AMO path would keep +3.06 ns.

5. Top paths
============

The worst endpoints of the path report fall into the groups listed below,
worst first. Each line gives the worst endpoint of the group.

.. table:: Top paths (``make synth``, path report)

   ==== ============================================ ================================ ==========
   Rank Start                                        End                              Slack (ns)
   ==== ============================================ ================================ ==========
   1    ``u_hart1.u_mpu.pmpaddr_q``                  ``u_hart1.u_mpu.base_q``         +1.88
   2    ``u_hart1.u_mpu.pmpaddr_q``                  ``u_hart1.u_mpu.top_q``          +2.46
   3    ``u_hart0.u_mpu.pmpaddr_q``                  ``u_hart0.u_mpu.base_q``         +2.59
   4    ``u_hart0.u_mpu.pmpaddr_q``                  ``u_hart0.u_mpu.top_q``          +2.78
   5    ``h1_req_op``                                ``u_hart0.u_stb.done_q``         +3.00
   6    ``u_hart0.u_agu.bk_addr_q``                  ``u_hart0.u_stb.tail_ptr_q``     +3.15
   7    ``h1_req_op``                                ``u_hart1.u_stb.done_q``         +3.31
   8    ``h1_req_op``                                ``u_hart0.u_stb.head_ptr_q``     +3.35
   9    ``h1_req_op``                                ``u_axs.rb_pend``                +3.39
   ==== ============================================ ================================ ==========

Paths 5 and 8 start at the request port of hart 1 and end in the state of
hart 0, and path 9 ends in the read buffer of the AXI slave. The two harts and
the AXI slave meet only at the crossbar, so these paths pass through the bank
arbitration in C0.

6. Netlist reset check
======================

``make synth`` also simulates the synthesized netlist with the cell models of
the PDK, starting with every register unknown. The reset input is held low
for 4 clock cycles with every valid input low and every other input unknown,
and is then released for 32 cycles. Every ready and valid output (13 in all)
must be low while reset is asserted and known after it is released. The check
passed.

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
   random_shared    37    Both harts with AMOs, LR/SC, fences and         4,745    pass
                          squashes, and DMA bursts, in one shared region
   random_shared    38    The same at another seed                        4,732    pass
   amo_contention   24    AMOs at one bank alone, with DMA, with the      4,063    pass
                          other hart and with both
   reset            32    Reset asserted three times inside traffic       1,650    pass
   ================ ===== =============================================== ======== ======

Each test printed the same lines on the netlist as on the RTL with the same
seed, cycle counts and reference-model counts included. The four tests take
about 10 seconds, two at a time, and the whole of ``make synth`` about one
minute.

Note that the macros see unknown enables at the first two clock edges of
every test. The two-flop reset synchronizer clears the unit registers at the
second edge, so the macro inputs are known from the third edge on, and the
model makes the macro contents unknown before the first write. No unknown
enable or address was seen after that. With the macro model of the PDK in
place of the one in ``dv/gate``, ``random_shared`` at seed 37 printed the same
lines on the netlist of an earlier RTL revision. That run was not repeated.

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
free to put each ALU in the channel beside its bank. The placer put the
crossbar registers in the middle of the channel (x from 1700 um to 1970 um),
the registers of hart 0 to the left and those of hart 1 to the right. The
outer banks lie about 1.5 mm from the crossbar.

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
estimated from the global routes. On the AXI write data inputs that estimate
was about 0.1 ns more favourable than the extracted wires of the routed
layout at the fast corner, so these paths ended under the margin (+0.085 ns).
A further repair on the global routes alone, run last in that stage, still
gave +0.079 ns after routing. The layout therefore repairs hold once more
after detailed routing (``syn/route_hold.tcl``). The routed wires are
extracted with the platform's rules, the repair runs on them, the changed
cells are legalized, the changed nets get new global routes, their detailed
wires are removed, and the router runs again. In the ``make pnr`` run this
step added 3,452 hold buffers (224 ends were under the margin), and the
router ended with no violation.

9. Layout results
=================

The sign-off of ``make pnr`` requires every net routed, no violation left by
the router, and no negative setup or hold slack at the slow and the fast
corner at the 15.6 ns period, with clocks propagated through the clock tree
and wires extracted from the routed layout. The overall results of the
layout are listed below.

.. table:: Overall layout results (``make pnr``)

   ===================================== ========================================
   Figure                                Value
   ===================================== ========================================
   Routed nets                           102,828
   Unrouted nets                         0
   Router DRC violations                 0
   Core area                             6.741 mm2
   Utilization, macros included          80.1 %
   Cells, macros included                102,231
   Hold buffers added after routing      3,452
   Flow run time (3 threads)             180 s, sum of the flow's stages
   Run time of ``make pnr``              410 s, synthesis and checks included
   ===================================== ========================================

The cell count includes the clock tree, the buffers and the hold buffers
added by the layout, and leaves out fill cells. The timing figures of each
corner are listed below.

.. table:: Timing by corner (``make pnr``)

   ===================================== ========== ==========
   Figure                                Slow       Fast
   ===================================== ========== ==========
   Worst setup slack                     +2.55 ns   +5.61 ns
   Total negative setup slack            0.00 ns    0.00 ns
   Worst hold slack                      +0.64 ns   +0.22 ns
   Total negative hold slack             0.00 ns    0.00 ns
   Worst recovery slack                  +10.09 ns  +13.10 ns
   Worst removal slack                   +1.10 ns   +0.28 ns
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
   slow   setup  ``g_bank[7]`` macro 0 ``A_DOUT[2]`` (AMO)    ``g_bank[7]`` macro 0 ``A_DIN[15]``          +2.55
   slow   setup  ``g_bank[0]`` macro 0 ``A_DOUT[1]`` (AMO)    ``g_bank[0]`` macro 0 ``A_DIN[6]``           +2.57
   slow   setup  ``g_bank[3]`` macro 0 ``A_DOUT[15]`` (AMO)   ``g_bank[3]`` macro 1 ``A_DIN[15]``          +2.65
   fast   setup  ``h0_req_addr[0]``                           ``h0_req_ready``                             +5.61
   fast   setup  ``h1_req_op[2]``                             ``h1_req_ready``                             +5.95
   fast   setup  ``rst_ni``                                   ``h0_rsp_valid``                             +6.13
   slow   hold   ``s_axi_rready``                             ``u_axs.rb_head_q``                          +0.64
   slow   hold   ``h0_sd_valid``                              ``u_hart0.u_stb.dv_q``                       +0.66
   slow   hold   ``h0_sd_valid``                              ``u_hart0.u_stb.data_q``                     +0.71
   fast   hold   ``u_axs.awq_addr[2][22]``                    ``u_axs.awq_addr[2][22]``                    +0.22
   fast   hold   ``u_axs.awq_addr[1][17]``                    ``u_axs.awq_addr[1][17]``                    +0.22
   fast   hold   ``u_axs.awq_addr[3][22]``                    ``u_axs.awq_addr[3][22]``                    +0.22
   ====== ====== ============================================ ============================================ ==========

The worst setup paths at the slow corner are the AMO write of the second RMW
cycle. The clock-to-output of the macro takes 8.95 ns of the 13.21 ns of the
worst path, which runs from bit 2 of the low half of the word to the data
input of bit 15 of the same half. The AMO path kept +4.58 ns in the path
report of synthesis, with ideal clocks and wire loads by fan-out. The worst
hold paths at the slow corner start at inputs. At the fast corner they are the
hold loops of the AXI write address queue, each from a register back to
itself. The AXI write data paths, which were the worst before hold was
repaired on the detailed routes, now keep more than 0.2 ns.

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
   ``A_DIN``  256    +0.96      +0.25
   ``A_ADDR`` 192    +0.96      +0.25
   ``A_BM``   256    +0.99      +0.26
   ``A_MEN``  16     +1.16      +0.29
   ``A_WEN``  16     +1.06      +0.25
   ``A_REN``  16     +1.15      +0.29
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
   Reset to SRAM pins, setup      slow   clear of ``u_hart0.u_stb.committed_q`` to      +3.17
                                         ``g_bank[3]`` macro 0 ``A_ADDR[6]``
   Reset to SRAM pins, setup      fast   clear of ``u_hart0.u_stb.committed_q`` to      +10.18
                                         ``g_bank[3]`` macro 1 ``A_ADDR[6]``
   Reset to SRAM pins, hold       slow   clear of ``g_bank[3].u_bank.rmw_active_q`` to  +3.31
                                         ``g_bank[3]`` macro 1 ``A_DIN[0]``
   Reset to SRAM pins, hold       fast   clear of ``u_hart1.u_stb.mask_q`` to           +1.21
                                         ``g_bank[5]`` macro 1 ``A_BM[6]``
   Recovery                       slow   ``u_hart0.u_mpu.cfg_q``                        +10.09
   Recovery                       fast   ``u_hart0.u_mpu.cfg_q``                        +13.10
   Removal                        slow   ``u_axs.rb_data``                              +1.10
   Removal                        fast   ``u_axs.rb_data``                              +0.28
   ============================== ====== ============================================== ==========

At the slow corner the clear of the worst recovery path is reached 6.02 ns
after the clock edge, against 8.90 ns for the latest clear in the first
layout.

13. Routed netlist checks
=========================

The routed netlist is proved equal to the RTL by the equivalence checker,
with the 16 macros compared at their pins. The reference is the RTL with
``SYNTHESIS`` defined, and only exit status 0 of the checker passes. The check
passed in about 100 seconds. What the pass claims is listed below.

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
pnr``, on the synthesized netlist. Paired as it stands, the reference has 66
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
the same testbench, and passed.

14. Checks not run
==================

The following checks were not run:

- A complete design rule check and LVS of the merged GDS. The router reports
  no violation, and the power grid analysis of the flow finds every shape of
  VDD and VSS connected. The PDK's own KLayout rule check (its rule tables,
  its additional rules and its density rules, in deep mode, with the macros
  as the PDK provides them) and its LVS were started by hand with
  ``syn/drc_lvs.py`` on the merged GDS of a layout made before the hold
  repair on the detailed routes was added. The layout then differed from the
  one of section 9 only by those hold buffers and the routes they changed.
  Both ran at the lowest priority on a shared machine, and both were stopped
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
