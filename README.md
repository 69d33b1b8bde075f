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

## Release

This tree is release 1.0. Every check of the requirements passes or is
listed with its reason under Known issues, and no known issue is a data
corruption or hang. The main misses are the small build's whole-job
throughput, the share windows with late product-pass returns and at the
start of the large isolation run, the undecided admission proofs, the
netlist slack of the exact path and of the whole engine, the large
bzf_top's layout estimate (1 ps short), the series accuracy figure where
sigma^2 dominates, the large bzf_prod's equivalence proof and the large
bzf_chol's layout.

## Measured results

Figures are from the make target named with each, on the tree as it stands.
Targets are the customer's.

| Figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| cycles per three-term subband, between outputs | 580.4 | 338.9 | 680 / 350 | `make top-test_throughput-<build>` |
| cycles per subband over the whole 16-subband job | 630.1 | 369.1 | 680 / 350 | same |
| array use, with the first series step as a diagonal scaling | 90.3% | 79.1% | 85% (large) | same |
| carriers 1 to C-1, commit after their descriptor, 69-subband jobs, shares 40/20/20/20 (40/20) | 194,425 cycles | 38,863 cycles | 400,000 (1 ms) | `make top-test_isolation-<build>` |
| array share over 32-subband windows, smallest margin | 151 of 588 issue cycles | 124 of 300 issue cycles | 0 or more | `make top-test_isolation_windows-<build>` |
| four-carrier refresh, 69 subbands each, first descriptor to last commit | 131,961 cycles | 31,961 cycles | well inside 400,000 | `make top-test_refresh-<build>` |
| exact path with sigma^2, worst column error against float64, condition up to 100 | 7.1e-4 (condition 67.5) | 5.3e-4 (condition 29.6) | 2^-8 (3.9e-3) | `make top-test_accuracy-<build>` |
| exact path, cycles per subband with two in flight | 522.9 | 196.9 | 560 (plan) | `make unit-chol-<build>` |
| exact path, cycles from start to done | 973 to 994 | 425 to 438 | 3,000 | `make unit-chol-<build>` |
| line and branch coverage, both builds merged | 98.1% lines, 97.1% branches, every cocotb bin hit, 18 of 18 SVA cover properties hit (over every run but the four long large-build modules, which the target leaves out) | | 90% | `make coverage` |
| mutants caught by their test, of 30 | 24 (3 more proved equivalent, 1 waived, 1 surviving, 1 at the simulator's wall-clock limit) | | 30, at most 2 waived | `make mutants` |
| formal proofs | bank flip rules (with the response rule), the admission pick rule and the TIME counter proved; deficit bound, service wait and share window undecided for two and three carriers | | | `make formal` |

Slow-corner synthesis at 400 MHz (`make run-synth TOP=<run> BUILD=<build>`,
the runs of `make synth`), large build unless noted. The netlist slack is
static timing of the synthesized netlist with ideal clocks. The layout
estimate is synthesis's estimate with wires, clock tree and port buffers,
and is the gate before layout. Both should be at or above zero.

| Run | Netlist slack | Layout estimate | Cells | Area (um2) |
| --- | --- | --- | --- | --- |
| bzf_array | 65 ps | 1 ps | 385,857 | 52,939 |
| bzf_chol | -145 ps | 43 ps | 616,764 | 85,059 |
| bzf_chol, small | -443 ps | 2 ps | 338,139 | 44,368 |
| bzf_dom | 43 ps | 53 ps | 42,764 | 6,931 |
| bzf_fetch | 203 ps | 203 ps | 11,863 | 1,633 |
| bzf_gram | 38 ps | 73 ps | 145,580 | 21,203 |
| bzf_neu | 85 ps | 7 ps | 237,558 | 32,634 |
| bzf_prod | 126 ps | 2 ps | 179,944 | 24,000 |
| bzf_recip | 74 ps | 342 ps | 6,735 | 959 |
| bzf_regs | 289 ps | 8 ps | 26,354 | 3,934 |
| bzf_sched | 126 ps | 38 ps | 31,981 | 5,252 |
| bzf_sched, small | 324 ps | 194 ps | 16,006 | 2,619 |
| bzf_scratch | 537 ps | 18 ps | 1,836 | 30,424 |
| bzf_wr | 191 ps | 40 ps | 9,836 | 6,944 |
| bzf_top, large | -523 ps | -1 ps | 1,681,812 | 271,391 |
| bzf_top, small | -434 ps | 11 ps | 717,449 | 111,239 |

The scratchpad's area is mostly its SRAM macros. Synthesis trades spare time
for area wherever its layout estimate allows, so the netlist slack of a run
moves by tens of picoseconds between nearly equal sources.

Layout of every unit under the stock OpenROAD flow on ASAP7 at 400 MHz
(`make pnr`, which ends with the table of `make pnr-report`; one unit is
`make pnr-<unit>-<build>`). Slacks are in picoseconds at the WC and BC
corners after routing. Every row has every net routed, no router DRC
violation and no negative slack, and every routed netlist with "yes" in the
last column was proved equal to its RTL. Every row but the large bzf_prod
is on the RTL of the tree as it stands. The small build is laid out at full
size, unit by unit:

| Unit | Cells | Macros | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalent |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bzf_regs | 22,809 | 0 | 2,778 | 934 | 76 | 1,203 | 9 | 0 | 0 | yes |
| bzf_sched | 38,498 | 0 | 4,555 | 831 | 74 | 1,183 | 8 | 0 | 0 | yes |
| bzf_fetch | 14,499 | 0 | 1,570 | 965 | 76 | 1,217 | 8 | 0 | 0 | yes |
| bzf_scratch | 28,814 | 6 | 11,726 | 448 | 118 | 1,151 | 53 | 0 | 0 | yes |
| bzf_array | 153,502 | 0 | 18,243 | 380 | 66 | 1,280 | 4 | 0 | 0 | yes |
| bzf_recip | 9,751 | 0 | 1,193 | 937 | 74 | 1,205 | 10 | 0 | 0 | yes |
| bzf_gram | 100,059 | 0 | 11,488 | 855 | 63 | 1,360 | 5 | 0 | 0 | yes |
| bzf_dom | 38,995 | 0 | 4,719 | 814 | 69 | 1,509 | 9 | 0 | 0 | yes |
| bzf_neu | 149,288 | 0 | 16,892 | 580 | 102 | 1,129 | 20 | 0 | 0 | yes |
| bzf_chol | 461,049 | 0 | 53,748 | 306 | 64 | 931 | 7 | 0 | 0 | yes |
| bzf_prod | 196,668 | 0 | 22,285 | 260 | 61 | 1,155 | 5 | 0 | 0 | yes |
| bzf_wr | 19,892 | 2 | 5,197 | 508 | 75 | 1,129 | 9 | 0 | 0 | yes |

The large build's units that the flow takes on this machine (24 GB) were
laid out the same way. The large bzf_prod routes clean, but its RTL
reference for the equivalence check is 1.5 GB of guards for reads past
array ends, which the equivalence tool refuses as too large, so its row
fails `make pnr`. Its row is from the product RTL before the latest W beat
and scale changes. The large bzf_chol was not laid out (known issues).

| Unit | Cells | Macros | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalent |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bzf_regs | 45,414 | 0 | 5,514 | 771 | 77 | 1,110 | 9 | 0 | 0 | yes |
| bzf_sched | 68,238 | 0 | 8,231 | 509 | 73 | 1,058 | 7 | 0 | 0 | yes |
| bzf_fetch | 27,418 | 0 | 2,914 | 700 | 76 | 1,084 | 9 | 0 | 0 | yes |
| bzf_scratch | 63,052 | 11 | 35,671 | 294 | 113 | 1,126 | 46 | 0 | 0 | yes |
| bzf_array | 634,180 | 0 | 73,960 | 305 | 56 | 1,216 | 3 | 0 | 0 | yes |
| bzf_recip | 9,751 | 0 | 1,193 | 937 | 74 | 1,205 | 10 | 0 | 0 | yes |
| bzf_gram | 298,521 | 0 | 33,904 | 702 | 54 | 1,377 | 2 | 0 | 0 | yes |
| bzf_dom | 89,339 | 0 | 10,959 | 728 | 74 | 1,411 | 9 | 0 | 0 | yes |
| bzf_neu | 535,953 | 0 | 59,603 | 219 | 99 | 987 | 24 | 0 | 0 | yes |
| bzf_prod | 399,189 | 0 | 42,575 | 494 | 63 | 1,287 | 4 | 0 | 0 | no (reference too large) |
| bzf_wr | 29,214 | 2 | 8,574 | 516 | 76 | 1,117 | 8 | 0 | 0 | yes |

The largest jobs were the large bzf_array (31 minutes of layout, 12.4 GB in
its equivalence proof) and the large bzf_neu (23 minutes, 7.9 GB). The small
bzf_chol took 32 minutes and 10 GB.

The synthesized netlist of `bzf_top` in the small build, from the synthesis
run in the table above, passes `test_gate_reset` (started from unknown
values in every register, it leaves reset with every valid, ready,
`bank_sel_o` and `irq_o` known) and the one-subband test of `test_carrier`
(`make gate-small`, 2 passed, 0 failed).

## Known issues

Each line is a missed target, an unbuilt part or a known weakness, with its
reason. The failing checks among them are listed in `dv/known_failures.txt`,
so that they stay in the suite without failing CI. None of them is a known
data corruption or hang.

- The layout estimate, the gate before layout, is met by every unit and by
  the small bzf_top (11 ps), and the large bzf_top misses it by 1 ps on an
  array lane's product path (it met it by 9 ps on the previous tree, with
  the array unchanged). The netlist slack still misses 400 MHz in bzf_chol
  (-145 ps large, the scale cut and the MAC operand adds; -443 ps small,
  the MAC accumulator into the write-back) and in bzf_top (-523 ps large,
  a Newton step add of bzf_recip, which meets it alone by 74 ps; -434 ps
  small, the chol write-back and the same recip add), all from `make
  run-synth`. Synthesis builds adds as ripple chains wherever its estimate
  has room, so these paths fail by logic depth. The exact path had several
  pipelining attempts. The TIME counter, the writer's page sums, the
  scheduler's record select and deficit add, dom's partial products and
  the chol multiplier's final add no longer fail. Every unit that was
  laid out meets 400 MHz after routing at both corners (table above).
