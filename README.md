# Bergenia-ZF

Bergenia-ZF is a downlink zero-forcing precoding-weight engine for massive
MIMO radio units. It reads sounding-based channel estimates H from memory,
computes W = H^H (H H^H + sigma^2 I)^-1 for every subband of up to four
carriers, and writes the weights into each carrier's inactive weight bank,
which it makes active at the next slot strobe. Each subband is inverted with
a Neumann series when its Gram matrix is diagonally dominant enough, and with
an exact LDL^H inverse otherwise. Carriers may belong to different operators,
so each has its own address window, job slots, contexts and share of the
compute.

```
          AXI4-Lite             slot strobe                      bank_sel
              |                      |                              ^
        +-----------+  rings  +-----------+  records, W     +---------+
        | bzf_regs  |-------->| bzf_sched |---------------->| bzf_wr  |--> AXI4 AW/W/B
        +-----------+<--------+-----------+                 +---------+
                       events   |  fills, admission               ^
                                v                                 |
 AXI4 AR/R --> bzf_fetch --> bzf_scratch (H, aux per context)     |
                                |        ^                        |
                                v        |                        |
                bzf_gram --> bzf_dom --> bzf_neu (series)          |
                                    \--> bzf_chol (exact)         |
                                                 \--> bzf_prod ---+
                bzf_array: shared complex MAC lanes for gram, neu and prod
                bzf_recip: shared 1/x and 1/sqrt(x) for dom, neu, chol and prod
```

## Features

- Large build: 64 antennas, 16 layers, four carriers, 64 complex MAC lanes,
  256-bit AXI4 manager. Small build: 32 antennas, 8 layers, two carriers,
  16 lanes, 128-bit manager. Both come from the same RTL.
- Gram matrix in exact wide integers, sigma^2 per carrier, per-index
  power-of-two equilibration before rounding to 18-bit block floating point.
- Per-subband dominance ratio with exact integer threshold compares, two to
  four series terms, or the exact path above the top threshold.
- Layer power normalization to a per-carrier target, 16-bit I/Q output with
  a per-subband exponent.
- Descriptor ring, two job slots and four contexts per carrier, per-carrier
  address windows applied atomically, weighted deficit scheduling of the
  array and the exact path, commit deadlines, stale and singular flags, one
  result per subband in registers and in memory.
- Bank select flips on the slot strobe's clock edge, only after every write
  of the job has an OKAY response.

## Repository

| Path | Contents |
| --- | --- |
| rtl/ | SystemVerilog, one folder per unit; `rtl/bzf_large.f` and `rtl/bzf_small.f` are the file lists of the two builds, and `rtl/lint/verible.flags` holds the formatter rules |
| dv/ | testbench: unit tests in `dv/unit/`, the top-level pyuvm environment and tests in `dv/tests/` (`bzf_env.py`, `env/`), the reference model in `dv/model/`, the mutant table in `dv/mutants/`, coverage exclusions in `dv/coverage/` |
| doc/ | `interface.rst` (ports, registers, formats, rules), `architecture.rst`, `design_review.rst`, `verification.rst`, `formal.rst`, `coverage.rst` |
| sw/ | `bzf_regs.h`, the register header for software |
| syn/ | clock and port constraints, port declarations of the SRAM macros, and the layout settings in `syn/pnr/` |
| formal/ | SymbiYosys proofs and their harnesses |
| tools/ | everything that names the simulator, synthesis, place-and-route and equivalence tools (see `tools/README.rst`) |
| scripts/ | result summary, coverage report, layout report, mutant script and the generator of the reciprocal seed table |

## Running

The test command is:

```
make lint elab test
```

`make lint` checks that every file under `rtl/` is named by a file list and
every RTL file is as the formatter writes it, and runs Verilator -Wall and
slang on both builds, `make elab` reads the whole
design through synthesis and refuses latches, loops, undriven and multiply
driven nets, and `make test` runs every unit and top-level test in both
builds and ends with a line `N passed, N failed`. Single runs are
`make unit-<unit>-<build>` and `make top-<test module>-<build>`.
`make formal`, `make mutants` and `make coverage` run the proofs, the
mutant table and Verilator coverage, and `.ci/run` runs everything above on
a clean clone, in one make. There the small build's top-level tests run
once, under the coverage simulator, and their results count for both the
tests and coverage (`doc/coverage.rst`). The small series accuracy and
isolation runs are the exceptions, because they are the longest, and run
in the simulator alone. Checks that fail and stay in the
suite are listed with their reasons in `dv/known_failures.txt`.

The release targets run outside `.ci/run`. `make test-release` runs the
large build's full-size isolation, isolation-window, refresh, reject, soak,
series accuracy and share-write runs, which take up to 45 minutes each, and
ends with its own `N passed, N failed` line. `make synth` synthesizes every
unit of the large build and the whole engine of both builds at the slow
corner. `make pnr` lays out each unit under the stock OpenROAD flow at the WC
and BC corners, proves each routed netlist equal to its RTL, prints the
layout table and then runs both border checks, and it fails when either
check fails. `make border-<build>` synthesizes `bzf_top` with every unit
kept whole, and in the large build the chol parts too, and checks by static
timing that every input of each of them is registered on at least one side
of its boundary. `make gate-small` runs the top-level
gate tests on the synthesized netlist of `bzf_top` (after `make synth`, or
`make run-synth TOP=bzf_top BUILD=small`). The tools behind these targets and their versions
are listed in `tools/README.rst`.

## Release

No release is named for this tree. A release passes every check of the
requirements, and these remain open (Known issues gives each with its
figures):

- `make test-release` was not run on this tree, and the large build's
  isolation figures come from runs made before this tree's abort rules.
- The admission proofs of the three-carrier pick rule, the level bound
  with the shares held, the array wait, the waits of three carriers and
  the share windows are not proved on the two-cycle update, and the
  isolation configuration's share window is false at the proof harness's
  sizes.
- The isolation runs hold carriers 1 to C-1 to their finish and commit
  limits in every phase measured, but the large run's worst phase was not
  measured, and carrier 0's stream falls short of its full exact-path share
  in the small build and in the large build's slot-start phase.
- The array window of carriers 1 to C-1 at the isolation shares is not
  kept as the requirements state it. A carrier whose own subbands go
  singular, or wait in chol on the exact path, can receive up to 4 x P
  issue cycles (1,024 in the large build, 512 in the small) less than its
  share less one subband, and no top-level run measures the window in that
  case.
- The flattened `bzf_top` misses 400 MHz in both builds (netlist slack
  -341 ps large and -371 ps small, `make synth` on 00e005c). The engine's
  figure is taken with every unit kept whole and the kept run's settings
  (Measured results).
- `make gate-large` was not run. The gate tests were run on the small
  build's netlist only.
- `.ci/run` takes longer than the half hour that it aims at (Measured
  results).

The synthesis and layout checks were made on this tree's RTL, each with
the machine to itself:

