# ballet-DIDT

A floorplan-aware di/dt governor for one compute cluster. Every cycle it
decides which of 64 gateable modules may start or stop their clocks, so that
the current step in each of 16 power-pin domains stays inside a per-cycle
budget and an 8-cycle window budget. Each module draws from one to four
domains, and a transition that touches several domains is granted by all of
them in the same cycle or by none.

```
 access_i --> activity monitors --+ demand, idle expiry
 hint_i ----> preemptive path ----+ wake hints, bypass
                                  v
                      request formation <---- progressive sequencer
                                  | request register
                                  v
             +------- domain admission engine --------+
             | S1  per-domain scan and budget checks  |<-- freeze, fallback
             | S2  atomic grant, window history, aging|    (droop loop <-- sensor_*_i)
             +-------------------+--------------------+
                                 v grants
                     availability interface --> clk_en_o, sub_clk_en_o, available_o
 APB4 <--> configuration and telemetry --> irq_o
```

## Features

- Activity monitors per module: deglitched demand level, decay counter with
  a programmable 10-bit idle threshold (4 to 1023 cycles), minimum
  on-residency as hysteresis, chatter detection, and stuck detection in
  ticks of 4096 cycles (default 128 ticks, about 0.98 ms at 533 MHz), each
  of which stops the idle timer.
- Domain admission engine: 16 queues of up to 12 entries scanned in parallel,
  request register then two stages, separate up and down budgets per cycle
  and per 8-cycle window with 5-bit weights, interval accounting for modules
  shared between domains, worst-suffix window check with the same-cycle S2
  step taken exactly, atomic multi-domain grant, aging with per-domain
  urgent candidates, freeze and fallback inputs, and an idle-domain bypass
  for hints.
- Preemptive wake path: hints reload the decay counter, cancel an OFF not yet
  registered and wake an OFF module; a hint held for more than 256 cycles is
  flagged and masked.
- Progressive sequencer: the four L2 banks (six sub-entries) and the vector
  register file (four) step one sub-entry per grant, up in ascending and
  down in descending order, and reverse cleanly partway through. The number
  of steps is programmable from 1 to the wired count. A module takes its
  count, step enables and step weights together, only while it is fully off
  or idle in ON, so every step is charged the weight committed with the
  count it is made at.
- Droop loop per domain: parity, range, stuck and missing checks, median of
  three, persistence, three throttle levels with hysteresis, freeze of the
  domain's admission, and fallback budgets on a sensor fault.
- Availability interface: OFF, WAKING, ON and PARKING per module, a
  programmable settle time before `available_o`, and `available_o` low for
  at least three cycles before the clock stops.
- Configuration and telemetry: APB4 slave with 32-bit data, byte strobes
  and PSLVERR; shadow queue orders, entry enables, weights, budgets and
  sub-entry counts validated one domain per cycle and swapped in one cycle
  at a quiescent boundary; write-one-to-clear flags with interrupt enables;
  per-domain counters of denied entry-cycles, throttle cycles and peak ramp
  up and down. `sw/bdt_regs.h` describes the register map.
- Build parameters `PREEMPT_EN`, `PROGRESSIVE_EN` and `DROOP_EN`. The full
  build and the build with all three at 0 are shipped.

The specification is `doc/interface.rst`, the review of the architecture is
`doc/design_review.rst` and the formal proofs are described in
`doc/formal.rst`.

## What is built

| Unit | State |
|---|---|
| Activity monitors | built, tested at the top level and in a unit bench for its mutants |
| Domain admission engine | built, own testbench and top-level tests |
| Preemptive wake path | built, tested at the top level and in a unit bench |
| Progressive sequencer | built, tested at the top level, programmable counts tested through the registers |
| Droop loop | built, own testbench and top-level tests |
| Availability interface | built, tested at the top level and in a unit bench of both builds |
| Configuration and telemetry | built, tested at the top level in both builds, in a register unit bench and in a telemetry unit bench at a narrow counter width |

## Use

