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
| rtl/ | SystemVerilog, one folder per unit; `rtl/bzf_large.f` and `rtl/bzf_small.f` are the file lists of the two builds |
| dv/ | testbench: unit tests in `dv/unit/`, top-level tests in `dv/tests/`, the reference model in `dv/model/`, the mutant table in `dv/mutants/`, coverage exclusions in `dv/coverage/` |
| doc/ | `interface.rst` (ports, registers, formats, rules), `architecture.rst`, `design_review.rst`, `verification.rst`, `formal.rst`, `coverage.rst` |
| sw/ | `bzf_regs.h`, the register header for software |
| syn/ | clock and port constraints, and port declarations of the SRAM macros |
| formal/ | SymbiYosys proofs and their harnesses |
| tools/ | everything that names the simulator, synthesis, place-and-route and equivalence tools (see `tools/README.rst`) |
| scripts/ | result summary, coverage report, mutant script and the generator of the reciprocal seed table |

## Running

The test command is:

```
make lint elab test
```

`make lint` runs Verilator -Wall and slang on both builds, `make elab` reads
the whole design through synthesis and refuses latches, loops, undriven and
multiply driven nets, and `make test` runs every unit and top-level test in
both builds and ends with a line `N passed, N failed`. Single runs are
`make unit-<unit>-<build>` and `make top-<test module>-<build>`.
`make synth` synthesizes every unit and the whole engine at the slow corner.
`make formal`, `make mutants` and `make coverage` run the proofs, the
mutant table and Verilator coverage, and `.ci/run` runs everything above on
a clean clone (about 16 minutes on 8 cores). Checks that fail and stay in
the suite are listed with their reasons in `dv/known_failures.txt`. The
tools behind these targets and their versions are listed in
`tools/README.rst`.

## Measured results

Figures are from the make target named with each. Targets are the
customer's.

| Figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| cycles per three-term subband, between outputs | 576.5 | 317.1 | 680 / 350 | `make top-test_throughput-<build>` |
| cycles per subband over the whole 16-subband job | 620.8 | 345.1 | | same |
| array use, with the first series step as a diagonal scaling | 90.9% | 84.5% | 85% (large) | same |
| series subbands within r^(N+1)/(1-r) + 2^-11 | none missed | none missed | 99% | `make top-test_carrier-<build>`, `top-test_thresholds` |
| worst exact-path leakage, sigma^2 zero, condition up to 100 | below -62 dB | below -62 dB | -40 dB | `make top-test_exact-<build>` |
| carriers 1 to C-1 commit after their descriptor, isolation test | about 9,900 cycles | 3,888 cycles | 400,000 (1 ms) | `make top-test_traffic-<build>` |
| exact path, cycles per subband with two in flight | 543 | 206 | 560 (plan) | `make unit-chol-<build>` |
| exact path, cycles from start to done | 1,003 to 1,028 | 454 to 463 | 3,000 | `make unit-chol-<build>` |
| read bursts outstanding at peak | 16 | 16 | 16 | `make unit-fetch-<build>`, `top-test_traffic` |
| line and branch coverage, both builds merged | 98.9% lines, 96.8% branches | | 90% | `make coverage` |
| mutants caught by their test, of 30 | 24 (2 more proved equivalent, 2 waived, 2 open) | | 30, at most 2 waived | `make mutants` |
| formal proofs | bank flip rules and the admission pick rule proved; deficit bound and service window not proved | | | `make formal` |

Slow-corner synthesis at 400 MHz (`make synth`), large build unless noted.
The netlist slack is static timing of the synthesized netlist with ideal
clocks; the layout estimate is synthesis's estimate with wires, clock tree
and port buffers. Both must be at or above zero.