| Check | Result | Made by |
| --- | --- | --- |
| synthesis of every large unit, and of `bzf_top` kept whole in both builds | every run meets both figures at 400 MHz; kept whole, the engine's netlist slack is 8 ps large and 161 ps small (below); exit 0. The flattened `bzf_top` runs, kept for information and the gate tests, miss (below) | `make synth` on 00e005c |
| layout of every unit and chol part of both builds at WC and BC, each routed netlist proved equal to its RTL | 27 of 27 runs pass (`layout: 27 passed, 0 failed`), 1 h 31 min | `make pnr PNR_JOBS=2 PNR_CORES=4` (the defaults on 8 cores), runs on 7ffd361, 19d80ab and 2c30e3e (below) |
| border check, small build | 16,734 unit input bits, 0 fail, 0 untimed | `make pnr-border` on 00e005c |
| border check, large build, units and chol parts | 54,175 unit and chol part input bits, 0 fail, 0 untimed | `make pnr-border` on 00e005c |
| gate tests on the synthesized `bzf_top` of the small build | 2 passed, 0 failed (`test_reset_from_x`, `test_one_subband`), 20 min, on e5cd070 | `make gate-small` |

The layout runs of that one `make pnr` started on three commits, because
the flow settings were committed while it ran. The three have the same
RTL and the same constraints in effect. Between them only the comment on
the reset release in `syn/bzf_top.sdc` changed (the exception and the
script that lifts it are as they were), the corner report prints slack to
three decimals in place of one, and runs that started on 2c30e3e drop their
stage databases once their flow passes. `make pnr` as it stands also runs
both border checks after its table (`make pnr-border`), which were run on
their own after it. The gate tests read the flattened `bzf_top`, whose
synthesis settings and RTL have not changed since e5cd070.

## Measured results

Figures are from the make target named with each. The small build's runs,
the unit tests, both builds' throughput and exact-path accuracy runs,
`make coverage`, `make mutants` and `make formal` are from `.ci/run` on a
clean clone of 6d23a6f with an empty HOME, the last row, unless the row
names another run. This tree differs from 6d23a6f in documents only.
The large build's full-size runs belong to `make test-release`, which was
not run whole on this tree. The large figures below come from single runs
of its modules made on earlier commits, each named in the row or in Known
issues. A target is the requirements' figure unless it is marked as that
of the interface specification (spec), the architecture notes or the
verification notes.

| Figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| cycles per three-term subband, between outputs | 585.1 | 313.3 | 680 / 350 | `make top-test_throughput-<build>` |
| cycles per subband over the whole 16-subband job | 635.1 | 344.1 | 680 / 350 | same |
| array use, with the first series step as a diagonal scaling | 89.6% | 85.6% | 85% (large) | same |
| carriers 1 to C-1, 69-subband jobs at 40/20/20/20 (40/20), strobes every 200,000 cycles at three phases, carrier 0 streaming overrunning exact-path jobs planned to keep it backlogged: largest finish (last write answered) after the descriptor | 179,695 cycles in the slot-start and middle phases, from runs recorded in e74c234 and 0487f6f, before this tree's abort rules. The worst phase was not measured. Carrier 0 took 39.4% and 39.5% of the chol admissions against 40% less one subband (Known issues) | 36,867 cycles (carrier 0 took 56% against 66.7% less one subband, Known issues) | 200,000 (spec: 1 ms less one 0.5 ms slot) | `make top-test_isolation-<build>` |
| the same, largest commit after the descriptor | 271,887 cycles (same run) | 230,868 cycles | 400,000 (1 ms) | same |
| exact-path isolation window of carriers 1 to C-1 (share less one subband), smallest margin | 0.8 subband (slot-start and middle phases) | 2.7 subbands (slot-start phase, 3.7 in the others) | 0 or more (spec) | same |
| array window of carriers 1 to C-1 at the isolation shares (share less one subband), series jobs only, which owe no product pass, smallest margin; in brackets over the specification's floor, which is lower by 4 product passes | 246 (1,270) issue cycles (7f84467) | 144 (656) issue cycles | 0 or more | `make top-test_isolation_windows-<build>`, `test_array_windows` |
| carrier 0 rewriting its SHARES every 10 or 100 cycles, or changing it, windows of the other carriers, smallest margin | not run on this tree | 165 of 296 issue cycles | 0 or more (verification notes) | `make top-test_shares-<build>` |
| four-carrier (two-carrier) refresh, 69 subbands each, strobes every 200,000 cycles: first descriptor to last write answered, and to last commit | 134,744 and 200,001 cycles (7f84467) | 30,032 and 200,001 cycles | 200,000 (spec) and well inside 400,000 (1 ms) | `make top-test_refresh-<build>` |
| series subbands within r^(N+1)/(1-r) + 2^-11 at the series unit, of 504 | 504 (seriescheck branch, 64b3fc8) | 504 | 99% | `make top-test_series_accuracy-<build>` |
| series subbands within the hard limit at the series unit on every column, of 504, and the worst column against its limit | 504, 0.653 (64b3fc8) | 504, 0.533 | every subband (verification notes) | same |
| series subbands whose W mantissas and exponent equal the product of the probed series inverse bit for bit | all (64b3fc8) | 504 of 504 | every subband (verification notes) | same |
| series subbands at the ports within that figure plus the output rounding term, of the 441 whose H0 H0^H has a condition number up to 10^6, the other 63 not counted (Known issues) | 441 (64b3fc8) | 441 | 99% (spec) | same |
| exact path with sigma^2, worst column error against float64, every subband with a condition of A up to 100 (rank-deficient H0 of rank K/2 included, beyond the specification's figure) | 7.1e-4 (condition 67.5) | 5.3e-4 (condition 29.6) | 2^-8 (3.9e-3, spec) | `make top-test_accuracy-<build>` |
| exact path with SIGMA2 zero, worst inter-layer leakage of H W over the subbands with a Gram condition up to 100 (5 a build) | -75.7 dB (condition 57.2) | -78.9 dB (condition 31.7) | -40 dB | `make top-test_exact-<build>`, `test_exact_path_zero_forcing` |
| exact path, cycles per subband over whole slot periods in steady state | 555.7 | 239.2 | 560 (architecture notes) | `make unit-chol-<build>`, `test_steady_rate` |
| exact path, cycles per subband with two in flight, first to last of 8 | 513.4 | 206.6 | | `make unit-chol-<build>`, `test_two_in_flight` |
| exact path, cycles from start to done in steady state | 1,042 to 1,277 | 467 to 487 | 3,000 | `make unit-chol-<build>` |
| cycles from an abort to its job's last weight, exponent or non-stale record burst, largest over 3 trials per cause: deadline, disable and read error (aimed at the cycle before a burst); write error, read window and write window failure (not aimed) | 1, 1, 1; -3, -3, -16 | 1, 1, 1; -3, -3, -16 | 1 (spec: the cycle after the abort) | `make top-test_abort_latency-<build>` |
| read bursts outstanding at most | 16 | 16 | 16 | `make unit-fetch-<build>`, `fills_of_all_carriers` |
| line and branch coverage | 98.5% lines, 96.2% branches, every cocotb bin (39) hit, 23 of 23 SVA cover properties hit, over the small build's runs | | 90% | `make coverage` |
| mutants caught by their test | 29 of 34 rows (30 drawn, M44 to M47 chosen): M33 and M42 proved equivalent, M31 proved in a reduced configuration, M17 proved before its line moved, M32 waived; M43 runs against the large build's share-window test (verification notes) | | 30 drawn, at most 2 waived | `make mutants` |
| formal proofs | proved on the two-cycle admission update: bank flip rules (wr_commit), TIME counter (regs_time), the pick rule and the level range with shares and backlog free (sched_admit_pick2), the order invariants with the shares held (order2), the exact-path level bound (exact_bound2) and the exact-path service wait (exact_wait2), two carriers; the window cover is reached. Open: pick3, bound2, bound3, wait2, wait3, window2, window3, exact_window2, exact_window3 and the bounded check exact_window2_free | | commit atomicity and the scheduler's service bound proved | `make formal` |
| `.ci/run` wall time, clean clone of 1f0b737 with an empty HOME, `444 passed, 25 failed` with every failure listed | 29 min 53 s on 8 cores; not measured on 2 cores on this tree. The later runs below, of a larger suite, take longer | | half an hour (aim), and 100 min on 2 cores (verification notes) | `.ci/run` |
| `.ci/run` on a clean clone of 469bc54 with an empty HOME, 8 cores, `559 passed, 31 failed`, exit 0, every failure listed | 67 min 52 s, past the 30 min target. sched_admit_pick2 passed in 295 s and sched_admit_order2 in 391 s in the run's first phase. Coverage 98.5% lines and 96.1% branches; 29 of 34 mutants caught, the other five listed. The abort model's order of a read's window and bus failures in one cycle, with its model test, and checks and stimulus shared by `test_read_abort`, `test_abort_probe`, `test_abort_latency` and `test_errors` changed after 469bc54, and `make model-check` and those four modules in both builds passed on the changed tree | | half an hour (aim) | `.ci/run` |
| `.ci/run` on a clean clone of a51cdbf with an empty HOME, 8 cores, `582 passed, 25 failed`, exit 0, every failure listed | 61 min 39 s, past the 30 min target. sched_admit_pick2 passed in 246 s and sched_admit_order2 in 285 s in the run's first phase. Coverage 98.5% lines and 96.2% branches; 29 of 34 mutants caught, the other five listed. | | half an hour (aim) | `.ci/run` |
| `.ci/run` on a clean clone of 2f6b5c2 with an empty HOME, 8 cores, `582 passed, 25 failed`, exit 0, every failure listed | 37 min 24 s, past the 30 min target. sched_admit_pick2 passed in 173 s and sched_admit_order2 in 235 s in the run's first phase. Coverage 98.5% lines and 96.2% branches; 29 of 34 mutants caught, the other five listed. | | half an hour (aim) | `.ci/run` |
| `.ci/run` on a clean clone of 23e35a9 with an empty HOME, 8 cores, `582 passed, 25 failed`, exit 0, every failure listed | 50 min 40 s, past the 30 min target. sched_admit_pick2 passed in 287 s and sched_admit_order2 in 415 s in the run's first phase. Coverage 98.5% lines and 96.2% branches; 29 of 34 mutants caught, the other five listed. The RTL of 23e35a9 is this tree's, and its tests differ in comments only | | half an hour (aim) | `.ci/run` |
| `.ci/run` on a clean clone of 6d23a6f with an empty HOME, 8 cores, `582 passed, 25 failed`, exit 0, every failure listed | 46 min 52 s, past the 30 min target. sched_admit_pick2 passed in 265 s and sched_admit_order2 in 366 s in the run's first phase. Coverage 98.5% lines and 96.2% branches; 29 of 34 mutants caught, the other five listed | | half an hour (aim) | `.ci/run` |

Slow-corner synthesis at 400 MHz. The large rows and both `bzf_top` builds
are from one `make synth` on 00e005c, which has this tree's RTL; the small
unit rows are from the synthesis step of the `make pnr` above (its
`synth/synth.log`, on 2c30e3e, same RTL). The netlist slack is static
timing of the synthesized netlist with ideal clocks. The layout estimate is
synthesis's estimate with wires, clock tree and port buffers, and is the
gate before layout. Both must be at or above zero, and `make synth` fails
otherwise.

Every unit meets both figures in its own run. The engine's figure is
`bzf_top` synthesized with every unit kept whole (`make synth-kept-<build>`,
the netlist that the border check reads), because the engine is laid out
unit by unit; in the large build the chol parts are kept whole too, as
they are laid out. Report timing of the whole engine gives every net a
wire load by its fan-out from the area of the whole netlist, more than a
unit's own run gives the same net, while synthesis sizes cells by its
estimate of the layout. Built with the ports of the text at the full
period, as before, the engine missed by 560 ps (large) and 476 ps (small)
with its estimate met (`make synth` on 7ffd361). The kept run now builds
each unit in its place with the times of the whole design, aims at four
fifths of the period and lengthens paths between registers by 5%
(`tools/README.rst`); the clock, uncertainty and port delays are those of
`syn/bzf_top.sdc`, and the unit runs and the layout's synthesis keep the
plain settings. The flattened `bzf_top` runs are kept for information and
for the gate-level tests, and still miss (Known issues).

| Run | Netlist slack | Layout estimate | Cells | Area (um2) |
| --- | --- | --- | --- | --- |
| bzf_array | 112 ps | 9 ps | 413,621 | 55,221 |
| bzf_chol | 89 ps | 6 ps | 768,022 | 100,962 |
| bzf_dom | 92 ps | 119 ps | 42,777 | 6,932 |
| bzf_fetch | 181 ps | 267 ps | 11,946 | 1,644 |
| bzf_gram | 42 ps | 114 ps | 146,049 | 21,224 |
| bzf_neu | 86 ps | 2 ps | 259,985 | 34,757 |
| bzf_prod | 77 ps | 8 ps | 179,945 | 24,024 |
| bzf_recip | 77 ps | 332 ps | 6,694 | 956 |
| bzf_regs | 197 ps | 14 ps | 29,070 | 4,353 |
| bzf_sched | 37 ps | 10 ps | 44,359 | 7,248 |
| bzf_scratch | 1012 ps | 1493 ps | 5,970 | 31,110 |
| bzf_wr | 191 ps | 40 ps | 9,836 | 6,944 |
| bzf_top, large, units and chol parts kept whole | 8 ps | 306 ps | 1,946,891 | 297,129 |
| bzf_top, large, flattened (information) | -341 ps | 6 ps | 1,887,793 | 294,106 |
| bzf_top, small, units kept whole | 161 ps | 498 ps | 915,687 | 131,298 |
| bzf_top, small, flattened (information) | -371 ps | 3 ps | 888,599 | 129,613 |
| bzf_array, small | 145 ps | 1 ps | 101,746 | 13,866 |
| bzf_chol, small | 177 ps | 13 ps | 484,735 | 59,456 |
| bzf_dom, small | 129 ps | 253 ps | 20,603 | 3,132 |
| bzf_fetch, small | 418 ps | 593 ps | 6,576 | 926 |
| bzf_gram, small | 104 ps | 101 ps | 51,657 | 7,353 |
| bzf_neu, small | 198 ps | 4 ps | 80,385 | 10,918 |
| bzf_prod, small | 69 ps | 83 ps | 99,221 | 14,442 |
| bzf_recip, small | 77 ps | 332 ps | 6,694 | 956 |
| bzf_regs, small | 285 ps | 66 ps | 16,971 | 2,357 |
| bzf_sched, small | 262 ps | 206 ps | 20,219 | 3,300 |
| bzf_scratch, small | 1413 ps | 1516 ps | 3,042 | 9,532 |
| bzf_wr, small | 382 ps | 155 ps | 6,440 | 4,023 |

The scratchpad's area is mostly its SRAM macros. Synthesis trades spare time
for area wherever its layout estimate allows, so the netlist slack of a run
moves by tens of picoseconds between nearly equal sources.

Layout of every unit under the stock OpenROAD flow on ASAP7 at 400 MHz,
from one `make pnr PNR_JOBS=2 PNR_CORES=4` over the whole run list of both
builds on this tree's RTL (runs on 7ffd361, 19d80ab and 2c30e3e, see
Release), which ends with the table of `make pnr-report` (one unit is
`make pnr-<unit>-<build>`). Slacks are in picoseconds at the WC and BC
corners after routing, with the routed parasitics. "Equivalent" means the
routed netlist was proved equal to its RTL. Minutes are the wall time of
the run's synthesis, layout and proof, and the peak is the largest process
of the run. Two runs went at once on 8 cores and 24 GB, and a `make synth`
and scratch syntheses ran beside the first hour, which lengthens those
minutes. The whole `make pnr` took 1 h 31 min.