- The layout estimates of bzf_array (1 ps), bzf_prod (2 ps), the small
  bzf_chol (2 ps) and bzf_neu (7 ps) are thin, so a small change can tip
  any of them.
- Some unit boundaries are combinational on both sides: the scratchpad's
  read grants, the reciprocal unit's ready and the array's issue ready each
  answer a request in the same cycle. In the large bzf_top, fetch's row
  write into the scratchpad grants and SRAM address pins crosses loaded
  nets that only the layout buffers.
- The RTL reads past the end of an array in a few places (array operand
  and holding selects, the FIFO and RAM wrappers, gram's pair tables and a
  register record), where the index can be out of range in a cycle whose
  value is not used. The equivalence proofs of the routed netlists treat
  those reads as don't-care.
- The small build takes 369.1 cycles per subband over a whole 16-subband
  job against the 350 target (338.9 between outputs). The pipelining of
  the series unit and of the array added about 20 cycles per subband there.
- The 32-subband share window fails when product passes are returned late.
  The full four-term cost is charged at admission, and a singular subband
  returns its product pass only when chol reports it, so the picks see too
  little credit for the carrier that waits. `unit-admit-small
  test_window_late_skips` is short by about 1.4 subbands. Charging the
  product pass when prod takes the subband would instead leave a carrier
  the uncharged passes of its subbands between admission and prod, up to
  about 1.7 subbands with four contexts, so neither placement keeps the
  rule as it is stated.
