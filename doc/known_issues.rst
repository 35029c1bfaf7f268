=====================================
Crowthorne-LSU known issues
=====================================

1. Open items
=============

The open items of the design and its verification are listed below, one line
and a reason each. No test of ``dv/tests/tests.list`` or
``dv/tests/unit.list`` fails at present. A failing test would also be named
in ``dv/tests/known_issues.list``, so that ``make test`` reports it without
failing. The netlist tests of ``make synth`` (``dv/gate/crw_gate_tests.list``)
pass as well. ``dv/tests/known_issues.list`` does not apply to them, so a
failing netlist test would be listed here and would fail ``make synth``.

.. table:: Known issues

   ==== ================================================================= =================================================================
   No.  Item                                                              Reason or state
   ==== ================================================================= =================================================================
   1    Layout (``make pnr``) has not been run                            A release step outside the per-landing checks, not yet attempted
   2    Hold timing and the fast corner are not checked                   Synthesis times setup only, hold is checked at layout
   3    No netlist has been proved equal to the RTL                       Belongs to the layout step, not yet attempted
   4    The path from the synchronized reset through the flop clears to   The synthesis report times data paths only, and the reset tree
        the SRAM pins is not reported on its own                          is timed at layout
   5    Three bounded proofs are shallow: store-buffer bytes at depth 6,  Deeper runs do not finish within the time of ``make formal``,
        AXI write and read at depth 14                                    and k-induction needs invariants not yet written
   6    crw_ldq has no formal harness                                     Not yet written; its ordering is covered by top-level tests
   7    Mutants M10 and M30 are waived                                    Each is equivalent only together with a neighbouring unit, and
                                                                          no proof at that level was run
   8    The instruction-set traces hold no misaligned access              The instruction-set simulator traps misaligned loads and stores
   9    The reference model accepts some orders it cannot decide          It keeps write order per byte with time bounds, not a full graph
   10   The unit checkers see a request withdrawn by a port reset as      They check only the payload of a request that stays presented,
        legal                                                             the testbench agents keep requests until accepted
   11   Features without a targeted test                                  Listed in section 5 of the test plan
   12   The netlist tests run without cell delays and without the bound   Timing is left to the path reports, and the checkers bind to
        checkers                                                          units that the flat netlist does not have
   ==== ================================================================= =================================================================
