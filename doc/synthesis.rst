=============================================
Crowthorne-LSU synthesis and layout results
=============================================

1. Slow-corner synthesis
========================

Every figure of this document was measured on the SECDED design, with 24
SRAM macros. Each of the eight banks holds two
``RM_IHPSG13_1P_4096x16_c3_bm_bist`` macros for the data and one
``RM_IHPSG13_1P_4096x8_c3_bm_bist`` macro for the seven check bits. All
figures come from one run of ``make synth pnr`` on one RTL revision, except
where a section names another run.

The whole design (``crw_top`` with both harts, the crossbar, eight banks, the
AMO unit, the ECC unit and the AXI slave) is synthesized by ``make synth`` at
the slow corner of IHP SG13G2 (1.08 V, 125 C), with the Liberty and LEF views
of both macros. The constraints are those of ``syn/crw_top.sdc``: a 15.6 ns
clock with 0.3 ns of uncertainty, and maximum and minimum delays on every
input and output, set per port group (hart ports, CSR ports, AXI slave and
reset). Every group has a maximum delay of 4.0 ns, a minimum input delay of
0.4 ns and a minimum output delay of 0.2 ns. The constraints hold no timing
exception. The build aims for speed rather than area, so paths are made
faster than the clock needs wherever the tool can. The tool and its options
are given in ``tools/``.

2. Sign-off figure
==================

The sign-off figure is the worst setup slack of the path report, timed at the
15.6 ns period of the constraints with ideal clocks and wire loads by fan-out.
``make synth`` fails when this figure is negative or missing. The layout
estimate of the synthesis run (wires from the technology LEF, clock tree and
port buffers) is kept as a second check, and ``make synth`` also fails when
it gives a period longer than the clock.

Note that the slow-corner Liberty views of both macros give a negative setup
on the data, mask and address inputs (``A_DIN``, ``A_BM`` and ``A_ADDR``) and
a setup of -0.22 ns to +0.97 ns, by slew, on ``A_WEN`` and ``A_MEN``. The path report
uses these values, whereas the architecture budgets 0.85 ns of setup for
every macro input.

3. Overall results
==================

The overall results of ``make synth`` are listed below.

.. table:: Overall results (``make synth``)

   ===================================== ============================
   Figure                                Value
   ===================================== ============================
   Cells                                 93,863
   Registers                             9,731
   SRAM macros                           24 (16 of 4096x16, 8 of 4096x8)
   Area, macros included                 6.552 mm2
   Area, standard cells only             1.259 mm2
   Area, macros only                     5.293 mm2
   Worst slack, path report (sign-off)   +0.85 ns
   Total negative slack, path report     0.00 ns
   Shortest period, layout estimate      12.47 ns
   ===================================== ============================

The layout estimate puts its latest path from a data macro output through the
decoder to the write-back register of bank 3.

4. Worst slack by stage
=======================

The worst path of each pipeline stage in the path report is listed below.
The three bank paths of the design review (item S-5) come first. The write
grant path runs from a fill register through the lane select, the merge or
the AMO ALU of ``crw_amo``, the write data select and the encoder to a data
input of the check-bit macro. The C0 encode path runs from the arbitration
inputs of the crossbar (the request of a hart or the state of its load
queue), through the grant, the lane select and the encoder, to the same
inputs. The C1 decode path runs from the clock of a macro through its
clock-to-output and the decoder to the bank output register or a fill
register. The CSR rows are the paths of the PMP registers, whose region
bounds are loaded one cycle after a CSR write.

