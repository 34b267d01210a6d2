=================================================
ballet-DIDT di/dt governor: formal verification
=================================================

1. Design
=========

The proofs check the admission engine (``bdt_admission``), the availability
interface (``bdt_avail``) and the progressive sequencer (``bdt_prog_seq``)
at the formal size of the interface specification: 11 modules, 4 domains of
at most 6 entries and ``FormalFloorplan``. The full harness wires the units
by their ports as at the top level. The request register of the
availability interface feeds the engine, the engine's grants, grant
directions and in-flight set feed the gating state machines and the
sequencer, and the registered OFF state of each module returns to the
engine. The activity monitors and the droop loops are replaced by free
inputs.

The progressive map of the formal harnesses has one used row: module 7,
which is shared by domains 2 and 3, walks through three sub-entries. The
row and its count are defined once, in ``bdt_formal_pkg.sv``. Every other
module gates as a single entry. The latency tasks use no progressive row,
because the latency class of Section 7.12 of the interface specification
is stated for single requests.

The active configuration is a free constant: the solver picks every weight,
budget, enable, queue order, the aging threshold and every module settle
field once, within the commit rules, and holds them for the whole trace.
The reset values of the scan-order copies in each queue
(``RESET_DOMAIN_CFG``) are those of the directed case in task
``latency_case`` and, in every other task, identity orders with every entry
enabled. A free configuration that differs from them makes the first cycle
after reset a changed-order cycle, as a commit does at the top level, so
both the first scan under the reset configuration and the first scan after
a change are part of the proofs.

Every property is written twice, as immediate assertions for SymbiYosys and
as concurrent assertions in a checker that is bound into a random
simulation bench.

Some proofs run on a smaller top in which one unit drives free inputs in
place of the other. Free inputs allow every sequence the removed unit can
drive, so a property proved there holds in the full harness too. Where such
a top assumes a rule of the removed unit, the rule is proved in the full
harness by the task named in Section 4. The harness tops are listed below.

.. list-table:: Harness tops
   :header-rows: 1

   * - Top
     - Contents
   * - ``bdt_formal_harness``
     - The units wired as at the top level, properties P1 to P6, covers
   * - ``bdt_formal_engine``
     - The engine alone on free requests, OFF states, hints, freezes and
       fallbacks, with the lemmas of the budget proof
   * - ``bdt_formal_queue``
     - One domain queue with every input and register free, for the scan
       lemmas
   * - ``bdt_formal_gates``
     - The availability interface and the sequencer alone on free grants,
       directions and in-flight bits
   * - ``bdt_formal_b2``
     - Review case B2 with its own floorplan

The files below are all in ``dv/formal``.

.. list-table:: Harness files
   :header-rows: 1

   * - File
     - Contents
   * - ``bdt_formal_pkg.sv``
     - Progressive row of the formal harnesses
   * - ``bdt_formal_dut.sv``
     - The units wired as at the top level
   * - ``bdt_formal_harness.sv``
     - Full harness
   * - ``bdt_formal_engine.sv``
     - Engine harness and budget lemmas
   * - ``bdt_formal_queue.sv``
     - Queue harness for the scan lemmas
   * - ``bdt_formal_gates.sv``
     - Availability harness with its induction invariants
   * - ``bdt_formal_b2.sv``
     - Review case B2
   * - ``bdt_formal_window.sv``
     - Step history and charged budget checks of a set of domains
   * - ``bdt_formal_membership.sv``
     - Enabled domains and weights of each module
   * - ``bdt_formal_cfg_check.sv``
     - Commit validation rules
   * - ``bdt_formal_shadow.sv``
     - Open requests and their waiting time
   * - ``bdt_formal_checker.sv``
     - Properties P1 to P6 as concurrent assertions
   * - ``bdt_formal_sim.sv``
     - Random and directed bench for the checker (bench ``formal_sim``)
   * - ``bdt_formal.sby``
     - Proof tasks
   * - ``run_formal.py``
     - Runs the tasks and writes ``build/formal/results.txt``
   * - ``ci.list``
     - The tasks of the CI set and the reason each other task is left out
   * - ``known_failures.list``
     - Undecided tasks, with the best bound reached and the reason

2. Environment
==============

Every input of a harness top is free in each cycle. The configuration
inputs are assumed equal to their value of the previous cycle, which makes
them free constants. The same free hint drives the hint input of the
availability interface and the bypass hint of the engine. Freeze and
fallback are free per domain and per cycle in the safety runs, which covers
every sequence the droop loops can drive. The commit hold is tied low
throughout.

The table gives the drive of each input of the full harness in the two
classes of runs.

.. list-table:: Inputs of the full harness
   :header-rows: 1

   * - Input
     - Safety runs (P1 to P4, P6)
     - Latency runs (P5)
   * - Reset
     - Low in the first cycle, free afterwards
     - Low in the first cycle only
   * - Demand, idle and hint per module
     - Free
     - Free until the module's first request is registered, low afterwards
   * - Freeze per domain
     - Free
     - Low
   * - Fallback per domain
     - Free
     - Low
   * - Commit hold
     - Low
     - Low
   * - Domain configuration
     - Free constant within the commit rules
     - Free constant within the commit rules
   * - Aging threshold
     - Free constant
     - Free constant from 0 to 39
   * - Module settle fields
     - Free constants
     - Free constants
   * - Progressive row
     - Module 7, 3 sub-entries
     - None
   * - Sub-entry count input
     - Unused, the count is the build-time 3
     - Unused