The engine is far past 40,000 cells, so it is laid out unit by unit from
one `syn/pnr/config.mk` and one SDC (`syn/pnr/bzf_pnr.sdc`, which reads
`syn/bzf_top.sdc`), each unit against the port budget of that SDC. The
border checks (`make pnr-border`) show that this budget holds: every unit
input, and in the large build every input of a chol part, is registered on
at least one side. Outside its units, `bzf_top` holds one flop and one
constant, which no run lays out.

The small build is laid out at full size, unit by unit:

| Unit | Cells | Macros | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalent | Minutes | Peak GB | Verdict |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bzf_prod | 199,554 | 0 | 23,006 | 332 | 56 | 1138 | 6 | 0 | 0 | yes | 9 | 2.6 | PASS |
| bzf_neu | 159,229 | 0 | 18,033 | 612 | 98 | 1107 | 22 | 0 | 0 | yes | 7 | 2.0 | PASS |
| bzf_array | 159,103 | 0 | 18,722 | 424 | 65 | 1095 | 3 | 0 | 0 | yes | 5 | 2.4 | PASS |
| bzf_gram | 106,123 | 0 | 12,020 | 856 | 67 | 1190 | 3 | 0 | 0 | yes | 4 | 1.4 | PASS |
| bzf_chol | 615,059 | 0 | 69,806 | 402 | 66 | 970 | 3 | 0 | 0 | yes | 17 | 10.6 | PASS |
| bzf_regs | 27,786 | 0 | 3,237 | 904 | 75 | 1184 | 9 | 0 | 0 | yes | 2 | 0.6 | PASS |
| bzf_sched | 46,289 | 0 | 5,554 | 761 | 73 | 1399 | 8 | 0 | 0 | yes | 2 | 0.9 | PASS |
| bzf_fetch | 14,652 | 0 | 1,588 | 949 | 77 | 1207 | 7 | 0 | 0 | yes | 1 | 0.6 | PASS |
| bzf_scratch | 33,921 | 6 | 12,230 | 1145 | 93 | 1566 | 17 | 0 | 0 | yes | 2 | 0.7 | PASS |
| bzf_recip | 9,755 | 0 | 1,196 | 951 | 73 | 1580 | 9 | 0 | 0 | yes | 1 | 0.5 | PASS |
| bzf_dom | 38,917 | 0 | 4,714 | 770 | 70 | 1479 | 9 | 0 | 0 | yes | 1 | 0.6 | PASS |
| bzf_wr | 19,892 | 2 | 5,197 | 508 | 75 | 1129 | 9 | 0 | 0 | yes | 1 | 0.5 | PASS |

The large build is laid out the same way, except bzf_chol, which is about
770,000 cells after synthesis. The small chol took 10.6 GB at 615,000
routed cells, and the whole large chol has not been tried with the machine
to itself. `make pnr` lays it out by parts from the same config.mk and SDC:
one slot (`bzf_chol_slot`, which serves both slot instances), the
arbitration (`bzf_chol_arb`, which holds the operand selects, the slot
handshakes and the unit ports), the MAC (`bzf_chol_mac`) and the writeback
(`bzf_chol_wb`). Every boundary between these parts is registered on at
least one side (`make border-large`, below), and in the RTL `bzf_chol` is
only their wiring (architecture notes, Exact path).

| Unit | Cells | Macros | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalent | Minutes | Peak GB | Verdict |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bzf_prod | 408,998 | 0 | 43,725 | 404 | 63 | 1125 | 6 | 0 | 0 | yes | 21 | 3.9 | PASS |
| bzf_array | 691,947 | 0 | 79,345 | 310 | 49 | 1158 | 2 | 0 | 0 | yes | 27 | 6.8 | PASS |
| bzf_chol_slot | 427,800 | 0 | 48,193 | 264 | 75 | 906 | 9 | 0 | 0 | yes | 12 | 5.3 | PASS |
| bzf_gram | 311,409 | 0 | 35,092 | 578 | 61 | 1230 | 5 | 0 | 0 | yes | 9 | 3.2 | PASS |
| bzf_chol_mac | 306,793 | 0 | 33,389 | 991 | 60 | 1542 | 3 | 0 | 0 | yes | 10 | 5.2 | PASS |
| bzf_neu | 566,150 | 0 | 63,094 | 374 | 99 | 977 | 23 | 0 | 0 | yes | 31 | 5.7 | PASS |
| bzf_regs | 49,795 | 0 | 6,082 | 780 | 76 | 1213 | 8 | 0 | 0 | yes | 2 | 1.1 | PASS |
| bzf_sched | 90,490 | 0 | 11,034 | 373 | 74 | 1213 | 8 | 0 | 0 | yes | 3 | 1.7 | PASS |
| bzf_fetch | 27,518 | 0 | 2,897 | 618 | 74 | 1047 | 9 | 0 | 0 | yes | 1 | 0.8 | PASS |
| bzf_scratch | 96,695 | 11 | 38,636 | 893 | 169 | 1458 | 38 | 0 | 0 | yes | 2 | 1.7 | PASS |
| bzf_recip | 9,755 | 0 | 1,196 | 951 | 73 | 1580 | 9 | 0 | 0 | yes | 1 | 0.6 | PASS |
| bzf_dom | 87,617 | 0 | 10,885 | 744 | 69 | 1411 | 7 | 0 | 0 | yes | 2 | 1.3 | PASS |
| bzf_wr | 29,214 | 2 | 8,574 | 516 | 76 | 1117 | 8 | 0 | 0 | yes | 1 | 0.6 | PASS |
| bzf_chol_arb | 118,438 | 0 | 13,343 | 752 | 71 | 1129 | 7 | 0 | 0 | yes | 2 | 1.2 | PASS |
| bzf_chol_wb | 3,017 | 0 | 280 | 1280 | 72 | 1635 | 13 | 0 | 0 | yes | 1 | 0.4 | PASS |