.. table:: Worst slack by stage (``make synth``, path report)

   ===== =============================================================== ==========
   Stage Path                                                            Slack (ns)
   ===== =============================================================== ==========
   C0    Write grant: fill register of bank 1, merge or AMO ALU,         +9.50
         encoder, check-bit macro ``A_DIN[6]``
   C0    Encode: ``h1_req_op[4]``, arbitration, encoder, check-bit        +1.36
         macro ``A_DIN[5]`` (bank 1)
   C0    Encode: load queue state of hart 1 (``u_ldq.state_q``),         +1.82
         arbitration, encoder, check-bit macro ``A_DIN[5]`` (bank 5)
   C1    Decode: macro output, decoder, bank output register (bank 1)    +2.83
   C1    Decode: macro output, decoder, fill register UE flag (bank 0)   +2.32
   C1    Macro output, decoder, write-back register row (bank 7)         +2.02
   C0    ``rst_ni``, CSR port gating, UE counter of ``crw_ecc``           +0.85
   C0    ``h0_req_op[1]`` to ``h0_req_ready``, no register               +4.14
   C1    BK address (``crw_agu``) to the store buffer tail of hart 1     +0.91
   C1    BK address (``crw_agu``) to the load queue of hart 1            +2.85
   C2    crossbar return registers to ``h0_rsp_data``                    +5.52
   C2    bank output register to ``h0_rsp_data``                         +7.15
   CSR   PMP address to region base register of hart 0 (``crw_mpu``)     +1.62
   CSR   ``h1_csr_req_addr`` to the UE counter of ``crw_ecc``            +1.07
   ===== =============================================================== ==========

The write grant path no longer holds the macro clock-to-output, so it keeps a
wide margin. In release 1.0 the AMO path (macro output, AMO ALU, macro data
input) was the worst C1 path of the path report (+4.45 ns), and the path from
a macro output to the bank output register kept +5.43 ns, which fell to
+2.83 ns with the decoder. The encode paths are set by the
arbitration, which reaches the encoder only after the grant has selected the
lane data.

5. Top paths
============

The worst endpoints of the path report fall into the groups listed below,
worst first. Each line gives the worst endpoint of the group.

.. table:: Top paths (``make synth``, path report)

   ==== ============================================ ================================= ==========
   Rank Start                                        End                               Slack (ns)
   ==== ============================================ ================================= ==========
   1    ``rst_ni``                                   ``u_ecc.ue_count_q``              +0.85
   2    ``u_hart1.u_agu.bk_addr_q``                  ``u_hart1.u_stb.tail_ptr_q``      +0.91
   3    ``rst_ni``                                   ``u_ecc.ce_count_q``              +1.03
   4    ``h1_req_op``                                ``g_bank[6].u_bank.fill_data_q``  +1.33
   5    ``h1_req_op``                                ``g_bank[1]`` check-bit macro     +1.36
                                                     ``A_DIN``
   6    ``u_hart1.u_agu.bk_addr_q``                  ``u_hart1.u_stb.data_q``          +1.41
   7    ``h1_req_op``                                ``g_bank[6].u_bank.fill_ue_q``    +1.42
   8    ``u_hart1.u_ldq.state_q``                    ``g_bank[0].u_bank.fill_data_q``  +1.46
   9    ``u_hart1.u_agu.bk_addr_q``                  ``u_hart1.u_stb.done_q``          +1.56
   10   ``u_hart0.u_mpu.pmpaddr_q``                  ``u_hart0.u_mpu.base_q``          +1.62
   ==== ============================================ ================================= ==========

Paths 1 and 3 start at the reset input, which gates the ready outputs of the
CSR ports, and end in the saturating error counters of ``crw_ecc`` through a
CSR write of the counter register and the counter adder. Paths 4, 7 and 8 end
in a fill register, which takes the data of a macro write to its row in the
grant cycle.

6. Netlist reset check
======================

``make synth`` also simulates the synthesized netlist with the cell models of
the PDK, both macro models of the PDK included, starting with every register
unknown. The reset input is held low for 4 clock cycles with every valid
input low and every other input unknown, and is then released for 32 cycles.
Every ready and valid output (13 in all) must be low while reset is asserted
and known after it is released. The check passed, with 36 samples taken.

7. Netlist tests
================

