=====================================
Crowthorne-LSU known issues
=====================================

1. Open items
=============

The open items of the design and its verification are listed below, one line
and a reason each. No test of ``dv/tests/tests.list`` or
``dv/tests/unit.list`` fails at present. A failing test would also be named
in ``dv/tests/known_issues.list``, so that ``make test`` reports it without
failing.

.. table:: Known issues

   ==== ================================================================= =================================================================
   No.  Item                                                              Reason or state
   ==== ================================================================= =================================================================
   1    Layout (``make pnr``) has not been run                            A release step outside the per-landing checks, not yet attempted
   2    Hold timing and the fast corner are not checked                   Synthesis times setup only, hold is checked at layout
   3    No netlist has been proved equal to the RTL                       Belongs to the layout step, not yet attempted
   4    No top-level test runs on the synthesized netlist                 Only the reset check of ``make synth`` simulates the netlist
   5    The path from the synchronized reset through the flop clears to   The synthesis report times data paths only, and the reset tree
        the SRAM pins is not reported on its own                          is timed at layout
   6    The store-buffer byte properties are proved to depth 7 only, and  The inductive step of the queue of committed bytes did not finish
        with no squash or failed check                                    within the time limit of ``make formal``
   7    crw_ldq has no formal harness                                     Not yet written; its ordering is covered by top-level tests
   8    Mutants M10 and M30 are waived                                    Each is equivalent only together with a neighbouring unit, and
                                                                          no proof at that level was run
   9    The instruction-set traces hold no misaligned access              The instruction-set simulator traps misaligned loads and stores
   10   The reference model accepts some orders it cannot decide          It keeps write order per byte with time bounds, not a full graph
   11   The unit checkers see a request withdrawn by a port reset as      They check only the payload of a request that stays presented,
        legal                                                             the testbench agents keep requests until accepted
   12   Features without a targeted test                                  Listed in section 5 of the test plan
   ==== ================================================================= =================================================================