The longest runs were the large bzf_neu (31 minutes, 5.7 GB) and the large
bzf_array (27 minutes, 6.8 GB); the largest process was the small
bzf_chol's (10.6 GB). Every proof, the large chol's parts included, treats
x of the reference as free, not as don't-care.

The synthesized netlist of `bzf_top` in the small build, from `make
run-synth TOP=bzf_top BUILD=small` on e5cd070, passes `test_gate_reset` (started from unknown values in
every register, it leaves reset with every valid, ready, `bank_sel_o` and
`irq_o` known) and the one-subband test of `test_carrier` (`make
gate-small`, 2 passed, 0 failed). Its simulation takes about 7 GB.

## Known issues

Each line is a missed target, an unbuilt part or a known weakness, with its
reason. The failing checks among them are listed in `dv/known_failures.txt`,
so that they stay in the suite without failing CI. None of them is a known
data corruption or hang.

- In the small build's scheduler unit test `test_share_window`, carrier 0
  (40/20) gets 4896 of 7872 cycles in one window against 5248 less one
  subband, 56 cycles short (`make unit-sched-small`,
  `dv/known_failures.txt`). The test opens its windows at the G takes, and
  the admission unit charges each subband 1 to 423 cycles earlier. The
  subbands of that window were charged from cycle 20,314, while carrier 0
  was out of the backlog at the unit's port until cycle 20,501. The unit
  therefore saw the backlog change within the window, while the trace saw
  it just before the window's first G take. The trace sees the same 126
  backlog changes as the port, 0 to 2 cycles earlier. Opened at the
  charges with the port's backlog, 75 windows qualify and none is short
  (least margin 109.3 cycles). The specification gives carrier 0 at 40/20
  only the general window, which the failing window keeps with cycles
  counted as the test counts them (4896 against 4853 less O). The large
  build keeps every window (least margin 52.8 cycles,
  `make unit-sched-large`).
- The admission proofs lost ground with the two-cycle update. Proved on
  it: the pick rule and level range of two carriers with shares and
  backlog free (sched_admit_pick2, 363 s), the order invariants with
  the shares held (sched_admit_order2, 455 s), the exact-path level bound
  and service wait of two carriers (sched_admit_exact_bound2,
  sched_admit_exact_wait2), with 600 s limits for pick2 and order2. Not
  proved: the pick rule of three carriers (sched_admit_pick3, which passed
  in 48 s on the first two-cycle form and times out at 600 s on the final
  one), the level bound B with the shares held for two carriers
  (sched_admit_bound2, whose induction step breaks `f_tier_bounded` when a
  carrier leaves for one cycle while its kept bit is still in the pending
  update) and three (bound3), the array wait (wait2) and the wait of three
  carriers (wait3), and the windows (window2, window3, exact_window2,
  exact_window3). The bounded check from any state that meets the proved
  invariants (sched_admit_exact_window2_free) needs 190 steps to cover one
  window, because picks are now at least six cycles apart, and checked 68
  of them in its 300 s (`doc/formal.rst`, Results). With the deliberate
  late-clear test bug applied to a copy (`formal/late_clear.sh`), pick2,
  order2, exact_bound2 and exact_wait2 no longer pass. The exact_bound2
  and exact_wait2 runs were made before the harness gained `f_pairs_tied`,
  which the order job proves.
- The isolation configuration's window, one subband and the carrier's own
  product passes still owed, is not a property of the admission rule at the
  proof harness's sizes, even for a carrier whose share is not above any
  other: shares 3 and 3 give 53 of 121 issue cycles against 53.5, 3, 3 and 3
  give 30 of 110 against 30.7, 0 and 1 give 99 of 107 against 100, and the
  exact path at 3, 2 and 1 gives 4 of 31 completions against 4.2
  (`dv/tests/cases/admit_window_*.csv`). These traces charge where the
  two-cycle update offers no pick, and its own cases miss as well: shares 3
  and 3 give 35 of 84 against 36 and 0 and 1 give 105 of 114 against 107
  (`admit_window_*_folded.csv`; `unit-admit-<build>`
  `test_isolation_window_equal_array` and
  `test_isolation_window_zero_share_array` fail as listed). The proofs of
  that window (sched_admit_window2, window3 and exact_window3) therefore
  cannot pass. The general window that the specification now states, with an
  allowance of (2 - s/S) subbands and the carrier's own cycles owed, holds
  on every one of these cases and in the unit test's cycle model over random
  shares and joins (`unit-admit-<build>` `test_general_window_model`), but
  no invariant that makes it inductive was found (sched_admit_exact_window2
  ends undecided). At 40/20/20/20 the isolation configuration's window holds
  in every window of the top-level runs measured (Measured results), whose
  array windows are all on series jobs (below), and carrier 0, the faulting
  carrier, is logged and not held.
- The array window of carriers 1 to C-1 at the isolation shares falls short
  of the requirements. They give each such carrier its share less at most
  one subband's cycles over any 32-subband window, while the admission rule
  keeps only w x T - C - 4 x P, where 4 x P is the product passes of the
  carrier's four contexts, 1,024 issue cycles in the large build and 512 in
  the small (interface specification, Scheduling). A subband is charged its
  full four-term cost when it is admitted, so the product pass of a subband
  that goes singular, or that waits in chol on the exact path, counts as
  service of its carrier from the admission, although it issues thousands of
  cycles later or never. A carrier whose own subbands do so through a window
  can therefore receive up to 4 x P issue cycles less than the requirements'
  window. The charge stays at admission, because charging the pass later
  would let a carrier whose subbands sit in chol take array cycles from the
  other carriers. The top-level runs measure the array window on series jobs
  only, which owe no product pass, and every window of those runs kept the
  requirements' figure (`top-test_isolation_windows-<build>`, Measured
  results). No top-level run holds a carrier whose own subbands are singular
  or wait in chol to an array window. `unit-admit-<build>`
  `test_window_late_skips` holds the window with the allowance at shares 254
  and 53. The share monitor of the top-level tests allows a held carrier the
  product passes of its own singular subbands only, not those of its
  subbands that wait in chol, so an array window with such subbands would be
  held stricter than the rule. No run reaches that case.