The test command is:

```
make lint elab test
```

CI runs the test command with `COVERAGE=1`, then `make coverage`,
`make formal-ci` and `make mutants`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds |
| `make elab` | Yosys `read_slang` of both builds, failing on a latch, loop, undriven or multiply driven net |
| `make test` | every bench and test of `dv/regression.list`, closing with `N passed, N failed`; with `COVERAGE=1` the benches are built with line, branch and cover-point coverage and each test keeps its data |
| `make coverage` | merges the data of the last `make test COVERAGE=1` and reports lines and branches per RTL file, the exclusions of `dv/coverage_exclusions.list`, every cover point and every test that the review tables and the targets name; fails on a figure under 90% or a cover point never hit unless `dv/coverage_known_misses.list` lists it (printed as KNOWN-MISS), and always on a named test that did not pass, a run of part of the regression or a missing part of the report |
| `make synth` | OpenROAD flow synthesis of the full size on ASAP7, kept hierarchical so that each module is mapped on its own, and a report of the data paths at the slow corner with the worst path of each pipeline group and of the configuration unit |
| `make pnr` | the stock OpenROAD flow on the reduced size (`bdt_layout_top`) up to the final report, then `syn/pnr_report.py`: nets routed, router DRC errors, setup, hold, recovery and removal slack and TNS at the WC and BC corners, cells and area; fails on a missing report or corner, an unparsed line or a missed criterion; `PNR_BUILD=reduced` lays out the build without the optional units; outside CI |
| `make gate` | the flow's synthesized netlist of the reduced size in Icarus, every register starting unknown, against `dv/tb/bdt_netlist_tb.sv`: known outputs in and after reset, the `ID` and `AGING` registers, a wake by access and by hint at the cycles of the interface, Sections 5.3 and 7.11, and the return to OFF on idle expiry; outside CI |
| `make formal` | every SymbiYosys task of `dv/formal/bdt_formal.sby` at 4 domains and 6 entries, with a 20-minute time-out each, outside CI |
| `make formal-ci` | the tasks of `dv/formal/ci.list` within a time budget, failing on a failed task or on an undecided one that `dv/formal/known_failures.list` does not list; run by CI after `make coverage` |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each built on its own copy and run against its catching test or eqy proof, failing on any row not killed, proved equivalent or waived; run by CI after the test command |

Every bench is built with `--unroll-count 4`, so loops of more than four
passes stay loops. Unrolled, the testbench helpers that scan every module and
entry were copied into each caller, and the top-level bench came to about a
million lines of C++. The table gives the build of the top-level bench at two
make jobs, measured on a shared machine with a load of 10 to 20 on 8 cores.

| Build of `top` | Wall time | CPU time | Lines of C++ |
|---|---:|---:|---:|
| loops of up to 64 passes unrolled (the default) | 1351 s | 1250 s | 1,079,000 |
| `--unroll-count 4` | 235 s | 187 s | 296,000 |
| `--unroll-count 4` with coverage | 909 s | 465 s | 358,000 |
| `--unroll-count 4` with coverage, `OPT_FAST=-O1` (as `make test COVERAGE=1`) | 348 s | 252 s | 358,000 |

Left as loops, the top-level tests take up to about twice the CPU time
(top / hint_wake_latency 1 takes 18.6 s against 8.5 s unrolled), which is
small beside the 1,000 s of build time saved for each top-level bench.
Coverage builds compile at `-O1`, which costs about 12% more simulation time
(top / random 1 with its APB traffic turned off: 30.6 s against 27.4 s).

The top-level benches `top`, `top_cfg`, `top_droop` and `top_prog` share
one build, as do `top_reduced` and `top_prog_reduced`. They differ only in
the configuration, which the test selects with `+setup=` (`dv/benches.list`).
After each reset the testbench writes that configuration through the APB
slave and commits it before the test continues, and its register model
follows the writes. `top_b2` is a build of its own because its size differs.

