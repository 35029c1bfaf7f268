# Crowthorne-LSU

Crowthorne-LSU is the load-store unit and 128 KiB data TCM of a dual-hart
RV32IMAC MCU. Two hart ports and a 64-bit AXI4 DMA slave share eight
word-interleaved SRAM banks. The design is hand-written Verilog-2005 and the
reference flow is IHP SG13G2 at 64 MHz.

```
 hart 0 port ─► crw_hart 0 ─┬─ load lane ──────────┐
   (agu, mpu, ldq, stb,     ├─ store lane ─────────┤
    ord, wb)                └─ fill-ahead lane ────┤
 hart 1 port ─► crw_hart 1 ─┬─ load lane ──────────┤
                            ├─ store lane ─────────┤
                            └─ fill-ahead lane ────┤
 AXI4 slave ──► crw_axs ────── DMA lane ───────────┤
                                                   ▼
         crw_bxb: 8 per-bank round-robin arbiters, fill and write phases
                                                   ▼
     crw_bank 0..7 (encoder, decoder, fill and write-back registers,
                    2 x 4096x16 + 1 x 4096x8 SRAM macros each) ◄─► crw_amo
                        ▲                          ▼
 ECC CSRs (0x7C0) ─► crw_ecc (record, counters, scrubber, initialization,
   ecc_irq ◄──────          injection)
                                                   ▼
                   return routing to both harts and the DMA read buffer
```

## Features

- Two hart ports with one request per cycle, 6-bit tags, late store data, commit and squash by tag.
- Eight loads in flight per hart, completing out of order, with load-to-use of 2 cycles.
- Eight-entry store buffer per hart with speculative and committed regions, byte-merge forwarding, coalescing and in-order drain that writes up to two stores per cycle (the oldest and the next, visible at the same clock edge).
- Misaligned loads and stores as two word accesses in one issue slot.
- 32-entry PMP per hart with Smepmp (mseccfg with MML, MMWP and RLB; TOR, NA4, NAPOT, lock, M and U mode) checked in parallel with the bank access.
- AMO*.W, LR.W and SC.W near the banks, with a guard and a claim on the next guard that let the constrained LR/SC loops of both harts succeed on one granule.
- FENCE and aq/rl under RVWMO.
- AXI4 slave with INCR and WRAP bursts up to 16 beats, narrow transfers, strobes and four outstanding reads.
- SECDED on every bank word (Hsiao (39,32)): single-bit errors corrected, double-bit errors detected, load and AMO access faults and AXI SLVERR for uncorrectable words, poison for a partial write over an uncorrectable word.
- Partial writes and AMOs as a fill grant and a write grant of one bank cycle each, with fills of up to four later stores, committed or not, made ahead of the in-order writes into two fill registers per hart and bank.
- Scrubbing with a programmable interval and pass count, a write-back register per bank, initialization of the whole TCM, a first-error record with saturating counters, the `ecc_irq` output, and per-hart error injection, all in ECC registers from CSR 0x7C0 on both hart ports.

## Measured results

The figures below were printed by the top-level tests of `make test`
(simulator run of `dv/tests/tests.list`) on the present design. Every figure
meets its target.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Load-to-use, free bank (aligned, misaligned, forwarded) | 2 cycles | 2 cycles | load_to_use |
| Worst-case load latency over 100,000 loads | 8 cycles | 7 cycles | latency |
| Worst-case load latency with AMOs of the other hart | 8 cycles | 7 cycles | latency_amo |
| Worst-case load latency with partial stores, AMOs, narrow DMA writes and stuck bits at the hot bank | 8 cycles | 7 cycles | latency_ecc |
| Accesses per cycle per hart, loads | 0.85 | 0.898 / 0.889 | throughput |
| Accesses per cycle per hart, 30% stores of random widths | 0.85 | 0.907 / 0.916 | throughput |
| Accesses per cycle per hart, stores only of random widths | 0.85 | 0.944 / 0.950 | throughput |
| Accesses per cycle per hart, stores only, every store partial | 0.85 | 0.899 / 0.896 | throughput_widths |