- In the small build the stimulus of `test_abort_window` does not keep
  carrier 1 backlogged on the exact path through the 32 admissions after
  its return (it leaves again after one admission), so no window opens at
  the return and both tests fail as listed
  (`make top-test_abort_window-small`). There each carrier's four contexts,
  not chol, set the pace, and carrier 1 was held in no window of either
  test. The large build holds carrier 1 in 7 and 6 windows, each window
  at a return included, and passes. The situation is held at the proof
  sizes in `unit-admit-<build>` `test_window_own_abort_exact`.
- The scheduler unit's model (`dv/unit/sched/sched_env.py`) counts a path
  decision made in the cycle in which its job's abort takes part as made
  before the abort, so it expects the decided path, terms and r in the
  stale record. The RTL and the specification (Status records) count it
  as made after and give zeros. No test of the suite meets that cycle,
  and a scratch probe of it fails in both builds, on this tree and before
  the wait withdrawals alike.
- The intake at the other job's flip is held only at the top level
  (`top-test_intake-<build>` `test_intake_after_flip_edge`). The unit
  tests of the scheduler check rejections around the flip but not the
  descriptor taken in its first cycle, and no test takes a descriptor in
  the cycle of a stale job end, which has no flip.
- The scheduler unit's model (`dv/unit/sched/sched_env.py`) checks each
  ring pop against a take that its own state allows in the cycle before,
  but its view of when a take is allowed leaves out the carrier's enable
  and disable states and the intake arbiter's order. So it catches a pop
  without a possible take, not a take that the rules forbid: with the
  disabling state left out of the intake request on a copy, a carrier
  enabled again while it still drains takes its descriptor, and
  `unit-sched-small` still passes.
- `test_intake_after_flip_edge` places its intakes from the edge at which
  the ring head register inside bzf_regs moves, two cycles after the take
  as the specification gives it. The RING_HEAD sweep of
  `test_intake_meetings` checks that timing at the ports, and has no cover
  point of its own.
- `test_abort_mix` places a read window abort from the last burst issued
  to the cut page plus the check lag, which the design's own timing puts
  up to 4 cycles early, so its late-write checks allow up to 4 cycles more
  for that cause. The other causes are placed exactly, and
  `test_abort_latency` holds the window cause to the bound.
- The array admission returns of a subband withdrawn from the gram or
  prod wait are checked at the admission unit's ports in
  `unit-sched-<build>` (`test_gram_wait_returns`,
  `test_gram_wait_returns_after_clear`, `test_prod_wait_returns`). At the
  top level `test_abort_waits` holds the carrier's array windows after its
  return with O bounded from outside by one whole subband for each
  subband still in flight, which is looser than the specification's O.
- The share monitor's exact-path backlog counts a subband from its path
  decision until chol takes it, while the admission unit's charge comes
  one subband earlier, when the subband is picked and waits for a free
  chol slot. Both give the same order of admissions, so a window holds
  the same subbands, but its span is shifted by that wait.
- Each phase test of the small isolation run is listed whole for the share
  check below, so while it stays listed a failure of its other checks (the
  finish and commit limits of carriers 1 to C-1, carrier 0's stale flags
  and kept banks) would also pass `.ci/run`. Their figures are logged and
  are given in Measured results.
- `test_isolation` fails in the small build, in all three phases, and is
  listed in `dv/known_failures.txt`. Carrier 0's stream keeps a job running
  through each span in which carrier 1 computes, yet carrier 0 took 55.6%
  and 56.1% of the chol admissions there, below its exact share of 40/60
  less one subband, which the test requires so that carrier 1's finish is
  measured at the load of the isolation configuration. Its four contexts
  do not keep a subband waiting for chol at that rate (`test_abort_window`
  above): the share monitor sees carrier 0 backlogged on the exact path in
  321 spells in the slot-start phase and through no window of 32
  admissions, so no stimulus of carrier 0 reaches that load in the small
  build (Slot timing in `doc/verification.rst`).
- The large isolation run fails the share check in its slot-start phase:
  carrier 0 took 269 of the 683 chol admissions while carriers 1 to 3
  computed, against a floor of 272.2, because each abort of its stream
  leaves it without a subband for chol for 1,060 to 3,193 cycles while the
  aborted job drains and the next one passes Gram and dom. Carriers 1 to 3
  finished within 179,586 cycles and committed within 200,001 there. The
  middle phase fell short by 0.8 admissions (135 of 342 against 135.8),
  with its largest finish 179,695 and commit 271,887. The run was stopped
  in its worst phase after about 67 minutes, before its time-out, so that phase
  was not measured on this tree. On a loaded machine the run simulates
  about 200 cycles a second, so its three phases take about 100 minutes,
  past the module's 5,400 s time-out.
- The small isolation run takes about 790,000 cycles, which the coverage
  simulator took over half an hour to run, so it runs in the simulator alone
  and its lines are not in the coverage figures (`doc/coverage.rst`). The
  large refresh and array-window runs were made on 7f84467, and the large
  isolation runs on the tree recorded in e74c234 and 0487f6f, before this
  tree's abort rules, which carrier 0's stream meets in every job. This
  tree's RTL differs from 7f84467 in the fetch and register units by timing
  changes that keep the cycle behaviour, and in the scheduler, fetch and
  register units by the rules for aborts, read errors, descriptor intake and
  ring writes, the registered ring pop and the forms of the admission charge
  and of the status range end. The large share-write, reject, soak and
  series accuracy runs of `make test-release` were not made on this tree,
  and `.ci/run` was not timed on 2 cores on it.
- The wall-clock limit of a proof can end a proof that passes on a
  quieter machine. sched_admit_pick2 and sched_admit_order2 run on the
  gate-level model (`smtbmc --syn bitwuzla`), on which they took 363 and
  455 s at a load of 10 to 14 against their 600 s limits
  (`make formal-<job>`). Scratch runs of the same job files took 245 and
  303 s at a load of about 5, and 544 and 756 s on the word-level model.
  `.ci/run` starts them first, beside the lint and elaboration checks and
  the short proofs, before any simulation.
- The large `bzf_sched` meets 400 MHz in its own synthesis run with 37 ps of
  netlist slack and a layout estimate of 10 ps (`make synth` on 00e005c),
  and its figures move by tens of picoseconds with each change of the unit's
  text. The worst paths left run inside the admission unit, from its pair
  select registers into its level differences. The routed unit meets the
  clock with 373 ps at WC (Measured results). On an earlier form of the
  admission charge its worst netlist slack ranged from -49 to +38 ps over
  four synthesis seeds, and no seed was tried on this tree.