Coverage points are placed in `rtl/` only (`dv/coverage.vlt`), and cover
properties and covergroups keep theirs wherever they are.
`dv/coverage_exclusions.list` names each excluded range by the text of its
first and last line, with the reason. The merged data, the report and
sources annotated with their counts are written to `build/regress/coverage`.

The power-virus test runs the package-and-die model `dv/model/bdt_rlc.py`,
which needs SciPy. The CI script installs the pinned version (1.17.1) where
it is missing.

## Measured results

The table below gives the figures measured so far and the target that
measured each one. Test names are given as bench / test.

| Figure | Result | Requirement | Measured by |
|---|---|---|---|
| Clock at the ASAP7 slow corner, before placement, reduced size | worst setup slack -405.4 ps at 1876 ps, total negative slack -20,501 ps (every unit, configuration unit included, area mapping) | 533 MHz | `make synth LAYOUT=1` |
| Cells and area after synthesis, reduced size | 200,886 cells, 21,765 um2 of which 2,270 um2 sequential (same run), in 21 minutes at two cores on a loaded machine | | `make synth LAYOUT=1` |
| Synthesis of the full size | not finished (known issues) | | `make synth` |
| Hinted wake in an idle domain to `clk_en_o` | 2 cycles worst over 219 cases, alone, beside busy neighbours and in parallel | at most 2 cycles | `make test` (top / hint_wake_latency) |
| Wait of an urgent module shared by two domains that each fit it once but not twice | 25 cycles worst, at the bound of the interface, Section 7.12 | within that bound | `make test` (top_cfg / v1_alternate_acceptance) |
| Filtered sensor crossing to `throttle_o` | 2 cycles, light and heavy, persistence 1 to 7 | at most 3 cycles | `make test` (droop / latency, top / droop_throttle_latency) |
| False throttles with noise of plus or minus 3 LSB and spikes at 1 in 1,000 | 0 in 4 x 10^6 unit-cycles on each of two seeds | none in 10^6 cycles | `make test` (droop / noise) |
| Droops of 3 or more samples caught | 9,157 of 9,157 and 9,148 of 9,148 on two seeds | every one | `make test` (droop / droops) |
| Worst per-cycle current step per domain on the power-virus trace | at least 4.00 times lower than ungoverned (domain 5), in both shipped builds | at least 3 times lower | `make test` (virus / power_virus, virus_reduced / power_virus) |
| Last grant of the review's shared-module case at 4 domains and 6 entries | 41 cycles from request | 48 cycles | `make test` (adm_b2 / b2_shared, top_b2 / b2_shared_latency) |
| Grant latency at 4 domains and 6 entries | fails: a request behind another starved request is still open after 48 cycles at aging threshold 39; the free task is undecided after frame 50 | at most 48 cycles, proved to depth 60 | `make formal` (latency_pair, latency) |
| Last wake of all 64 modules from deep idle | 36 cycles from demand to `clk_en_o` | within the bound of the interface, Section 7.12 | `make test` (top / wake_all_64) |
| Progressive walk, first grant to `available_o` | 20 cycles for an L2 bank, 14 for the vector register file | as the interface, Section 10.5 | `make test` (top / prog_walk) |
| Budgets per cycle and per window in every domain | never exceeded in any test, formal_sim / fallback_bypass included since the bypass fit bit checks the lower window | never | `make test` (independent checkers) |
| Configuration change while transitions are pending | every pending request granted once under the new set, budgets held across the swap, both builds | as review O5 | `make test` (top / cfg_o5_commit_pending, top_reduced / cfg_o5_commit_pending) |
| Line and branch coverage of the RTL | 97.4% of lines and 99.1% of branches over the 177 tests that passed of 179 in a local run of `.ci/run` on a clean clone; every file at 90% or more except the layout tables of `bdt_pkg.sv` and an elaboration check of `bdt_regs.sv` (5 of 6 branches), which the landed exclusion list now leaves out with their reasons; the two failing tests were corrected afterwards and are not in those figures | 90% of lines and branches | `make test COVERAGE=1`, then `make coverage` |
| Mutants of all seven units, 48 rows | 44 killed, 4 proved equivalent by eqy, none waived. The 10 rows on the queue scan reworked for timing (M52 to M57 drawn, M58 to M61 chosen by hand) were killed by adm_formal / random seed 1 and M44 was proved again with the scan module read, in one run of `make mutants MUTANT_JOBS=3` selected by row in 2,582 s (load average 11 to 17 on 8 cores). Rows M38, M39, M46 and M48 to M50 left the table with their lines. M40, M43, M47 and M51 moved with their text into the scan module and M41, M42 and M45 moved within the queue. Those seven were killed on the earlier position-order scan and were not run again on the reworked one. The other rows come from earlier runs | every row killed or proved equivalent, at most two waived | `make mutants` |

