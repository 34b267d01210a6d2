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

- Activity monitors per module: deglitched demand, a decay counter with a
  programmable 10-bit idle threshold (4 to 1023 cycles), minimum
  on-residency as hysteresis, chatter detection on withdrawn demand, and
  stuck detection in ticks of 4096 cycles (default 128 ticks, about 0.98 ms
  at 533 MHz), each of which stops the idle timer.
- Domain admission engine: 16 queues of up to 12 entries, a request register
  then two stages, separate up and down budgets per cycle and per 8-cycle
  window with 5-bit weights, interval accounting for modules shared between
  domains and for the steps of progressive modules, upper and lower window
  histories with a worst-suffix check and the same-cycle S2 steps taken
  exactly, atomic multi-domain grant, aging with per-domain urgent
  candidates, freeze and fallback inputs, and an idle-domain bypass for
  hints. Each queue scans in position order: the order copy is held rotated
  to the heads, prefix sums and rooms stay in carry-save form into the
  checks, and the first failure is found by a log-depth OR.
- Preemptive wake path: hints reload the decay counter, cancel an OFF not yet
  registered and wake an OFF module; a hint held for more than 256 cycles is
  flagged and masked.
- Progressive sequencer: the four L2 banks (six sub-entries) and the vector
  register file (four) step one sub-entry per grant, up in ascending and
  down in descending order, and reverse cleanly partway through. The count
  of steps is programmable from 1 to the wired count, and a module takes
  its count, step enables and step weights together, only while it is fully
  off or idle in ON. Each step is charged as a range from 0 to its weight,
  because the weight only bounds the largest step, so a step of one
  sub-entry never offsets more current of other modules than it draws.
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
`doc/design_review.rst`, and the formal proofs are described in
`doc/formal.rst`.

## Use

The test command is:

```
make lint elab test
```

CI (`.ci/run`) starts `make formal-ci` in the background with three quarters of the
cores and a budget of 50 minutes, runs `make lint elab` and
`make test COVERAGE=1`, and then `make mutants` with `make coverage` beside
it. A failed stage does not stop the others, and the run fails at the end if
any stage failed. The output of a background stage is printed when it ends,
and the last lines of the log give the wall time of each stage.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds |
| `make elab` | Yosys `read_slang` of both builds, failing on a latch, loop, undriven or multiply driven net |
| `make test` | every bench and test of `dv/regression.list`, closing with `N passed, N failed`; `COVERAGE=1` builds with line, branch and cover-point coverage |
| `make coverage` | lines and branches per RTL file and the cover points of the last `make test COVERAGE=1`, failing under 90% unless `dv/coverage_known_misses.list` lists the figure |
| `make formal` | every SymbiYosys task of `dv/formal/bdt_formal.sby` at 4 domains and 6 entries, outside CI |
| `make formal-ci` | the tasks of `dv/formal/ci.list` within a time budget, failing on a failed task or an undecided one that `dv/formal/known_failures.list` does not list |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on its own copy, against its catching test or eqy proof, with the benches built as `make test COVERAGE=1` builds them |
| `make synth` | OpenROAD flow synthesis of the full size on ASAP7, hierarchical, with cells and area per unit and the worst setup path of each pipeline group at the slow corner; `UNIT=<module>` synthesizes one module alone; outside CI |
| `make pnr` | the stock flow on the layout size, unit by unit with `UNIT=<module>` (see below), then `syn/pnr_report.py` for routing, DRC and setup, hold, recovery and removal at the WC and BC corners; outside CI |
| `make gate` | test smoke of `dv/tb/bdt_netlist_tb.sv` on the synthesized netlist of the layout size in Icarus, with every register starting unknown and every output bit checked for a known value in every cycle from reset; `make gate-rtl` runs it on the RTL in Verilator; outside CI |