The commit rules are assumed as follows. Every entry that holds a module has
a weight at most every normal and every fallback budget of its domain, every
module has at least one enabled entry, and positions 0 to 5 of every queue
order are a permutation of 0 to 5. Positions 6 to 11 of the order, entries 6
to 11 and the weights of empty slots are left free, because the engine must
not read them.

The harness is ready for a programmable sub-entry count. With parameter
``FREE_SUB_COUNT`` set, the count becomes a free input from 2 to 8 in every
cycle, and the harness takes a new count only while its position of the
progressive module is 0. ``bdt_formal_dut`` carries the count to a port of
its own (``sub_count_i``), which is left open until the availability
interface has the input. No task sets ``FREE_SUB_COUNT`` yet.

In the latency runs a module requests at most once and never withdraws its
request, which is the class of Section 7.12 of the interface specification.
A module woken by the bypass has no request, so it may later request OFF as
its one request, and OFF requests are part of the class.

The aging threshold of the latency class is at most 39. The bound of
Section 7.12 for a request with no older request ahead of it is *a* + *T* +
9: younger requests can be scanned ahead of it and refill its windows until
it is urgent, and the windows then take up to seven cycles to clear. This
stays within 48 cycles only for *T* <= 39. The limit is therefore the
largest threshold for which the bound can hold at all, not a value found by
the proof. Task ``aging_limit`` looks for a wait of 48 cycles at *T* = 40.

3. Properties
=============

Steps are recomputed in the harness from the clock enables. A step of a
module is a rising or falling ``clk_en_o``, or for the progressive module a
rising or falling sub-clock enable, and it adds or subtracts the module's
active weight in each of its enabled domains. A domain is charged in a cycle
in which any module with an enabled entry in it steps. The step seen at the
clock enables in cycle *t* was accepted by S1 in *t* - 2 under the fallback
input of *t* - 3, and it is charged against that budget set (Sections 7.10
and 7.1 of the interface specification). The history starts empty after
every reset. The table lists the properties.

.. list-table:: Properties
   :header-rows: 1

   * - ID
     - Property
   * - P1
     - In every charged cycle, the domain's step lies within ``up`` and
       ``-down``, and every sum of the last 1 to 8 steps lies within
       ``window_up`` and ``-window_down``, of the budget set charged
   * - P2
     - A step rises only in the cycle after an ON grant and falls only in
       the cycle after an OFF grant, and every grant is followed by a step
       in its direction. For the progressive module, sub-clock *k* rises
       only after an ON grant at position *k* and falls only after an OFF
       grant at position *k* + 1, the sub-clocks are the position as a
       thermometer, an ON grant comes only below the count and an OFF grant
       only above 0, and ``clk_en_o`` follows sub-clock 0. Every other
       sub-clock enable stays low
   * - P3
     - ``available_o`` is high only while ``clk_en_o`` and, for the
       progressive module, every wired sub-clock enable are high, and at
       least the settle time (0 counts as 1) after the last of them rose
   * - P4
     - A grant goes only to an in-flight module, an in-flight module with no
       frozen domain is granted, no module is in flight two cycles running,
       every grant matches an open request of its direction or a bypass
       acceptance and the request register of the cycle before, an ON
       request stays registered until its grant (or, for the progressive
       module, until a park reverses the walk), an OFF request leaves the
       register only on its grant or on a wake, and a progressive step is
       requested ON only below the count and OFF only above 0
   * - P5
     - Every request first registered in cycle *a* is granted by cycle
       *a* + 48, and no request leaves the register without its grant
   * - P6
     - The engine's ``step_o`` in cycle *t* equals the step seen at the clock
       enables in cycle *t* + 1

A window that ends in a cycle without a step is a suffix of the last charged
cycle inside it, or sums to zero, so P1 bounds every window of 8 cycles.
With fallback low it is the same property as a check of every window
against the normal set.

A request is open from the cycle it appears in the request register until
its grant. An entry that appears, changes direction or follows a grant is a
new request, so every step of a progressive walk is a request of its own. A
hinted module can be accepted by the bypass while its wake also forms an ON
request, and that request then appears in the cycle of the bypass grant.
The shadow closes it with that grant.

4. Proof structure
==================

Property-directed reachability (``abc pdr``) proves P4 directly, and proved
P2 on the design before the programmable sub-entry counts (Section 9). P4
is split into three tasks by assertion, because the combined task took
about 14 minutes. PDR does not converge on the other safety properties, for
two reasons. The settle counter of P3 is an arithmetic relation between a
counter in the harness and one in each gating state machine, which PDR
learns one value at a time. P1 and P6 compare plain sums in the harness
with the carry-save trees of the engine. In these runs the solvers related
the two only when the operands lined up one to one and a single tree was
checked at a time. One tree of the queue is proved in about 10 seconds,
while in a separate experiment 13 trees of the same function checked
together did not finish in 5 minutes, with ``smtbmc yices`` or with ``abc
pdr``.