After the reset check, ``make synth`` runs the top-level tests of
``dv/gate/crw_gate_tests.list`` on the netlist. The testbench is the one of
``make test``, built from ``dv/gate/crw_gate_tb.f`` without the bound checkers
and proof properties, because the units they bind to are flattened in the
netlist. The testbench does not reach into the design hierarchy. Every
register starts unknown, and the cells switch without delay. Each SRAM macro
is simulated by the model of its size in ``dv/gate``.

A netlist test passes by the rule of ``make test``, and the known-issue list
does not apply to it. The tests and their results are listed below.

.. table:: Netlist tests (``make synth``)

   ================ ===== ======== ======
   Test             Seed  Cycles   Result
   ================ ===== ======== ======
   random_shared    37    9,081    pass
   random_shared    38    8,942    pass
   amo_contention   24    8,740    pass
   reset            32    5,702    pass
   ecc_gate         41    12,497   pass
   ================ ===== ======== ======

The five tests ran two at a time, and the reference model reported no order
error in any of them. In each test each of the 24 macros reported two
accesses with an unknown enable or address, and none reported more. The
netlist tests were not compared
with the same tests on the RTL in this run.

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
   Die                   4590 um x 1940 um (8.90 mm2)
   Core                  20 um inside the die, 8.616 mm2 after snapping to the rows
   Macros                16 ``RM_IHPSG13_1P_4096x16_c3_bm_bist`` and 8
                         ``RM_IHPSG13_1P_4096x8_c3_bm_bist``, two rows of four banks
   Bank                  Data macro 0, check-bit macro and data macro 1 side by
                         side, 10 um apart, 1090 um wide. Banks are 30 um apart.
   Lower row             Banks 0 to 3, mirrored (MX) so that the pins face the channel
   Upper row             Banks 4 to 7 (R0), pins facing the channel
   Channel               600 um of standard-cell rows between the rows of macros
   Macro halo            20 um, in which the rows are cut
   Ports                 Left and right die edges beside the channel
   Power grid            Ring, straps and rails of the platform on Metal1, TopMetal1
                         and TopMetal2. Metal5 straps over each macro of both sizes
                         join its Metal4 pins ``VDD!`` and ``VDDARRAY!`` (to VDD) and
                         ``VSS!`` (to VSS), and reach the TopMetal1 straps.
   Signal layers         Metal2 to Metal5
   Corners               slow (1.08 V, 125 C) and fast (1.32 V, -40 C, macro -55 C)
   Hold repair           0.2 ns margin, after clock tree synthesis, on the global
                         routes, and on the detailed routes with extracted wires
   Cell timing           Liberty views of the PDK, as in synthesis
   ===================== ==============================================================

The die is 990 um wider than in release 1.0, to take the check-bit macros,
and has the same height. The check-bit macro sits between the two data
macros of its bank, so that the encoder and decoder of the bank are close to
all three. A reading of the routed database outside ``make pnr`` found the
crossbar registers between x = 2550 um and 2940 um (10th to 90th
percentile), the registers of hart 1 to the left (median x = 1190 um), those
of hart 0 to the right (median x = 3540 um) and those of the AXI slave near
the right edge. Banks 0 and 4 lie about 2.1 mm from the crossbar, and banks
3 and 7 about 1.2 mm.

The reset synchronizer drives the asynchronous clear of every unit flop.
From clock tree synthesis on, the timer follows the clear arcs of the flops,
so a reset that asserts is timed through the cleared flops to every register
and SRAM pin, and the repair steps see these paths. Before clock tree
synthesis the reset net is unbuffered, and the clear arcs are not followed.
Recovery and removal are checked at every stage.

Hold is repaired to a margin of 0.2 ns at both corners. The stock flow does
this after clock tree synthesis and on the global routes, with wires
estimated from the global routes. In a layout of an earlier RTL revision of
release 1.0, that estimate was about 0.1 ns more favourable on the AXI write
data inputs than the extracted wires of the routed layout at the fast corner,
so these paths ended under the margin. The layout therefore repairs hold once
more after detailed routing (``syn/route_hold.tcl``). The routed wires are
extracted with the platform's rules, the repair runs on them, the changed
cells are legalized, the changed nets get new global routes, their detailed
wires are removed, and the router runs again. The hold repairs of the run
are listed below.

