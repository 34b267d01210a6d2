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
  on-residency as hysteresis, chatter and stuck detection that stops the
  idle timer.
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
  count and its step weights together, only while it is at rest, so every
  step is charged the weight committed with the count it is made at.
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
| Configuration and telemetry | built, tested at the top level in both builds and in a register unit bench |

## Use

The test command is:

```
make lint elab test
```

CI runs the test command with `COVERAGE=1`, then `make coverage` and
`make mutants`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds |
| `make elab` | Yosys `read_slang` of both builds, failing on a latch, loop, undriven or multiply driven net |
| `make test` | every bench and test of `dv/regression.list`, closing with `N passed, N failed`; with `COVERAGE=1` the benches are built with line, branch and cover-point coverage and each test keeps its data |
| `make coverage` | merges the data of the last `make test COVERAGE=1` and reports lines and branches per RTL file, the exclusions of `dv/coverage_exclusions.list`, every cover point and every test that the review tables and the targets name; fails on a figure under 90% or a cover point never hit unless `dv/coverage_known_misses.list` lists it (printed as KNOWN-MISS), and always on a named test that did not pass, a run of part of the regression or a missing part of the report |
| `make synth` | OpenROAD flow synthesis on ASAP7 and a timing report at the slow corner |
| `make formal` | every SymbiYosys task of `dv/formal/bdt_formal.sby` at 4 domains and 6 entries, with a 20-minute time-out each, outside CI |
| `make formal-ci` | the tasks of `dv/formal/ci.list` within a time budget, failing on a failed task or on an undecided one that `dv/formal/known_failures.list` does not list; not yet run by CI |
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
| Clock at the ASAP7 slow corner, before placement | worst setup slack +215.5 ps at 1876 ps (every unit but the configuration unit, with the droop loop and the sequencer) | 533 MHz | `make synth` |
| Cells and area after synthesis | 132,351 cells, 16,360 um2 (same run) | | `make synth` |
| Hinted wake in an idle domain to `clk_en_o` | 2 cycles worst over 219 cases, alone, beside busy neighbours and in parallel | at most 2 cycles | `make test` (top / hint_wake_latency) |
| Wait of an urgent module shared by two domains that each fit it once but not twice | 25 cycles worst, at the bound of the interface, Section 7.12 | within that bound | `make test` (top_cfg / v1_alternate_acceptance) |
| Filtered sensor crossing to `throttle_o` | 2 cycles, light and heavy, persistence 1 to 7 | at most 3 cycles | `make test` (droop / latency, top / droop_throttle_latency) |
| False throttles with noise of plus or minus 3 LSB and spikes at 1 in 1,000 | 0 in 4 x 10^6 unit-cycles on each of two seeds | none in 10^6 cycles | `make test` (droop / noise) |
| Droops of 3 or more samples caught | 9,157 of 9,157 and 9,148 of 9,148 on two seeds | every one | `make test` (droop / droops) |
| Worst per-cycle current step per domain on the power-virus trace | at least 4.00 times lower than ungoverned (domain 5), in both shipped builds | at least 3 times lower | `make test` (virus / power_virus, virus_reduced / power_virus) |
| Last grant of the review's shared-module case at 4 domains and 6 entries | 41 cycles from request | 48 cycles | `make test` (adm_b2 / b2_shared, top_b2 / b2_shared_latency) |
| Grant latency at 4 domains and 6 entries | not proved: the depth-60 task is undecided after frame 50 | at most 48 cycles, proved to depth 60 | `make formal` (latency) |
| Last wake of all 64 modules from deep idle | 36 cycles from demand to `clk_en_o` | within the bound of the interface, Section 7.12 | `make test` (top / wake_all_64) |
| Progressive walk, first grant to `available_o` | 20 cycles for an L2 bank, 14 for the vector register file | as the interface, Section 10.5 | `make test` (top / prog_walk) |
| Budgets per cycle and per window in every domain | never exceeded in any test | never | `make test` (independent checkers) |
| Configuration change while transitions are pending | every pending request granted once under the new set, budgets held across the swap, both builds | as review O5 | `make test` (top / cfg_o5_commit_pending, top_reduced / cfg_o5_commit_pending) |
| Line and branch coverage of the RTL | 99.9% of lines (1,060 of 1,061) and 98.7% of branches (294 of 298) over the 152 tests that passed in that run, after the exclusions of `dv/coverage_exclusions.list`; every cover point hit | 90% of lines and branches | `make test COVERAGE=1`, then `make coverage` |
| Mutants of all seven units, 30 rows | 27 killed, 3 proved equivalent by eqy, none waived (the four rows of the register unit whose lines had moved were corrected and rerun alone) | every row killed or proved equivalent, at most two waived | `make mutants` |

