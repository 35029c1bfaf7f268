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
   6    Three bounded proofs are shallow: store-buffer bytes at depth 6,  Deeper runs do not finish within the time of ``make formal``,
        AXI write and read at depth 14                                    and k-induction needs invariants not yet written
   7    The load-queue proofs copy the issue-slot rules of crw_agu and    The grant bound follows from the crossbar proof by the argument
        assume a grant within seven offers, and the ready bound restarts  of the architecture's latency section, not by a proof. Simulation
        when a load is sent back to wait                                  checks the grant bound and the stage timing but not the slot
                                                                          rules, and waits depend on the hart
   8    Mutants M10 and M30 are waived                                    Each is equivalent only together with a neighbouring unit, and
                                                                          no proof at that level was run
   9    The instruction-set traces hold no misaligned access              The instruction-set simulator traps misaligned loads and stores
   10   The reference model accepts some orders it cannot decide          It keeps write order per byte with time bounds, not a full graph
   11   The unit checkers see a request withdrawn by a port reset as      They check only the payload of a request that stays presented,
        legal                                                             the testbench agents keep requests until accepted
   12   Features without a targeted test                                  Listed in section 5 of the test plan
   ==== ================================================================= =================================================================