.. table:: Hold repair (``make pnr``)

   ============================== ============== ==============
   Step                           Ends repaired  Buffers added
   ============================== ============== ==============
   After clock tree synthesis     9,899          16,676
   On the global routes           5,148          4,952
   On the detailed routes         80             2,759
   ============================== ============== ==============

Most of these buffers sit on paths from the inputs, whose minimum delay of
0.4 ns is well below the clock tree latency of about 1.3 ns at the slow
corner. The repair on the detailed routes changed 5,414 nets, and the router
ended with no violation.

9. Layout results
=================

The sign-off of ``make pnr`` requires every net routed, no violation left by
the router, and no negative setup or hold slack at the slow and the fast
corner at the 15.6 ns period, with clocks propagated through the clock tree
and wires extracted from the routed layout. The run passed this sign-off. The
overall results of the layout are listed below.

.. table:: Overall layout results (``make pnr``)

   ===================================== ========================================
   Figure                                Value
   ===================================== ========================================
   Routed nets                           131,945
   Unrouted nets                         0
   Router DRC violations                 0
   Core area                             8.616 mm2
   Utilization, macros included          81.0 %
   Cells, macros included                131,297
   Hold buffers added after routing      2,759
   Flow run time (4 threads)             178 s, sum of the flow's stages
   Run time of ``make synth pnr``        330 s, checks included
   ===================================== ========================================

The cell count includes the clock tree, the buffers and the hold buffers
added by the layout, and leaves out fill cells. The run times were measured
on a machine that was running other jobs at the same time. The timing
figures of each corner are listed below.

.. table:: Timing by corner (``make pnr``)

   ===================================== ========== ==========
   Figure                                Slow       Fast
   ===================================== ========== ==========
   Worst setup slack                     +0.42 ns   +4.70 ns
   Total negative setup slack            0.00 ns    0.00 ns
   Worst hold slack                      +0.95 ns   +0.22 ns
   Total negative hold slack             0.00 ns    0.00 ns
   Worst recovery slack                  +9.18 ns   +12.72 ns
   Worst removal slack                   +1.08 ns   +0.25 ns
   ===================================== ========== ==========

The worst hold slack is above the 0.2 ns margin of the hold repair at both
corners. The three bank paths of the design review (item S-5) are reported at
both corners by ``make pnr`` and listed below. Each row names the worst path
at the slow corner, and the fast column gives the worst path of the same
group at the fast corner.

.. table:: Bank paths (``make pnr``)

   =========== ============================================== ========== ==========
   Path        Start, logic and end                           Slow (ns)  Fast (ns)
   =========== ============================================== ========== ==========
   Write grant ``g_bank[1]`` fill register, merge or AMO ALU,  +9.13      +12.64
               encoder, check-bit macro ``A_DIN[4]``
   Encode      ``u_hart1.u_stb.head_ptr_q``, arbitration,      +2.25      +9.84
               encoder, ``g_bank[1]`` check-bit ``A_DIN[4]``
   Encode      ``h1_req_op[1]``, arbitration, encoder,         +0.61      +6.90
               ``g_bank[1]`` check-bit ``A_DIN[4]``
   Decode      ``g_bank[0]`` check-bit macro ``A_DOUT[3]``,    +1.32      +9.90
               decoder, UE flag ``fill_ue_q[1]``
   =========== ============================================== ========== ==========

The encode path from the request input keeps +0.61 ns at the slow corner,
against +1.36 ns in the path report of synthesis. The decode path reads the
check-bit macro, whose clock-to-output is 8.86 ns on this path, and reaches
the UE flag of a fill register with +1.32 ns, against +2.32 ns in synthesis.

10. Worst paths by corner
=========================

The three worst paths of each check and corner are listed below.

