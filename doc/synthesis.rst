=============================================
Crowthorne-LSU synthesis and layout results
=============================================

1. Slow-corner synthesis
========================

Every figure of this document was measured on the SECDED design with the pair
drain and 24 SRAM macros. Each of the eight banks holds two
``RM_IHPSG13_1P_4096x16_c3_bm_bist`` macros for the data and one
``RM_IHPSG13_1P_4096x8_c3_bm_bist`` macro for the seven check bits. Each bank
also holds five fill registers (two for the store lane of each hart and one
for the DMA lane) and two AMO ALUs, one for each hart. A bank has five write
sources (the head and the second store entry of each hart, and the DMA beat),
and the codeword of every source is formed from registers before the grant.
The row, operation and freed fill register of every offer reach the bank
with the offer, so the bank forms its row compares and write enables before
the grant. The fill window and the lane next state of each store buffer are
formed in the sub-modules ``crw_stb_fill`` and ``crw_stb_lane``. The PMP of
each hart holds 32 entries with Smepmp. The AMO unit holds the LR claim of
each hart, and every port handshake is gated by the synchronized reset alone,
so ``rst_ni`` reaches only the first flop of the reset synchronizer. All
figures come from one run of ``make pnr``, which runs ``make synth`` first,
made on a clean clone of commit 6e72141, whose RTL, constraints, layout
settings and tool scripts are those of this revision.

The whole design (``crw_top`` with both harts, the crossbar, eight banks, the
AMO unit, the ECC unit and the AXI slave) is synthesized by ``make synth`` at
the slow corner of IHP SG13G2 (1.08 V, 125 C), with the Liberty and LEF views
of both macros. The constraints are those of ``syn/crw_top.sdc``: a 15.6 ns
clock with 0.3 ns of uncertainty, and maximum and minimum delays on every
input and every output, set per port group (hart ports, CSR ports, AXI slave,
reset and the ECC interrupt ``ecc_irq``). Every group has a maximum delay of
4.0 ns, a minimum input delay of 0.4 ns and a minimum output delay of 0.2 ns.
The constraints hold no timing exception. The floorplan step of ``make pnr``
warned of no port without a delay in this run.

The port delays are given against a virtual clock ``port_clk`` of the same
period and uncertainty, which carries 1.3 ns of source latency. The flops that
drive and take the ports in an SoC are clocked from the same tree as the
block, so their edges arrive as late as those of the block's own flops. The
1.3 ns is the insertion delay of an earlier layout of the block, and the
clock tree of this layout has 1.69 ns to 1.74 ns (section 8). Source latency
is kept when the clocks are propagated through the tree in the layout, so the
ports keep this offset at every stage. Before the clock tree exists, ``clk``
is given the same 1.3 ns as ideal latency, so that paths from and to the
ports keep their budget in synthesis and placement. Without the virtual
clock, an input with a minimum delay of 0.4 ns would arrive well before the
propagated clock at the flops, and the layout would fill these paths with hold
buffers.

Synthesis leaves the period free and trades it against area at a ratio of 3,
that is, 1 % of period is worth 3 % of area, which is the trade of the speed
goal. Every late path therefore gets area instead of stopping at the clock,
which leaves margin for the wires and the clock tree of the layout. The
speed goal of the synthesis tool stops at the clock once a design grows past
the size at which the tool builds repeated modules without further builds,
and it missed the clock on this design (Crowthorne-LSU known issues,
item 25). The tool and its options are given in ``tools/``.

2. Sign-off figure
==================

The sign-off figure is the worst setup slack of the path report, timed at the
15.6 ns period of the constraints with ideal clocks and wire loads by fan-out.
``make synth`` fails when this figure is negative or missing. The layout
estimate of the synthesis run (wires from the technology LEF, clock tree and
port buffers) gives the period for which the netlist was built, and is kept as
a second check. ``make synth`` also fails when the estimate is missing or
gives a period longer than the 15.6 ns clock of the constraints.

Note that the slow-corner Liberty views of both macros give a negative setup
on the data, mask and address inputs (``A_DIN``, ``A_BM`` and ``A_ADDR``) and
a setup of -0.22 ns to +0.97 ns, by slew, on ``A_WEN`` and ``A_MEN``. The path
report uses these values, whereas the architecture budgets 0.85 ns of setup
for every macro input.