A partial store takes a fill grant two cycles before its write grant. Each
hart therefore fills up to four later stores ahead of the in-order writes,
with two fill registers per bank, and writes the next store in the same
cycle as the last word of the oldest one where its bank is otherwise idle.
Release 1.1, which wrote one store per cycle, measured 0.697 / 0.715 and
0.620 / 0.635 in the last two rows.

The layout figures below were measured by `make pnr` at 15.6 ns on the
routed layout of the release 1.4 RTL, with 16 data macros and 8 check-bit
macros. Synthesis meets the clock with +0.59 ns (`make synth`). The report
reader `syn/pnr_report.py` printed all but the last two rows, which are the
equivalence check and the reset check of the routed netlist. Every write
stores a whole codeword, so the bit-mask inputs of all 24 macros and the
unused data bit of each check-bit macro are tied to constants and have no
timing path. The hold row covers the other 672 inputs.

| Figure | Target | Measured |
|---|---|---|
| Unrouted nets | 0 | 0 of 192,770 |
| Router DRC violations | 0 | 0 |
| Worst setup slack, slow corner | 0 ns or more | +0.505 ns |
| Worst hold slack, slow corner | 0 ns or more | +0.391 ns |
| Worst setup slack, fast corner | 0 ns or more | +5.313 ns |
| Worst hold slack, fast corner | 0 ns or more | +0.160 ns |
| Reset through the flop clears to the SRAM pins, setup, slow corner | 0 ns or more | +0.510 ns |
| Timing paths from `rst_ni` to the SRAM pins, each corner | none | none |
| Core area, utilization, cells | | 8.616 mm2, 89.0 %, 192,114 |
| Equivalence of the routed netlist with the RTL | proved | proved (exit 0) |
| Reset check of the routed netlist | pass | pass |

The synthesis and layout results in `doc/` give the worst paths of each
corner and the paths of the bank datapath.

## Folders

| Folder | Content |
|---|---|
| rtl/ | RTL, localparam includes (rtl/include), file list `rtl/crw_rtl.f`, lint views |
| dv/ | Testbench, unit testbenches, bound checkers, protocol models, mutant table |
| doc/ | Interface specification, architecture, design review, synthesis and layout results, known issues |
| syn/ | Timing constraints, layout settings and scripts, layout report reader |
| sw/ | Register header `crw_lsu_regs.h` |
| formal/ | Formal proof harnesses |
| tools/ | Everything that names the simulation, synthesis, layout and equivalence tools |

## Building and testing

The CI command is

```
make lint test elab formal coverage mutants
```

| Target | What it runs |
|---|---|
| lint | Verilator `-Wall` and slang on the simulation and synthesis builds |
| test | Unit and top-level tests in the simulator, with bound assertions on |
| elab | Whole-design elaboration refusing latches, loops, undriven and multiply driven nets |
| formal | SymbiYosys proofs of the SECDED code, banks, crossbar, AMO unit, load queue, store buffer, PMP and AXI slave |
| coverage | Line and branch coverage of the RTL over every test, built with Verilator |
| mutants | The mutant table's rows of the enabled units, each against its catching test |
| model | Murphi models of the protocol, the pipeline and the bank fill path (outside CI) |
| synth | Whole-design synthesis at the slow corner, then the netlist reset check and the netlist tests of `dv/gate/crw_gate_tests.list` (outside CI, needs `PDK_ROOT`) |
| pnr | Synthesis, layout at the slow and fast corners, report reader, equivalence and reset check of the routed netlist (outside CI, needs `PDK_ROOT` and `FLOW_HOME`) |
| isa | Rebuilds the instruction-set traces (outside CI) |
| format | Verible formatting of the RTL with the alignment flags of the Makefile |