| Run | Netlist slack | Layout estimate | Cells | Area (um2) |
| --- | --- | --- | --- | --- |
| bzf_array | -208 ps | 24 ps | 317,906 | 42,331 |
| bzf_chol | -355 ps | 3 ps | 557,532 | 79,949 |
| bzf_dom | -178 ps | 14 ps | 42,336 | 6,716 |
| bzf_fetch | -51 ps | 111 ps | 11,842 | 1,633 |
| bzf_gram | 98 ps | 68 ps | 146,545 | 21,248 |
| bzf_neu | -330 ps | 0 ps | 222,980 | 29,902 |
| bzf_prod | -157 ps | 2 ps | 131,242 | 16,839 |
| bzf_recip | -76 ps | 85 ps | 6,343 | 915 |
| bzf_regs | 65 ps | 9 ps | 26,353 | 3,927 |
| bzf_sched | -338 ps | 14 ps | 32,628 | 4,759 |
| bzf_scratch | 537 ps | 18 ps | 1,836 | 30,424 |
| bzf_wr | -28 ps | 34 ps | 9,490 | 6,821 |
| bzf_top, large | -509 ps | -205 ps | 1,529,999 | 249,587 |
| bzf_top, small | -573 ps | 12 ps | 605,701 | 96,761 |

The scratchpad's area is mostly its SRAM macros.

## Known issues

Each line is a missed target, an unbuilt part or a known weakness, with its
reason. The failing checks among them are listed in `dv/known_failures.txt`,
so that they stay in the suite without failing CI.

- 400 MHz is not met by the netlist timing of most units and of the whole
  engine (`make synth`, table above). The worst path of the whole engine is
  the deficit update of the array admission. Each failing unit had two
  pipelining attempts. The two timing figures differ most on high-fanout
  nets, and no layout has been run to settle them.
- The release flow is not built: `make pnr` (layout under the stock
  OpenROAD flow, DRC, hold at the fast corner, equivalence of the routed
  netlist), the gate-level test and the start from X were not run.
- The deficit bound of the array admission is not proved (`make formal`,
  `doc/formal.rst`). The prover's counterexamples led to three fixes (a
  refund after a cleared deficit is dropped, a singular subband gets back
  its product pass, the floor counts only carriers that stay backlogged),
  and the two-carrier job now ends undecided. A charge still uses the share
  sum of the previous cycle, and an aborted subband keeps the charge of the
  passes it skips until its carrier's deficit is cleared.
- The 32-subband share window has a formal counterexample that has not been
  analyzed since the fixes. It is checked in simulation only by the
  scheduler unit test. The top-level isolation test uses jobs of four
  subbands and checks that carriers 1 to C-1 commit within 1 ms, and a full
  four-carrier refresh of 69 subbands each is not simulated.
- The service-wait proof and the three-carrier proofs end undecided within
  their five-minute limit.
- Mutant M23 survives with neither a test nor a proof. M04 and M32 are
  waived because they change reset values that the first admission
  overwrites before any read.
- The small build's throughput over a whole 16-subband job is 345.1 cycles
  against the 350 target, a margin of 1.4%. Array use is computed from the
  model's MAC count, because issued MACs are not visible at the ports.
- Requests that meet in one cycle are forced only in the register unit
  test, not at the top level (a register write or ring entry write against
  an intake, WIN_COMMIT against an intake, enable cleared at a flip strobe).
- Exact-path accuracy is held to the -40 dB leakage figure only where
  sigma^2 is zero, and threshold-equality channels use sigma^2 zero only.
- STATUS.window quiescent is checked at the top level only without traffic.
- The stage buffers of gram, neu, prod and chol are register arrays over
  4,096 bits, because they are read at several places a cycle. They are not
  built from SRAM macros behind the wrapper.
- A job slot's results stay readable until the slot takes a new
  descriptor. There is no release by software.
- Prod keeps lane sums as 20-bit mantissas truncated toward minus infinity
  before normalization, which is inside the accuracy target but not the
  round-to-nearest rule.
- Chol saturates X without a flag beyond about 2^23 above the largest pivot
  reciprocal (not reached up to condition number 10^4), and treats an error
  answer of the reciprocal unit as singular.
- Fetch still writes the rows of a fill that got an error response into its
  context. The subband is stale and the context is filled again before use.
- The writer's assertion against writes to the held bank covers weights and
  exponents, not status records placed inside a bank.
- pyuvm is not used. The environment is plain cocotb with cocotbext-axi and
  cocotb-coverage.
- Coverage runs the unit tests in the small build only. Verilator does not
  count an if arm or case item whose body is a return, so the branch figure
  is a lower bound, and two files are below 90% on their own for that
  reason (`doc/coverage.rst`).
- bzf_gram.sv (774 lines), bzf_prod.sv (704) and bzf_chol_slot.sv (642) are
  past the 600-line split guideline, and the Verible formatter has not been
  run over every file.