.. table:: Worst paths (``make pnr``)

   ====== ====== ============================================ ============================================ ==========
   Corner Check  Start                                        End                                          Slack (ns)
   ====== ====== ============================================ ============================================ ==========
   slow   setup  ``rst_ni``                                   ``u_hart0.u_stb.data_q[123]``                +0.42
   slow   setup  ``rst_ni``                                   ``u_hart0.u_stb.data_q[314]``                +0.57
   slow   setup  ``h0_req_op[1]``                             ``u_hart0.u_ldq.addr_q[0][0]``               +0.58
   fast   setup  ``h0_req_addr[0]``                           ``h0_req_ready``                             +4.70
   fast   setup  ``rst_ni``                                   ``s_axi_rvalid``                             +4.91
   fast   setup  ``rst_ni``                                   ``s_axi_arready``                            +5.09
   slow   hold   ``u_axs.lane_slot_q[1]``                     ``u_axs.ret1_slot_q[1]``                     +0.95
   slow   hold   ``u_hart0.u_ldq.uns_q[0]``                   ``u_hart0.u_ldq.uns_q[0]``                   +0.95
   slow   hold   ``u_hart0.u_ldq.addr_q[7][0]``               ``u_hart0.u_ldq.addr_q[7][0]``               +0.95
   fast   hold   ``u_axs.awq_addr[0][26]``                    ``u_axs.awq_addr[0][26]``                    +0.22
   fast   hold   ``u_axs.awq_addr[0][22]``                    ``u_axs.awq_addr[0][22]``                    +0.22
   fast   hold   ``u_axs.lane_slot_q[1]``                     ``u_axs.ret1_slot_q[1]``                     +0.23
   ====== ====== ============================================ ============================================ ==========

The first two setup paths at the slow corner run from the reset input
through the gating of the hart request port into the store data of the store
buffer of hart 0. Six cells of the hold repair lie on the worst of them and
take 3.15 ns, because the reset input has a minimum delay of 0.4 ns. The
worst setup paths at the fast corner run from inputs to outputs. The worst
hold paths are hold loops, each from a register back to itself, and paths
inside the AXI slave.

In release 1.0 the worst slow setup path was the AMO write of the second RMW
cycle (+1.97 ns), in which the clock-to-output of the macro took 8.95 ns of
the 13.89 ns of the path. With SECDED the AMO result is computed from the
fill register in the write grant cycle, and that path keeps +9.13 ns
(section 9).

11. Hold on macro pins
======================

Each SRAM macro has 47 (4096x16) or 31 (4096x8) address, data, mask and
enable inputs, 1,000 in all. Every write is a whole codeword, so the bit mask
inputs ``A_BM`` of every macro are tied high, and the unused eighth data
input of each check-bit macro is tied low. These 328 inputs are driven by tie
cells and have no path to time. ``make pnr`` lists them by name in its
reports, and fails when an address or enable input is tied, when a tied and a
timed count do not add up to the inputs of the macros, or when a timed input
is missing from the hold report. Hold is checked on the other 672 inputs at
both corners. The worst hold slack of each pin group is listed below.

.. table:: Hold slack on macro pins (``make pnr``)

   ========== ========= ====== ========== ==========
   Pins       Macro     Count  Slow (ns)  Fast (ns)
   ========== ========= ====== ========== ==========
   ``A_DIN``  4096x16   256    +1.01      +0.27
   ``A_ADDR`` 4096x16   192    +1.11      +0.30
   ``A_MEN``  4096x16   16     +1.41      +0.37
   ``A_WEN``  4096x16   16     +1.27      +0.32
   ``A_REN``  4096x16   16     +1.46      +0.38
   ``A_DIN``  4096x8    56     +1.02      +0.27
   ``A_ADDR`` 4096x8    96     +1.12      +0.30
   ``A_MEN``  4096x8    8      +1.56      +0.42
   ``A_WEN``  4096x8    8      +1.28      +0.32
   ``A_REN``  4096x8    8      +1.68      +0.50
   ``A_BM``   both      320    tied       tied
   ``A_DIN``  4096x8    8      tied       tied
   ========== ========= ====== ========== ==========

12. Reset path
==============