3. Overall results
==================

The overall results of ``make synth`` are listed below.

.. table:: Overall results (``make synth``)

   ===================================== ============================
   Figure                                Value
   ===================================== ============================
   Cells                                 147,932
   Registers                             13,543
   SRAM macros                           24 (16 of 4096x16, 8 of 4096x8)
   Area, macros included                 7.310 mm2
   Area, standard cells only             2.017 mm2
   Area, macros only                     5.293 mm2
   Worst slack, path report (sign-off)   +0.59 ns
   Total negative slack, path report     0.00 ns
   Period of the layout estimate         12.480 ns
   ===================================== ============================

The cell count includes the 24 macros. The layout estimate puts its latest
path from an output of data macro 1 of bank 2 (``A_DOUT[8]``) through the
decoder to the write-back register of the same bank (``wb_data_q[26]``),
3.12 ns inside the 15.6 ns clock of the constraints.

4. Worst slack by stage
=======================

The worst path of each stage of the path report is listed below, one row for
each report title of ``tools/synth.tcl``. The C0 rows to the encoder and the
C1 rows to the output and fill registers are the bank paths of the design
review (item S-5). The write grant path runs from a fill register through the
merge or an AMO ALU and the encoder to a data input of the check-bit macro.
The encode paths run from the lane registers outside the banks, or from the
inputs, to the codeword select and the same inputs. The decode paths run from
the clock of a macro through its clock-to-output and the decoder to the
output register, a fill register or any other register.

.. table:: Worst slack by stage (``make synth``, path report)

   ================================ =============================================== ==========
   Stage                            Worst path (start, end)                         Slack (ns)
   ================================ =============================================== ==========
   C0 write grant, fill to encoder  ``g_bank[5].u_bank.fill_data_q[32]``,           +3.55
                                    check-bit macro ``A_DIN[0]`` (bank 5)
   C0 lanes to encoder              ``u_hart0.u_stb.u_lane.wo_head_freg_q[1]``,     +3.01
                                    check-bit macro ``A_DIN[0]`` (bank 5)
   C0 inputs to encoder             ``h0_sq_from[1]``,                              +3.10
                                    check-bit macro ``A_DIN[0]`` (bank 4)
   C1 macro to macro                no path found                                   none
   C0 inputs to macro               ``h0_sq_from[1]``,                              +2.89
                                    data macro 0 ``A_MEN`` (bank 0)
   C0 registers to macro            same path as C0 lanes to encoder                +3.01
   C1 macro to output register      data macro 1 (bank 3),                          +2.81
                                    ``g_bank[3].u_bank.rdata_q[17]``
   C1 macro to fill registers       data macro 1 (bank 2),                          +2.47
                                    ``g_bank[2].u_bank.fill_ue_q[1]``
   C1 macro to other registers      data macro 0 (bank 7),                          +2.29
                                    ``g_bank[7].u_bank.wb_data_q[7]``
   C1 BK stage to load queue        ``u_hart1.u_agu.bk_idx_q[0]``,                  +2.09
                                    ``u_hart1.u_ldq.state_q[5][0]``
   C1 BK stage to registers         ``u_hart1.u_agu.bk_idx_q[0]``,                  +1.93
                                    ``u_hart1.u_agu.bk_addr_q[0]``
   C2 output register to outputs    ``g_bank[2].u_bank.rdata_q[31]``,               +7.41
                                    ``h1_rsp_data[28]``
   C2 registers to outputs          ``u_hart1.u_agu.wb_off_q[1]``,                  +5.83
                                    ``h1_rsp_data[29]``
   CSR inputs to registers          ``h0_csr_req_addr[9]``,                         +1.32
                                    ``u_ecc.ce_count_q[10]``
   CSR PMP registers to registers   ``u_hart1.u_mpu.u_rules.group_q[1]``,           +0.59
                                    ``u_hart1.u_mpu.u_rules.rule_below[321]``
   CSR registers to PMP registers   same path as the row above                      +0.59
   registers to registers           same path as CSR PMP registers to registers     +0.59
   inputs to registers              same path as CSR inputs to registers            +1.32
   inputs to outputs                ``h1_req_op[2]``, ``h1_req_ready``              +4.44
   ================================ =============================================== ==========

