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

None of the items is a data corruption or a hang of the design. Each reason
begins with the class of its item. A verification gap is a case that the
tests or checkers do not see or do not reach, and a proof bound is a proof
that holds only to a depth or under assumptions. A sign-off gap is a check of
the netlist or the layout that was not made in full, and a specification
question is a case that the interface specification leaves open. The one
specification question (item 16) can delay a write by one guard of at most
64 cycles, after which no new guard can hold it.

.. table:: Known issues

   ==== ================================================================= =================================================================
   No.  Item                                                              Reason or state
   ==== ================================================================= =================================================================
   1    The store-buffer byte properties are proved to depth 7 only, and  Proof bound. The inductive step of the queue of committed bytes
        with no squash or failed check. Depth 7 does not reach a full     did not finish within the time limit of ``make formal``, and the
        buffer after a head wrap, which takes 10 cycles                   unit takes no depth parameter for a run at a smaller size
   2    The load-queue proofs copy the issue-slot rules of crw_agu and    Proof bound. The grant bound follows from the crossbar proof by
        assume a grant within seven offers, and the ready bound restarts  the argument of section 14 of the microarchitecture document, not
        when a load is sent back to wait                                  by a proof. Simulation checks the grant bound and the stage
                                                                          timing but not the slot rules, and waits depend on the hart
   3    Mutants M10 and M30 are waived                                    Verification gap. No proof at the level of the neighbouring unit
                                                                          was run. Each is equivalent only together with that unit
   4    The write order check skips reads whose write it cannot name      Verification gap. The check does not decide 1,381 of 947,037
                                                                          reads of the tests of ``make test``, 2 of them in the random
                                                                          tests, where values repeat or an AMO result matches the bytes of
                                                                          another write
   5    The unit checkers see a request withdrawn by a port reset as      Verification gap. They check only the payload of a request that
        legal                                                             stays presented, the testbench agents keep requests until
                                                                          accepted
   6    The write order check does not require an AMO's write to follow   Verification gap. Only the orders listed in section 1.1 of the
        the write it read directly                                        test plan enter the graph
   7    A reversed order of the two writes of a store over a 64-bit       Verification gap. Reads one cycle apart at a busy bank found both
        boundary that lasts under two cycles would not be seen            halves equal, so only the rounds with one half held by a guard
                                                                          show the order
   8    Merging is not seen at the ports                                  Verification gap. The merge test makes merges possible and checks
                                                                          what readers see, and only the coverage run counts the merges
   9    The held-write bounds of the guard are checked but never          Verification gap. In guard_own_write one other agent keeps the
        approached                                                        held write's bank busy, and every held write was granted in E + 1
                                                                          or E + 2, so the worst cases of E + 5 and E + 7 are not reached
   10   A commit presented in the first reset cycle r may count as taken  Verification gap. Section 9 of the interface specification
        in the testbench                                                  ignores every commit from r on, while the hart agents and the
                                                                          reference model let such a store or atomic be performed. Only the
                                                                          busy-bank AMO rounds of reset_exact require the old word in that
                                                                          case
   11   The reference model accepts any value for a cut AMO other than a  Verification gap. Section 9 allows only the old word or the AMO's
        swap                                                              result. reset_exact checks this for its own AMOs, the random
                                                                          reset tests do not
   12   The netlist tests run without cell delays and without the bound   Sign-off gap. Timing is left to the path reports, and the
        checkers                                                          checkers bind to units that the flat netlist does not have
   13   Hold slack at the fast corner is +0.085 ns, less than the 0.2 ns  Sign-off gap. The hold repair does not reach the margin on these
        margin of the hold repair (AXI write data input to the write      paths. After it the global-route estimate still gave 0.00 ns at
        buffer of the AXI slave)                                          the fast corner and one hold violation. The routed layout meets
                                                                          hold
   14   The equivalence proof of the routed netlist pairs no registers,   Sign-off gap. A run with paired registers gave no answer: 66
        and checks the form of clock and reset controls on a best-effort  constant register bits of the RTL, and 36 that no output depends
        basis only                                                        on, have no partner in the netlist
   15   The merged GDS has been through neither a full DRC nor LVS        Sign-off gap. Not part of ``make pnr``. A run of the flow's
                                                                          minimal deck was stopped after 25 minutes, see section 14 of the
                                                                          synthesis and layout results
   16   A write that follows a held write of one 32-bit word in           Specification question. Found by reading the RTL and seen in a
        program order may be held by the next guard                       probe simulation. A held store, SC or AMO of one word stops
                                                                          counting as waiting at its grant. In the probe, the store of hart
                                                                          1 behind its held AMO to the granule was committed after the
                                                                          AMO's response, reached the lane four cycles after the AMO's
                                                                          grant, and was held by the guard of an LR of hart 0 granted in
                                                                          between until hart 0's SC. Section 5.4 does not say whether
                                                                          "follows it directly" covers such a write. No test in the lists
                                                                          yet
   ==== ================================================================= =================================================================