These properties are therefore proved by k-induction (``smtbmc yices``)
with the invariants stated as extra assertions, and the budget is split
into lemmas.

The scan lemma, that what a domain accepts in a cycle fits the budget set
in use, is proved on one queue (``bdt_formal_queue``) with every input and
register free. The queue gathers its entries into scan slots (slot *s* of
a group is queue position head + *s*, the certain group first), takes
prefix sums of the slot values, compares each slot with rooms computed once
per domain, finds the first failing slot and scatters the accept bits back
to the entries. The lemmas follow these steps, and every one of them holds
in a single cycle, so none needs induction except the head rule. Each lemma
assumes that the order copy is a permutation of 0 to 5 and that both heads
are positions (below 6). The engine proves the first (``budget_order``),
and ``budget_head`` proves the second.

The solvers do not prove, in reasonable time, that a sum taken in entry
order equals the same operands summed in scan order when the order is
symbolic: the sum of all six certain values in both orders was still open
after several minutes with ``smtbmc yices`` and ``smtbmc bitwuzla``.
Adding one slot at a time is quick, because the two sums then differ by a
single operand. The masked-sum tasks therefore walk the scan one slot at a
time, each assuming the slot before. The lemmas are listed below.

.. list-table:: Scan lemmas on one queue
   :header-rows: 1

   * - Task
     - Proves
     - Assumes
   * - ``budget_prefix``
     - Each of the three prefix networks (certain values, shared upper and
       lower magnitudes) equals the running sum of its slot values at every
       slot
     - Nothing
   * - ``budget_trees``
     - The certain total *T* and the step *h* of the carry-save trees equal
       the plain sums of their operands
     - Nothing
   * - ``budget_gather``
     - Slot *s* of each group selects the entry at position head + *s*,
       every entry lies in exactly one slot of each group, and each slot's
       value and pending bit are those of its entry under the contribution
       table of Section 7.3 of the interface specification
     - Order and heads
   * - ``budget_rooms``
     - The per-cycle rooms are min(``up``, ``window_up``) and
       -min(``down``, ``window_down``), the window rooms are ``window_up``
       - maxE - *h* and -``window_down`` - minE - *h*, and the shared rooms
       are the same less *T*, all exact
     - The trees, the ranges of the extrema (0 to 1023) and of *h* (-255
       to 255)
   * - ``budget_check_0`` to ``budget_check_11``
     - The failure bit of scan slot *x* equals the check of Section 7.5 of
       the interface specification on *U* and *L* of the slot, with *SU* and
       *SL* from *h* and the extrema. *U* and *L* are running sums in scan
       order, and a shared slot starts from *T*
     - The prefix networks, the trees, the gather, the rooms and the ranges
   * - ``budget_check_urgent``
     - The urgent check equals the same check on the urgent entry alone
     - At most one urgent entry, the trees, the rooms and the ranges
   * - ``budget_first``
     - The queue accepts nothing while frozen, held or changing its order,
       the urgent entry alone if it passes, and otherwise exactly the
       pending entries visited before the first failing visited entry
     - Order and heads, with the slot failure bits cut free
   * - ``budget_head``
     - The heads stay below 6, and each head moves as Section 7.8 of the
       interface specification states (depth 2, from a reset)
     - Order, with the slot failure bits cut free
   * - ``budget_masked_0`` to ``budget_masked_11``
     - For scan slot *x*, the sum of the group's pending entries visited up
       to the slot, taken in entry order, equals the running sum in scan
       order (certain group for *x* below 6, both shared magnitudes above)
     - Order, heads, and the same lemma for slot *x* - 1 within the group
   * - ``budget_scan_certain``, ``budget_scan_shared``,
       ``budget_scan_none``, ``budget_scan_urgent``
     - What the queue accepts fits ``up``, ``down`` and the windows of the
       set in use, in four cases: the first failing entry is certain,
       shared, there is none, or the domain has an urgent entry
     - Every lemma above, with at most one urgent entry and the ranges

As a check that the assumptions leave the cases open, a copy of the
harness asserted instead that no partial acceptance (and, in the shared
case, none with a shared entry) occurs. ``budget_scan_certain``,
``budget_scan_shared`` and ``budget_scan_urgent`` then failed in their
induction steps, so each case is reachable under the assumed lemmas. The
copy was not kept.

The scan lemma sums the accepted entries with their certain and shared
parts apart. The engine sums the same terms in one sum, which is equal by
reordering, so it takes the lemma unchanged.

The position-order scan replaced a scan with one masked carry-save tree per
entry over every entry ahead of it. An equivalence check of the two was run
once, outside the repository, with the earlier file taken from history
(``git show bcade1e:rtl/bdt_adm_queue.sv``, module renamed). The miter
drives both queues from reset with the same free inputs, assumes that
positions 0 to *N* - 1 of the order are a permutation of 0 to *N* - 1 in
every cycle and that the extrema lie in [0, 6 * *N* * 31] and [-6 * *N* *
31, 0], and asserts that ``accept_o``, ``step_o``, ``urgent_o``,
``requested_o`` and ``accepted_o`` are equal in every cycle and that the new
``denied_o`` equals the earlier one of the cycle before (0 in the first
cycle). Both queues reset to the same reversed order with fixed candidate
and class masks. The induction invariants are equal heads, accept
registers, accepted directions and class copies, heads below *N*, and the
earlier position copies being the inverse of the new order copy. At *N* = 6
the miter holds 311 flip-flops and about 30,000 AND gates. The check did
not decide on the shared machine. The table gives each attempt.

