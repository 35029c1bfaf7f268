=====================================
Crowthorne-LSU synthesis results
=====================================

1. Slow-corner synthesis
========================

The whole design (``crw_top`` with both harts, the crossbar, eight banks, the
AMO unit and the AXI slave) is synthesized by ``make synth`` at the slow
corner of IHP SG13G2 (1.08 V, 125 C), with the Liberty and LEF views of the
``RM_IHPSG13_1P_4096x16_c3_bm_bist`` macro. The constraints are those of
``syn/crw_top.sdc``: a 15.6 ns clock with 0.3 ns of uncertainty, and 4.0 ns
input and output delays on every data port. The constraints hold no timing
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
   Cells                                 77,767
   Registers                             7,586
   SRAM macros                           16
   Area, macros included                 5.147 mm2
   Area, standard cells only             1.025 mm2
   Area, macros only                     4.122 mm2
   Worst slack, path report (sign-off)   +2.51 ns
   Total negative slack, path report     0.00 ns
   Shortest period, layout estimate      10.90 ns
   ===================================== ============================

4. Worst slack by stage
=======================

The worst path of each pipeline stage in the path report is listed below.
In C1 the AMO path of the two-cycle read-modify-write comes first, because it
holds the macro clock-to-output (8.95 ns), the AMO ALU and the macro data
setup in one cycle. The CSR rows are the paths of the PMP registers, whose
region bounds are loaded one cycle after a CSR write.

.. table:: Worst slack by stage (``make synth``, path report)

   ===== =============================================================== ==========
   Stage Path                                                            Slack (ns)
   ===== =============================================================== ==========
   C0    ``h0_req_op`` through IS to the store-buffer data of hart 0     +2.77
   C0    request inputs to a macro write enable (bank 3)                 +4.26
   C0    registers to a macro data input (bank 2)                        +4.47
   C1    AMO: macro output, AMO ALU, macro data input (bank 2)           +4.47
   C1    BK address (``crw_agu``) to the store buffer of hart 0          +3.27
   C1    BK address (``crw_agu``) to the load queue of hart 0            +4.06
   C1    macro output to the bank output register (bank 6)               +5.41
   C2    registers to ``h1_req_ready``                                   +5.67
   C2    bank output register to ``h0_rsp_data``                         +7.40
   CSR   PMP address to region base register of hart 0 (``crw_mpu``)     +2.51
   CSR   ``h1_csr_req_*`` inputs to the PMP address registers            +6.38
   ===== =============================================================== ==========

With the 0.85 ns setup of the architecture in place of the Liberty value, the
AMO path would keep +2.96 ns.

5. Top paths
============

The worst endpoints of the path report fall into the groups listed below,
worst first. Each line gives the worst endpoint of the group.

.. table:: Top paths (``make synth``, path report)

   ==== ============================================ ================================ ==========
   Rank Start                                        End                              Slack (ns)
   ==== ============================================ ================================ ==========
   1    ``u_hart0.u_mpu.pmpaddr_q``                  ``u_hart0.u_mpu.base_q``         +2.51
   2    ``u_hart1.u_mpu.pmpaddr_q``                  ``u_hart1.u_mpu.base_q``         +2.73
   3    ``h0_req_op``                                ``u_hart0.u_stb.data_q``         +2.77
   4    ``h1_req_op``                                ``u_hart0.u_stb.done_q``         +2.99
   5    ``h1_req_op``                                ``u_hart0.u_stb.data_q``         +3.08
   6    ``u_hart1.u_mpu.pmpaddr_q``                  ``u_hart1.u_mpu.top_q``          +3.22
   7    ``u_hart0.u_agu.bk_addr_q``                  ``u_hart0.u_stb.tail_ptr_q``     +3.27
   8    ``h1_req_op``                                ``u_hart0.u_ldq.state_q``        +3.32
   9    ``u_hart0.u_mpu.pmpaddr_q``                  ``u_hart0.u_mpu.top_q``          +3.37
   ==== ============================================ ================================ ==========

Paths 4, 5 and 8 start at the request port of hart 1 and end in the state of
hart 0. The two harts meet only at the crossbar, so these paths pass through
the bank arbitration in C0.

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
   random_shared    37    Both harts with AMOs, LR/SC, fences and         4,691    pass
                          squashes, and DMA bursts, in one shared region
   random_shared    38    The same at another seed                        4,693    pass
   amo_contention   24    AMOs at one bank alone, with DMA, with the      4,064    pass
                          other hart and with both
   reset            32    Reset asserted three times inside traffic       1,575    pass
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
lines.

The netlist also ran every test of ``dv/tests/tests.list`` (46 tests) with
``make synth GATE_TESTS=dv/tests/tests.list``, outside the normal run. All 46
passed in about 4 minutes after synthesis, two at a time, and each printed
the same lines, measured figures included, as in ``make test``.

8. Checks not run
=================

The following checks were not run on this netlist:

- Hold timing. The synthesis tool does not time hold, and the macro asks for
  up to 0.85 ns of hold on its data, mask and address inputs at the slow
  corner, so hold must be checked at both corners after layout.
- Layout (``make pnr``), and timing with a real clock tree and extracted
  wires.
- The fast corner.
- Equivalence of the netlist with the RTL.
- The bound checkers and proof properties on the netlist. The netlist tests
  check the ports only.
- A netlist simulation with cell or wire delays.
