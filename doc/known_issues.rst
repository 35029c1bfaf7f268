=====================================
Crowthorne-LSU known issues
=====================================

1. Open items
=============

The open items of the design and its verification are listed below, one line
and a reason each. No test of ``dv/tests/tests.list`` or
``dv/tests/unit.list`` fails at present. A failing test would also be named
in ``dv/tests/known_issues.list``, so that ``make test`` reports it without
failing. The number of a closed item is not given to a new one.

.. table:: Known issues

   ==== ================================================================= =================================================================
   No.  Item                                                              Reason or state
   ==== ================================================================= =================================================================
   4    No top-level test runs on the synthesized netlist                 Only the reset check of ``make synth`` simulates the netlist
   6    Three bounded proofs are shallow: store-buffer bytes at depth 6,  Deeper runs do not finish within the time of ``make formal``,
        AXI write and read at depth 14                                    and k-induction needs invariants not yet written
   7    crw_ldq has no formal harness                                     Not yet written; its ordering is covered by top-level tests
   8    Mutants M10 and M30 are waived                                    Each is equivalent only together with a neighbouring unit, and
                                                                          no proof at that level was run
   9    The instruction-set traces hold no misaligned access              The instruction-set simulator traps misaligned loads and stores
   10   The reference model accepts some orders it cannot decide          It keeps write order per byte with time bounds, not a full graph
   11   The unit checkers see a request withdrawn by a port reset as      They check only the payload of a request that stays presented,
        legal                                                             the testbench agents keep requests until accepted
   12   Features without a targeted test                                  Listed in section 5 of the test plan
   13   Hold slack at the fast corner is +0.08 ns, less than the 0.2 ns   The hold repair meets the margin on the global-route estimate,
        margin of the hold repair (RMW operand register to macro data)    and the extracted wires take part of it back
   14   The equivalence proof of the routed netlist pairs no registers,   A run with paired registers gave no answer: 66 constant register
        and checks the form of clock and reset controls on a best-effort  bits of the RTL, and 36 that no output depends on, have no
        basis only                                                        partner in the netlist
   15   The merged GDS has been through neither a full DRC nor LVS        Not part of ``make pnr``. A run of the flow's minimal deck was
                                                                          stopped after 25 minutes, see section 13 of the synthesis and
                                                                          layout results
   ==== ================================================================= =================================================================