The RTL build uses `rtl/crw_rtl.f`, the synthesis build reads the same list
with `SYNTHESIS` defined, and the testbench adds `dv/tb/crw_tb.f`. The netlist
tests build the same testbench from `dv/gate/crw_gate_tb.f`, which leaves out
the RTL and the bound checkers and adds models of the two SRAM macros. The
netlist has no backdoor, so each netlist test starts with an initialization
of the TCM through the ECC registers instead of the codeword preload.

`make format` runs Verible over the RTL, except the port declarations, which
are aligned by hand between `// verilog_format: off` and
`// verilog_format: on`. Verible aligns only ANSI port lists, and the modules
declare their ports non-ANSI because the port widths come from localparam
include files that are included inside the module.

The instruction-set traces in `dv/tests/cases/isa/` are generated by
`make isa` and committed with their generator. They come from Spike, taken
from the PyPI package `spike`, run with `--log-commits` on programs built
by `gcc-riscv64-unknown-elf` for rv32imac. The package needs Debian's
`device-tree-compiler`. The simulator of that package has no option of its
own for misaligned accesses, so the ISA string adds Zicclsm, with which it
performs misaligned loads and stores instead of trapping them. The `isa_*`
tests replay the committed traces, so CI does not need either tool.

The tools that run each step and their versions are listed in
`tools/README.rst`.

CI runs `.ci/run` on a clean clone. It installs make, gcc and Python when it
runs as root, runs the six CI targets side by side, each with its own log in
`build/ci`, and prints every log when all have ended. The tests, and more so
the coverage and mutant runs, take a lower priority, so that the proofs stay
inside their time limit. In the release 1.4.1 run on a machine with 8 cores
the whole run took 723 s, set by the coverage run, which builds the
testbenches in Verilator side by side and runs the latency tests on a quarter
of their loads. `make model` needs the Debian package
`rumur`, which `.ci/run` does not install.

## Release 1.4.1

Release 1.4.1 changes the testbench, the checkers and one rule of the
interface specification. The RTL, constraints, layout settings, proofs and
models are those of release 1.4, so its `make model`, `make synth` and
`make pnr` figures stand, and `make synth` was run again for the netlist
tests, which share the testbench. The output timing check of the top level
now judges each simulation instant by the inputs that changed in it. An
output may move only at a rising clock edge, and `X_req_ready` also with the
class and address of its own hart's request, so a reset asserted in the
instant of a request is judged as the specification states. The SRAM
settling check follows the same rule, and the AXI master of the testbench
drives 1 ns after the edge like the hart agents. The new tests
`reset_with_request` and `reset_with_inputs` assert `rst_ni` in the instant
of the hart request drives. Section 4.7 of the interface specification now
gives the replay of a load with several reasons to wait. The CI targets were
run by `.ci/run` on a clean clone of the release commit with an empty HOME
and only the search path in the environment, in 723 s in all, and the
commits after that run change documents only.

| Target | Result | Time |
|---|---|---|
| lint | passed | 35 s |
| elab | passed | 1 s |
| test | 199 of 199 passed (180 top-level, 19 unit), none a known failure, no write-order error | 371 s |
| formal | 26 of 26 proof tasks passed | 417 s |
| coverage | lines 99.9 % (2,271 of 2,273), branches 99.7 % (1,982 of 1,988) of `rtl/`, 171 of 171 cover points | 723 s |
| mutants | 40 of 41 rows killed, 1 waived | 194 s |
| synth | slow-corner worst slack +0.59 ns, 147,932 cells, no path from `rst_ni` to an SRAM pin, netlist reset check and 5 netlist tests passed | 53 s |

## Release 1.4