The top-level benches `top`, `top_cfg`, `top_droop` and `top_prog` share one
build, as do `top_reduced` and `top_prog_reduced`. The test picks the
configuration with `+setup=` and writes it through the APB slave after
reset. The bench `layout` builds the testbench of `make gate` on the RTL of
`bdt_layout_top`, with its test smoke and a test floorplan that checks every
entry of the layout floorplan (interface specification, Section 2.1) from
the ports: the reset weights, commit validation code 5 for each module, and
the ramp peaks of every domain while one module wakes and sleeps alone. Every bench is built with `--unroll-count 4` and compiled at `-O1`
through ccache, whose cache is kept in `build/ccache`. Since the mutant
builds use the coverage flags of the regression, the unchanged bench of each
mutant is taken from the cache after `make test COVERAGE=1`, and a mutant
build compiles again only the C++ files that its fault changed. The mutant
work whose chain took longest in the last run in `build/mutants` starts
first. An eqy proof that runs out of time is stopped with every solver it
started. The power-virus test runs the package-and-die model
`dv/model/bdt_rlc.py`, which needs SciPy; `.ci/run` installs the pinned
version (1.17.1).

The layout size is `bdt_layout_top` (`syn/bdt_layout_top.sv`), the full
build at 4 domains of 12 entries and 19 modules, whose candidates are given
in the interface specification, Section 2.1. After synthesis it is more
than twice the 60,000 cells that route on these machines (Release 1.0
below), so the layout is run unit by unit from the one `syn/config.mk` and
SDC: `make pnr UNIT=<module>` lays out one module alone at its default
parameters, which for `bdt_adm_queue` are the 12 entries of the layout
size. The ports of a unit alone take the SDC's input and output delays of
20% of the period.

## Measured results

The table gives each figure with the target that measured it. Test names are
given as bench / test.

| Figure | Result | Requirement | Measured by |
|---|---|---|---|
| Clock at the ASAP7 slow corner, before placement, full size | worst setup slack -842.3 ps at 1876 ps, total negative slack -1,420,644 ps, in the S1 scan (path groups below) | 533 MHz | `make synth` on 14bafcf |
| Clock at the ASAP7 slow corner, before placement, layout size | worst setup slack -728.9 ps at 1876 ps, in the S1 scan (path groups below) | 533 MHz | `make synth LAYOUT=1` on 70b528f |
| Cells and area after synthesis, full size | 566,102 cells and 67,115 um2, of which 8,051 um2 sequential, 377,587 cells in the 16 admission queues, in 85.4 minutes at two cores on a loaded machine | | `make synth` on 14bafcf |
| Cells of one admission queue of 12 entries | 24,312 in the layout size, 23,056 synthesized alone | about 12,000 (design review, Q4) | `make synth LAYOUT=1` on 70b528f, `make synth UNIT=bdt_adm_queue` on 14bafcf |
| Tests of `dv/regression.list` | 199 passed and 1 failed of 200 with coverage on, the failure being formal_sim / starved_pair, the listed counterexample of the 48-cycle latency (known issues) | every test passes | `make test` |
| Hinted wake in an idle domain to `clk_en_o` | 2 cycles worst over 219 cases, alone, beside busy neighbours and in parallel | at most 2 cycles | `make test` (top / hint_wake_latency) |
| Wait of an urgent module shared by two domains that each fit it once but not twice | 25 cycles worst, at the bound of the interface, Section 7.12 | within that bound | `make test` (top_cfg / v1_alternate_acceptance) |
| Filtered sensor crossing to `throttle_o` | 2 cycles, light and heavy, persistence 1 to 7 | at most 3 cycles | `make test` (droop / latency, top / droop_throttle_latency) |
| False throttles with noise of plus or minus 3 LSB and spikes at 1 in 1,000 | 0 in 4 x 10^6 unit-cycles on each of two seeds | none in 10^6 cycles | `make test` (droop / noise) |
| Droops of 3 or more samples caught | 9,157 of 9,157 and 9,148 of 9,148 on two seeds | every one | `make test` (droop / droops) |
| Worst per-cycle current step per domain on the power-virus trace | at least 4.00 times lower than ungoverned (domain 5), in both shipped builds | at least 3 times lower | `make test` (virus / power_virus, virus_reduced / power_virus) |
| Last grant of the review's shared-module case at 4 domains and 6 entries | 41 cycles from request | 48 cycles | `make test` (adm_b2 / b2_shared, top_b2 / b2_shared_latency) |
| Grant latency at 4 domains and 6 entries | not met for every request: a request behind another starved request is still open after 48 cycles at aging threshold 39, and no threshold is known at which every request meets 48 cycles; the class of the interface, Section 7.12, is restated per request (*T* + 9 x *Q* <= 39) and its proof is open (known issues) | at most 48 cycles, proved to depth 60 | `make formal` (latency_pair, latency_bound, latency_zero) |
| Last wake of all 64 modules from deep idle | 36 cycles from demand to `clk_en_o` | within the bound of the interface, Section 7.12 | `make test` (top / wake_all_64) |
| Progressive walk, first grant to `available_o` | 20 cycles for an L2 bank, 14 for the vector register file | as the interface, Section 10.5 | `make test` (top / prog_walk) |
| Gate-level netlist of the layout size from unknown register values | 1 passed, 0 failed, 17,954 checks: every bit of every control output known in every cycle from reset, register reset values and read-back, a commit with its interrupt, wakes on demand and hint, all 19 modules woken under the budgets, telemetry peaks equal to the steps seen at the ports, and the release 1.0 `ID` word; netlist of c926ea1 (the RTL of this release), test smoke, compiled in 12 s and run in 29 s in Icarus | every control output known after reset | `make gate` |
| Budgets per cycle and per window in every domain | never exceeded in any test (independent checkers), and every scan equal to a plain scan of the rules in every cycle of every test (assertion `ScanMatchesRules`) | never | `make test` |
| Configuration change while transitions are pending | every pending request granted once under the new set, budgets held across the swap, both builds | as review O5 | `make test` (top / cfg_o5_commit_pending, top_reduced / cfg_o5_commit_pending) |
| Line and branch coverage of the RTL | 100.0% of lines and 99.4% of branches over the 199 tests that passed, every cover point hit, with the exclusions of `dv/coverage_exclusions.list` | 90% of lines and branches | `make test COVERAGE=1`, then `make coverage` |
| Formal CI set | 83 of 83 tasks passed, among them every task of the budget proof, in 630 s at six jobs beside the other stages of one `.ci/run` on a clean clone; the other tasks run in `make formal` only, with the undecided and failing ones listed in `dv/formal/known_failures.list` | every task passes or is listed | `make formal-ci` |
| Mutants | 52 rows: 48 killed, 4 proved equivalent by eqy, none waived, in 353 s at eight jobs in one `.ci/run` on a clean clone (a table of deliberate test bugs, each applied to a copy) | every row killed or proved equivalent, at most two waived | `make mutants` |