The worst setup path of each pipeline group at the slow corner is given
below (`make synth LAYOUT=1`, the reduced size of 4 domains of 12 entries
and 19 modules with every unit, before placement, ideal clock, no wire
parasitics, input and output delays of 20% of the period). Each module was
mapped on its own with the area script. The report cuts the path from
`rst_ni`, because the reset net is not buffered before placement.

| Path group | Worst slack | Start and end |
|---|---|---|
| S1 scan to the accept registers | -219.9 ps | domain configuration register to an accept register |
| S2 step from accept to accept registers | -63.4 ps | accept register of one domain to an accept register of another |
| S2 grant, heads and request formation | -328.4 ps | domain configuration register to a certain head |
| Window history | +53.9 ps | domain configuration register to a suffix extremum |
| Aging and urgency | +1093.5 ps | domain configuration register to an urgency register |
| Hint bypass from `hint_i` | +930.0 ps | `hint_i` to an accept direction register |
| Activity monitors | +966.0 ps | stuck tick register to a stuck flag |
| Register unit | +836.4 ps | `paddr_i` to a shadow register |
| Validator | +668.7 ps | `paddr_i` to the first-failure register |
| Telemetry | -405.4 ps | domain configuration register to a denied-count register |
| APB read data | +557.8 ps | `paddr_i` to `prdata_o` |

The worst path leaves a domain configuration register, passes the grant,
the step pair of S2 and the window checks of a queue, and ends on the
denied count of the telemetry. No layout of the whole block has finished, so hold and routed
timing are not known.

The formal proofs at 4 domains and 6 entries are summarized below
(`make formal` and `make formal-ci`; details in `doc/formal.rst`). The
formal build has one progressive module of three sub-entries, and freeze
and fallback are free inputs of every domain.

| Property | Result |
|---|---|
| Budgets per cycle and per window, each step charged against the set S1 used | not proved: the scan lemma is proved, unbounded, on one queue in 15 tasks; the engine lemma found the missing lower window term of the bypass fit bit, which is now in the design, and its induction step was not rerun on the fixed design |
| No clock or sub-clock enable rises without a grant of that step | undecided in 20 minutes on the design with programmable sub-entry counts; proved, unbounded, on the design before them |
| Available never high while a sub-clock is off or the clock is settling | proved, unbounded |
| No request or step lost or granted twice, reversals included | proved, unbounded, in three tasks |
| Every request granted within 48 cycles, depth 60 | undecided: held to frame 50 of 61 when last run with `abc bmc3`, before the progressive row and fallback were added; `abc pdr` reached frame 11 in 12 minutes without a result |
| Review case B2 | passes at depth 61 in the identity order, first and last shared position and aging; with every order, the level and the aging threshold free, undecided after frame 50 |

The power-virus trace (`dv/tests/cases/power_virus_access.hex`) demands and
releases all 64 modules together, with hints in the full build. The bench
sums the default weights of the modules, or of the sub-entries, whose clock
enable is high (governed) and of those whose access is high (ungoverned).
The package-and-die model turns both into die droop. Its parameters are
illustrative, 20 mohm and 200 pH in series feeding 25 nF per domain at 40 mA
per weight unit, and the droop is read at cycle edges. The per-domain
figures of the full build are given below (`make test`, virus /
power_virus).