.. list-table:: Equivalence attempts
   :header-rows: 1

   * - Size
     - Engine
     - Mode
     - Result
   * - *N* = 6
     - ``smtbmc yices``
     - k-induction, k = 1, with the invariants
     - Base case passed, induction step open after 21 minutes, stopped
   * - *N* = 6
     - ``abc pdr``
     - Unbounded, without the invariants
     - Frame 3 after 20 minutes, stopped
   * - *N* = 6
     - ``smtbmc bitwuzla``
     - One cycle of the induction step, split into one entry's failure bit
       or the accept bits and heads
     - Open after 4 minutes each, stopped
   * - *N* = 6
     - ``smtbmc yices``
     - One cycle of the induction step, with both scans' failure bits cut
       free and assumed equal entry by entry (extrema within 1023)
     - Open after 13 minutes, stopped
   * - *N* = 6
     - ``abc bmc3``
     - Bounded, from reset
     - Frames 0 and 1 hold, frame 2 open after 19 minutes, stopped
   * - *N* = 12
     - ``abc bmc3``
     - Bounded, from reset
     - Frames 0 and 1 hold, frame 2 open after 6 minutes, stopped

A second, compositional miter at *N* = 6, with the extrema within 1023,
splits each cycle in two. With the failure bits and urgent checks of both
scans cut free, and assumed equal entry by entry in every cycle in which
the register relation holds, ``smtbmc bitwuzla`` proves the register
relation and every output equality by induction from reset in 60 seconds.
The urgent checks of the two scans agree in every cycle in which the
relation holds, given the rooms and trees of the new queue (15 seconds).
The agreement of one entry's failure bits, given the slot checks and masked
sums that the scan lemmas prove for the new queue, was open after 10
minutes for entry 0 and after 10 minutes for entries 1 and 2, and was not
run for entries 3 to 5. This miter leaves the equivalence open as well.

Each cycle of the check is a combinational equivalence between sums taken
per entry in entry order and prefix sums in scan order under a symbolic
order, which the solvers do not prove whole (see above). The scan lemmas
establish the same step one slot at a time for the new queue only. The
equivalence is therefore not proved, and the new queue rests on the scan
lemmas and on the reference scan that every simulation bench checks.

The budget group (``budget_engine``) then takes the scan lemma as given.
Its script cuts the queue's check results (``slot_over`` and
``urgent_pass``) into free signals with ``cutpoint``, so the solver sees the step and window
arithmetic only. The cut design allows every acceptance the real one
allows, and the assumed lemmas constrain it, so a proof on it holds for
the design. A lemma proved by one task is assumed by another only when the
proving task covers the same or a larger set of input sequences. The table
lists the tasks and what each one assumes.

.. list-table:: Tasks and their lemmas
   :header-rows: 1

   * - Task
     - Top
     - Proves
     - Assumes
   * - ``edges``
     - Full
     - P2
     - Nothing
   * - ``requests_grant``
     - Full
     - P4: grants only in flight, in flight granted unless frozen, no
       module in flight two cycles running, a grant follows the request
       register of the cycle before or a bypass
     - Nothing
   * - ``requests_open``
     - Full
     - P4: a grant matches an open request or a bypass
     - Nothing
   * - ``requests_kept``
     - Full
     - P4: requests kept until granted, progressive steps requested within
       the walk
     - Nothing
   * - ``available``
     - Gates
     - P3, with the invariants that the settle count and the harness
       counter add up to the settle time while waking with every sub-entry
       on, that ON and PARKING with every sub-entry on follow a full settle
       time, that the settle count is 0 outside WAKING, and that the
       progressive module's sub-clocks, state and request agree
     - For the progressive module, the rules of ``requests_grant``
   * - ``step``
     - Full
     - P6
     - P2 (``edges``)
   * - ``budget_prefix`` to ``budget_scan_urgent``
     - Queue
     - The scan lemmas of the table above, ending in the scan lemma: what
       the queue accepts fits ``up``, ``down`` and the windows of the set
       in use
     - Their own side conditions (table above)
   * - ``budget_order``
     - Engine
     - The side conditions of the scan lemmas: at most one urgent entry per
       domain while it scans, and every order copy is a permutation
     - The step tree, the heads (``budget_head``)
   * - ``budget_engine``
     - Engine, scan checks cut
     - P1 on ``step_o``: every charged step within ``up`` and ``down`` and
       every suffix of 1 to 8 steps within the window budgets of the set S1
       used (the fallback input of two cycles before). Invariants: the
       engine's history and extrema match the harness history, the
       suffixes of the history alone lie within the looser budgets, the
       harness fallback register matches the engine's, the scan-order
       copies equal the live classes from the second cycle after a reset
       (and no fit bit is set before), the step of cycle *t* lies between
       the bounds accepted in *t* - 1 (0 when the domain is frozen), a
       charged step after a bypass is the bypassed weight, and the
       registered fit bits imply both window checks of the bypass
     - The step tree, the heads (``budget_head``), the side conditions
       (``budget_order``) and the scan lemma (``budget_scan_*``)
   * - ``budget``
     - Full
     - P1 at the clock enables, with the invariants that the clock-enable
       history is the engine's history one cycle later and that a domain is
       charged at the clock enables exactly when it was charged at S2 one
       cycle before
     - P2 (``edges``), P6 (``step``) and P1 on ``step_o``
       (``budget_engine``)