The worst setup path of each pipeline group at the slow corner is given
below, at full size for 14bafcf and at the layout size for 70b528f, before
placement, with an ideal clock, no wire parasitics and input and output
delays of 20% of the period. The report cuts the path from
`rst_ni`, because the reset net is not buffered before placement.

| Path group | Full size (`make synth`) | Layout size (`make synth LAYOUT=1`) |
|---|---:|---:|
| S1 scan to the accept and denied registers | -812.4 ps | -672.3 ps |
| S2 step from accept to accept registers | -643.3 ps | -530.1 ps |
| S2 grant, heads, rotated order copies and requests | -842.3 ps | -728.9 ps |
| Window history | +115.5 ps | +175.2 ps |
| Aging and urgency | +896.8 ps | +951.0 ps |
| Hint bypass from `hint_i` | +884.2 ps | +878.3 ps |
| Activity monitors | -411.6 ps | +1,139.8 ps |
| Register unit | +273.7 ps | +816.5 ps |
| Validator | +764.1 ps | +813.0 ps |
| Telemetry | +510.3 ps | +482.3 ps |
| APB read data to `prdata_o` | -68.3 ps | +554.7 ps |
| Other registers | +94.9 ps | +166.5 ps |

The S1 scan, the S2 step into it and the head update miss the clock. The
worst path leaves an effective-pair or domain configuration register,
passes the candidate and in-flight decode, the gather, the prefix network,
a check and the first-failure network, and ends on a head, accept or
rotated order register. The activity-monitor and APB read paths of the
full size miss on a net of high fanout (the stuck tick to 64 monitors, a
setting to the read multiplexer) that is not buffered before placement.

The formal proofs at 4 domains and 6 entries are summarized below
(details in `doc/formal.rst`). The formal build has one progressive module
of three sub-entries, and freeze and fallback are free inputs of every
domain.

