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
   8    The write order check skips reads whose write it cannot name      1,240 of 754,735 reads of the tests of ``make test-top``, 2 of
                                                                          them in the random tests, where values repeat or an AMO result
                                                                          matches the bytes of another write
   9    The unit checkers see a request withdrawn by a port reset as      They check only the payload of a request that stays presented,
        legal                                                             the testbench agents keep requests until accepted
   10   The write order check does not require an AMO's write to follow   Only the orders listed in section 1.1 of the test plan enter the
        the write it read directly                                        graph
   11   A reversed order of the two writes of a store over a 64-bit       Reads one cycle apart at a busy bank found both halves equal, so
        boundary that lasts under two cycles would not be seen            only the rounds with one half held by a guard show the order
   12   Merging is not seen at the ports                                  The merge test makes merges possible and checks what readers
                                                                          see, and only the coverage run counts the merges
   13   The cycle in which an atomic takes the issue slot is not          The test requires a refused request between commit and
        specified                                                         response only. The rule is now in section 4.7 of the interface
                                                                          specification, and the test is not yet tightened to it
   14   A committed store that is not held at reset may or may not have   Only held writes and answered writes are checked exactly. The
        been written                                                      grant bounds are now in sections 5.6 and 9 of the interface
                                                                          specification, and the reset test is not yet tightened to them
   15   The time in which a held write follows the end of its guard is    The guard test allows 24 cycles after the commit of the op that
        given as a few cycles                                             ends the guard. The bound is now in section 5.4 of the interface
                                                                          specification, and the test is not yet tightened to it
   16   The netlist tests run without cell delays and without the bound   Timing is left to the path reports, and the checkers bind to
        checkers                                                          units that the flat netlist does not have
   17   An AMO granted in the second cycle of reset loses its write       Found by reading the RTL and seen in a probe simulation. The
                                                                          synchronized reset clears the write cycle of the AMO before
                                                                          it happens, against section 9 of the interface specification. No
                                                                          test in the lists yet
   18   A write that follows a held write of one 32-bit word in           Found by reading the RTL and seen in a probe simulation. A held
        program order may be held by the next guard                       store, SC or AMO of one word stops counting as waiting at its
                                                                          grant. In the probe, the store of hart 1 behind its held AMO to
                                                                          the granule was committed after the AMO's response, reached the
                                                                          lane four cycles after the AMO's grant, and was held by the
                                                                          guard of an LR of hart 0 granted in between until hart 0's SC.
                                                                          Section 5.4 does not say whether "follows it directly" covers
                                                                          such a write. No test in the lists yet
   ==== ================================================================= =================================================================