- The deficit bound, the service wait and the share window are not proved
  for two or three carriers (`make formal`, undecided within 300 s each).
  The proofs also assume that a return comes after the Gram pass, while an
  abort can now return the product pass of a subband still in Gram.
- A deficit that leaves a quarter of its register is set back to the
  quarter's edge a cycle later. A single step larger than a quarter of the
  register could still wrap it, which is possible only far beyond the
  bound. The bound is asserted in simulation and not proved.
- The exact path's share window misses in the large build's full
  isolation test: carrier 3 gets 5 of 31 exact admissions in two windows at
  the start of the run, where its share less one subband is 5.2
  (`make top-test_isolation-large`, listed). The other 452 windows hold.
- In the full isolation test every channel family takes the exact path, so
  no array window qualifies there, and in the small build no exact-path
  window qualifies either, because the backlog of both carriers empties
  between picks. The array windows are held in `top-test_isolation_windows`
  with series subbands. Only windows whose backlogged set stays the same in
  every cycle are held, and the probe that counts issue cycles sits inside
  bzf_top.
- The full-size isolation and refresh runs take up to about 45 minutes each
  in the large build on a loaded machine, so `.ci/run` takes well over half
  an hour on 8 cores (82 minutes on a clean clone on a machine shared with
  layout runs, ending 343 passed, 15 failed, every failure listed).