The engine lemmas read registers and signals inside ``bdt_adm_queue``,
``bdt_adm_window`` and ``bdt_adm_bypass`` by hierarchical name, and the
availability invariants read the gating state machines and the sequencer,
so a change of those names breaks the elaboration of these tasks rather
than their result. The engine harness can assert one domain alone
(parameter ``DOMAIN``).

5. Runs and results
===================

``make formal`` runs every task of ``bdt_formal.sby`` through
``run_formal.py``, each with the time-out of 20 minutes set in the ``.sby``
file. ``make formal-ci`` runs the CI set: the tasks that
``dv/formal/ci.list`` marks ``ci``, longest first, within a budget for the
whole run of ``FORMAL_BUDGET`` seconds (840 by default). A task still
running at the end of the budget is stopped and counts as undecided, and a
run that ends past its budget fails. ``FORMAL_JOBS`` sets the number of
tasks run at once for both targets (2 by default). CI runs the set with
four jobs (``make formal-ci FORMAL_JOBS=4``), one per core.

A bounded task of depth *N* checks the assertions in cycles 0 to *N* - 2,
because the solver samples a clocked assertion one step late, so the
latency tasks use a depth of 61 for 60 checked cycles.

Each task gets one of the verdicts below. Only PASS and a listed undecided
task leave the target's exit status at 0.

.. list-table:: Verdicts
   :header-rows: 1

   * - Verdict
     - Meaning
     - Fails the target
   * - PASS
     - Proved, the bound reached, or every cover reached
     - No
   * - UNDECIDED, known
     - Time-out or unknown result of a task listed in
       ``known_failures.list``, which gives the best bound reached so far
       and the reason
     - No
   * - UNDECIDED, not listed
     - Time-out or unknown result of any other task
     - Yes
   * - FAIL, ERROR, NOT RUN
     - A counterexample, an unreached cover, a tool error, or a task not
       started within the budget, listed or not
     - Yes

Every run ends with the listed undecided tasks, each with its best bound
and reason, whether it was run or not, so an undecided task is never shown
as a pass. The CI run also names every decided task it leaves to the full
run, with the reason from ``ci.list``. ``run_formal.py`` stops with an
error when a task of the ``.sby`` file is missing from ``ci.list`` or a
listed task does not exist.

The CI set holds the scan lemma tasks (``budget_prefix`` to
``budget_scan_urgent``, 35 tasks), ``budget_order``, ``budget``,
``requests_grant``, ``available``, ``step``, ``latency_case``, ``b2_first``
and ``b2_last``, 43 tasks in all. ``requests_open`` and ``requests_kept``,
which take about 10 minutes each alone, the three cover tasks and
``b2_aging`` run only in the full run, and the undecided tasks are reported
from the list.

The CI set was run once in this round through ``make formal-ci
FORMAL_JOBS=4``, on a machine shared with other work (load average about 20
on 8 cores). All 43 tasks passed, and the run took 442 seconds against its
budget of 840. Each scan lemma task took 3 to 89 seconds, and the longest
tasks were ``step`` (264 seconds), ``b2_first`` (190) and ``b2_last``
(188). ``edges`` is undecided (Section 9) and is left to the full run.

The table below was written by ``run_formal.py --collect`` from the last
logged run of each task in this round, the CI run above and runs of one or
two tasks at a time. Tasks marked NOT RUN were not run in this round.
Their last results, from earlier rounds, are PASS for ``requests_open``
(503 seconds), ``requests_kept`` (218), ``b2_aging`` (487), and the three
cover tasks, a time-out after frame 50 for ``latency`` and
``aging_limit``, and a time-out at 20 minutes for ``edges`` (``abc pdr`` at
frame 21). ``b2_free`` was run outside ``run_formal.py`` with longer
time-outs (Section 9). Seconds are the solver's wall-clock time on a
shared machine.

.. Generated by run_formal.py from the last logged run of each task.