The report from the macro outputs to the macro inputs finds no path, because
the AMO result is computed from the fill register in the cycle of the write
grant and no path of the design runs from a macro output to a macro input in
one cycle. The write grant path starts at a fill register of bank 5 and
keeps +3.55 ns. The worst path from the lanes starts at the fill-register
field of the head offer of the store lane of hart 0 (``wo_head_freg_q``),
enters the fill-register select of bank 5 and then runs through the same
cells as the write grant path to the check-bit macro, with +3.01 ns. It is
also the worst path of the report from all registers to the macros. The
worst path from the inputs starts at the squash tag input ``h0_sq_from`` of
hart 0 and keeps +3.10 ns to the check-bit macro of bank 4. The same input
reaches a memory enable of bank 0 with +2.89 ns. Of the decode paths of the
design review, the one into the fill registers keeps the least slack
(+2.47 ns).

The BK stage is reported twice. Its path into the load queue keeps +2.09 ns.
The report to all registers finds a path inside the AGU of hart 1, from
``bk_idx_q[0]`` to ``bk_addr_q[0]``, with +1.93 ns. The path report has no
stage of its own for the BK-stage paths into the store buffer, so their worst
figure was not read. Because the report to all registers covers them, each
keeps at least +1.93 ns.

The sign-off figure is set inside the rule registers of ``crw_mpu``
(``u_rules``) of hart 1, from a group register to a ``rule_below`` bit.

5. Top paths
============

The worst 400 endpoints of the path report fall into the five groups listed
below, worst first. A group is one start and one register or port, and each
line gives its worst endpoint and the number of endpoints of the group.

.. table:: Top paths (``make synth``, path report)

   ==== ====================================== ============================================ ========= ==========
   Rank Start                                  End                                          Endpoints Slack (ns)
   ==== ====================================== ============================================ ========= ==========
   1    ``u_hart1.u_mpu.u_rules.group_q[1]``   ``u_hart1.u_mpu.u_rules.rule_below[321]``    257       +0.59
   2    ``u_hart1.u_mpu.u_rules.group_q[1]``   ``u_hart1.u_mpu.u_rules.rule_last[363]``     109       +1.30
   3    ``h0_csr_req_addr[9]``                 ``u_ecc.ce_count_q[10]``                     14        +1.32
   4    ``h0_sq_from[1]``                      ``u_amo.claim_dwaddr_q[14]``                 14        +1.34
   5    ``h1_sq_from[1]``                      ``u_axs.u_rd_agen.addr_q[8]``                6         +1.41
   ==== ====================================== ============================================ ========= ==========

Groups 1 and 2 run from a group register of the PMP rules of hart 1 to its
``rule_below`` and ``rule_last`` registers, 366 endpoints in all. Group 3
runs from the CSR address input of hart 0 to the CE counter of ``crw_ecc``.
Group 4 runs from the squash tag input of hart 0 to the granule registers of
the LR claim in ``crw_amo``, and group 5 from the squash tag input of hart 1
to the address register of the AXI read address generator. The 400th
endpoint keeps +1.69 ns. No register of a bank or of a store buffer is among
the 400 endpoints.

6. Netlist reset check
======================

``make synth`` also simulates the synthesized netlist with the cell models of
the PDK, both macro models of the PDK included, starting with every register
unknown. The reset input is held low for 4 clock cycles with every valid input
low and every other input unknown, and is then released for 32 cycles. A
second reset then falls 1 ns before a clock edge and is held and released in
the same way. Samples are taken mid-cycle. Every ready and valid output (13 in
all) must be low from cycle r + 2 of each reset to the end of the second cycle
after it, as section 9 of the interface specification states, and known in
every later sample. In cycle r + 1 of the second reset the outputs must keep
the values of the last sample before it, because the idle inputs leave
nothing to change them. The check passed, with 71 samples taken
(8 with the ports closed, 62 with them open and 1 in cycle r + 1).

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
does not apply to it. The tests and their results are listed below. The cycle
count is the cycle stamp of the closing summary of the reference model in the
test log.

