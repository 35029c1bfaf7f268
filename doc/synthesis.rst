=====================================
Crowthorne-LSU synthesis results
=====================================

1. Slow-corner synthesis
========================

The whole design (``crw_top`` with both harts, the crossbar, eight banks, the
AMO unit and the AXI slave) is synthesized by ``make synth`` at the slow
corner of IHP SG13G2 (1.08 V, 125 C) with the Liberty and LEF views of the
``RM_IHPSG13_1P_4096x16_c3_bm_bist`` macro. The constraints are those of
``syn/crw_top.sdc``: a 15.6 ns clock with 0.3 ns of uncertainty, and 4.0 ns
input and output delays on every data port. The tool and its options are
given in ``tools/``.

Two timing figures are reported. The layout estimate counts wires from the
technology LEF, the clock tree and port buffers, and is the figure the
synthesis closes on. The path report takes ideal clocks and fan-out wire
loads, and is the one broken down by stage below.

The overall results of the run are listed below.

.. table:: Overall results (``make synth``)

   ================================ =============================
   Figure                           Value
   ================================ =============================
   Cells                            74,571
   Registers                        7,584
   SRAM macros                      16
   Area, macros included            5.10 mm2
   Worst slack, layout estimate     +0.33 ns (AMO path, bank 4)
   Worst slack, path report         -3.15 ns
   Total negative slack, report     -1803.7 ns
   ================================ =============================

The worst path of each pipeline stage in the path report is listed below.
The AMO path of the two-cycle read-modify-write is listed first, because it
holds the macro clock-to-output (8.95 ns), the AMO ALU and the macro setup in
one cycle.

.. table:: Worst paths by stage (path report)

   ===== ================================================================ ==========
   Stage Path                                                             Slack (ns)
   ===== ================================================================ ==========
   C1    macro output, AMO ALU, macro data input of bank 4                +0.03
   C0    ``h0_req_op`` through IS and the crossbar to the macro write      +1.85
         enable of bank 3
   C1    macro output to the bank output register                         +5.40
   C2    bank output register to ``h0_rsp_data``                          +7.22
   C1    BK address of hart 1 (``crw_agu``) to the load queue             -0.68
         (``crw_ldq``)
   CSR   ``h0_csr_req_addr`` to the PMP address registers (``crw_mpu``)   -3.15
   ===== ================================================================ ==========

The clock is met by the layout estimate. The path report misses it on the PMP
CSR write path and on the hart 1 BK to load-queue path, and both must be
shortened in the RTL of their units before layout. The AMO path meets by a
small margin in both figures.

The figures were measured before the hart, AMO and AXI units were complete,
so they must be taken again once those units are final.