| Property | Result |
|---|---|
| Budgets per cycle and per window, each step charged against the set S1 used | proved, unbounded, on `step_o` and at the clock enables, in a chain of lemmas: the scan lemmas of one queue, the port contract that carries them to the queue's registered accepts (`budget_ports`, `budget_ports_scan`), and per domain the window, fit, grant and budget lemmas of the engine step with the queues cut at their ports (`budget_window_0` to `budget_engine_3`), then `budget` on the whole harness; the chain of assumptions was checked by reading, not by a tool (formal document, Section 4.2) |
| No clock or sub-clock enable rises without a grant of that step | proved, unbounded, on the availability interface with every input free (`edges_avail`, with the grant rules of `requests_grant` and the count range of `count_range`) |
| Available never high while a sub-clock is off or the clock is settling | proved, unbounded |
| No request or step lost or granted twice, reversals included | proved, unbounded, in three tasks |
| Every request granted within 48 cycles, depth 60 | fails for the class as first stated: `latency_pair` finds a wait of more than 48 cycles at aging threshold 39; for the class restated per request, `latency_urgent` (the urgent scan lemma) is proved, and `latency_bound` (k-induction with wait counters), `latency_bound_pdr` (the same harness under abc pdr) and `latency_protocol` are undecided |
| Review case B2 | passes at depth 61: with the shared module first and every queue order, level and aging threshold free, on the engine driven by the request protocol of the case, with every request granted within 41 cycles (`b2_free`, the protocol proved on the full harness by `b2_protocol`); in the identity order with the shared module first or last (`b2_first`, `b2_last`); also by enumeration in simulation (705,600 configurations, worst 41 cycles, bench formal_b2) |

The power-virus trace (`dv/tests/cases/power_virus_access.hex`) demands and
releases all 64 modules together, with hints in the full build. The bench
sums the default weights of the modules, or of the sub-entries, whose clock
enable is high (governed) and of those whose access is high (ungoverned),
and the package-and-die model turns both into die droop. Its parameters are
illustrative: 20 mohm and 200 pH in series feeding 25 nF per domain at
40 mA per weight unit. The worst governed step is 16 weight units against
89 ungoverned, and the worst governed droop 153.3 mV against 361.9 mV
(`make test`, virus / power_virus).

## Release 1.0

This is release 1.0. The `ID` register reads 0xBD10_1007 in the full build
and 0xBD10_1000 in the build without the optional units (magic 0xBD,
release 1.0, 16 domains, build options). The release has every feature of
the requirements. No test shows data corruption, a hang or a budget
exceeded, and the budget property is proved at the formal size, but the
release misses the clock target and the latency proof is incomplete (known
issues below).

The table lists the last run of each check, with the commit it was run on
and its make target. The regression, coverage, formal and mutant figures
are those of one `.ci/run` on a clean clone with an empty HOME, which took
892 s (15 minutes) in all on the 8-core machine: setup 8 s, lint and
elaboration 56 s, regression 475 s, then mutants 353 s with coverage beside
them, while the formal CI set ran in the background for 639 s.

| Check | Result | Commit | Target |
|---|---|---|---|
| Lint, both builds | passed | 3531c43 | `make lint` |
| Elaboration, both builds | passed | 3531c43 | `make elab` |
| Regression with coverage | 199 passed, 1 failed (formal_sim / starved_pair, the listed latency counterexample), 475 s | 3531c43 | `make test COVERAGE=1` |
| Coverage | lines 100.0%, branches 99.4%, every cover point hit | 3531c43 | `make coverage` |
| Formal CI set | 83 of 83 tasks passed in 630 s at six jobs beside the other stages; the undecided and failing tasks of the full run are listed in `dv/formal/known_failures.list` | 3531c43 | `make formal-ci` |
| Mutants | 52 rows: 48 killed, 4 proved equivalent by eqy, none waived, 353 s at eight jobs | 3531c43 | `make mutants` |
| Synthesis, layout size | 154,027 cells, 18,323 um2, worst setup slack -728.9 ps before placement (S1 scan and heads, as in the path table), the same on 70b528f and c926ea1 | c926ea1 | `make synth LAYOUT=1` |
| Synthesis, full size | the figures of the measured results, without the stuck tick and read copies of the settings | 14bafcf | `make synth` |
| Layout | not finished (known issues) | none | `make pnr` |
| Gate-level check | test smoke: 1 passed, 0 failed, 17,954 checks, every control output known from reset, on the netlist of c926ea1 with the testbench of 3531c43 | c926ea1 | `make gate` |