.. table:: Netlist tests (``make synth``)

   ================ ===== ======== ======
   Test             Seed  Cycles   Result
   ================ ===== ======== ======
   random_shared    37    8,965    pass
   random_shared    38    9,001    pass
   amo_contention   24    8,788    pass
   reset            32    5,762    pass
   ecc_gate         41    12,497   pass
   ================ ===== ======== ======

The five tests ran two at a time, and the reference model reported no order
error in any of them. It left one read undecided, in ``random_shared`` at
seed 38 (Crowthorne-LSU known issues, item 3). In each test each of the 24
macros reported two accesses with an unknown control or address input, and
none reported more. The netlist tests were not compared with the same tests
on the RTL in this run.

8. Layout
=========

The whole design is placed and routed by ``make pnr`` with the stock OpenROAD
flow scripts and their IHP SG13G2 platform. The flow starts from the netlist
of ``make synth`` and reads the same constraints, with the layout settings of
``syn/config.mk``. The floorplan is listed below.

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

The check-bit macro sits between the two data macros of its bank, so that the
encoder and decoder of the bank are close to all three. The positions of the
crossbar, hart and AXI slave registers were not read on this layout.

The reset synchronizer drives the asynchronous clear of every unit flop. From
clock tree synthesis on, the timer follows the clear arcs of the flops, so a
reset that asserts is timed through the cleared flops to every register and
SRAM pin, and the repair steps see these paths. Before clock tree synthesis
the clear arcs are not followed, although the reset net already carries the
buffers of synthesis and of the timing repair of the floorplan step.
Recovery and removal are checked at every stage.

Hold is repaired to a margin of 0.2 ns at both corners. The stock flow does
this after clock tree synthesis and on the global routes, with wires estimated
from the global routes. That estimate was found to be about 0.1 ns more
favourable on the AXI write data inputs than the extracted wires of the
routed layout at the fast corner, so these paths ended under the margin. The
layout therefore repairs hold once more after detailed routing
(``syn/route_hold.tcl``). The routed wires are extracted with the platform's
rules, the repair runs on them, the changed cells are legalized, the changed
nets get new global routes, their detailed wires are removed, and the router
runs again. The hold repairs of the run are listed below, one row for each
repair that the layout logs report with the buffers it inserted, and the
endpoints under the margin that it found.

.. table:: Hold repair (``make pnr``)

   ==================================== ================= =============
   Step                                 Ends under margin Buffers added
   ==================================== ================= =============
   After clock tree synthesis           13,480            20,837
   On the global routes                 915               716
   On the detailed routes               224               2,028
   ==================================== ================= =============

After clock tree synthesis the flow runs one repair, which repairs setup
first and then hold. The timing repair of the floorplan step ran for setup
only and added no hold buffer. The repair on the detailed routes started from
a worst hold slack of +0.05 ns and changed 3,943 nets. The buffers add up to
23,581 over all repairs. Where the hold buffers sit in the design was not
read.

Clock tree synthesis reports an insertion delay of 1.69 ns to 1.74 ns on
``clk``, with 0.05 ns of skew, against the 1.3 ns of source latency that
``port_clk`` carries.

9. Layout results
=================

The sign-off of ``make pnr`` requires every net routed, no violation left by
the router, and no negative setup or hold slack at the slow and the fast
corner at the 15.6 ns period, with clocks propagated through the clock tree
and wires extracted from the routed layout. This layout meets the sign-off.
Setup and hold are met at both corners, the report reader, the equivalence
check and the routed reset check passed, and ``make pnr`` ended with its
sign-off passed. The worst setup slack at the slow corner is +0.51 ns. The
overall results of the layout are listed below.

.. table:: Overall layout results (``make pnr``)

   ================================ =========
   Figure                           Value
   ================================ =========
   Routed nets                      192,770
   Unrouted nets                    0
   Router DRC violations            0
   Core area                        8.616 mm2
   Utilization, macros included     89.0 %
   Cells, macros included           192,114
   Hold buffers added after routing 2,028
   ================================ =========