| Domain | Ungoverned step | Governed step | Ratio | Ungoverned droop | Governed droop |
|---:|---:|---:|---:|---:|---:|
| 0 | 69 | 10 | 6.90 | 280.5 mV | 87.3 mV |
| 1 | 72 | 12 | 6.00 | 292.7 mV | 110.0 mV |
| 2 | 70 | 14 | 5.00 | 284.6 mV | 107.4 mV |
| 3 | 74 | 10 | 7.40 | 300.9 mV | 121.1 mV |
| 4 | 89 | 14 | 6.36 | 361.9 mV | 153.3 mV |
| 5 | 56 | 14 | 4.00 | 227.7 mV | 126.9 mV |
| 6 | 56 | 14 | 4.00 | 227.7 mV | 126.0 mV |
| 7 | 83 | 16 | 5.19 | 337.5 mV | 147.9 mV |
| 8 | 85 | 16 | 5.31 | 345.6 mV | 137.6 mV |
| 9 | 83 | 16 | 5.19 | 337.5 mV | 152.2 mV |
| 10 | 83 | 16 | 5.19 | 337.5 mV | 145.7 mV |
| 11 | 85 | 16 | 5.31 | 345.6 mV | 137.6 mV |
| 12 | 80 | 12 | 6.67 | 325.3 mV | 105.4 mV |
| 13 | 80 | 12 | 6.67 | 325.3 mV | 103.9 mV |
| 14 | 80 | 16 | 5.00 | 325.3 mV | 108.5 mV |
| 15 | 80 | 14 | 5.71 | 325.3 mV | 131.8 mV |

Steps are in weight units. The droop includes the resistive drop of the
load, up to 71 mV in domain 4.

## Known issues

Each line is a known issue of the design as it stands, with its reason.

- The 48-cycle latency property fails at 4 domains and 6 entries inside
  the class of the interface specification (Section 7.12): two shared
  requests kept out by certain modules until the first is urgent leave the
  second open past 48 cycles at an aging threshold of 39 (formal
  verification document, Section 6; `make formal` task latency_pair and
  formal_sim test starved_pair, both listed as known failures). The
  threshold limit of 39 only covers a request with no eligible request
  ahead of it, which task aging_limit shows missing 48 cycles at 40.
- The tests of review cases R2 and R6 check the charges through the
  telemetry ramps and the commit results. They do not yet read the
  effective-pair registers (interface, Section 11.2.6), and the register
  unit bench drives the validator's effective weights with zero.
- The formal harnesses connect the admission engine to the active
  configuration, not to the effective pairs of the top level, give the
  bypass's second fit bit the same set with no pair change, and tie the
  availability interface's active weights to zero, so the proofs do not
  cover the effective pair.
- Telemetry saturation is tested only in the unit bench of the telemetry
  counters, built with 6-bit counters (`COUNT_WIDTH`), because a 32-bit
  counter needs about 2^32 cycles and the tests do not force internal
  state. The top-level tests never saturate a counter.
- Row M08 of the mutant table is proved equivalent for a module that gates
  as one entry only. Row M31 changes only flag bits of modules outside the
  build, so it is caught by the register bench of the small build
  (regs_small) and makes no difference in the full build.
- The activity monitors, the gating state machine, the preemptive wake path,
  the availability interface and the APB registers have small unit benches
  of their own, added so that their mutants are caught quickly. The
  availability bench runs the counts of the default progressive map on a
  build of 12 modules, with every programmed count at its wired value.
- Coverage leaves out the constant functions of the package and of the
  units (tables, masks and elaboration checks that no hardware runs) and one
  unreachable case arm, each with its reason in `dv/coverage_exclusions.list`.
  One line of `bdt_regs_pkg.sv` (the default arm of the shadow word decode) and
  one branch each of the activity monitor, preemptive path, telemetry and
  register unit are not reached.