.. list-table:: Formal results
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Seconds
     - Verdict
   * - ``budget_prefix``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 3
     - PASS
   * - ``budget_trees``
     - smtbmc yices
     - unbounded (k = 1)
     - 12
     - PASS
   * - ``budget_gather``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 8
     - PASS
   * - ``budget_rooms``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 11
     - PASS
   * - ``budget_check_0``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 12
     - PASS
   * - ``budget_check_1``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 15
     - PASS
   * - ``budget_check_2``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 15
     - PASS
   * - ``budget_check_3``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 13
     - PASS
   * - ``budget_check_4``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 20
     - PASS
   * - ``budget_check_5``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 19
     - PASS
   * - ``budget_check_6``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 35
     - PASS
   * - ``budget_check_7``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 35
     - PASS
   * - ``budget_check_8``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 41
     - PASS
   * - ``budget_check_9``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 43
     - PASS
   * - ``budget_check_10``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 51
     - PASS
   * - ``budget_check_11``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 49
     - PASS
   * - ``budget_check_urgent``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 11
     - PASS
   * - ``budget_first``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 28
     - PASS
   * - ``budget_head``
     - smtbmc bitwuzla
     - unbounded (k = 2)
     - 16
     - PASS
   * - ``budget_masked_0``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 3
     - PASS
   * - ``budget_masked_1``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 4
     - PASS
   * - ``budget_masked_2``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 12
     - PASS
   * - ``budget_masked_3``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 33
     - PASS
   * - ``budget_masked_4``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 24
     - PASS
   * - ``budget_masked_5``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 26
     - PASS
   * - ``budget_masked_6``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 3
     - PASS
   * - ``budget_masked_7``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 5
     - PASS
   * - ``budget_masked_8``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 12
     - PASS
   * - ``budget_masked_9``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 26
     - PASS
   * - ``budget_masked_10``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 26
     - PASS
   * - ``budget_masked_11``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 17
     - PASS
   * - ``budget_scan_certain``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 62
     - PASS
   * - ``budget_scan_shared``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 88
     - PASS
   * - ``budget_scan_none``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 32
     - PASS
   * - ``budget_scan_urgent``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 9
     - PASS
   * - ``budget_order``
     - smtbmc yices
     - unbounded (k = 3)
     - 18
     - PASS
   * - ``budget_engine``
     - smtbmc bitwuzla
     - unbounded (k = 2)
     - 1201
     - UNDECIDED, known (TIMEOUT), last step checked base case passed, induction step open
   * - ``budget``
     - smtbmc yices
     - unbounded (k = 2)
     - 55
     - PASS
   * - ``edges``
     - abc pdr
     - unbounded
     - 0
     - NOT RUN
   * - ``available``
     - smtbmc yices
     - unbounded (k = 3)
     - 2
     - PASS
   * - ``requests_grant``
     - abc pdr
     - unbounded
     - 58
     - PASS
   * - ``requests_open``
     - abc pdr
     - unbounded
     - 0
     - NOT RUN
   * - ``requests_kept``
     - abc pdr
     - unbounded
     - 0
     - NOT RUN
   * - ``step``
     - smtbmc yices
     - unbounded (k = 3)
     - 263
     - PASS
   * - ``latency``
     - abc bmc3
     - 61
     - 0
     - NOT RUN
   * - ``latency_case``
     - abc bmc3
     - 61
     - 100
     - PASS
   * - ``aging_limit``
     - abc bmc3
     - 61
     - 0
     - NOT RUN
   * - ``cover_safety``
     - smtbmc yices
     - 30
     - 0
     - NOT RUN
   * - ``cover_latency``
     - smtbmc yices
     - 30
     - 0
     - NOT RUN
   * - ``b2_first``
     - abc bmc3
     - 61
     - 189
     - PASS
   * - ``b2_last``
     - abc bmc3
     - 61
     - 187
     - PASS
   * - ``b2_aging``
     - abc bmc3
     - 61
     - 0
     - NOT RUN
   * - ``b2_free``
     - abc bmc3
     - 61
     - 0
     - NOT RUN
   * - ``b2_cover``
     - smtbmc yices
     - 50
     - 0
     - NOT RUN

In the round before, every cover of the two cover tasks was reached, at the
step listed below.

.. list-table:: Covers
   :header-rows: 1

   * - Task
     - Cover
     - Step
   * - ``cover_safety``
     - ON grant of a shared module whose weight equals ``up`` in every
       enabled domain
     - 4
   * - ``cover_safety``
     - ON grant of a module in three or more domains whose weight equals
       ``up`` and ``window_up`` in each
     - 4
   * - ``cover_safety``
     - OFF grant
     - 8
   * - ``cover_safety``
     - ON grant through the bypass
     - 4
   * - ``cover_safety``
     - In-flight module held by a frozen domain
     - 4
   * - ``cover_safety``
     - Available exactly at the end of a settle time of 3 or more
     - 8
   * - ``cover_safety``
     - OFF request withdrawn by a wake
     - 8
   * - ``cover_safety``
     - Progressive module available after its walk up
     - 12
   * - ``cover_safety``
     - Walk up reversed: OFF grant of the progressive module after an ON
       grant
     - 8
   * - ``cover_safety``
     - Walk down reversed: ON grant of the progressive module after an OFF
       grant, above position 0
     - 14
   * - ``cover_safety``
     - Non-zero step charged against a fallback set whose ``up`` is below
       the normal one
     - 5
   * - ``cover_latency``
     - All eleven modules granted
     - 5
   * - ``cover_latency``
     - ON grant of a module in three or more domains at ``up`` and
       ``window_up`` in each
     - 4
   * - ``cover_latency``
     - OFF grant of an open OFF request
     - 9

6. Cases
========