Release 1.4 repairs two faults of release 1.3. When both harts ran a
constrained LR/SC loop on one granule, the hart whose SC completed first
armed every guard, and the loop of the other hart never succeeded. An LR
that arms no guard now claims the next guard on its granule for its hart.
A fall of `rst_ni` late in a cycle could move the SRAM inputs inside their
setup window, because the raw reset gated the incoming valids. The ports are
now gated with the synchronized reset alone, and `make synth` and `make pnr`
fail on any timing path from `rst_ni` to an SRAM pin. Every target of the
requirements is met, and the release has no known data corruption or hang.
The CI targets were run by `.ci/run` on a clean clone on a machine with 8
cores, with an empty HOME and only the search path in the environment, in
744 s in all, and the commits after that run change documents and the
protocol model only. `make pnr` (which runs `make synth` first) ran on a
clean clone of an earlier commit with the same RTL, constraints, layout
settings and tool scripts, and the commits between the two runs change
checkers, tests and documents only.

| Target | Result | Time |
|---|---|---|
| lint | passed | 37 s |
| elab | passed | 1 s |
| test | 191 of 191 passed (172 top-level, 19 unit), none a known failure, no write-order error | 411 s |
| formal | 26 of 26 proof tasks passed | 434 s |
| coverage | lines 99.9 % (2,271 of 2,273), branches 99.7 % (1,982 of 1,988) of `rtl/`, 171 of 171 cover points | 744 s |
| mutants | 40 of 41 rows killed, 1 waived | 229 s |
| model | the three Murphi models passed (401,155, 113,489 and 1,186,840 states), on a later commit that changes the protocol model and documents only | 284 s |
| synth | slow-corner worst slack +0.59 ns, 147,932 cells, no path from `rst_ni` to an SRAM pin, netlist reset check and 5 netlist tests passed | with pnr |
| pnr | every net routed, no router DRC violation, worst setup and hold slack +0.505 and +0.391 ns (slow), +5.313 and +0.160 ns (fast), reset to the SRAM pins +0.510 ns, no path from `rst_ni` to an SRAM pin at either corner, hold on all 672 timed macro pins, equivalence proved, routed reset check passed; 8.616 mm2 core, 192,114 cells | 436 s with synth |

Not run for the release: the whole top-level list on the netlist, netlist
simulation with cell delays, an equivalence proof with paired registers, and
a complete rule check and LVS of the merged layout. These and the other open
items are in the known issues. Section 7 of the test plan gives the runs in
full.

## Release 1.3

Release 1.3 adds Smepmp with 32 PMP entries per hart to release 1.2, and
both are released from one commit. Its figures are those of its own run,
listed here. Release 1.2 widens the drain of the store
buffer: the oldest and the next store are written in one cycle where the
bank of the next is otherwise idle, four later stores fill ahead from the
BK check, and each hart has two fill registers at every bank. Every target
of the requirements is met, and the release has no known data corruption or
hang. The CI targets were run by `.ci/run` on a clean clone of the release
commit on a machine with 8 cores, in 1,058 s in all, and the commits after
that run change documents only. `make pnr` (which
runs `make synth` first) ran on a clean clone of an earlier commit with the
same RTL, constraints, layout settings and tool scripts, and `make model`
on another; the commits between them change tests, proofs, CI scripts and
documents only.

| Target | Result | Time |
|---|---|---|
| lint | passed | 75 s |
| elab | passed | 1 s |
| test | 179 of 179 passed (160 top-level, 19 unit), none a known failure, no write-order error | 605 s |
| formal | 26 of 26 proof tasks passed | 732 s |
| coverage | lines 100.0 % (2,244 of 2,245), branches 99.9 % (1,970 of 1,972) of `rtl/`, 169 of 169 cover points | 1,058 s |
| mutants | 40 of 41 rows killed, 1 waived | 315 s |
| model | the three Murphi models passed (87,273, 113,489 and 1,186,840 states) | 200 s |
| synth | slow-corner worst slack +0.26 ns, 148,218 cells, netlist reset check and 5 netlist tests passed | with pnr |
| pnr | every net routed, no router DRC violation, worst setup and hold slack +0.27 and +0.46 ns (slow), +4.61 and +0.17 ns (fast), reset to the SRAM pins +0.27 ns, hold on all 672 timed macro pins, equivalence proved, routed reset check passed; 8.616 mm2 core, 191,328 cells | with synth |