The cell count includes the clock tree, the buffers and the hold buffers added
by the layout, and leaves out fill cells. The run of ``make pnr``, with
``make synth`` included, took 436 s of wall-clock time. The timing figures of
each corner are listed below.

.. table:: Timing by corner (``make pnr``)

   ========================== ========= =========
   Figure                     Slow      Fast
   ========================== ========= =========
   Worst setup slack          +0.51 ns  +5.31 ns
   Total negative setup slack 0.00 ns   0.00 ns
   Worst hold slack           +0.39 ns  +0.16 ns
   Total negative hold slack  0.00 ns   0.00 ns
   Worst recovery slack       +9.14 ns  +12.71 ns
   Worst removal slack        +1.07 ns  +0.25 ns
   ========================== ========= =========

The worst hold slack is above the 0.2 ns margin of the hold repair at the slow
corner. At the fast corner it is below the margin, +0.16 ns from
``u_hart1.u_agu.wb_cause_q[2]`` to the output ``h1_rsp_cause[0]``, and still
positive, as the sign-off requires. The bank paths of the design review
(item S-5) are reported at both corners by ``make pnr`` and listed below.
Each row names the worst path at the slow corner, and the fast column gives
the worst path of the same group at the fast corner.

.. table:: Bank paths (``make pnr``)

   =========== ================================================ ========= =========
   Path        Start and end (slow corner)                      Slow (ns) Fast (ns)
   =========== ================================================ ========= =========
   Write grant ``g_bank[7].u_bank.fill_data_q[33]``,            +2.64     +10.06
               ``g_bank[7].u_bank.u_ram.g_check.u_macro``
   Encode      ``u_hart1.u_stb.u_lane.wo_head_data_q[40]``,     +1.82     +9.71
               ``g_bank[7].u_bank.u_ram.g_check.u_macro``
   Encode      ``h1_sq_from[2]``,                               +1.48     +6.49
               ``g_bank[6].u_bank.u_ram.g_check.u_macro``
   Decode      ``g_bank[7].u_bank.u_ram.g_macro[1].u_macro``,   +1.33     +9.91
               ``g_bank[7].u_bank.fill_ue_q[0]``
   =========== ================================================ ========= =========

The encode path from the lanes starts at a data register of the head offer of
the store lane of hart 1. At the fast corner each group has the same worst
path as at the slow corner. At the slow corner the write grant path passes a
hold delay cell of 0.70 ns (``sg13g2_dlygate4sd3_1``) just after its start
and three hold buffers just before the check-bit macro. The encode path from
the lanes passes a hold delay cell of 0.38 ns (``sg13g2_dlygate4sd2_1``) and
two hold buffers just before the check-bit macro, and the decode path ends in
a hold delay cell of 0.61 ns at the data input of its register. The encode
path from the inputs passes no hold cell.

10. Worst paths by corner
=========================

Setup and hold are met at both corners, with no negative slack. The three
worst endpoints of each check and corner, over every path group of the
endpoint lists of ``make pnr``, are given below. The lists do not name the
start of a path.

.. table:: Worst endpoints (``make pnr``)

   ====== ===== ============================================================ ==========
   Corner Check End                                                          Slack (ns)
   ====== ===== ============================================================ ==========
   slow   setup ``g_bank[7].u_bank.u_ram.g_macro[1].u_macro`` ``A_ADDR[0]``  +0.51
   slow   setup ``g_bank[6].u_bank.u_ram.g_check.u_macro`` ``A_DIN[6]``      +0.56
   slow   setup ``g_bank[7].u_bank.u_ram.g_check.u_macro`` ``A_DIN[0]``      +0.68
   fast   setup ``h1_req_ready``                                             +5.31
   fast   setup ``h0_req_ready``                                             +5.49
   fast   setup ``u_hart0.u_stb.u_lane.wo_next_data_q[6]``                   +6.36
   slow   hold  ``u_hart0.u_mpu.pmpaddr_q[319]``                             +0.39
   slow   hold  ``u_hart0.u_mpu.pmpaddr_q[700]``                             +0.39
   slow   hold  ``u_hart0.u_mpu.pmpaddr_q[668]``                             +0.40
   fast   hold  ``h1_rsp_cause[0]``                                          +0.16
   fast   hold  ``s_axi_rdata[38]``                                          +0.20
   fast   hold  ``u_hart0.u_mpu.rsp_rdata_q[0]``                             +0.20
   ====== ===== ============================================================ ==========