## Known issues

Each line is a known issue of the design as it stands, with its reason.

- The admission queue misses 533 MHz before placement. Its S1 scan was
  rebuilt twice in position order. The first structure (binary prefix
  sums, a gather selected from the order copy and the heads in the same
  cycle, binary rooms) missed by 855 ps from register to register alone
  (`make synth UNIT=bdt_adm_queue`, speed script). The second, which is the
  design, holds the order copy rotated to the heads in registers, keeps the
  prefix sums and rooms in carry-save form into every check and finds the
  first failure with a log-depth OR. It misses by 728.9 ps at the layout
  size, in the head, accept and S2 step paths (path groups above), and by
  700.4 ps before the lower step tree of the range charge was added. The
  per-entry carry-save trees it replaced missed by less at that size
  (S1 -169 ps, heads -334 ps, S2 step -23 ps with the area script) but
  took 36,364 cells per queue. The time goes to the gather, the prefix
  network, four 13-bit sign computations per slot and the 24-slot first
  failure. This is listed after two attempts, with the best figures above.
  A third, time-boxed attempt on the queue alone (`make synth
  UNIT=bdt_adm_queue`, baseline 23,419 cells and -686.3 ps) tried one
  clamped binary room per side with two checks per slot (19,191 cells,
  -957.4 ps, because the binary room put an adder and a clamp after the
  step tree), per-entry accept masks with a per-group first failure
  (-748.6 ps) and heads from a tree of two-way selects (24,748 cells,
  -629.8 ps). None gained 100 ps, so none was kept. The design has to
  split S1 or take the S2 step out of the same cycle's rooms to meet the
  clock, which changes the timing of the interface.
- One admission queue of 12 entries is 24,312 cells, about twice the
  budget of 12,000 cells of the design review (Q4). Most of it is the four
  checks per scan slot, each a 4:2 compression and a 13-bit sign.
- No layout has finished, and `make pnr` lays the layout size out unit by
  unit (`UNIT=<module>`). Two layouts of the admission queue alone (about
  23,000 cells) were started; the first was stopped in clock tree
  synthesis at about -585 ps, and the second, on a machine at load average
  20 to 80, was still in the timing repair of clock tree synthesis after
  2.5 hours at -557 ps worst setup slack. A unit alone takes the SDC's
  port delays of 20% of the period on its internal ports, which makes
  paths between units look worse than they are. Routed, hold, recovery and
  removal timing of the block are not known. The layout is listed after
  two attempts, with the best figure.
- The gate-level check runs with zero-delay cell models and no timing
  checks, and its one test does not exercise the droop loop, stuck-hint or
  access flags, a rejected commit or a progressive reversal.
- The stuck tick copies and the read copies of the settings are there to
  cut the fanout of the two nets that missed before placement at full size
  (activity monitors -411.6 ps, APB read -68.3 ps). Their effect has not
  been measured at full size, so the full-size figures in the path table
  are those of the design without them. At the layout size, 70b528f has
  the activity monitors at +1,139.8 ps and the APB read at +554.7 ps
  (`make synth LAYOUT=1`).
- The requirement that every request is granted within 48 cycles is not
  met for every request at 4 domains and 6 entries. Two shared requests
  kept out by certain modules until the first is urgent leave the second
  open past 48 cycles at an aging threshold of 39 (formal verification
  document, Section 6; `make formal` task latency_pair and formal_sim test
  starved_pair, both listed as known failures), and with every weight at
  its budgets a domain serves one request per window, so a request behind
  five others waits about 48 cycles even at threshold 0. The budgets
  themselves bound the rate, so this is a limit of the budget rule rather
  than of the aging logic. The interface specification (Section 7.12)
  restates the class per request as *T* + 9 x *Q* <= 39. Its proof is open
  after BMC of the whole harness, k-induction of a reduced harness with
  wait counters tied to the ages, the urgency register and the window
  history (`latency_bound`, base case passed, induction step open at its
  time-out), and abc pdr on the same reduced harness (`latency_bound_pdr`,
  8 of 57 assertions proved and the rest open at frame 34 after 85
  minutes); `latency_protocol`, which proves the request protocol that
  reduced harness assumes, reached frame 9 under abc pdr.