Not run for the release: the whole top-level list on the netlist, netlist
simulation with cell delays, an equivalence proof with paired registers, and
a complete rule check and LVS of the merged layout. These and the other open
items are in the known issues. Section 7 of the test plan gives the runs in
full.

## Release 1.2

Release 1.2, the pair drain and fill-ahead from allocation, closes the
throughput target of store-only streams with partial stores that release
1.1 missed (0.697 / 0.715 and 0.620 / 0.635 there). It was released
together with release 1.3, so its figures are those of the table above.

## Release 1.1

Release 1.1 adds SECDED with scrubbing and fill-ahead to release 1.0. It has
no known data corruption or hang. One target is missed: the throughput of
store-only streams with partial stores (known issues, item 13). Every target
below was run on the release commit on a machine with 8 cores: the six CI
targets by `.ci/run` on a clean clone, and `make model` and `make pnr`
(which runs `make synth` first) on a second clean clone. The commits after
the release run change documents only.

| Target | Result | Time |
|---|---|---|
| lint | passed | 24 s |
| elab | passed | 1 s |
| test | 139 of 141 passed (126 top-level, 15 unit), throughput and throughput_widths fail as listed known failures, no write-order error | 190 s |
| formal | 21 of 21 proof tasks passed | 207 s |
| coverage | lines 99.9 % (1,522 of 1,523), branches 99.8 % (1,294 of 1,296) of `rtl/`, 107 of 107 cover points | 1,284 s |
| mutants | 32 of 37 rows killed, 3 equivalent by their proofs, 2 waived | 1,193 s |
| model | the three Murphi models passed (87,273, 113,489 and 957,339 states) | 253 s |
| synth | slow-corner worst slack +0.85 ns, 93,863 cells, netlist reset check and 5 netlist tests passed | with pnr |
| pnr | as in the layout table above | 345 s |

Not run for the release: the whole top-level list on the netlist, netlist
simulation with cell delays, an equivalence proof with paired registers, and a
complete rule check and LVS of the merged layout. These and the other open
items are in the known issues. Section 7 of the test plan gives the runs in
full.

## Release 1.0

Release 1.0 has every feature that the requirements ask for, apart from the
later work they list, and no known data corruption or hang. Every target
below was run on the release commit on a machine with 8 cores: the six CI
targets by `.ci/run` on a clean clone, and `make model` and `make pnr` (which
runs `make synth` first) on a second clean clone while the CI run was under
way. The commits after the release run change documents only.

| Target | Result | Time |
|---|---|---|
| lint | passed | 35 s |
| elab | passed | under 1 min |
| test | 113 of 113 passed (104 top-level, 9 unit), none a known failure, no write-order error | 181 s |
| formal | 13 of 13 proof tasks passed | 225 s |
| coverage | lines 99.9 % (1,056 of 1,057), branches 99.9 % (893 of 894) of `rtl/`, 39 of 39 cover points | 1,779 s |
| mutants | 25 of 30 rows killed, 3 equivalent by their proofs, 2 waived | 1,322 s |
| model | both Murphi models passed (87,273 and 113,489 states) | 551 s |
| synth | slow-corner worst slack +2.52 ns, 77,555 cells, netlist reset check and 4 netlist tests passed | with pnr |
| pnr | every net routed, no router DRC violation, worst setup and hold slack +1.97 and +0.55 ns (slow), +5.59 and +0.21 ns (fast), hold on all 752 macro pins, equivalence proved, routed reset check passed; 6.741 mm2 core, 102,868 cells | 586 s |

Not run for release 1.0: the whole top-level list on the netlist, netlist
simulation with cell delays, an equivalence proof with paired registers, and a
complete rule check and LVS of the merged layout.

## Known issues

Open issues, missed targets and features not yet built are listed in the
known issues document in `doc/`.