- The governed power-virus droop in some domains comes within a few LSB of
  the light threshold in the package-and-die model. The model's parameters
  are illustrative, and the bench drives quiet sensors rather than the
  model's codes, so the droop loop is not exercised by this test.
- CI runs `make formal-ci FORMAL_JOBS=4` after the coverage report, and a
  failed task, an undecided task that is not listed or a run past the 840 s
  budget fails CI. The formal CI set holds 36 tasks, with the two longest
  request tasks and `edges` moved to the full run, because `edges` is
  undecided in 20 minutes on the design with programmable sub-entry counts.
  On a clean clone of the tree with the bypass lower-window fix, the set
  passed in 325 s at four jobs (`make formal-ci FORMAL_JOBS=4`). It was not
  rerun after the effective pair took the enables and the bypass took its
  second fit bit, and the formal harnesses tie the new bypass ports to the
  active set, so the proofs do not cover the effective pair.
- `.ci/run` was run once on a clean clone with an empty HOME, alongside a
  layout run and other builds (load average 10 to 16 on 8 cores). Lint and
  elaboration took about 3 minutes and the regression with coverage 1,799 s
  (177 passed, 2 failed: top_cfg / demand_level, whose stuck section still
  timed the old limit in cycles, and top / r2_busy_on_load, whose expected
  ramp in the domain it shares with a neighbour that parks in the same
  cycle was wrong). Both tests were corrected afterwards and rerun alone,
  so the run stopped after the tests and its coverage, formal and mutant
  steps were run by hand on the same clone: the formal CI set took 302 s
  (35 passed, and `budget_order` failed to elaborate, because the engine
  harness connected the bypass's new ports to the wrong instance; corrected
  and passed alone in 78 s), and the mutants 327 s at 8 jobs (29 killed, 3
  proved equivalent). The whole run took about 45 minutes against the aim
  of 30.
- The full size with the configuration unit has not finished `make synth`.
  With the weights and orders in registers, one admission queue of 12
  entries maps to about 37,000 cells, because its S1 scan builds, for every
  entry, two 12-operand carry-save trees and four final adders. Kept
  hierarchical, a run spent 25 minutes before mapping, mapped the 64
  monitors in about 7 minutes and the first queue in 18 minutes with the
  speed script, and was stopped with 15 queues left. The area script maps a
  queue in about 5 minutes, which is why the flow now uses it, but the full
  size has not been run with it.
- The reduced size misses 533 MHz before placement by 405 ps, in the S1
  scan, the S2 step, the heads and the telemetry's denied count. The area
  script maps for area, so the speed script may do better, at about three
  times the run time.
- No layout of the whole block has finished, so its routed, hold, recovery
  and removal timing are not known. The first
  attempt, the reduced size `bdt_layout_top` run flat with the area script,
  came to 178,639 cells and 19,547 um2 after synthesis (four queues of
  about 37,000 cells each) and was stopped in floorplan timing repair,
  because that size does not route on this machine. The second attempt
  lays out one admission queue of 12 entries alone (`bdt_adm_queue`, the
  S1 scan, from the same `syn/config.mk` and SDC with `DESIGN_NAME`
  overridden): 24,269 cells and 2,834 um2 after synthesis with the speed
  script. It routed completely: 34,908 cells and 3,670 um2 after layout,
  34,226 of 34,226 signal nets routed, no router DRC error, hold met at the
  slow (+18.2 ps) and fast (+43.2 ps) corner, the asynchronous reset timed
  with recovery and removal met at both (removal +17.4 ps at the slow
  corner), and setup met at the fast corner (+75.3 ps) but missed at the
  slow corner by 1,105 ps (TNS -11,953 ps), with the worst endpoint
  `denied_o`, an output held to 20% of the period although it feeds a
  register inside the block (`syn/pnr_report.py` on that run). `make pnr`
  itself has not been run to its end on the block.
  `make gate` runs the synthesized netlist of the reduced size only, with
  one directed test.