The path from the reset synchronizer through the flop clears to the SRAM
pins is reported on its own, with setup and hold at both corners, on every
timed macro input. Recovery and removal are checked at the clear of every
flop. The worst paths are listed below.

.. table:: Reset timing (``make pnr``)

   ============================== ====== ============================================== ==========
   Check                          Corner Worst path                                     Slack (ns)
   ============================== ====== ============================================== ==========
   Reset to SRAM pins, setup      slow   clear of ``u_hart0.u_ldq.state_q`` to          +0.62
                                         ``g_bank[0]`` check-bit macro ``A_DIN[3]``
   Reset to SRAM pins, setup      fast   clear of ``u_hart0.u_ldq.state_q`` to          +9.00
                                         ``g_bank[1]`` check-bit macro ``A_DIN[4]``
   Reset to SRAM pins, hold       slow   clear of ``u_hart1.u_stb.head_ptr_q`` to       +2.70
                                         ``g_bank[2]`` macro 0 ``A_ADDR[5]``
   Reset to SRAM pins, hold       fast   clear of ``u_hart1.u_stb.head_ptr_q`` to       +0.93
                                         ``g_bank[2]`` macro 0 ``A_ADDR[5]``
   Recovery                       slow   ``u_axs.wr_id_q``                              +9.18
   Recovery                       fast   ``u_axs.wr_id_q``                              +12.72
   Removal                        slow   ``u_hart1.u_stb.head_ptr_q``                   +1.08
   Removal                        fast   ``u_hart1.u_stb.head_ptr_q``                   +0.25
   ============================== ====== ============================================== ==========

The reset setup path to the SRAM pins now ends at a check-bit input, because
a cleared load queue state changes the arbitration and the encoder follows
it. Its slow-corner slack fell from +2.35 ns in release 1.0 to +0.62 ns.

13. Routed netlist checks
=========================

The routed netlist is proved equal to the RTL by the equivalence checker,
with the 24 macros compared at their pins. The reference is the RTL with
``SYNTHESIS`` defined, and only exit status 0 of the checker passes. The
check passed (exit 0) in 67 seconds, with 243 outputs and 2,096 macro pins
compared. What the pass claims is listed below.

.. table:: Claims of the equivalence check (``make pnr``)

   ============================== ==============================================================
   Item                           Claim
   ============================== ==============================================================
   Outputs                        From each power-up state of the netlist, equal to the RTL
                                  started in some power-up state, for every input sequence
   Registers                      Not paired one to one, so merged, copied or moved
                                  registers are allowed
   Unknown values of the RTL      The netlist agrees whatever value an x of the RTL holds
   Macros                         Compared at their pins alone, 24 in all
   Clock and reset controls       Their form and logic that cancels are not checked, and the
                                  glitch guard is a best-effort check
   ============================== ==============================================================

The check reads the RTL from the working tree when it runs, not the RTL that
was synthesized. In a run before the one of this document, the RTL changed
between synthesis and the check, and the checker correctly reported the two
designs as different (exit 1). That run is not counted here. A proof with
registers paired one to one was not tried on this design.

The netlist reset check of section 6 is also run on the routed netlist, with
the same testbench and both macro models of the PDK. It passed, with 36
samples taken.

14. Checks not run
==================

The following checks were not run on this layout:

- A complete design rule check and LVS of the merged GDS. The router reports
  no violation, and the power grid analysis of the flow finds every shape of
  VDD and VSS connected. The PDK's own KLayout rule check and LVS
  (``syn/drc_lvs.py``) were not started. The merged GDS holds no metal fill.
- Crosstalk, and IR drop with switching activity.
- A top-level test with traffic on the routed netlist. The netlist tests of
  section 7 run on the synthesized netlist, and the reset check is the only
  simulation of the routed netlist.
- The bound checkers and proof properties on a netlist, and a netlist
  simulation with cell or wire delays.
- The whole top-level test list on the netlist, and a comparison of the
  netlist tests with the RTL runs at the same seeds.