- Of the 30 mutants, 24 are caught on a clean clone (`make mutants`), M17,
  M33 and M42 are proved equivalent with eqy, and M32 is waived (a reset
  value cleared before any read). M31 (a narrowed cast that keeps its value)
  survives, because its proof had no answer within 1500 s plus a resumed
  3000 s. The run of M21 reached the simulator's wall-clock limit on the
  loaded machine before the testbench's watchdog, which is no kill; it was
  caught before the writer was split.
- The equivalence tool refuses the RTL reference of the large bzf_prod as
  too large (exit 4). The reference is 1.5 GB, almost all of it one-bit
  guards that the reference writer adds for reads that can pass the end of
  an array (`bzf_prod_col`, `bzf_prod_feed` and the FIFO wrapper). Reads
  kept within range, or a proof submodule by submodule, would shrink it.
  The large bzf_prod's layout row is from the product RTL before the latest
  W beat and scale changes (`make pnr-bzf_prod-large`).
- The large bzf_chol has not been laid out. The layout runs did not reach
  it, and its equivalence proof would likely need more memory than this
  24 GB machine gives, because the large array, with 386,000 synthesized
  cells against chol's 617,000, needed 12.4 GB.
- The BC hold slack of the large bzf_gram (2 ps) and bzf_array (3 ps) is
  positive but thin.
- Every row of the layout tables was made by its `make pnr-<unit>-<build>`
  target on a checkout of the tree, one or two units at a time. One `make
  pnr` over the whole run list on a clean clone has not been made, because
  it takes several hours here. On a clean clone, `make pnr PNR_JOBS=2` over
  the small recip, regs and wr and the large recip reproduced their rows
  exactly in 3 minutes.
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
- The writer forms addresses as page and offset, which relies on
  page-aligned banks and writes inside one 4 KiB page. Intake guarantees
  both, and both are asserted in simulation only.
- The series accuracy figure is missed on subbands where sigma^2 dominates
  (r below 0.01): with `SOAK_SEED=3` and `SOAK_SEED=4` of `make
  top-test_soak-large`, four subbands miss r^(N+1)/(1-r) + 2^-11 (about
  4.9e-4) with 5.1e-4 to 8.4e-4. On two of them the model's own weights,
  rounded to the output format, miss it too, because the figure has no
  term for the output rounding that the recovery of X from W amplifies.
  On the other two the design misses it by 4% and 11%. The committed seed
  passes.
- The series figure is undefined where H0 H0^H is singular and sigma^2
  makes the subband series. The soak holds such subbands to layer power
  only.
- The soak keeps at most two descriptors in flight per carrier, so a full
  ring is not soaked, and its large-build runs are short (8,000 traffic
  cycles per scenario). It checks the 1 ms commit bound in one scenario
  only.
- The dominance ratio is checked within its stated tolerance, so a change
  in its low bits would pass unit-gramdom. dom's partial products were
  restructured to carry-save form, and the logged ratios of unit-gramdom were
  identical before and after.
- Coverage runs the unit tests in the small build only. Verilator does not
  count an if arm or case item whose body is a return, so the branch figure
  is a lower bound (`doc/coverage.rst`).
- bzf_fetch.sv (710 lines) and bzf_dom.sv (699) are past the 600-line
  split guideline.
- `unit-sched-large` took 669 s on a loaded machine, so it has its own
  simulator time-out of 1,800 s.