The induction of ``budget_engine`` met a case of the design that breaks
P1. The fit bit of the idle-domain bypass (Section 7.11 of the interface
specification) checks only the upper window, *w* + *SU* <= ``window_up``.
An ON step raises every window sum that contains it, so this is enough
while the whole history was charged against the normal set. No commit rule
relates the fallback set to the normal one, however, and a domain that
leaves a fallback set with a larger ``window_down`` can hold a history
whose suffixes lie below ``-window_down`` of the normal set. A bypassed ON
step is then charged against the normal set while a window containing it
still lies below its lower bound. The scan checks the same window through
*L(k)* + *SL* and refuses such a step, so only the bypass is affected.

The simulation test ``fallback_bypass`` of bench ``formal_sim`` replays the
case. Modules 0, 1 and 6 carry weight 4 in domain 0, whose normal budgets
are 4 and fallback budgets 12. The three are woken one window apart, then
parked together on fallback, which S2 grants as one step of -12. Fallback
drops while the OFF steps are in flight, and module 0 is hinted one cycle
after it is OFF. Without a lower term the bypass granted it three cycles
after the step of -12, and the window of the normal set held -8 against a
limit of -4, so the checker's window assertion failed.

The fit bit now carries the lower term, *w* + *h(t* - 1) + *SL(t* - 1) >=
``-window_down``, with the minimum suffix as one more input of
``bdt_adm_bypass`` (Section 7.11 of the interface specification). With it
the test passes: module 0 is woken through the request register once the
step of -12 has left the window. The test checks only that module 0 wakes
again, and the checker's window assertion judges every step. On the design
without the term the same test fails on that assertion. The induction step
of ``budget_engine`` was open on a copy with the term when it was stopped:
15 minutes with ``smtbmc bitwuzla`` at k = 2, 10 minutes for domain 0
alone, 10 minutes with ``smtbmc yices`` at k = 3, and 17 minutes with
``abc pdr``, which reached frame 3. P1 on the engine is therefore not
proved.

The other induction failures met while the proofs were built were missing
invariants of the harness, and each was closed by an invariant that the
same task now proves: the harness fallback register, the suffixes of the
history alone, and the scan-order copies from the second cycle after a
reset.

The case of a shared module refused by its two domains in alternate cycles
(design review, V1) is fixed by the exact same-cycle S2 step of Section 7.6
of the interface specification. Task ``latency_case`` replays its
configuration (budgets of 2 per cycle and 3 per window, module 6 shared by
domains 0 and 1 at weight 2, modules 0 and 2 at weight 2) with the demand
cycles free, and holds to depth 61. The simulation test ``shared_case``
replays the original trace: module 0 is granted in cycle 3 and module 6,
which waited forever before the fix, in cycle 11.

Task ``aging_limit`` runs the latency property with the aging threshold
fixed at 40, one above the class. It neither found a wait of more than 48
cycles nor excluded one: frames 0 to 50 hold, which is before any request
can have waited 48 cycles, and frame 51 did not finish in 20 minutes. The
limit of 39 therefore rests on the bound of Section 7.12 alone.

7. Review case B2
=================

The shared-module case B2 of the design review has two domains of six
entries, which ``FormalFloorplan`` does not hold, so ``bdt_formal_b2.sv``
builds its own floorplan of 11 modules. Module R lies in domains 0 and 1,
five certain modules lie in domain 0 and five in domain 1, and domains 2 and
3 are empty. Every candidate is enabled, and every weight and every normal
and fallback budget of domains 0 and 1 equals one common level. All eleven
modules demand from the first cycle after reset and are never idle, hinted
or frozen. The harness asserts P5 and that the eleven requests are
registered in the same cycle. R is module 0, at the head of both queues in
identity order, or module 10, at their tail. The B2 tasks are listed below.

.. list-table:: B2 tasks
   :header-rows: 1

   * - Task
     - R
     - Queue order
     - Level
     - Aging threshold
   * - ``b2_first``
     - Module 0
     - Identity
     - 16
     - 16
   * - ``b2_last``
     - Module 10
     - Identity
     - 16
     - 16
   * - ``b2_aging``
     - Module 0
     - Identity
     - 16
     - Free
   * - ``b2_free``
     - Module 0
     - Free
     - Free
     - Free
   * - ``b2_cover``
     - Module 0
     - Identity
     - 16
     - 16, cover of all eleven grants

The cover trace of ``b2_cover`` registers the eleven requests in cycle 2,
grants one module of each domain every 8 cycles from cycle 3, grants R in
cycle 27 and the last two modules in cycle 43. The longest wait is
therefore 41 cycles, the figure of Section 7.12 for the best order, and the
review's 81 cycles do not occur. ``b2_first``, ``b2_last`` and ``b2_aging``
hold to depth 61. ``b2_free`` was not run in this round; an earlier run on the
design before the exact S2 step was undecided in 20 minutes, so B2 is
proved for the identity order only. The B2 harness ties the fallback and
count inputs of ``bdt_formal_dut`` low and has no progressive row.

8. Random simulation of the checker
===================================

The checker ``bdt_formal_checker`` holds P1 to P6 as concurrent assertions
on the same wiring and the same auxiliary models (membership, commit rules
and request shadow), with the progressive row of the formal harnesses and
the charged budget sets of P1. The bench ``bdt_formal_sim`` binds it and
runs the tests below under ``make test``.