The final report of the layout gives the three worst paths of each path group
in full. The three worst setup paths at the slow corner start at the reset
synchronizer (``u_rst_sync.sync_q[1]``). The worst of them runs through the
clear of ``u_hart0.u_stb.cmt_ptr_q[0]`` to ``A_ADDR[0]`` of data macro 1 of
bank 7. Just after the cleared flop it passes a hold delay cell of 0.60 ns
and a hold buffer of 0.20 ns. The worst output at the slow corner, ``h1_rsp_cause[1]``
with +1.32 ns, is also reached from the reset synchronizer through the flop
clears. The two worst setup endpoints at the fast corner are reached from the
request inputs of their hart. The three worst hold endpoints at the slow
corner are PMP address registers of hart 0, reached from the CSR write data
input. At the fast corner at least ten endpoints of the clock group and
``s_axi_rdata[38]`` share +0.20 ns of hold slack, so the last row is one of
them. ``ecc_irq`` is not among the ten worst outputs of any list, so its own
slack was not read.

11. Hold on macro pins
======================

Each SRAM macro has 47 (4096x16) or 31 (4096x8) address, data, mask and enable
inputs, 1,000 in all. Every write is a whole codeword, so the bit mask inputs
``A_BM`` of every macro are tied high, and the unused eighth data input of
each check-bit macro is tied low. These 328 inputs are driven by tie cells and
have no path to time. ``make pnr`` lists them by name in its reports, and
fails when an address or enable input is tied, when a tied and a timed count
do not add up to the inputs of the macros, or when a timed input is missing
from the hold report. Hold is checked on the other 672 inputs at both corners.
Of the 1,000 inputs, 672 are timed and 328 tied in this run, and all 672
timed inputs are in the hold report at both corners. The worst hold slack of
each pin group is listed below.

.. table:: Hold slack on macro pins (``make pnr``)

   ========== ======= ===== ========= =========
   Pins       Macro   Count Slow (ns) Fast (ns)
   ========== ======= ===== ========= =========
   ``A_DIN``  4096x16 256   +0.92     +0.22
   ``A_ADDR`` 4096x16 192   +0.97     +0.23
   ``A_MEN``  4096x16 16    +1.21     +0.29
   ``A_WEN``  4096x16 16    +1.44     +0.37
   ``A_REN``  4096x16 16    +1.31     +0.33
   ``A_DIN``  4096x8  56    +1.12     +0.28
   ``A_ADDR`` 4096x8  96    +1.05     +0.28
   ``A_MEN``  4096x8  8     +1.43     +0.38
   ``A_WEN``  4096x8  8     +1.40     +0.39
   ``A_REN``  4096x8  8     +1.29     +0.35
   ``A_BM``   4096x16 256   tied      tied
   ``A_BM``   4096x8  64    tied      tied
   ``A_DIN``  4096x8  8     tied      tied
   ========== ======= ===== ========= =========

12. Reset path
==============

The path from the reset synchronizer through the flop clears to the SRAM pins
is reported on its own, with setup and hold at both corners, on every timed
macro input. Recovery and removal are checked at the clear of every flop.
``make synth`` and ``make pnr`` also report every timing path from ``rst_ni``
to any input of an SRAM macro, and fail when one exists or when the report
cannot be read, because a fall of ``rst_ni`` late in a cycle would move that
input inside its setup window. The reset path to the SRAM pins meets setup
and hold at both corners in this layout. The worst paths are listed below.