- `bzf_top` synthesized with every unit kept whole meets 400 MHz by 8 ps of
  netlist slack in the large build and 161 ps in the small one (`make
  synth` on 00e005c). The large margin is thin: its worst path runs inside
  the scheduler (the issue stage's valid flags into the context state), and
  each change of a unit's text has moved such figures by 100 ps or more.
  The pass rests on the kept run's settings (each unit built in place with
  the times of the whole design, aimed at 0.8 of the period, with a 5%
  derate), so the kept netlist is built tighter than the unit netlists that
  are laid out; the report's wire model, which loads every net for the
  whole engine's area, is unchanged. Scratch runs of the kept engine gave
  -417 and -475 ps in place alone, and -396 (large) and -348 ps (small) with
  the aim under the ports of the text alone.
- The kept netlists hold cells that no layout run holds: synthesis puts
  buffers at `bzf_top`'s own level and, in the large build, 16 cells (8
  inverter pairs) at `bzf_chol`'s level between its parts, on the slots'
  start and aux grant and the writeback's look column. Their drivers arrive
  within 160 ps (`make border-large`). Outside its units, `bzf_top` holds
  one flop (the issue strobe to the admission deficits) and one constant,
  which no layout run lays out.
- Paths that fail only in the flattened `bzf_top` runs (information),
  worst slack by unit with the number of endpoints (`make synth` on
  00e005c): large, recip -341 ps (16), chol -260 (208, slot sequencer to
  row select), sched -211 (16), regs -104 (4), dom -86 (29), gram -72 (6),
  neu -71 (17, from dom's outputs), prod -34 (3), fetch -24 (2), array -15
  (2); small, recip -371 (18), chol -324 (664), prod -205 (42), regs -177
  (9), sched -141 (3), neu -53 (2), fetch -3 (1).
  The endpoints are matched by register name, so registers that synthesis
  merges or renames can be counted against the wrong unit.
- `bzf_chol_arb` issues ahead of the slots on a model of their behaviour
  (reads in order, the next write column two cycles after a grant, a request
  held until granted), which simulation assertions check and no proof
  covers. Its MAC order (the dot products that a slot's next step waits on
  first, then the factorization, then the older slot) was tuned on the unit
  test's subbands. The large exact path sustains 555.7 cycles per subband
  against the architecture notes' 560, a margin of 4.3 cycles, and the rate
  depends on the reciprocal unit's latency. The reciprocal request now
  passes through the arbitration to its port without a register, so that
  path has logic from the pivot's flops through the arbitration. The large
  build's border check passes on this tree (`make border-large`, 0 fail).
- Many unit outputs leave their unit after more than the 500 ps port
  budget and pass the border check only because the receiving side is
  short (`make pnr-border` on 00e005c): 1,861 of 16,343 timed bits in the
  small build and 10,855 of 53,441 in the large one. The longest driving
  sides are neu's issue into the array (756 ps small), chol's aux request
  into the scratchpad (732 ps small) and, between the large chol's parts,
  the arbitration's operands into the MAC (1,090 ps, registered within
  45 ps). The longest receiving sides are the job records into the writer
  (1,123 ps small, 1,287 ps large) and, from the port `s_axil_arvalid_i`
  at its 500 ps budget, 1,798 ps inside bzf_regs (large). The shares follow
  the kept run's settings, which build each unit with the times of the
  whole design. No bit spends more than 500 ps on both sides.
- The BC hold slack is 2 ps in the large bzf_array and 3 ps in the large
  bzf_chol_mac and the small bzf_array, bzf_gram and bzf_chol (`make
  pnr`), at zero or above but with no margin.
- The layout report counts a net as unrouted only where it has no wire at
  all; a net with wire and an open in it is not counted there. The router
  stops the flow on such a net and the final extraction refuses it (seen on
  a scratch copy of a routed bzf_gram with two nets cut), so such a run
  fails as a failed flow, not by the report's own count.
- The small build meets its 350 cycles per subband over a whole job
  (344.1, `make top-test_throughput-small`) through the lane copy of
  `bzf_prod_col`, which frees the array's result register at once. The
  large build leaves the copy out (`PROD_LANE_COPY`), because its 7,168
  registers left the large bzf_prod's global route congested (153% of the
  routing room at the worst spot, `make pnr-bzf_prod-large` on the RTL
  before the copy was limited to the small build). The large build's rate
  is unchanged (635.1 against 680).
- `top-test_throughput` holds only the cycles between outputs to 680 and
  350. The cycles over the whole 16-subband job, the requirements' own
  measure, and the array use are logged and not held. Array use is
  computed from the model's MAC count per subband and the cycles between
  outputs, because the MACs issued are not visible at the ports.
- In the full isolation test nearly every subband of the channel families
  takes the exact path, so no array window qualifies there. The array
  windows are held in `top-test_isolation_windows` with series subbands,
  and the probes that count issue cycles and read the series unit's output
  sit inside bzf_top.