.. list-table:: Simulation tests of the checker
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``props``
     - 60 episodes of 400 cycles, each with a new random configuration within
       the commit rules (one weight in four at its cap) and random demand,
       idle, hint, freeze and fallback rates. Fallback is redrawn per domain
       in one cycle in 16 on average, so it is held for runs of cycles. Odd
       episodes are in the latency class, with an aging threshold from 0 to
       39 and no freeze or fallback.
   * - ``shared_case``
     - The alternate-acceptance case of the design review (V1): module 6
       shared by domains 0 and 1 at weight 2 against a window budget of 3,
       module 0 first
   * - ``fallback_bypass``
     - A bypass wake charged against the normal set while the window still
       holds a step taken under a fallback set with a larger
       ``window_down`` (Section 6)

Six of the seven tests of the bench pass (``make test RUN_ARGS="--bench
formal_sim"``, seeds 1 to 5 of ``props`` and ``shared_case``), and
``fallback_bypass`` fails as the known failure of Section 6. The table
gives the traffic that each seed of ``props`` passes through the checker.

.. list-table:: Traffic of the props test
   :header-rows: 1

   * - Seed
     - ON grants
     - OFF grants
     - Latency-class requests
     - Progressive walks to ON
     - Grant cycles with a domain on fallback
   * - 1
     - 3,225
     - 2,779
     - 330
     - 563
     - 2,676
   * - 2
     - 3,670
     - 3,273
     - 330
     - 595
     - 3,170
   * - 3
     - 3,760
     - 3,358
     - 330
     - 596
     - 3,513
   * - 4
     - 3,895
     - 3,506
     - 329
     - 466
     - 2,840
   * - 5
     - 4,075
     - 3,611
     - 330
     - 614
     - 3,207

In the latency-class episodes the progressive module walks through its
three steps after its one demand, and the checker holds each step to the
48-cycle bound. This is simulation only; no formal task covers latency with
a progressive row.

As a check of the checker, a copy that charged each step against the
fallback input of one cycle before, instead of three, failed all five seeds
of ``props`` on the window assertion. The copy was not kept.

9. Not proved
=============

The following is not proved, or is proved only in part.

* P1 on ``step_o`` is not proved. The bypass case of Section 6 broke the
  lower window before the fit bit took its lower term. On the design as it
  stands, with the scan lemma of the position-order queue assumed,
  ``budget_engine`` passes its base case at k = 2 and its induction step
  was open at its time-out of 20 minutes (``smtbmc bitwuzla``). Every other link
  but P2 is proved: the scan lemmas on one queue and their side conditions
  in the engine, the step match P6 and the step from the engine to the clock
  enables (``budget``), all with free fallback and the progressive row.
  ``budget`` assumes P1 on ``step_o``, so it carries the same gap.
* The position-order scan is not proved equivalent to the scan it
  replaced (Section 4). The scan lemmas prove what the budget needs from it
  with the extrema up to 1023, the range that ``budget_engine`` asserts.
* P2 (``edges``) is undecided on the design as it stands, with its
  programmable sub-entry counts: ``abc pdr`` reached frame 21 in 20
  minutes. It was proved, unbounded, on the design before them.
  ``step`` and ``budget`` assume it.
* P5 is undecided over the class of Section 7.12. ``abc bmc3`` found no
  counterexample to depth 50, and frame 51, the first in which a wait of
  48 cycles is possible, did not finish in 20 minutes (run in the round
  before, without the progressive row). ``abc pdr`` on the same task
  reached frame 11 in 12 minutes without a result and was stopped. A
  second attempt, with a wait counter tied by invariants to the ages of
  the aging unit and with the gating state machines replaced by the
  request protocol, was not made. The directed case ``latency_case`` and
  B2 in the identity order hold to depth 61. The latency tasks have no
  progressive row, no freeze and no fallback, although the class of
  Section 7.12 includes the progressive row and the fallback budgets.
* B2 with every order, the level and the aging threshold free
  (``b2_free``) is undecided. ``abc bmc3`` holds frames 0 to 50 and did
  not finish frame 51 in a run of 31 minutes, and ``smtbmc bitwuzla``
  reached step 14 in 3 minutes and was stopped.
* The commit hold and the commit swap are tied off. Freeze and fallback are
  free inputs, not the droop loop itself, and the activity monitors are
  replaced by free demand, idle and hint.
* The progressive row has a build-time count of 3 on one module. A
  programmable count is prepared in the harness (``FREE_SUB_COUNT``) but
  not run, because the availability interface does not take a count yet.
* The units are read with ``SYNTHESIS`` defined, so their own concurrent
  assertions are not part of the proofs.
* The latency class holds each module to one request. A module woken by the
  bypass may then request OFF, but a module that is already ON at reset
  cannot occur, so OFF requests appear only after a bypass wake.
* The engine lemmas name signals inside ``bdt_adm_queue``,
  ``bdt_adm_window`` and ``bdt_adm_bypass``, and the availability
  invariants name signals inside ``bdt_gate_fsm`` and ``bdt_avail``. They
  hold for the design as merged here and must be revisited when those
  units change.