.. table:: Reset timing (``make pnr``)

   ========================= ====== =============================================== ==========
   Check                     Corner Worst path                                      Slack (ns)
   ========================= ====== =============================================== ==========
   Reset to SRAM pins, setup slow   ``u_rst_sync.sync_q[1]`` to                     +0.51
                                    ``g_bank[7].u_bank.u_ram.g_macro[1].u_macro``
   Reset to SRAM pins, setup fast   ``u_rst_sync.sync_q[1]`` to                     +9.09
                                    ``g_bank[6].u_bank.u_ram.g_check.u_macro``
   Reset to SRAM pins, hold  slow   ``u_rst_sync.sync_q[1]`` to                     +2.76
                                    ``g_bank[3].u_bank.u_ram.g_macro[1].u_macro``
   Reset to SRAM pins, hold  fast   ``u_rst_sync.sync_q[1]`` to                     +0.95
                                    ``g_bank[3].u_bank.u_ram.g_macro[1].u_macro``
   Recovery                  slow   ``u_axs.awq_addr[0][29]``                       +9.14
   Recovery                  fast   ``u_axs.awq_addr[0][29]``                       +12.71
   Removal                   slow   ``u_ecc.g_inj[1].flip_q[26]``                   +1.07
   Removal                   fast   ``u_ecc.g_inj[1].flip_q[26]``                   +0.25
   ========================= ====== =============================================== ==========

Both setup paths pass the clear of ``u_hart0.u_stb.cmt_ptr_q[0]``. The slow
path ends at ``A_ADDR[0]`` of its macro and the fast path at ``A_DIN[6]``.
Both hold paths pass the clear of ``u_ecc.g_inj[0].flip_q[24]`` and end at
``A_DIN[8]``. The slow setup path to bank 7 is also the worst setup path of
the layout at the slow corner (section 10).

The check of ``rst_ni`` found no path to an SRAM macro input at any stage.
At synthesis it also lists every macro input in the fan-out of ``rst_ni``,
and that list is empty. The output of the check at each stage is listed
below.

.. table:: Raw reset check (``make synth``, ``make pnr``)

   =================== ============================================================
   Stage               Output
   =================== ============================================================
   Synthesis           Port ``rst_ni``, 24 SRAM macros with 2,096 input pins, no
                       macro input in the fan-out and no timing path. The target
                       printed 0 timing paths and 0 of 2096 macro input pins in
                       the fan-out
   Layout, slow corner No path from ``rst_ni`` to any input of the 24 macros. The
                       report reader printed 0 paths
   Layout, fast corner No path from ``rst_ni`` to any input of the 24 macros. The
                       report reader printed 0 paths
   =================== ============================================================

13. Routed netlist checks
=========================

The routed netlist is proved equal to the RTL by the equivalence checker, with
the 24 macros compared at their pins. The reference is the RTL as read by the
synthesis tool at the time of the check, and only exit status 0 of the checker
passes. The check proved the routed netlist of this layout equal to the RTL
(exit 0). It compared 2,339 points (243 outputs and 2,096 macro input pins)
and found no difference. The reference holds 13,712 registers and the routed
netlist 13,543. The report of the checker also states that the hints taken
from the synthesis stages left 3,577 of their own compare points undecided
when their budget ran out. The checker takes these hints as data only. What a
pass claims is listed below.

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
was synthesized, so an edit of the RTL between the two steps makes the check
fail (Crowthorne-LSU known issues, item 24). This run was made on a clean
clone for this reason. A proof with registers paired one to one was not
tried on this netlist.

The netlist reset check of section 6 is also run on the routed netlist, with
the same testbench and both macro models of the PDK. It passed on this
layout with the same 71 samples (8 with the ports closed, 62 with them open
and 1 in cycle r + 1).

14. Checks not run
==================

The following checks were not run on this layout:

- A complete design rule check and LVS of the merged GDS. The router reports
  the violations of its own rules only. The PDK's own KLayout rule check and
  LVS (``syn/drc_lvs.py``) were not started. The merged GDS holds no metal
  fill. The netlist for LVS was written with warnings that 288 sub-cells of
  the macros have no master in the layout database, and it was not checked.
- Crosstalk, and IR drop with switching activity. The final report step of
  the flow ran a static analysis of the power grid at a supply of 1.20 V, not
  the 1.08 V of the slow corner, so its drop figures are not used.
- A top-level test with traffic on the routed netlist. The netlist tests of
  section 7 run on the synthesized netlist, and the reset check is the only
  simulation of the routed netlist.
- The bound checkers and proof properties on a netlist, and a netlist
  simulation with cell or wire delays.
- The whole top-level test list on the netlist, and a comparison of the
  netlist tests with the RTL runs at the same seeds.