The worst setup path of each pipeline group at the slow corner is given
below (`make synth`, before placement, ideal clock, no wire parasitics,
input and output delays of 20% of the period). The run is of every unit but
the configuration unit, before the configuration unit and the programmable
sub-entry counts were merged.

| Path group | Worst slack | Start and end |
|---|---|---|
| S1 scan to the accept registers | +253 ps | registered freeze to an accept register |
| S2 step from accept to accept registers | +263 ps | accept register to an accept register of the same domain |
| S2 grant, heads and request formation | +216 ps | registered freeze to a certain head |
| Window history | +275 ps | registered freeze to a suffix extremum |
| Aging and urgency | +744 ps | request register to the urgency register |
| Hint bypass from `hint_i` | +996 ps | `hint_i` to an accept register |
| Activity monitors | +1186 ps | `access_i` to a chatter flag |

No layout has been run, so hold and routed timing are not known.

The formal proofs at 4 domains and 6 entries are summarized below
(`make formal` and `make formal-ci`; details in `doc/formal.rst`). The
formal build has one progressive module of three sub-entries, and freeze
and fallback are free inputs of every domain.

| Property | Result |
|---|---|
| Budgets per cycle and per window, each step charged against the set S1 used | not proved: the link, order and sum-tree tasks pass, the scan-sum and engine lemmas are undecided in 20 minutes |
| No clock or sub-clock enable rises without a grant of that step | proved, unbounded |
| Available never high while a sub-clock is off or the clock is settling | proved, unbounded |
| No request or step lost or granted twice, reversals included | proved, unbounded, in three tasks |
| Every request granted within 48 cycles, depth 60 | undecided: held to frame 50 of 61 when last run, before the progressive row and fallback were added; not rerun |
| Review case B2 | passes at depth 61 in the identity order, first and last shared position and aging |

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

- The budget property and the 48-cycle latency property are not proved at 4
  domains and 6 entries (`dv/formal/known_failures.list`). The latency class
  is stated for aging thresholds up to 39 (interface, Section 7.12), and
  that limit rests on reasoning only, because the task that looks past it is
  undecided too. The latency tasks have no progressive row, freeze or
  fallback, which formal_sim checks in simulation only.
- The effective count and weights of the progressive rows (interface,
  Section 10.1) are not yet readable over APB, and the register map of
  Section 11.2 gives no address for them. The tests of review cases R2 and
  R6 therefore check the charges through the telemetry ramps and the
  commit results, not the pairs themselves. The register unit bench drives
  the validator's effective weights with zero.
- The formal harnesses connect the admission engine to the active
  configuration, not to the effective weights of the top level, and tie the
  availability interface's active weights to zero, so the proofs do not
  cover the effective pair or the bypass block of its first cycle.
- Telemetry saturation is not tested, because a 32-bit counter needs about
  2^32 cycles and the tests do not force internal state.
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
  One line of `bdt_regs.sv` (the default arm of the shadow word decode) and
  one branch each of the activity monitor, preemptive path, telemetry and
  register unit are not reached.
- The governed power-virus droop in some domains comes within a few LSB of
  the light threshold in the package-and-die model. The model's parameters
  are illustrative, and the bench drives quiet sensors rather than the
  model's codes, so the droop loop is not exercised by this test.
- CI does not yet run the formal proofs. The formal CI set
  (`make formal-ci`, 24 tasks at four at a time) took 846 s against its
  840 s budget on the shared machine, and its availability task needed an
  induction invariant for the sequencer's new count register, which was
  added afterwards and proves alone in 4 s. The set has not been rerun
  whole since.
- On this 8-core machine, with a synthesis run alongside,
  `make lint elab test COVERAGE=1` and `make coverage` took 1,324 s together
  and `make mutants` took 219 s at 8 jobs. The whole of `.ci/run` has not
  been run in one piece on the tree as landed, and a machine with fewer
  cores will take longer.
- The design with the configuration unit has not been synthesized: a
  `make synth` run was stopped after its technology mapping had run about
  50 minutes on a loaded machine, where the design before the configuration
  unit took 26 minutes in all. The timing figures above leave the
  configuration unit out.
- Timing is known only after synthesis, before placement. No layout, hold
  analysis or gate-level simulation has been run.
