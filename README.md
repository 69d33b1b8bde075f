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

`make lint` checks that every RTL file is as the formatter writes it and
runs Verilator -Wall and slang on both builds, `make elab` reads the whole
design through synthesis and refuses latches, loops, undriven and multiply
driven nets, and `make test` runs every unit and top-level test in both
builds and ends with a line `N passed, N failed`. Single runs are
`make unit-<unit>-<build>` and `make top-<test module>-<build>`.
`make formal`, `make mutants` and `make coverage` run the proofs, the
mutant table and Verilator coverage, and `.ci/run` runs everything above on
a clean clone. Checks that fail and stay in the suite are listed with their
reasons in `dv/known_failures.txt`.

The release targets run outside `.ci/run`. `make synth` synthesizes every
unit and the whole engine at the slow corner. `make pnr` lays out each unit
under the stock OpenROAD flow at the WC and BC corners, proves each routed
netlist equal to its RTL and prints the layout table.
`make gate-small` runs the top-level gate tests on the synthesized netlist of
`bzf_top` (after `make run-synth TOP=bzf_top BUILD=small`). The tools behind
these targets and their versions are listed in `tools/README.rst`.

## Measured results

Figures are from the make target named with each, on the tree as it stands.
Targets are the customer's.

| Figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| cycles per three-term subband, between outputs | @THR_L@ | @THR_S@ | 680 / 350 | `make top-test_throughput-<build>` |
| cycles per subband over the whole 16-subband job | @JOB_L@ | @JOB_S@ | 680 / 350 | same |
| array use, with the first series step as a diagonal scaling | @USE_L@ | @USE_S@ | 85% (large) | same |
| carriers 1 to C-1, commit after their descriptor, 69-subband jobs, shares 40/20/20/20 (40/20) | @ISO_L@ | @ISO_S@ | 400,000 (1 ms) | `make top-test_isolation-<build>` |
| array share over 32-subband windows, smallest margin | @WIN_L@ | @WIN_S@ | 0 or more | `make top-test_isolation_windows-<build>` |
| four-carrier refresh, 69 subbands each, first descriptor to last commit | @REF_L@ | @REF_S@ | well inside 400,000 | `make top-test_refresh-<build>` |
| exact path with sigma^2, worst column error against float64, condition up to 100 | @ACC_L@ | @ACC_S@ | 2^-8 (3.9e-3) | `make top-test_accuracy-<build>` |
| exact path, cycles per subband with two in flight | @CHOL_L@ | @CHOL_S@ | 560 (plan) | `make unit-chol-<build>` |
| exact path, cycles from start to done | @CHOLD_L@ | @CHOLD_S@ | 3,000 | `make unit-chol-<build>` |
| line and branch coverage, both builds merged | @COV@ | | 90% | `make coverage` |
| mutants caught by their test, of 30 | @MUT@ | | 30, at most 2 waived | `make mutants` |
| formal proofs | bank flip rules (with the response rule) and the admission pick rule proved; deficit bound, service wait and share window undecided for two and three carriers | | | `make formal` |

Slow-corner synthesis at 400 MHz (`make run-synth TOP=<run> BUILD=<build>`,
the runs of `make synth`), large build unless noted. The netlist slack is
static timing of the synthesized netlist with ideal clocks. The layout
estimate is synthesis's estimate with wires, clock tree and port buffers,
and is the gate before layout. Both should be at or above zero.

| Run | Netlist slack | Layout estimate | Cells | Area (um2) |
| --- | --- | --- | --- | --- |
@SYNTH@

The scratchpad's area is mostly its SRAM macros. Synthesis trades spare time
for area wherever its layout estimate allows, so the netlist slack of a run
moves by tens of picoseconds between nearly equal sources.

@PNR@

## Known issues

Each line is a missed target, an unbuilt part or a known weakness, with its
reason. The failing checks among them are listed in `dv/known_failures.txt`,
so that they stay in the suite without failing CI. Release 1.0 is not
tagged, because the checks below still fail.

@KNOWN@