- The weights at the ports are held to the series figure plus a
  per-subband output rounding term, a worst case over every rounding
  pattern (1.8e-3 to 7.2e-3 in the large build's series run). The W
  mantissas and exponent of every series subband are also held bit for
  bit at the top level against the product of the series inverse that the
  probe reads, so that check covers the product alone. Exact-path weights
  are held to figures only. The interface specification gives the
  normalization as one exact scaling and one rounding, so the bit rules of
  the product's intermediate roundings come from the architecture notes.
- The hard limit at the series unit is weak where r is large: for four
  terms with r from 0.52 to 0.72 the truncation bound alone is 0.1 to 0.6
  of a column's norm, while one saturated part moves its column by 0.1 to
  0.3, so such a fault is caught only on subbands of lower r. The limit is
  first order, doubled for the higher-order terms, not a strict bound. A
  netlist without the series unit's ports (the gate-level runs) has no
  probe, and its series subbands are logged as not checked there.
- The series figure at the ports leaves out every series subband whose H0
  H0^H has a condition number above 10^6 (`GRAM_CONDITION_LIMIT` of
  `top-test_series_accuracy` and of the soak), a wider set than the singular
  subbands that the specification leaves out. The rank-deficient channels
  (rank K/2) with sigma^2 set fall in it, although the H0 H0^H of their
  mantissas is regular, and they are the 63 of the 504 series subbands that
  `make top-test_series_accuracy-<build>` does not count at the ports, so
  the specification's figure at the ports is not measured on them. On them
  the output rounding term through the recovery, computed from the reference
  model in a scratch run, is far above the figure, so holding them there
  would bound nothing. They are held at the series unit, to the hard limit,
  bit for bit to the product of the probed inverse and to the layer power.
  The scoreboard's own check of series weights has no such limit, and no
  test is known to give it such a subband.
- In `.ci/run` the small build's top-level tests run once, under the
  two-state coverage simulator, so unknown values at the top-level ports
  are checked there in the large build only. The random-initial-state,
  series accuracy and isolation modules are the exceptions, which `.ci/run`
  runs in the simulator in both builds. `make test` checks both builds in
  the simulator. On d8de483 the six admission proofs that were then
  undecided took 1,767 s of the 7,685 s of processor time that `.ci/run`
  recorded, almost a quarter (`doc/verification.rst`). Ten proofs now end
  at their limits, and that share has not been measured again.
- The large build's full-size runs have simulator time-outs of 1,800 to
  5,400 s, and on a loaded machine the large isolation run takes about 100
  minutes, past its own (above). In `make test-release` on the commit before
  d5dcc15, on a machine loaded with layout runs, the soak (1,852 s against
  1,800) and the series accuracy run (5,429 s against 5,400) timed out, and
  both passed when run again (382 s and 1,552 s), so `make test-release`
  needs a quiet machine.
- In the unit tests an assertion that fires fails the run's simulator exit
  code (`<run>::simulator`) but not the cocotb test that was running, so
  the summary does not say which test broke it. At the top level the test
  that tripped it fails as well.
- No test holds the exact-path column figure with SIGMA2 zero.
  `test_accuracy` runs sigma^2 of 4, 40 and 1/32 only, and the scoreboard
  logs the inverse's accuracy of an exact subband without holding it to a
  figure.
- No top-level test checks e_out in a stale record, and the scheduler's
  unit harness does not bring it out. The scoreboard checks a stale
  record's cause, index, tag, path, term count and r. unit-wr checks that
  the writer keeps the e_out it is given, in a record that it turns stale
  and in a stale record that it passes on.
- The order of abort causes that meet in one cycle is checked at the top
  level only for a read error against the deadline. A read window failure
  against a write error and against a read error are checked in the model
  alone (`make model-check`), because the scheduler's unit harness ties
  the read failure input low. A read error against a write error or write
  window failure has no case even there.
- No test is sure to abort a job with cause bus or window while one of its
  subbands waits for chol. The chol wait tests use the deadline and
  disable, and `test_abort_mix` aims read errors, write errors and read
  window failures at the chol wait among the others, but requires only
  that some abort strikes it.
- The specification gives the cycle in which a read window failure, a read
  or write error, the deadline and a disable take part, but not that of a
  weight, exponent or record write that fails the window check.
  `test_abort_latency` takes it as the cycle after the check.
- A read burst that fails the window check is never placed, so its check
  cycle is not visible at the ports. `test_read_abort` `window_cut_mid_fill`
  takes it as two cycles after the last AR transfer, and the fetch unit
  test compares the per-job window bits with the unit's own window error
  pulse and fill causes rather than with a window model.
- Coverage counts the small build's runs only, and leaves out the series
  accuracy and isolation runs (`doc/coverage.rst`). Verilator does not
  count an if arm or case item whose body is a return, so the branch figure
  is a lower bound. In the small build the output beat's slot compare of
  `bzf_prod_col` cannot be false, which counts as one missed branch.
- M31 is proved equivalent only in a reduced configuration that keeps both
  builds' four series groups, and the M17 proof was made before its line
  moved into `bzf_fetch_issue` and was not run again there. M18's line was
  rewritten by the registered scratchpad grant, and the row holds the same
  fault (the grant's dependence on the row write inverted) at its new line.
  M38's line was rewritten when the chol slot's sequencer took its
  next-state form, and the row holds the same fault (the clear of
  `singular_seen` at a subband's start set instead) at its new line.
  M44 to M46 were chosen by hand in the lane copy of `bzf_prod_col`, not
  drawn, and M44 shows only with the unit test's array model, which offers
  lane results back to back. M47 was written by hand to show that the hard
  limit at the series unit catches a rare series fault, and its pattern was
  chosen among four neighbours as one that strikes under 1% of the run.
- In `bzf_prod_col`, `start_i` restarts the lane capture with priority
  (unit-prod `test_column_restart`), but it clears neither the column
  scales already written (`scale_valid_q`) nor the drain pipeline, and a
  drain step in the cycle of `start_i` wins over the restart of the drain
  counters. `bzf_prod` accepts a subband only after the last W beat of the
  one before, when the drain is idle and every scale was used, so its
  ports cannot reach this (design review, Review of the one-cycle lane
  capture). A change that lets it accept earlier must restart these as
  well.
- The layout estimates of the small bzf_array (1 ps), the large bzf_neu
  (2 ps), the small bzf_neu (4 ps) and the large bzf_chol (6 ps), bzf_prod
  (8 ps) and bzf_array (9 ps) are thin, so a small change can tip any of
  them (`make synth` on 00e005c, the small rows from the synthesis step of
  `make pnr`).
- Three modules are past the house style's split at about 600 lines of
  logic: `bzf_sched_admit` (727 lines that are neither blank nor comment),
  `bzf_chol_slot` (647) and `bzf_sched_jobs` (619), each with its
  declarations and assertions counted.
- `.ci/run` takes longer than the half hour that it aims at. Its last five
  runs on 8 cores took 67 min 52 s, 61 min 39 s, 37 min 24 s, 50 min 40 s
  and 46 min 52 s on five trees of 590 to 607 tests (Measured results).
- The gate tests run on the small build's synthesized `bzf_top` only.
  `make gate-large` was not run, so the large netlist is not shown to
  leave reset with its control outputs known.
- The intake meetings at the top level are checked against each other,
  because the intake cycle is not visible at the ports. A tail write against
  a head advance in the same cycle is forced only in the register unit test.
- A subband whose inverse exceeds the range of X is reported singular. This
  needs a condition number above about 4 x 10^6 and is tested at unit level
  only. The error answer of the reciprocal unit is tested only with the
  chol testbench's model of that unit.
- The stage buffers of gram, neu, prod and chol are register arrays over
  4,096 bits, because they are read at several places a cycle. They are not
  built from SRAM macros behind the wrapper.
- A job slot's results stay readable until the slot takes a new
  descriptor. There is no release by software.
- Fetch still writes the rows of a fill that got an error response into its
  context. The subband is stale and the context is filled again before use.
- The writer's assertion `a_no_write_to_held_bank` compares each write
  burst with the issuing job's own copy of the held bank's base and its
  own NUM_SUB, not with the range that the held bank's flip recorded, so
  it would not see a write into a held bank whose register or NUM_SUB was
  changed since. Intake rejects every such descriptor, and the
  testbench's bank monitor checks the held range at the ports.
- The writer forms addresses as page and offset, which relies on
  page-aligned banks and writes inside one 4 KiB page. Intake guarantees
  both, and both are asserted in simulation only.
- The soak keeps at most two descriptors in flight per carrier, so a full
  ring is not soaked, and its large-build runs are short (8,000 traffic
  cycles per scenario). It checks the 1 ms commit bound in one scenario
  only.
- `test_stalls` tells a weight column from the other columns of its own
  subband and from the same column of every other subband, but not from a
  column of another subband at another position on the same beam (as close
  as 0.03). The byte count of every write still catches a column written
  twice or lost.
- The dominance ratio is checked within its stated tolerance, so a change
  in its low bits would pass unit-gramdom.
- `unit-sched-large` took 669 s and `unit-admit-large` up to about 15
  minutes on a loaded machine, so both have their own simulator time-out
  of 1,800 s.