- The budget property is proved at the formal size of 4 domains and 6
  entries only, and the chain of lemma assumptions was checked by reading
  the tables of the formal verification document (Section 4.2), not by a
  tool. The task that carries the scan lemma to the queue's accept port
  (`budget_ports_scan`) reads the next accept vector inside the scan by
  name.
- The equivalence of the rebuilt queue with the per-entry trees it
  replaced is undecided (formal verification document, the section on the
  equivalence check). Behaviour is shown instead by the unchanged
  regression and by the assertion `ScanMatchesRules`, which compares the
  queue with a plain scan of the rules in every cycle of every simulation.
- The admission engine's own denied count (`denied_o`) now gives the scan of
  the cycle before, because the queue registers its denied entries. The
  telemetry takes it without a register of its own, so `DENIED` keeps the
  timing of the interface, Section 11.5.
- The formal harnesses connect the admission engine to the active
  configuration, not to the effective pairs of the top level, give the
  bypass's second fit bit the same set with no pair change, and tie the
  availability interface's active weights to zero, so the proofs do not
  cover the effective pair. The tests of review cases R2 and R6 check it
  through the telemetry ramps, the commit results and the `EFFECTIVE`
  registers.
- The formal harnesses also build the admission engine without sequenced
  modules, so the proofs charge every grant exactly. The range charge of a
  sequenced module is proved only in the tree and room lemmas of one queue
  (`budget_trees_range`, `budget_rooms_range`); the slot checks, the scan
  lemma and the engine step with a sequenced entry rest on simulation
  (assertions `ScanMatchesRules` and `StepMatchesGrant`, the port checker
  and the real-current checker, and top / prog_charge_cycle and top /
  prog_charge_window for review cases C1 and C2).
- Review case B2 with every queue order, level and threshold free is
  proved on the admission engine driven by the request protocol of the
  case. That the engine sees the same inputs there as in the full harness
  is argued from the two harness files, not checked by a tool, and only
  the shared module numbered first is run with every order free
  (formal verification document, Section 7).
- Commit validation code 7 is tested only with the normal and fallback
  budgets of the domain lowered together. Two one-line faults of
  `bdt_cfg_validate.sv` that check one of the two sets in place of the
  other (line 169, the fallback test of the effective weight joined by
  AND; line 171, the active weight tested against the fallback set twice)
  pass top / r2_reject_held_pair, top / r2_reject_weight_in_use, regs /
  commit and regs / random_access. They were applied by hand to copies and
  are not rows of the mutant table.
- Telemetry saturation is tested only in the unit bench of the telemetry
  counters, built with 6-bit counters (`COUNT_WIDTH`), because a 32-bit
  counter needs about 2^32 cycles. The top-level tests never saturate a
  counter.
- Row M08 of the mutant table is proved equivalent for a module that gates
  as one entry only. Row M31 changes only flag bits of modules outside the
  build, so it is caught by the register bench of the small build
  (regs_small). The eqy proofs of the queue rows cover the shipped size of
  12 entries only.
- Coverage leaves out the constant functions of the package and of the
  units (tables, masks and elaboration checks that no hardware runs) and one
  unreachable case arm, each with its reason in `dv/coverage_exclusions.list`.
- The governed power-virus droop in some domains comes within a few LSB of
  the light threshold in the package-and-die model. The model's parameters
  are illustrative, and the bench drives quiet sensors rather than the
  model's codes, so the droop loop is not exercised by this test.
- The simulation checker of the engine lemmas (`bdt_formal_engine_check.sv`)
  restates part of the engine harness of the proofs, and the formal tops
  repeat the port lists of the units they hold, so a change to an engine
  lemma must be made in both places. The scan and queue-port lemmas have
  one source each.
