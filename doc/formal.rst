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
although the latency class of Section 7.12 of the interface specification
takes it in with each step as a request of its own (Section 9).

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
       fallbacks, with its queue outputs cut free, for the budget of the
       engine step
   * - ``bdt_formal_queue_port``
     - One domain queue with every input free, for its port contract
   * - ``bdt_formal_queue``
     - One domain queue with every input and register free, for the scan
       lemmas
   * - ``bdt_formal_gates``
     - The availability interface and the sequencer alone on free grants,
       directions and in-flight bits
   * - ``bdt_formal_avail``
     - The availability interface alone with every input free, for P2
   * - ``bdt_formal_regs``
     - The register unit alone on free APB traffic, for the range of the
       sub-entry count that P2 assumes
   * - ``bdt_formal_b2``
     - Review case B2 with its own floorplan
   * - ``bdt_formal_b2_engine``
     - The engine alone on the requests of case B2, with its grant schedule
   * - ``bdt_formal_latency``
     - The engine alone on requests that follow the protocol of the latency
       class, with the waiting times and the induction invariants of P5
   * - ``bdt_formal_urgent``
     - One domain queue with every input and register free, for the urgent
       scan lemma

The files below are all in ``dv/formal``.

.. list-table:: Harness files
   :header-rows: 1

   * - File
     - Contents
   * - ``bdt_formal_pkg.sv``
     - Progressive row of the formal harnesses and the B2 floorplan
   * - ``bdt_formal_dut.sv``
     - The units wired as at the top level
   * - ``bdt_formal_harness.sv``
     - Full harness
   * - ``bdt_formal_engine.sv``
     - Engine harness and budget lemmas
   * - ``bdt_formal_queue_port.sv``
     - Queue harness for the port contract
   * - ``bdt_formal_queue_check.sv``
     - Port contract of one queue, for the harness and the bench, and the
       urgent scan lemma of the bench
   * - ``bdt_formal_queue.sv``
     - Queue harness for the scan lemmas
   * - ``bdt_formal_scan_check.sv``
     - Rule models and scan lemmas of one queue, for the harness and the
       bench
   * - ``bdt_formal_gates.sv``
     - Availability harness with its induction invariants
   * - ``bdt_formal_avail.sv``
     - Availability harness for P2, with its count and position model
   * - ``bdt_formal_regs.sv``
     - Register unit harness for the sub-entry count range
   * - ``bdt_formal_b2.sv``
     - Review case B2
   * - ``bdt_formal_b2_engine.sv``
     - Review case B2 on the engine alone
   * - ``bdt_formal_latency.sv``
     - Latency harness on the request protocol
   * - ``bdt_formal_urgent.sv``
     - Urgent scan lemma on one queue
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
   * - ``bdt_formal_b2_sim.sv``
     - Review case B2 over the queue orders (bench ``formal_b2``)
   * - ``b2_orders.list``
     - The runs of bench ``formal_b2``, kept out of the regression
   * - ``bdt_formal.sby``
     - Proof tasks
   * - ``run_formal.py``
     - Runs the tasks and writes ``build/formal/results.txt``
   * - ``ci.list``
     - The tasks of the CI set and the reason each other task is left out
   * - ``known_failures.list``
     - Undecided tasks, with the best bound reached, and failing tasks, each
       with its reason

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
     - The wired count 3 in every cycle
     - 0, with no used row

The commit rules are assumed as follows. Every entry that holds a module has
a weight at most every normal and every fallback budget of its domain, every
module has at least one enabled entry, and positions 0 to 5 of every queue
order are a permutation of 0 to 5. Positions 6 to 11 of the order, entries 6
to 11 and the weights of empty slots are left free, because the engine must
not read them.

``bdt_formal_dut`` passes the count of each row (``sub_count_i``) to the
availability interface, which loads it into the effective pair of the
progressive module at rest or idle on (Section 10.1 of the interface
specification). The full harness drives the wired count of 3 in every
cycle, so the effective count stays 3. With parameter ``FREE_SUB_COUNT``
set, the count becomes a free input from 2 to 8 in every cycle, and the
harness model takes a new count only while its position of the progressive
module is 0. Counts above the wired 3 are outside what a commit accepts
(Section 11.4 of the interface specification), and the model does not
follow the load rule of Section 10.1. No task sets ``FREE_SUB_COUNT``. The
programmable count is proved on the availability interface alone, with a
free count from 1 to 3 (Section 4.1).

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
the proof. Task ``aging_limit`` reaches that bound at *T* = 40 (Section 6).
The limit takes no account of a request with an eligible request ahead of
it, and such a request can wait past 48 cycles at *T* = 39 (Section 6).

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
       in its direction. For the progressive module at effective count *c*,
       sub-clock *k* belongs to step min(*k*, *c* - 1): it rises exactly in
       the cycle after an ON grant at that position and falls exactly in
       the cycle after an OFF grant one above it. The sub-clocks are the
       position as a thermometer within the count, an ON grant comes only
       below the count and an OFF grant only above 0, a load of the pair
       while idle on finds the position at the count, and ``clk_en_o``
       follows sub-clock 0. Every other sub-clock enable stays low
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
     - The engine's upper step ``step_upper_o`` in cycle *t* equals the
       step seen at the clock enables in cycle *t* + 1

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

Property-directed reachability (``abc pdr``) proves P4 directly, and P2 on
the availability interface alone (Section 4.1). P4 is split into three
tasks by assertion, because the combined task took about 14 minutes. PDR
does not converge on the other safety properties, for two reasons. The
settle counter of P3 is an arithmetic relation between a counter in the
harness and one in each gating state machine, which PDR learns one value at
a time. P1 and P6 compare plain sums in the harness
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
register free. The queue (``bdt_adm_queue``) holds the registers, and its
scan module (``u_scan``, ``bdt_adm_scan``) computes their next values. The
scan gathers the entries into scan slots (slot *s* of a group is queue
position head + *s*, the certain group first) through the rotated order
copy ``slot_entry_q``, which holds the order copy read from each head. It
takes prefix sums of the slot values as carry-save pairs, and checks each
slot with four sign tests, each of one slot pair against one room after a
4:2 compression. The rooms are computed once per domain, as pairs where
they contain the step *h* or the certain total *T*, with the constants of
the negated pairs folded in. A Sklansky OR network (``running_or``) finds
the first failing slot, and the accept bits are scattered back to the
entries through the slot selects. The lemmas follow these steps, and every
one of them holds in a single cycle except the rotation invariant, which
is proved from a reset.

Each lemma assumes that the order copy is a permutation of 0 to 5
(``budget_order`` proves it in the engine), that both heads are positions
below 6 and that ``slot_entry_q[g][s]`` equals ``order_q[(head_q[g] + s)
mod 6]`` for both groups and every slot. ``budget_rotation`` proves the
last two from a reset while the order copy is a permutation. It takes the
step of ``budget_head`` as given, which proves for any state that holds
the three conditions that the next heads are positions and the next
rotated copy reads the next order copy (the live order) from the next
heads. A changed order holds the heads and rotates the live order by them,
and otherwise the one-hot move that selects each new head also rotates the
copy, so the step holds in both cases.

The solvers do not prove, in reasonable time, that a sum taken in entry
order equals the same operands summed in scan order when the order is
symbolic: the sum of all six certain values in both orders was still open
after several minutes with ``smtbmc yices`` and ``smtbmc bitwuzla``.
Adding one slot at a time is quick, because the two sums then differ by a
single operand. The masked-sum tasks therefore walk the scan one slot at a
time, each assuming the slot before. The lemmas are listed below. "The
rotated copy" in the table stands for the heads being positions together
with the ``slot_entry_q`` relation above.

.. list-table:: Scan lemmas on one queue
   :header-rows: 1

   * - Task
     - Proves
     - Assumes
   * - ``budget_prefix``
     - Each of the three prefix networks (certain values, shared upper and
       lower magnitudes) gives at every slot a pair whose sum is the running
       sum of its slot values (signed in the certain network)
     - Order and the rotated copy
   * - ``budget_trees``
     - The pairs of the certain total *T* and of the steps *hU* and *hL*
       sum to the plain sums of their operands, which are equal to the step
       *h* with no sequenced entry
     - Order and the rotated copy
   * - ``budget_gather``
     - Slot *s* of each group selects the entry at position head + *s*,
       every entry lies in exactly one slot of each group, and each slot's
       value and pending bit are those of its entry under the contribution
       table of Section 7.3 of the interface specification
     - Order and the rotated copy
   * - ``budget_sums``
     - The prefix pairs of every slot sum to the running sums of the rules
       (*U* of the certain group and both shared magnitudes, in scan order,
       from the entries at each position)
     - The prefix networks, the gather, order and the rotated copy
   * - ``budget_rooms``
     - The per-cycle rooms are min(``up``, ``window_up``) and
       min(``down``, ``window_down``). The pairs of the certain window rooms
       sum to ``window_up`` - maxE - *h* + 2 and ``window_down`` + minE +
       *h*, and those of the shared rooms to the per-cycle and window rooms
       less or plus *T*, each + 2, all exact modulo 2\ :sup:`13`
     - The trees, the ranges of the extrema (0 to 1023) and of *h* (-255
       to 255), order and the rotated copy
   * - ``budget_trees_range``, ``budget_rooms_range``
     - As ``budget_trees`` and ``budget_rooms`` with entries 1, 2 and 5
       sequenced, so that the upper step *hU* and the lower step *hL* differ,
       and the upper rooms take *hU* and the lower rooms *hL*
     - As ``budget_trees`` and ``budget_rooms``
   * - ``budget_check_0`` to ``budget_check_11``
     - The failure bit of scan slot *x* equals the check of Section 7.5 of
       the interface specification on *U* and *L* of the slot, with *SU* and
       *SL* from *h* and the extrema. *U* and *L* are running sums in scan
       order, and a shared slot starts from *T*
     - The slot sums, the trees, the rooms, the ranges, order and the
       rotated copy, with the prefix pairs and the tree pairs cut free
   * - ``budget_check_urgent``
     - The urgent check equals the same check on the urgent entry alone
     - At most one urgent entry, the trees, the rooms, the ranges, order
       and the rotated copy
   * - ``budget_first``
     - The queue accepts nothing while frozen, held or changing its order,
       the urgent entry alone if it passes, and otherwise exactly the
       pending entries visited before the first failing visited entry
     - Order and the rotated copy, with the slot failure bits cut free
   * - ``budget_head``
     - Each head moves as Section 7.8 of the interface specification
       states, the next heads are below 6, and the next rotated copy reads
       the live order from the next heads
     - Order and the rotated copy, with the slot failure bits cut free
   * - ``budget_rotation``
     - The heads stay below 6 and ``slot_entry_q`` reads the order copy from
       each head (depth 2, from a reset)
     - Order, and the step proved by ``budget_head``, with the slot failure
       bits and the urgent check cut free
   * - ``budget_masked_0`` to ``budget_masked_11``
     - For scan slot *x*, the sum of the group's pending entries visited up
       to the slot, taken in entry order, equals the running sum in scan
       order (certain group for *x* below 6, both shared magnitudes above)
     - Order, the rotated copy, and the same lemma for slot *x* - 1 within
       the group
   * - ``budget_scan_certain``, ``budget_scan_shared``,
       ``budget_scan_none``, ``budget_scan_urgent``
     - What the queue accepts fits ``up``, ``down`` and the windows of the
       set in use, in four cases: the first failing entry is certain,
       shared, there is none, or the domain has an urgent entry
     - Every lemma above, with at most one urgent entry and the ranges

The scan lemma sums the accepted entries with their certain and shared
parts apart. The engine sums the same terms in one sum, which is equal by
reordering, so it takes the lemma unchanged.

The position-order scan replaced a scan with one masked carry-save tree per
entry over every entry ahead of it. An equivalence check of the final queue
against the earlier one was run once, outside the repository, with the
earlier file taken from history (``git show bcade1e:rtl/bdt_adm_queue.sv``,
module renamed ``bdt_adm_queue_old``) and the final queue read with its scan
module, prefix networks, carry-save trees, window unit and package. The
miter drives both queues from reset with the same free inputs, assumes that
positions 0 to *N* - 1 of the order are a permutation of 0 to *N* - 1 in
every cycle and that the extrema lie in [0, 6 * *N* * 31] and [-6 * *N* *
31, 0], and asserts that ``accept_o``, the step outputs, ``urgent_o``,
``requested_o`` and ``accepted_o`` are equal in every cycle and that the new
``denied_o`` equals the earlier one of the cycle before (0 in the first
cycle). Both queues reset to the same reversed order with fixed candidate
and class masks. The induction invariants are equal heads, accept
registers, accepted directions and class copies, heads below *N*, the
earlier position copies being the inverse of the new order copy, and
``slot_entry_q[g][s]`` equal to ``order_q[(head_q[g] + s) mod N]``. The
tasks were started together, each with a time-out of 20 minutes, on a
machine shared with other work (load average about 18 on 8 cores), with
the command below, run in the folder of the miter.

.. code-block:: text

   TMPDIR=/tmp sby -f queue_eqv.sby <task>

The table gives the result of each task at *N* = 6. The check did not
decide, so it was not run at *N* = 12.

.. list-table:: Equivalence check of the final queue
   :header-rows: 1

   * - Task
     - Engine
     - Mode and depth
     - Seconds
     - Result
   * - ``n6``
     - ``smtbmc yices``
     - k-induction, k = 1, with the invariants
     - 1201
     - TIMEOUT: base case passed in 1 second, induction step open
   * - ``n6_pdr``
     - ``abc pdr``
     - Unbounded, without the invariants (211 flip-flops after ``abc``)
     - 1201
     - TIMEOUT: frame 2 open
   * - ``n6_bmc``
     - ``abc bmc3``
     - Bounded, depth 30, from reset
     - 20
     - Not run: it was stopped after 20 seconds to free a solver process
       for the lemma tasks

A second, compositional miter at *N* = 6, with the extrema within 1023,
was run on the first version of the rebuilt scan, before its order copy
was rotated in registers and its rooms kept in carry-save form, and was not
rerun on the final scan. It splits each cycle in two. With the failure bits and urgent checks of both
scans cut free, and assumed equal entry by entry in every cycle in which
the register relation holds, ``smtbmc bitwuzla`` proves the register
relation and every output equality by induction from reset in 60 seconds.
The urgent checks of the two scans agree in every cycle in which the
relation holds, given the rooms and trees of the new queue (15 seconds).
The agreement of one entry's failure bits, given the slot checks and masked
sums that the scan lemmas prove for the new queue, was open after 10
minutes for entry 0 and after 10 minutes for entries 1 and 2, and was not
run for entries 3 to 5. This miter left the equivalence open as well.

When the full adder and the 4:2 compressor of the scan, the prefix networks
and the carry-save trees were moved into one pair of package functions, the
queue of twelve entries was checked against the queue before the move with
the ``adm_queue`` configuration of the mutant runner (``eqy``, one
combinational check per register, the tree before the move as gold). All
partitions were proved equal in 1,053 seconds at three jobs.

Each cycle of the check is a combinational equivalence between sums taken
per entry in entry order and carry-save prefix sums in scan order under a
symbolic order, which the solvers do not prove whole (see above). The scan
lemmas establish the same step one slot at a time for the new queue only.
The equivalence is therefore not proved, and the new queue rests on the
scan lemmas and on the reference scan that every simulation bench checks.

The budget of the engine step takes the scan lemma as given at the ports
of each queue, with the queue's outputs cut free (Section 4.2). A lemma
proved by one task is assumed by another only when the proving task covers
the same or a larger set of input sequences. The table lists the tasks and what each one assumes.

.. list-table:: Tasks and their lemmas
   :header-rows: 1

   * - Task
     - Top
     - Proves
     - Assumes
   * - ``edges_avail``
     - Availability
     - P2 on every clock enable and sub-clock enable, with the model
       invariants that the count stays within 1 to 3 and equals the
       effective count on ``effective_o``
     - The grant rules of ``requests_grant`` and the count range of
       ``count_range`` (Section 4.1)
   * - ``edges_free``
     - Availability
     - The part of P2 that holds with every input free: the clock enable of
       each single-entry module rises only after an ON grant and falls
       only after an OFF grant
     - Nothing
   * - ``edges_cover``
     - Availability
     - Covers of walks at each count, count changes, reversals and the
       bypass under the assumptions of ``edges_avail``
     - As ``edges_avail``
   * - ``count_range``
     - Register unit
     - The active sub-entry count of the used row lies in 1 to its wired
       count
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
     - P2 (``edges_avail``)
   * - ``budget_prefix`` to ``budget_scan_urgent``
     - Queue
     - The scan lemmas of the table above, ending in the scan lemma: what
       the queue accepts fits ``up``, ``down`` and the windows of the set
       in use
     - Their own side conditions (table above)
   * - ``budget_order``
     - Engine, queue outputs cut
     - The side conditions of the scan lemmas: at most one urgent entry per
       domain at the queue inputs, and every order copy is a permutation
     - Nothing
   * - ``budget_ports`` to ``budget_engine_3``
     - Queue ports, engine with queue outputs cut
     - P1 on the engine's steps, domain by domain (Section 4.2)
     - The scan lemma on the next accept vector (``budget_scan_*``) and its
       side conditions (``budget_order``, ``budget_rotation``)
   * - ``budget``
     - Full
     - P1 at the clock enables, with the invariants that the clock-enable
       history is the engine's history one cycle later and that a domain is
       charged at the clock enables exactly when it was charged at S2 one
       cycle before
     - P2 (``edges_avail``), P6 (``step``) and P1 on the engine's steps
       (``budget_engine_0`` to ``budget_engine_3``)

P5 is asserted in safety form: the request shadow counts the cycles since
each open request was registered, and the assertion holds the count below
48 until the grant. The latency tasks run on the full harness and assume
no lemma of another task, only the class of Section 2. They are listed
below.

.. list-table:: Latency tasks
   :header-rows: 1

   * - Task
     - Configuration and demand
     - Aging threshold
     - Checks
   * - ``latency``
     - Free within the class
     - 0 to 39
     - P5
   * - ``latency_case``
     - The alternate-acceptance case (V1), demand free in the first eight
       cycles
     - 0 to 39
     - P5
   * - ``latency_pair``
     - The two-request case of Section 6, demand in fixed windows
     - 39
     - P5
   * - ``aging_limit``
     - The two-request case of Section 6, demand in fixed windows
     - 40
     - Cover of module 6 still open 48 cycles after it was registered
   * - ``latency_protocol``
     - Full harness in the latency class with fallback free and the
       progressive row
     - Free
     - The request protocol that ``bdt_formal_latency`` assumes
   * - ``latency_urgent``
     - One queue, every input and register free
     - Not used
     - The urgent scan lemma
   * - ``latency_bound``
     - ``bdt_formal_latency``, free within the restated class, accept
       decisions cut free
     - 0 to 39
     - P5 with the invariants of Section 6
   * - ``latency_bound_pdr``
     - As ``latency_bound``
     - 0 to 39
     - As ``latency_bound``, with ``abc pdr``
   * - ``latency_zero``
     - ``bdt_formal_latency``, the zero-threshold case of Section 6
     - 0
     - P5

The unbounded proof of P5 is a k-induction on this counter in
``bdt_formal_latency``, with invariants that tie each count to the age of
its request in ``bdt_adm_aging``, to the urgency register and to the window
history of ``bdt_adm_window``. Its top replaces the gating state machines by
free requests that follow the rules proved by ``latency_protocol``. The
two-request case of Section 6 breaks P5 inside the class of Section 7.12 of
the interface specification, so the induction is run over the restated
class of Section 6, and it is still open there.

The engine lemmas read the order copy of ``bdt_adm_queue``, the extrema
registers of ``bdt_adm_window`` and the fit bits of ``bdt_adm_bypass`` by
hierarchical name, and no signal of the scan module. The availability
invariants read the gating state machines and the sequencer,
so a change of those names breaks the elaboration of these tasks rather
than their result.

4.1 Clock-enable edges
----------------------

P2 is proved on the availability interface alone (``bdt_formal_avail``).
At the top level ``clk_en_o`` and ``sub_clk_en_o`` are registers of
``bdt_avail``, in its gating state machines and sequencers, and no other
unit drives them. Every input of ``bdt_avail`` is an input of the harness,
free in every cycle, so the proof holds in any context that meets the
assumptions below, the top level among them. The interface is built at the
formal size with the progressive row of the formal harnesses (module 7,
three wired sub-entries) and a reset count of 3. The timing is that of
Sections 5.3, 7.1 and 10.5 of the interface specification: a grant in S2
cycle *g* changes the enables of its step in *g* + 1.

The table gives the drive of each input of ``bdt_avail`` in ``edges_avail``
and the task that proves each assumption.

.. list-table:: Inputs of the availability harness
   :header-rows: 1

   * - Input
     - Drive
     - Assumption proved by
   * - ``rst_ni``
     - Low in the first cycle, free afterwards
     - None
   * - ``demand_i``, ``idle_i``, ``hint_i``
     - Free
     - None
   * - ``module_cfg_i`` (settle fields)
     - Free in every cycle
     - None
   * - ``weight_i``, ``enable_i``
     - Free in every cycle
     - None
   * - ``grant_i``, ``grant_on_i``, ``in_flight_i``
     - Free, except that a grant goes only to an in-flight module, no
       module is in flight two cycles running, and a grant follows the
       request register of the cycle before in its direction or, for ON,
       a bypass acceptance (hint, OFF, no request and not in flight in the
       cycle before)
     - ``requests_grant``, for every module of the full harness
   * - ``sub_count_i``
     - Free in every cycle within 1 to 3
     - ``count_range``, on the register unit that drives it

The effective pair is not an input. ``bdt_avail`` loads it in every cycle
in which the module is at rest or idle on (Section 10.1 of the interface
specification), which depends only on its own registers and the free
inputs above, so a new count can be loaded in every cycle the unit allows.
The harness keeps its own effective count, loaded under the same two
conditions, and its own position, which counts ON grants less OFF grants
and moves to the new count on a load while idle on. From the two it derives
the step of each sub-clock, and it asserts P2 on the eleven clock enables
and on all eight sub-clock enables of the row.

Both assumptions are needed. On copies of the harness with one of them
removed, ``abc pdr`` found a rising sub-clock with no grant in the cycle
before:

* with free grants, an OFF grant to the progressive module while it is ON
  steps its sequencer down, and in the next cycle the load while idle on
  raises the sub-clock again;
* with a count of 0, a load while idle on clears every sub-clock of the ON
  module, and a later load of a count in range raises them again.

The single-entry modules need neither. ``edges_free`` keeps every input
free, with no assumption at all, and proves that the clock enable of each
of the ten single-entry modules rises only in the cycle after an ON grant
of that module and falls only in the cycle after an OFF grant. The reverse,
that every grant moves the clock enable, needs the grant rules.

At the top level the register unit drives ``sub_count_i`` directly, and
``count_range`` proves on the register unit alone, at the formal size and
with every APB input, the S2 busy flag and the status inputs free (the
telemetry counts are tied to 0), that the active count of the used row
stays within 1 to 3. The grant rules are proved by ``requests_grant`` on
the engine as the full harness wires it to the availability interface, with
the count at 3.

In the full harness the engine drives the grants, the count is the constant
3, and ``requests_grant`` proves the grant rules, so P2 holds there as well.
With a constant count the harness count never changes, a load while idle on
leaves the position where it is (asserted), and the position is the count
of ON grants less OFF grants that the full harness keeps. The assertions of
``edges_avail`` then read as the P2 groups of the full harness
(``edges_ok`` and ``sequence_ok``), which ``step`` and ``budget`` assume.
The former task ``edges``, which asserted P2 on the full harness and was
undecided there after the sub-entry counts became programmable, is
therefore removed.

``edges_cover`` reaches every cover below under the assumptions of
``edges_avail`` (last run in ``make formal-ci``, Section 5), so the
assumptions leave walks at every count, count changes and reversals in the
proof.

.. list-table:: Covers of the availability harness
   :header-rows: 1

   * - Cover
     - Step
   * - ON grant of the progressive module through the bypass
     - 3
   * - All three sub-clocks rise on one grant (count 1)
     - 5
   * - Progressive module available at count 1
     - 6
   * - Load while idle on with a new count
     - 6
   * - Progressive module available at count 3
     - 7
   * - OFF grant after an ON grant, below the count (walk up reversed)
     - 7
   * - Sub-clocks 1 and 2 rise on one grant (count 2)
     - 8
   * - Clock of module 0 rises while module 2 falls
     - 9
   * - Sub-clocks 1 and 2 fall on one grant (count 2)
     - 10
   * - ON grant after an OFF grant, above position 0 (walk down reversed)
     - 12

As a check of the harnesses, the deliberate test bugs below were applied to
copies of the RTL, one at a time, and each task was run on each copy. They
are not part of the design or of any build.

.. list-table:: Deliberate test bugs for the edge and count tasks
   :header-rows: 1

   * - Test bug
     - ``edges_avail``
     - ``edges_free``
   * - The pair also loads at rest while the module is hinted
     - FAIL
     - PASS
   * - The last-step flag of the sequencer uses the count before a load
     - FAIL
     - PASS
   * - The upper sub-clocks of the sequencer use the count before a load
     - FAIL
     - PASS
   * - The load while idle on ignores the in-flight bit
     - FAIL
     - PASS
   * - An OFF grant in PARKING with idle high ends the walk at once
     - FAIL
     - PASS
   * - PARKING goes to OFF on idle without an OFF grant
     - FAIL
     - FAIL
   * - OFF goes to WAKING on demand without an ON grant
     - FAIL
     - FAIL

``edges_free`` passes where only the progressive module is affected, which
it does not check. ``count_range`` failed on two further copies: one whose
commit check accepts a count of 0, and one whose APB port takes a write of
the count while a commit is being checked.

4.2 Budget of the engine step
-----------------------------

The harnesses build the admission engine without sequenced modules
(parameter ``PROGRESSIVE_MODULES`` at 0), so module 7 is classed by its
number of enabled domains and every grant is charged exactly, and the upper
and lower steps of every domain are equal. The range charge of a sequenced
module (Sections 7.3, 7.6 and 10.8 of the interface specification) is
proved on one queue only, by the tree and room lemmas with entries 1, 2 and
5 sequenced (``budget_trees_range``, ``budget_rooms_range``), and is
otherwise checked in simulation (Section 9).

P1 on the engine's steps is proved on the engine harness with the outputs
of the four queues cut into free signals. The script cuts ``accept_o``,
both step pairs (``step_upper_pair_o``, ``step_lower_pair_o``), both steps
(``step_upper_o``, ``step_lower_o``), ``urgent_o``, ``requested_o``,
``accepted_o`` and ``denied_o`` of every queue before ``prep`` runs, so no scan logic is
left in the model and no name inside the scan module is read. The cut must
come before ``prep``: after it, the optimizer had already merged the pair
sum of the queue with its step, and the cut left the two unrelated while
the contract below read as a tautology.

The engine needs of a queue only the contract below, which the harness
assumes for the checked domain. Every other queue output stays free. Each
item is stated on the queue ports, with harness registers that hold the
queue inputs of the cycle before.

.. list-table:: Queue port contract
   :header-rows: 1

   * - Item
     - Statement
     - Proved by
   * - Accepts
     - ``accept_o`` holds only entries that were pending or bypassed in the
       cycle before, and every entry bypassed then
     - ``budget_ports``
   * - Flags
     - ``requested_o`` is set exactly when a candidate has a request,
       ``accepted_o`` exactly when ``accept_o`` is not empty, and each step
       pair sums to its step
     - ``budget_ports``
   * - Step
     - ``step_upper_o`` and ``step_lower_o`` both equal the signed sum of
       the weights of ``granted_i``, each in the direction the entry was
       accepted (ON for a bypass, else the request), and lie within 6 x 31
     - ``budget_ports``
   * - Scan lemma
     - Unless the cycle before bypassed or its extrema and step were out
       of range, what ``accept_o`` holds fits ``up``, ``down`` and the
       windows of the set in use then, with the step and extrema of then
     - ``budget_ports_scan``, from the lemma on the next accept vector
       (``budget_scan_certain``, ``_shared``, ``_none`` and ``_urgent``)
       and its side conditions (``budget_order``, ``budget_rotation``)

The scan lemma of the queue tasks is stated on the scan's next accept
vector, its directions and the queue's copy of the entry classes, against
the inputs of the same cycle. ``budget_ports_scan`` carries it to the
ports. Unlike the engine tasks, it reads these signals inside the queue and
its scan module by name. It runs on the harness of ``budget_ports`` from a
reset, with every input free except that at most one candidate is urgent
and the order copy is a permutation, which ``budget_order`` proves for
every queue of the engine. It assumes the lemma in every state that meets
the lemma's side conditions, the side conditions themselves and the step
item, and asserts the port item against harness registers that hold the
inputs of the cycle before. The induction also needs the harness copy of
the accepted directions to equal the queue's ``accept_dir_q``, and the task
asserts that as well. The class copy inside the queue is one cycle older
than the harness register, but the two agree whenever the scan accepts an
entry, because a cycle whose classes differ from the copy accepts nothing.
The task reads the configuration of the cycle before, which the engine
harness holds constant. The queue is built with its default reset copies.
Nothing is asserted in the reset cycle, and the induction step starts from
any state that holds the assertions, so the reset copies of the engine's
queues do not change the result.

The proof is split by domain (parameter ``DOMAIN``) and by lemma group
(parameter ``LEMMA``). Each task asserts one group of one domain and
assumes the groups it needs. The harness keeps ghost registers of the sums
of the newest 1 to 7 steps of the domain, each the new step plus the sum
one shorter of the cycle before. The solvers reason over them as values.
With the same sums written as adder chains over the history, one cover
query of six sums took over a minute with ``bitwuzla`` and ``yices``, and
two seconds with ``bitwuzla`` once the sums were free values.

The fit bit of the bypass is taken one cycle ahead. It compares the weight
plus the step *h* and the maximum suffix of its cycle with the normal
``window_up``, and the weight plus *h* and the minimum suffix with the
normal ``-window_down``, with *h* in carry-save form. The harness registers
*h* plus each extremum of that cycle as the peak and the floor (``peak_q``,
``floor_q``). The fit lemma needs the weight plus every ghost sum of the
next cycle within the normal window budgets. As one task, with the fit
arithmetic of six entries against all fourteen bounds in each query, it was
open after 15 minutes in the round before. It is now proved in three steps
per domain. The room tasks relate each fit bit to the peak or the floor
alone, one task per side. The cover task places every ghost sum between the
floor and the peak. The fit task is then a chain of two comparisons per sum
within one cycle. The split by side matters: with both sides in one task
the room group took 4 to 13 minutes per domain, and split it takes under
three.

The table lists the tasks of the engine step, what each proves and what
it assumes. Every assumption is proved by the task named with it.

.. list-table:: Lemma groups of the engine step
   :header-rows: 1

   * - Task
     - Proves for the domain
     - Assumes
   * - ``budget_ports``
     - The queue port contract less the scan lemma, on one queue from a
       reset
     - Nothing
   * - ``budget_ports_scan``
     - The scan lemma item of the contract, on one queue from a reset, and
       that the harness copy of the accepted directions equals the queue's
     - The lemma on the next accept vector (``budget_scan_*``), the heads
       and rotated copy (``budget_rotation``), the step item
       (``budget_ports``), at most one urgent candidate and a permutation
       order copy (``budget_order``)
   * - ``budget_window_0`` to ``_3``
     - The ghost sums equal the sums of the harness history and lie within
       *j* x 186, the window sums of the charged check are the step plus a
       ghost sum, each extremum register *k* of the window unit lies in
       range, covers the sums of the newest 0 to *k* + 1 steps and equals
       one of them, and the harness fallback register equals the engine's
     - The step range (``budget_ports``)
   * - ``budget_fit_up_0`` to ``_3``
     - A set fit bit bounds the weight by the normal ``up`` and
       ``window_up``, and the weight plus the peak by the normal
       ``window_up``
     - The window group, the flags and the step range (``budget_ports``)
   * - ``budget_fit_down_0`` to ``_3``
     - A set fit bit bounds the weight plus the floor by the normal
       ``-window_down``
     - As ``budget_fit_up``
   * - ``budget_fit_cover_0`` to ``_3``
     - The peak lies within -186 and 7 x 186, the floor within -7 x 186 and
       186, and every ghost sum lies between the floor and the peak
     - The window group and the step range
   * - ``budget_fit_0`` to ``_3``
     - A set fit bit bounds the weight by the normal ``up`` and
       ``window_up`` and every ghost sum plus the weight by the normal
       window budgets
     - The window group, the flags, the step range, the room groups
       (``budget_fit_up``, ``budget_fit_down``) and the cover group
   * - ``budget_grant_0`` to ``_3``
     - The step is 0 when the domain is frozen or not charged, and
       otherwise lies between the bounds of the entries accepted in the
       cycle before
     - The window group, and the accepts, step and step range items
       (``budget_ports``)
   * - ``budget_engine_0`` to ``_3``
     - P1 on the engine's steps (``step_ok`` and ``window_ok`` of
       ``bdt_formal_window``), every ghost sum within the looser of the two
       window budgets, and the extrema within 1023
     - The whole contract (``budget_ports``, ``budget_ports_scan``), the
       window, fit and grant groups

The runs below were made through ``run_formal.py`` on the tree as
committed, three tasks at a time, on a machine shared with other work
(load average 9 to 13 on 8 cores). Every task of the table is a
k-induction with ``smtbmc``, and the seconds are wall-clock time.

.. list-table:: Runs of the engine step
   :header-rows: 1

   * - Task
     - Engine
     - Seconds
     - Result
   * - ``budget_ports``
     - ``smtbmc bitwuzla``, k = 1
     - 14
     - PASS
   * - ``budget_ports_scan``
     - ``smtbmc bitwuzla``, k = 1
     - 306
     - PASS
   * - ``budget_order``
     - ``smtbmc yices``, k = 3
     - 9
     - PASS
   * - ``budget_window_0`` to ``_3``
     - ``smtbmc bitwuzla``, k = 1
     - 104, 103, 79 and 86
     - PASS
   * - ``budget_fit_up_0`` to ``_3``
     - ``smtbmc bitwuzla``, k = 1
     - 48, 147, 37 and 37
     - PASS
   * - ``budget_fit_down_0`` to ``_3``
     - ``smtbmc bitwuzla``, k = 1
     - 47, 50, 31 and 30
     - PASS
   * - ``budget_fit_cover_0`` to ``_3``
     - ``smtbmc bitwuzla``, k = 1
     - 14, 14, 15 and 14
     - PASS
   * - ``budget_fit_0`` to ``_3``
     - ``smtbmc bitwuzla``, k = 1
     - 29, 24, 20 and 21
     - PASS
   * - ``budget_grant_0`` to ``_3``
     - ``smtbmc bitwuzla``, k = 1
     - 23, 53, 22 and 20
     - PASS
   * - ``budget_engine_0`` to ``_3``
     - ``smtbmc bitwuzla``, k = 1
     - 259, 234, 220 and 251
     - PASS
   * - ``budget`` (P1 at the clock enables, Section 4)
     - ``smtbmc yices``, k = 2
     - 154
     - PASS

At the start of the round, before the fit lemma was split,
``budget_window_3`` and ``budget_engine_1`` to ``_3`` were run as they
stood and passed in 82, 199, 201 and 215 seconds.

The forms below were run before the present tasks and are kept for
comparison. The first rows are from the round before, on a machine loaded
to a load average of 20 to 77, the last ones from this round.

.. list-table:: Earlier forms of the engine step
   :header-rows: 1

   * - Task or check
     - Engine
     - Seconds
     - Result
   * - ``budget_engine`` (former task over every domain, scan checks
       cut, final scan)
     - ``smtbmc bitwuzla``, k = 2
     - 1229
     - TIMEOUT: base case passed, induction step open
   * - ``budget_window_0``, extrema over adder chains
     - ``smtbmc bitwuzla``, k = 1, and ``abc pdr``
     - 300 to 900
     - Stopped open
   * - ``budget_fit_0``, extrema over adder chains
     - ``smtbmc bitwuzla``, k = 1
     - 900
     - TIMEOUT, base case passed
   * - ``budget_engine_0``, extrema over adder chains
     - ``smtbmc bitwuzla``, k = 1
     - 900
     - TIMEOUT, base case passed
   * - Window unit alone, extremum 2 given 0 and 1
     - ``smtbmc bitwuzla``, k = 1
     - 13
     - PASS
   * - Window unit alone, extremum 5 given 0 to 4
     - ``smtbmc bitwuzla`` and ``yices``, k = 1
     - 600
     - TIMEOUT
   * - ``budget_fit_0`` as one task on the ghost sums
     - ``smtbmc bitwuzla``, k = 1
     - Over 900
     - Open when the round ended, base case passed
   * - Room group with both sides in one task, domains 0 to 3
     - ``smtbmc bitwuzla``, k = 1
     - 438, 781, 241 and 245
     - PASS
   * - Room group with both sides in one task, domain 0
     - ``abc pdr``
     - 322
     - Stopped with frame 2 open

As a check of the new tasks, the deliberate test bugs below were applied
to copies of the harness or the RTL, one at a time. Each task was run on
its copy as a bounded search of 8 steps from a reset with ``smtbmc
bitwuzla``. The bugs are not part of the design or of any build.

.. list-table:: Deliberate test bugs for the engine step tasks
   :header-rows: 1

   * - Test bug
     - Task
     - Result
   * - The port item without its exception for a bypass in the cycle
       before (harness copy)
     - ``budget_ports_scan``
     - FAIL at step 2
   * - The port item read against the fallback input of its own cycle
       (harness copy)
     - ``budget_ports_scan``
     - FAIL at step 3
   * - The upper room tightened by 1 (harness copy)
     - ``budget_fit_up_0``
     - FAIL at step 2
   * - The fit bit without its lower term, the case of Section 6 (RTL
       copy of ``bdt_adm_bypass``)
     - ``budget_fit_down_0``
     - FAIL at step 2
   * - The fit bound tightened by 1 (harness copy)
     - ``budget_fit_0``
     - FAIL at step 2

With these tasks P1 on the engine's steps is proved unbounded at 4 domains and 6
entries, for each of the four domains. Every group of the table and every
item of the queue port contract is proved by a named task, so the
translation of the scan lemma to the ports is no longer argued from the
queue source. ``budget`` proves P1 at the clock enables from P1 on
the engine's steps, P2 (``edges_avail``, with ``requests_grant`` and
``count_range``) and P6 (``step``). Those five tasks and the 37 scan lemma
tasks were run on the same tree after the runs above, three at a time, and
all passed in a run of 796 seconds. P1 is therefore proved unbounded on
the step and at the clock enables at 4 domains and 6 entries, within the
limits given in Section 9, and no task of P1 is open.

5. Runs and results
===================

``make formal`` runs every task of ``bdt_formal.sby`` through
``run_formal.py``, each with the time-out set in the ``.sby`` file (20
minutes unless the task's own line gives another). ``make formal-ci`` runs
the CI set: the tasks that ``dv/formal/ci.list`` marks ``ci``, longest
first, within a budget for the whole run of ``FORMAL_BUDGET`` seconds
(3000 by default). A task still running at the end of the budget is
stopped and counts as undecided, and a run that ends past its budget fails.
``FORMAL_JOBS`` sets the number of tasks run at once for both targets (4 by
default). ``.ci/run`` starts the CI set at the beginning of the run, beside
the other stages, with three jobs in four cores (six on the 8-core
machine) and a budget of 3,000 seconds.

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
   * - FAIL, known
     - A counterexample of a task that ``known_failures.list`` gives with
       the bound ``counterexample`` and the reason
     - No
   * - FAIL, ERROR, NOT RUN
     - Any other counterexample, an unreached cover, a tool error, or a task
       not started within the budget, listed or not
     - Yes

Every run ends with the listed failing and undecided tasks, each with its
best bound and reason, whether it was run or not, so neither is ever shown
as a pass. A listed counterexample keeps its FAIL in the table, like a known
failure of the simulation regression, and leaves the exit status alone so
that the other tasks still gate the run. The CI run also names every
decided task it leaves to the full run, with the reason from ``ci.list``.
``run_formal.py`` stops with an error when a task of the ``.sby`` file is
missing from ``ci.list`` or a listed task does not exist.

The CI set holds the scan lemma tasks (``budget_prefix`` to
``budget_scan_urgent``, 37 tasks), every task of the budget proof of
Section 4.2 (``budget_ports``, ``budget_ports_scan``, ``budget_order``, and
the window, fit, grant and engine tasks of each domain), ``budget``,
``requests_grant``, ``available``, ``edges_avail``, ``edges_free``,
``edges_cover``, ``count_range``, ``step``, ``latency_case``,
``latency_urgent``, ``b2_first``, ``b2_last``, ``b2_protocol`` and the two
range lemmas ``budget_trees_range`` and ``budget_rooms_range``, 83 tasks in
all. ``requests_open`` and ``requests_kept``, which take about 10
minutes each alone, the four cover tasks, ``b2_aging``, ``b2_free`` (about
27 minutes) and the failing ``latency_pair`` run only in the full run, and
the undecided tasks are reported from the list.

The CI set of 83 tasks was run whole in ``.ci/run`` on a clean clone of
79027ce, at six jobs beside the lint, regression and mutant stages on the
8-core machine. All 83 passed, and the run took 892 seconds against its
budget of 3,000, with 5,306 seconds of summed task time. The longest tasks
were ``b2_last`` (356 seconds), ``budget_scan_shared`` (339), ``b2_first``
(323), ``latency_case`` (212) and ``step`` (198). These times were taken
with the cores shared, so each task ran slower than it does alone.

Two earlier forms of the slot checks failed. In the first, with nothing cut
in the slot checks, the shared slot checks took up to 220 seconds each, and
14 tasks had not finished when a budget of 840 seconds ran out. In the
second, which also cut the running sums of the harness free,
``budget_check_8`` and ``budget_check_10`` found counterexamples in which
the free sums wrap. The slot checks as they stand cut the prefix and tree
pairs only.

The table below was written by ``run_formal.py`` from the CI run above, and
its rows of the tasks outside the CI set were kept from earlier runs. Tasks
marked NOT RUN were not run in either. Their last results are PASS for
``requests_open`` (503 seconds), ``requests_kept`` (218) and the two cover
tasks of the full harness, and a time-out after frame 50 for ``latency``.
The rows of ``b2_free`` and ``latency_bound_pdr`` are from the runs given
in Sections 6 and 7. The rows of ``latency_pair`` and ``aging_limit`` are
from runs on the design with the shared scan module of the admission queue
(``bdt_adm_scan``), and those of ``b2_aging`` and ``b2_cover`` from runs on
the queue just before it. Seconds are the solver's wall-clock time on a
shared machine.

.. Generated by run_formal.py from the last logged run of each task, merged with
   the rows of earlier runs for the tasks outside the CI set.

.. list-table:: Formal results
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Seconds
     - Verdict
   * - ``budget_scan_shared``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 483
     - PASS
   * - ``budget_ports_scan``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 252
     - PASS
   * - ``budget_engine_0``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 190
     - PASS
   * - ``budget_engine_1``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 179
     - PASS
   * - ``budget_engine_2``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 167
     - PASS
   * - ``budget_engine_3``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 168
     - PASS
   * - ``b2_last``
     - abc bmc3
     - 61
     - 316
     - PASS
   * - ``b2_first``
     - abc bmc3
     - 61
     - 305
     - PASS
   * - ``budget_scan_none``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 93
     - PASS
   * - ``budget_fit_up_0``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 41
     - PASS
   * - ``budget_fit_up_1``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 127
     - PASS
   * - ``budget_fit_up_2``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 38
     - PASS
   * - ``budget_fit_up_3``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 35
     - PASS
   * - ``step``
     - smtbmc yices
     - unbounded (k = 3)
     - 191
     - PASS
   * - ``budget_check_10``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 196
     - PASS
   * - ``latency_case``
     - abc bmc3
     - 61
     - 210
     - PASS
   * - ``budget_scan_certain``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 269
     - PASS
   * - ``budget_window_0``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 173
     - PASS
   * - ``budget_window_1``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 168
     - PASS
   * - ``budget_window_2``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 161
     - PASS
   * - ``budget_window_3``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 200
     - PASS
   * - ``budget_check_7``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 141
     - PASS
   * - ``budget_check_8``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 150
     - PASS
   * - ``budget_check_9``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 154
     - PASS
   * - ``budget_check_11``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 231
     - PASS
   * - ``b2_protocol``
     - abc pdr
     - unbounded
     - 136
     - PASS
   * - ``requests_grant``
     - abc pdr
     - unbounded
     - 144
     - PASS
   * - ``budget_grant_0``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 22
     - PASS
   * - ``budget_grant_1``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 73
     - PASS
   * - ``budget_grant_2``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 36
     - PASS
   * - ``budget_grant_3``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 33
     - PASS
   * - ``budget_check_6``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 61
     - PASS
   * - ``budget_fit_down_0``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 47
     - PASS
   * - ``budget_fit_down_1``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 47
     - PASS
   * - ``budget_fit_down_2``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 40
     - PASS
   * - ``budget_fit_down_3``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 31
     - PASS
   * - ``budget``
     - smtbmc yices
     - unbounded (k = 2)
     - 175
     - PASS
   * - ``budget_first``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 24
     - PASS
   * - ``budget_masked_2``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 20
     - PASS
   * - ``budget_masked_3``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 54
     - PASS
   * - ``budget_masked_4``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 53
     - PASS
   * - ``budget_masked_5``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 54
     - PASS
   * - ``budget_masked_6``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 13
     - PASS
   * - ``budget_masked_7``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 17
     - PASS
   * - ``budget_masked_8``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 34
     - PASS
   * - ``budget_masked_9``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 68
     - PASS
   * - ``budget_masked_10``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 58
     - PASS
   * - ``budget_masked_11``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 38
     - PASS
   * - ``budget_check_1``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 98
     - PASS
   * - ``budget_check_2``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 110
     - PASS
   * - ``budget_check_3``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 119
     - PASS
   * - ``budget_check_4``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 108
     - PASS
   * - ``budget_check_5``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 127
     - PASS
   * - ``budget_rooms``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 35
     - PASS
   * - ``budget_order``
     - smtbmc yices
     - unbounded (k = 3)
     - 15
     - PASS
   * - ``budget_fit_0``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 51
     - PASS
   * - ``budget_fit_1``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 35
     - PASS
   * - ``budget_fit_2``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 28
     - PASS
   * - ``budget_fit_3``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 24
     - PASS
   * - ``budget_ports``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 19
     - PASS
   * - ``latency_urgent``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 13
     - PASS
   * - ``budget_trees``
     - smtbmc yices
     - unbounded (k = 1)
     - 22
     - PASS
   * - ``budget_check_urgent``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 36
     - PASS
   * - ``budget_gather``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 18
     - PASS
   * - ``budget_check_0``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 41
     - PASS
   * - ``budget_fit_cover_0``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 19
     - PASS
   * - ``budget_fit_cover_1``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 19
     - PASS
   * - ``budget_fit_cover_2``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 20
     - PASS
   * - ``budget_fit_cover_3``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 21
     - PASS
   * - ``budget_prefix``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 18
     - PASS
   * - ``budget_sums``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 17
     - PASS
   * - ``budget_head``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 31
     - PASS
   * - ``budget_rotation``
     - smtbmc yices
     - unbounded (k = 2)
     - 11
     - PASS
   * - ``budget_scan_urgent``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 23
     - PASS
   * - ``available``
     - smtbmc yices
     - unbounded (k = 3)
     - 5
     - PASS
   * - ``count_range``
     - abc pdr
     - unbounded
     - 20
     - PASS
   * - ``edges_cover``
     - smtbmc yices
     - 30
     - 15
     - PASS
   * - ``budget_masked_0``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 11
     - PASS
   * - ``budget_masked_1``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - 14
     - PASS
   * - ``edges_avail``
     - abc pdr
     - unbounded
     - 7
     - PASS
   * - ``edges_free``
     - abc pdr
     - unbounded
     - 4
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
   * - ``latency``
     - abc bmc3
     - 61
     - 0
     - NOT RUN
   * - ``latency_pair``
     - abc bmc3
     - 61
     - 295
     - FAIL, known (counterexample), last step checked 51
   * - ``aging_limit``
     - smtbmc yices
     - 56
     - 141
     - PASS
   * - ``latency_protocol``
     - abc pdr
     - unbounded
     - 1020
     - UNDECIDED, known (stopped), frame 9 reached
   * - ``latency_bound``
     - smtbmc yices
     - unbounded (k = 2)
     - 1100
     - UNDECIDED, known (stopped), base case passed, induction step open
   * - ``latency_bound_pdr``
     - abc pdr
     - unbounded
     - 5101
     - UNDECIDED, known (TIMEOUT), 8 of 57 assertions proved, the
       others open at frame 34
   * - ``latency_zero``
     - abc bmc3
     - 58
     - 760
     - UNDECIDED, known (stopped), frames 0 to 52 hold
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
   * - ``b2_aging``
     - abc bmc3
     - 61
     - 435
     - PASS
   * - ``b2_free``
     - abc bmc3
     - 61
     - 1644
     - PASS
   * - ``b2_cover``
     - smtbmc yices
     - 50
     - 179
     - PASS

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

In this round the one cover of ``aging_limit``, module 6 of the two-request
case still open 48 cycles after it was registered, was reached at step 51,
and the cover of ``b2_cover`` at step 45.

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

P5 fails inside the latency class when two requests starve together. The
two-request case has the configuration below, which meets the commit rules,
and an aging threshold of 39.

.. list-table:: Two-request case
   :header-rows: 1

   * - Modules
     - Enabled domains
     - Weight
     - Demand
   * - 6 and 8
     - 0 and 1
     - 1
     - First cycle after reset
   * - 0, 1 and 9
     - 0
     - 1
     - First cycle after reset
   * - 2, 3 and 10
     - 1
     - 1
     - Cycle 23, 24 or 25
   * - 4, 5 and 7
     - All of their own
     - 0
     - None

Every budget of domains 0 and 1, normal and fallback, is 1, so each grant
closes its domains for a whole window. Modules 0, 1, 6, 8 and 9 are
registered in cycle 2. Domain 0 scans its certain modules first and grants
modules 0, 1 and 9 in cycles 3, 11 and 19. Modules 2, 3 and 10 are
registered in cycle 24, and domain 1 grants them in cycles 25, 33 and 41,
so neither shared module is accepted by both domains in the same cycle.
Module 6 reaches age 39 in cycle 41, is urgent from cycle 42 and is granted
in cycle 49, once the step of module 10 has left the window of domain 1.
Module 8, behind module 6 in the aging order, becomes urgent only after
module 6 is in flight and must then wait for the step of module 6 to leave
the windows. It is still open in cycle 50, 48 cycles after it was
registered, which breaks P5. The simulation test ``starved_pair`` of bench
``formal_sim`` replays this trace, and the checker's latency assertion
fails for module 8 in cycle 50. Task ``latency_pair`` lets the solver
choose the demand cycles within the windows of the table and finds a trace
of the same kind (Section 5).

Section 7.12 bounds this request by *a* + *T* + 18 with *Q* = 1 (cycle 59
here), so the case breaks the 48-cycle target, not that bound. The threshold
limit of 39 is derived from the bound with *Q* = 0 only, so the class as
the interface specification states it does not support the 48-cycle
target. The case suggests that the limit must fall by a window for each
further request that can starve with the first. No such limit was derived
or checked here.

Task ``aging_limit`` runs the same case at *T* = 40, one above the class,
and covers module 6 still open 48 cycles after it was registered. The cover
is reached at step 51: module 6, with no eligible request ahead of it, is
registered in cycle 2 and granted in cycle 51, at the bound *a* + *T* + 9 of
Section 7.12. A request with no eligible request ahead of it therefore
misses 48 cycles at *T* = 40. That it meets them for *T* <= 39 rests on the
reasoning of Section 7.12 and is not proved here.

Latency over the wider class
----------------------------

The latency class of this round takes in the fallback budgets, free in
every cycle, and the progressive row, whose steps are each one request.
The question was the largest aging threshold for which every request of
this class is granted within 48 cycles.

No threshold was established. Section 7.12 of the interface specification
bounds a request by *a* + *T* + 9 + 9 x *Q*, and with every weight at its
budgets each grant closes its domains for a window, so the requests ahead
of a request in a domain of six entries are served one window apart. A
random search bench in simulation, which drives ``bdt_formal_dut`` and is
kept out of the repository, tried unit budgets, weights of 0 and 1, random
enables, orders and demand cycles within the first 6 cycles at *T* = 0
(3,000 configurations) and found a request of module 6 that waits exactly
48 cycles: module 8 is kept out by the certain modules
of domains 0 and 2 until cycle 12, and domain 1 then serves modules 8, 9,
3, 10, 2 and 6 one window apart. Task ``latency_zero`` replays that case
with modules 1, 5 and 7 free, because a step of module 1 in domain 0 in the
cycle module 2 is granted should delay module 6 by one more cycle. ``abc
bmc3`` held frames 0 to 52, which cover module 6 up to a wait of 47
cycles, and frame 53 was open when the run was stopped, so a wait past 48 cycles
at *T* = 0 is argued, not shown.

The bound shows what the class must exclude. The latency class is
therefore restated per request: a request is in the class when *T* + 9 x
*Q* <= 39, with *Q* the number of waiting requests ahead of it in the
aging order when its age reaches *T*. Task ``latency_bound`` asserts P5
over this class on ``bdt_formal_latency``, which drives the engine with
requests that follow the protocol of the class, as below.

.. list-table:: Request protocol of the latency class
   :header-rows: 1

   * - Rule
     - Proved on the full harness by
   * - A registered request stays with its direction until its grant
     - ``latency_protocol``
   * - The request register is empty in the cycle after a grant
     - ``latency_protocol``
   * - A module makes one request, the progressive module one per step,
       and a request that appears while its module is in flight does not
       count
     - ``latency_protocol``
   * - An ON request comes only from an OFF module and an OFF request only
       from one that is not OFF (single-entry modules)
     - ``latency_protocol``
   * - The OFF state follows the grants
     - ``latency_protocol``

The induction invariants are listed below. *f* is the globally first
waiting request and *r* the number of cycles it has been first.

.. list-table:: Invariants of the latency bound
   :header-rows: 1

   * - Invariant
     - Reason
   * - The waiting time of every open request equals its age in the aging
       unit, and the unit's eligible set is the waiting set
     - Ties the harness order to the urgent candidates
   * - If *f* was first in the cycle before, it is urgent, and every domain
       has at most one urgent module
     - The globally first request is urgent one cycle later
   * - From *r* = 2 the domains of *f* accept nothing but *f*, their S2
       step is 0, and history entry *k* and the suffix extrema over entries
       0 to *k* are 0 for *r* >= *k* + 3
     - The window clears while *f* is urgent
   * - *r* <= 8
     - *f* is accepted once its window is clear
   * - Every waiting request has wait + 9 x *Q* + 9 <= 48 + *r*
     - Each slot ahead of it lasts at most 9 cycles

The script cuts the accept decision of each queue (``accept_d`` of
``bdt_adm_queue``) free and assumes the urgent scan lemma instead, which
``latency_urgent`` proves on one queue with every input and register free:
a domain with an urgent entry accepts at most that entry, and accepts it
when it is pending, the scan is enabled and the suffix extrema and the S2
step are 0. The normal scan is then free, which allows every acceptance
the real scan allows. ``latency_urgent`` passed, and a copy of it that
drops the clear-window condition failed, as it must. ``latency_bound`` passed its
base case at k = 2, and its induction step was open at the last log entry,
after 18 minutes with ``smtbmc yices``, and when the run was stopped about
15 minutes later. An earlier run without the
cut was open after 10 minutes at k = 2 (``smtbmc yices``) and after 16
minutes at k = 3 (``smtbmc bitwuzla``). ``latency_protocol`` reached frame 9 with
``abc pdr`` and was stopped after 17 minutes without a result.

In this round the same top and script were run with ``abc pdr`` as task
``latency_bound_pdr``, a method not tried on the restated class before.
PDR takes the 57 assertions of the task one at a time in passes and gives
each more time in the next pass. The table gives the runs of the restated
class on this machine, two formal jobs at a time beside the other work of
the machine, with seconds of wall-clock time.

.. list-table:: Runs of the restated class
   :header-rows: 1

   * - Task
     - Engine
     - Seconds
     - Result
   * - ``latency_bound`` (round before)
     - ``smtbmc yices``, k = 2
     - 1100
     - Stopped: base case passed, induction step open
   * - ``latency_bound_pdr``
     - ``abc pdr``
     - 5101
     - TIMEOUT: 8 of the 57 assertions proved (the order-copy and
       one-urgent-module invariants of each domain), the other 49, P5
       among them, open at frame 34

PDR proved only the two invariants of each domain that need no timing
argument, and none of those that tie the waiting times to the ages, the
urgency register and the window history. The restated class is therefore
not proved, and ``latency_protocol``, which proves the request protocol
that both tasks assume, is undecided as well.

7. Review case B2
=================

The shared-module case B2 of the design review has two domains of six
entries, which ``FormalFloorplan`` does not hold, so ``bdt_formal_pkg.sv``
defines a floorplan of 11 modules for it. Module R lies in domains 0 and 1,
five certain modules lie in domain 0 and five in domain 1, and domains 2 and
3 are empty. Every candidate is enabled, and every weight and every normal
and fallback budget of domains 0 and 1 equals one common level. All eleven
modules demand from the first cycle after reset and are never idle, hinted
or frozen. R is module 0, at the head of both queues in identity order, or
module 10, at their tail. The B2 tasks are listed below.

.. list-table:: B2 tasks
   :header-rows: 1

   * - Task
     - Top
     - R
     - Queue order
     - Level
     - Aging threshold
   * - ``b2_first``
     - ``bdt_formal_b2``
     - Module 0
     - Identity
     - 16
     - 16
   * - ``b2_last``
     - ``bdt_formal_b2``
     - Module 10
     - Identity
     - 16
     - 16
   * - ``b2_aging``
     - ``bdt_formal_b2``
     - Module 0
     - Identity
     - 16
     - Free
   * - ``b2_free``
     - ``bdt_formal_b2_engine``
     - Module 0
     - Free
     - Free
     - Free
   * - ``b2_protocol``
     - ``bdt_formal_b2``
     - Module 0
     - Free
     - Free
     - Free
   * - ``b2_cover``
     - ``bdt_formal_b2``
     - Module 0
     - Identity
     - 16
     - 16, cover of all eleven grants

``bdt_formal_b2`` wires the engine and the availability interface as at
the top level, ties the fallback and count inputs of ``bdt_formal_dut`` low
and has no progressive row. Its tasks assert P5, that no request leaves the
register without its grant, that every grant is an ON grant and that the
eleven requests are registered in the same cycle. ``b2_protocol`` asserts
the request protocol of Section 7.1 instead.

The cover trace of ``b2_cover`` registers the eleven requests in cycle 2,
grants one module of each domain every 8 cycles from cycle 3, grants R in
cycle 27 and the last two modules in cycle 43. The longest wait is
therefore 41 cycles, the figure of Section 7.12 of the interface
specification for the best order, and the review's 81 cycles do not
occur. ``b2_first``, ``b2_last`` and ``b2_aging`` hold to depth 61.

7.1 The case on the engine alone
--------------------------------

``b2_free`` runs on ``bdt_formal_b2_engine``, which holds the engine of the
B2 floorplan under the configuration rules of ``bdt_formal_b2`` and drives
its request and OFF inputs in place of the availability interface. Hint,
freeze, fallback and the commit hold are tied low in both tops. With demand
high and idle low, each module makes exactly one ON request, so the top
drives the rules below, and ``b2_protocol`` proves each of them on
``bdt_formal_b2`` with every queue order, the level, the aging threshold
and the settle fields free.

.. list-table:: Request protocol of case B2
   :header-rows: 1

   * - Rule driven by ``bdt_formal_b2_engine``
     - Proved on ``bdt_formal_b2`` by
   * - Every module holds an ON request in the request register from
       cycle 2 until its grant, and its register entry is all zeros before
       and afterwards
     - ``b2_protocol``
   * - Every module is OFF until its grant and not OFF afterwards
     - ``b2_protocol``

The engine of both tops is built with the same floorplan and reset
configuration and takes the same configuration, so under these rules it
sees the same inputs in every cycle in both. This step is argued from the
two top files and is not checked by a tool. The assertions of the full
harness carry over as follows. P5 and the ON direction of every grant are
asserted by ``b2_free`` on the engine outputs. The eleven requests are
registered in one cycle, and no request leaves the register without its
grant, by the first rule.

``b2_free`` also asserts the grant schedule of the case. Each grant closes
its domains for a window, and domains 0 and 1 grant in the same cycles, so
from the first grant in cycle 3 every window of 8 cycles grants exactly one
module of each domain. The harness counts the modules of each domain
granted up to the current cycle and asserts that the count is that of the
slots begun, 1 in cycle 3, 2 in cycle 11 and 6 from cycle 43. The schedule
holds for every order, level and threshold, although which module takes a
slot depends on them. With it the run checks the case window by window,
where without it the first frame in which a request can be late (frame 51)
must decide every grant of the case at once.

The requests are all registered in cycle 2, so a request that waits 48
cycles is still open in cycle 50, and the schedule closes every request by
cycle 43. No request is registered after its grant, by the first rule, so a
run of depth 61, which checks cycles 0 to 59, covers every cycle of the
case.

The runs of the case are given below. They were made on this machine in
``dv/formal``, two formal jobs at a time, with the other work of the
machine running beside them. The runs marked ``run_formal.py`` were made
with ``python3 dv/formal/run_formal.py -j 1 <task>`` on the tops as they
stand, and the others with ``sby -f -d <folder> bdt_formal.sby <task>``.
Seconds are wall-clock time.

.. list-table:: Runs of case B2 with every order, level and threshold free
   :header-rows: 1

   * - Run
     - Top
     - Engine
     - Seconds
     - Result
   * - ``b2_free`` in the round before, P5 only
     - ``bdt_formal_b2``
     - ``abc bmc3``, depth 61
     - About 1860
     - Stopped: frames 0 to 50 hold, frame 51 open after 21 minutes
   * - ``b2_free`` in the round before, P5 only
     - ``bdt_formal_b2``
     - ``smtbmc bitwuzla``, depth 61
     - About 180
     - Stopped at step 14
   * - ``b2_free`` without the schedule (first attempt)
     - ``bdt_formal_b2_engine``
     - ``abc bmc3``, depth 61
     - 1201
     - TIMEOUT: frames 0 to 50 hold after 62 seconds of solver time,
       frame 51 open for the remaining 18 minutes
   * - ``b2_free`` with the schedule (second attempt), on an earlier form
       of the top that left the direction bit of an empty request entry
       at ON
     - ``bdt_formal_b2_engine``
     - ``abc bmc3``, depth 61
     - 2036
     - PASS: 61 frames, 2004 seconds of solver time, the longest frame 36
       (225 seconds), the frame of the fifth slot
   * - ``b2_free`` with the schedule (second attempt), ``run_formal.py``
     - ``bdt_formal_b2_engine``
     - ``abc bmc3``, depth 61
     - 1644
     - PASS: 61 frames, 1615 seconds of solver time, the longest frame
       36 (177 seconds)
   * - ``b2_protocol``, earlier form on the valid and direction bits
     - ``bdt_formal_b2``
     - ``abc pdr``
     - 82
     - PASS
   * - ``b2_protocol``, ``run_formal.py``
     - ``bdt_formal_b2``
     - ``abc pdr``
     - 73
     - PASS

The engine alone is not much smaller than the full harness. Its AIGER
model has 1,419 flip-flops and 43,318 AND gates, against 1,804 and 54,655
for ``bdt_formal_b2`` as built for ``b2_protocol``, because the queues, the
window units and the aging unit make up most of either. The schedule, not
the smaller top, decided the case. Two further runs were made to choose
the second attempt. With the level fixed at 16 and the orders and the
threshold free, frame 51 without the schedule was still open after 4
minutes when it was stopped. With every input fixed as in ``b2_first``,
the schedule held to depth 61 in about 150 seconds.

The harnesses were checked on copies, which were not kept. A copy of
``b2_free`` with the bound set to 40 cycles failed in frame 43 with ``abc
bmc3`` (about 140 seconds), so the assumptions of the top admit traces and
the wait of 41 cycles is reached. A copy of the earlier ``b2_protocol``
that expects the requests one cycle late failed at step 3 with ``smtbmc
yices``.

Case B2 is therefore decided formally for every queue order, level, aging
threshold and settle field. ``b2_free`` holds to depth 61 on the engine
alone, and ``b2_protocol`` proves without a bound the request protocol
that it drives. In every configuration each domain grants one module in
each of cycles 3, 11, 19, 27, 35 and 43, so every request is granted
within 41 cycles of its registration, and the module or modules of the
last slot wait exactly 41 cycles. The review's 81 cycles do not occur.

7.2 Enumeration in simulation
-----------------------------

Before ``b2_free`` was decided, B2 with every order was decided by
enumeration in simulation, which remains as a cross-check. With the inputs
fixed as above, the case has no free input but its configuration, so one
simulation per configuration, run until every module is granted, decides
it without a bound on depth. Bench ``formal_b2``
(``bdt_formal_b2_sim.sv``) drives ``bdt_formal_dut`` on the B2 floorplan and
fails when a request waits past 48 cycles, when a request is lost, or when
the eleven requests are not registered in one cycle. The enumeration rests on
the four reductions below, each argued from the design rather than proved.

.. list-table:: Reductions of the B2 enumeration
   :header-rows: 1

   * - Space
     - Enumerated
     - Argument
   * - Aging threshold
     - 0 to 48
     - Every request is registered in one cycle *a* and is urgent in
       *a* + *T* + 1 at the earliest, so no threshold of 48 or more changes
       a grant up to cycle *a* + 48.
   * - Level
     - 1
     - Every weight and budget of domains 0 and 1 is the level, and every
       check compares sums of weights with a budget, so the outcome of each
       check is the same at every level while no sum overflows (at most 6
       weights of 31 in a scan sum).
   * - Queue orders
     - The 120 orders of each domain with the shared module at position 0
     - R is the only shared entry, so the scan visits it after every
       certain entry wherever it sits. A head lies at a certain entry or
       just after one, so the certain entries visited from it are the same
       whatever position R takes.
   * - Module settings
     - 0
     - With demand high and idle low from the first cycle, each module
       makes only its ON request, and the settle field delays only
       ``available_o``.

Test ``orders`` runs the 120 x 120 x 49 = 705,600 configurations in three
parts (``dv/formal/b2_orders.list``). Every configuration registers the
eleven requests in one cycle and grants them all, and the longest wait is 41
cycles in each part, the figure of the identity order. Test ``sample`` of
the same bench checks the reductions at random over every order of both
domains, every threshold from 0 to 48 and every level from 1 to 31, and
50,000 configurations also wait at most 41 cycles. The three parts and the
sample were run through ``python3 dv/run_tests.py --regression`` with that
list, on the design with the shared scan module of the admission queue
(``bdt_adm_scan``), and gave the same figures on the queue just before it.
Each part takes about 15 minutes on a shared machine. As a check of the
bench, a copy with the bound set to 40 failed all 50 configurations of a
short sample; the copy was not kept. These runs were not repeated in this
round.

8. Simulation of the properties
===============================

Bench ``formal_sim`` (``bdt_formal_sim.sv``) drives ``bdt_formal_dut`` at
the formal size with the progressive row of the formal harnesses and checks
the proved properties as concurrent assertions in every cycle outside
reset. Where a harness cuts a signal free or drives a unit from free
inputs, the bench checks the same statement on the signal of the full
wiring, on every queue, every domain and every module. The window unit,
membership, commit rules and request shadow of the harnesses
(``bdt_formal_window``, ``bdt_formal_membership``, ``bdt_formal_cfg_check``
and ``bdt_formal_shadow``) are instantiated as they are. Every other
harness top holds its own copy of the unit it checks, so its properties are
restated in the checkers below, and a change to a harness property must be
made in its checker as well. The scan lemmas and the port contract are the
exceptions. The queue harness instantiates ``bdt_formal_scan_check`` with
the lemma of its task selected (parameter ``CHECK``), which the checker
asserts while it assumes the others, and the bench binds the same module
with every lemma asserted. The port harness instantiates
``bdt_formal_queue_check`` in the same way for the contract items of
``budget_ports``. The rule models and these lemmas are therefore written
once. The
checkers read the internal names that the engine, queue, urgent and gate
harnesses read.

The table lists the checkers.

.. list-table:: Checkers of the simulation bench
   :header-rows: 1

   * - File
     - Placed
     - Checks
   * - ``bdt_formal_checker.sv``
     - Bound into the bench
     - P1 to P6 at the ports of ``bdt_formal_dut``
   * - ``bdt_formal_queue_check.sv``
     - Bound into every ``bdt_adm_queue``, and instantiated by the port
       harness for its contract items
     - Port contract and urgent scan lemma
   * - ``bdt_formal_scan_check.sv``
     - Bound into every ``bdt_adm_queue``, and instantiated by the queue
       harness with one lemma selected
     - Scan lemmas, on the scan signals of the queue
   * - ``bdt_formal_engine_check.sv``
     - One per domain, each with a ``bdt_formal_window`` of its own
     - Lemma groups of the engine step, the order group and the scan
       lemma at the queue ports
   * - ``bdt_formal_gate_check.sv``
     - One per module
     - Gating state invariants
   * - ``bdt_formal_protocol_check.sv``
     - Once
     - Request protocol of the latency class
   * - ``bdt_formal_sim.sv``
     - Bench
     - Model count of the availability interface, charged domains and
       progressive requests within the walk

The bench runs the tests below under ``make test``.

.. list-table:: Simulation tests of the properties
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``props``
     - 60 episodes of 400 cycles, each with a new random configuration within
       the commit rules (one weight in four at its cap) and random demand,
       idle, hint, freeze and fallback rates. Fallback is redrawn per domain
       in one cycle in 16 on average, so it is held for runs of cycles. Each
       episode draws a sub-entry count from 1 to 3, and a new count is
       committed in one cycle in 64 on average. Odd episodes are in the
       latency class, with an aging threshold from 0 to 39 and no freeze or
       fallback.
   * - ``protocol``
     - As ``props``, with every episode in the class of task
       ``latency_protocol``: one request per module, never withdrawn, no
       freeze, and fallback drawn as outside the latency class. P5 is not
       asserted.
   * - ``shared_case``
     - The alternate-acceptance case of the design review (V1): module 6
       shared by domains 0 and 1 at weight 2 against a window budget of 3,
       module 0 first
   * - ``fallback_bypass``
     - A bypass wake charged against the normal set while the window still
       holds a step taken under a fallback set with a larger
       ``window_down`` (Section 6)
   * - ``starved_pair``
     - The two-request case of Section 6 at an aging threshold of 39, with
       the certain modules of domain 1 demanding in cycle 23

The table gives, for each task, where its assertions are checked. Tasks
that are undecided or not run in formal are checked all the same, and are
marked.

.. list-table:: Proved properties in simulation
   :header-rows: 1

   * - Task
     - Property
     - Assertions of ``formal_sim``
   * - ``budget``
     - P1 at the clock enables, domains charged at the clock enables as S2
       charged them
     - ``a_step_up``, ``a_step_down``, ``a_windows``, ``a_budget_charged``.
       The history invariants follow from ``a_step_report`` and are not
       asserted apart
   * - ``step``
     - P6
     - ``a_step_report``
   * - ``edges_avail``, ``edges_free``
     - P2, and the count and position of the model
     - ``a_rise_on_grant``, ``a_fall_on_grant``, ``a_on_grant_rises``,
       ``a_off_grant_falls``, ``a_sub_rise_step``, ``a_sub_fall_step``,
       ``a_sub_clk_position``, ``a_sub_clk_rows``, ``a_clock_first_sub``,
       ``a_step_within_walk``, ``a_idle_on_full``, ``a_model_count_range``,
       ``a_model_position``, ``a_model_effective``
   * - ``available``
     - P3 and the gating state invariants
     - ``a_available_clock``, ``a_available_settle``, and the twelve
       ``a_gate_*`` of every module. The invariant that the sequencer count
       is 3 is replaced by ``a_model_effective``, because the bench
       programs the count
   * - ``requests_grant``, ``requests_open``, ``requests_kept``
     - P4
     - ``a_grant_in_flight``, ``a_in_flight_grant``, ``a_in_flight_once``,
       ``a_grant_follows_request``, ``a_grant_matches``, ``a_on_kept``,
       ``a_off_kept``, ``a_request_within_walk``, ``a_request_above_zero``
   * - ``latency``, ``latency_case``
     - P5 (``latency`` undecided)
     - ``a_latency``, ``a_not_dropped``, in the latency class
   * - ``latency_protocol``
     - Request protocol (undecided)
     - ``a_protocol_kept``, ``a_protocol_cleared``, ``a_protocol_quota``,
       ``a_protocol_direction``, ``a_protocol_off_state``, in the latency
       and protocol classes
   * - ``latency_urgent``
     - Urgent scan lemma
     - ``a_urgent_alone``, ``a_urgent_taken``, and the side condition that
       the bypass is idle while a candidate is urgent
       (``a_urgent_bypass_idle``), which no task proves
   * - ``budget_ports``
     - Port contract less the scan lemma
     - ``a_port_accept_allowed``, ``a_port_bypass_accepted``,
       ``a_port_requested``, ``a_port_accepted``, ``a_port_urgent``,
       ``a_port_step_pair``, ``a_port_step``, ``a_port_step_range``
   * - ``budget_ports_scan``
     - Scan lemma at the queue ports, and the accepted directions it reads
     - ``a_contract_scan``, ``a_port_accept_dir``
   * - ``budget_prefix``, ``budget_trees``, ``budget_gather``,
       ``budget_sums``, ``budget_rooms``
     - Prefix networks, trees, gather, slot sums, rooms
     - ``a_scan_prefix``, ``a_scan_trees``, ``a_scan_gather``,
       ``a_scan_sums``, ``a_scan_rooms``
   * - ``budget_check_0`` to ``budget_check_11``, ``budget_check_urgent``
     - Slot checks and the urgent check
     - ``a_scan_checks`` (every slot), ``a_scan_urgent_check``
   * - ``budget_first``, ``budget_head``, ``budget_rotation``
     - First failure, head rule, rotated order copy
     - ``a_scan_first``, ``a_scan_head_rule``, ``a_scan_heads_next``,
       ``a_scan_rotated_next``, ``a_scan_heads``, ``a_scan_rotated``
   * - ``budget_masked_0`` to ``budget_masked_11``
     - Masked sums
     - ``a_scan_masked`` (every slot)
   * - ``budget_scan_certain``, ``_shared``, ``_none``, ``_urgent``
     - Scan lemma on the next accept vector
     - ``a_scan_fits`` (all four cases)
   * - ``budget_order``
     - At most one urgent entry, order copies are permutations
     - ``a_order_one_urgent``, ``a_order_permutation``, ``a_scan_order``
   * - ``budget_window_0`` to ``_3``
     - Window group
     - ``a_window_sums``, ``a_window_sum_range``, ``a_window_match``,
       ``a_window_extrema_range``, ``a_window_max_cover``,
       ``a_window_min_cover``, ``a_window_max_attained``,
       ``a_window_min_attained``, ``a_window_fallback``
   * - ``budget_grant_0`` to ``_3``
     - Grant group
     - ``a_grant_charged``, ``a_grant_bound``
   * - ``budget_fit_up_0`` to ``_3``, ``budget_fit_down_0`` to ``_3``
     - Room group, upper and lower side
     - ``a_room_upper``, ``a_room_lower``
   * - ``budget_fit_cover_0`` to ``_3``
     - Cover group
     - ``a_peak_cover``, ``a_peak_range``
   * - ``budget_fit_0`` to ``_3``
     - Fit group
     - ``a_fit_bound``
   * - ``budget_engine_0`` to ``_3``
     - P1 on the engine's steps and the ranges of the budget group
     - ``a_engine_step``, ``a_engine_window``, ``a_engine_past_loose``,
       ``a_engine_suffix_range``
   * - ``b2_first``, ``b2_last``, ``b2_aging``
     - P5 of review case B2, the request protocol of the case, and its grant
       schedule of one module of each domain per window
     - Bench ``formal_b2`` (Section 7), not ``formal_sim``: the wait and
       registration checks of the bench, ``a_b2_request``, ``a_b2_off`` and
       ``a_b2_schedule``
   * - ``count_range``
     - Range of the active sub-entry count
     - Not run: the register unit is not part of ``bdt_formal_dut``, and the
       bench drives counts from 1 to 3 itself
   * - ``latency_bound``, ``latency_zero``
     - P5 over the restated class, with its invariants (undecided)
     - Not run: the invariants read the request model of
       ``bdt_formal_latency``

Where a harness states a lemma under side conditions on the inputs of the
queue (the ranges of the extrema and the step, at most one urgent entry,
weights within both budget sets and an idle bypass beside an urgent entry),
the checkers take them as the antecedent of the lemma, as the harness does.
Each side condition is also asserted in its own right (``a_order_one_urgent``,
``a_engine_suffix_range``, ``a_port_step_range``, ``a_urgent_bypass_idle``),
and the commit rules of the bench keep every weight within both sets.

Every test passes except ``starved_pair``, which fails as the known
failure of Section 6 on ``a_latency`` for module 8. Run with every
assertion reported rather than stopped at the first, ``starved_pair``
fails on ``a_latency`` alone, so the other checks hold on its trace too. The results below are from ``python3 dv/run_tests.py --bench
formal_sim --coverage --jobs 2 --build-jobs 1``, the command of ``make test
COVERAGE=1`` narrowed to the bench, on a shared machine. The build took 58
seconds in the first run after the last change to the RTL.

.. list-table:: Results of the simulation tests
   :header-rows: 1

   * - Test
     - Seeds
     - Seconds per seed
     - Result
   * - ``props``
     - 1 to 5
     - 12 to 16
     - PASS
   * - ``protocol``
     - 1 to 3
     - 12 to 17
     - PASS
   * - ``shared_case``
     - 1
     - Below 1
     - PASS
   * - ``fallback_bypass``
     - 1
     - Below 1
     - PASS
   * - ``starved_pair``
     - 1
     - Below 1
     - FAIL, known

Bench ``formal_b2`` was run with its new checks on the first two orders of
domain 0 against all 120 orders of domain 1 at every threshold (11,760
configurations, 50 seconds) and on ``sample`` with 2,000 configurations
(9 seconds). Both passed with a longest wait of 41 cycles. The grant
schedule held in every configuration, checked in every cycle from the first
grant until the last (470,400 cycles in ``orders`` and 80,000 in
``sample``). The three parts of ``orders`` and the full ``sample`` were not
rerun.

The table gives the traffic that each seed of ``props`` passes through the
checkers. ``props`` and ``protocol`` fail when any column of either table
is 0. The latency-class episodes of ``props`` never met the two-request
case, so random traffic at these rates is a weak check of P5.

.. list-table:: Traffic of the props test
   :header-rows: 1

   * - Seed
     - ON grants
     - OFF grants
     - Latency-class requests
     - Progressive walks to ON
     - Grant cycles with a domain on fallback
     - Walks to ON at a count below 3
     - Count changes loaded while idle on
   * - 1
     - 3,513
     - 3,180
     - 330
     - 640
     - 2,968
     - 433
     - 226
   * - 2
     - 3,983
     - 3,624
     - 330
     - 685
     - 3,666
     - 509
     - 214
   * - 3
     - 3,248
     - 2,916
     - 328
     - 651
     - 2,853
     - 403
     - 244
   * - 4
     - 3,479
     - 3,106
     - 327
     - 626
     - 3,208
     - 426
     - 244
   * - 5
     - 3,587
     - 3,164
     - 329
     - 613
     - 2,745
     - 404
     - 247

The lemma checkers judge the cycles below, summed over the four domains.
An urgent entry is due when its domain's window is clear and the scan is
enabled, which is the case the urgent lemma requires to be accepted. The
oldest extremum register of the window unit and the fit bits of the bypass
were set in every seed of both tests as well.

.. list-table:: Traffic of the lemma checkers
   :header-rows: 1

   * - Test and seed
     - Cycles with an urgent candidate
     - Of them with the urgent entry due
     - Scans stopped at a failing entry after an accept
     - Cycles with a bypass
   * - ``props`` 1
     - 836
     - 79
     - 461
     - 182
   * - ``props`` 2
     - 1,527
     - 231
     - 476
     - 287
   * - ``props`` 3
     - 382
     - 74
     - 657
     - 118
   * - ``props`` 4
     - 715
     - 144
     - 537
     - 122
   * - ``props`` 5
     - 652
     - 118
     - 583
     - 152
   * - ``protocol`` 1
     - 218
     - 63
     - 310
     - 31
   * - ``protocol`` 2
     - 312
     - 78
     - 191
     - 33
   * - ``protocol`` 3
     - 241
     - 40
     - 156
     - 22

In the latency-class episodes the progressive module walks through its
steps, one to three by its count, after its one demand, and the checker
holds each step to the 48-cycle bound. This is simulation only; no formal
task covers latency with a progressive row.

As a check of the checkers, each of the 77 assertions of the queue, scan,
engine, gate and protocol checkers and of the two benches was made to fail
on a copy with one term changed, for example a compared term swapped for
the one of the cycle before or a bound moved by one. The deliberate test bugs were
applied to copies of the checkers in the build folder, one at a time under
a plusarg of the copy, and are not part of the product. Each copy failed
``props`` (``protocol`` for the protocol checks) on exactly the changed
assertion, and the copy with no change passed. The copies of ``formal_b2``
ran the first order of domain 0 against the first two of domain 1. The
table counts them.

.. list-table:: Deliberate test bugs of the checkers
   :header-rows: 1

   * - Checker
     - Assertions
     - Copies that failed on the changed assertion
   * - ``bdt_formal_queue_check.sv``
     - 12
     - 12
   * - ``bdt_formal_scan_check.sv``
     - 16
     - 16
   * - ``bdt_formal_engine_check.sv``
     - 23
     - 23
   * - ``bdt_formal_gate_check.sv``
     - 12
     - 12
   * - ``bdt_formal_protocol_check.sv``
     - 5
     - 5
   * - ``bdt_formal_sim.sv``
     - 6
     - 6
   * - ``bdt_formal_b2_sim.sv``
     - 3
     - 3

Earlier, a copy of the checker that charged each step against the fallback
input of one cycle before, instead of three, failed all five seeds of
``props`` on the window assertion, and a copy of the RTL with the third
deliberate test bug of Section 4.1 (the upper sub-clocks use the count
before a load) failed seed 1 of ``props`` on the assertion that every
sub-clock fall is the step of the OFF grant before it. Neither copy was
kept.

9. Not proved
=============

The following is not proved, or is proved only in part.

* P1 is proved at the formal size only: 11 modules, 4 domains of at most
  6 entries, ``FormalFloorplan`` and one progressive row, with every grant
  charged exactly. The range charge of sequenced modules is proved only in
  the tree and room lemmas of one queue (``budget_trees_range``,
  ``budget_rooms_range``). The slot checks, the urgent check, the scan
  lemma and the engine step with a sequenced entry are not proved, and are
  checked in simulation by ``ScanMatchesRules``, ``StepMatchesGrant``, the
  window assertions, the port checker and the real-current checker of the
  top-level testbench. The proof of P1
  on the engine's steps is a set of tasks joined by assumptions, each proved by the
  task named in Section 4.2. That the assumptions form no cycle was checked
  by reading the tables of Sections 4 and 4.2, not by a tool.
  ``budget_ports_scan`` names signals inside ``bdt_adm_queue`` and its scan
  module. P1 at the clock enables (``budget``) rests on P1 on
  the engine's steps, P2 (``edges_avail``) and P6 (``step``), with free fallback and
  the progressive row.
* The position-order scan is not proved equivalent to the scan it
  replaced (Section 4): the check of the final queue at *N* = 6 timed out
  with ``smtbmc yices`` and ``abc pdr``. The scan lemmas prove what the
  budget needs from it with the extrema up to 1023, the range that
  ``budget_engine_0`` to ``budget_engine_3`` assert.
* P2 is proved on the availability interface alone (``edges_avail``)
  under the grant rules of ``requests_grant`` and the count range of
  ``count_range`` (Section 4.1). ``requests_grant`` proves the grant rules
  on the engine as the full harness drives it, with the count at 3, not on
  the engine with free requests, and ``count_range`` proves the range at
  the formal size only. The proof uses one progressive row of three wired
  sub-entries with a reset count of 3; other wired counts, reset counts and
  several rows are not proved.
* P5 over the restated class of Section 6 (*T* + 9 x *Q* <= 39) is not
  proved: ``latency_bound`` (k-induction) and ``latency_bound_pdr`` (PDR)
  are undecided, and ``latency_protocol``, which proves their
  assumptions, did not finish. No threshold was found for which
  every request of the wider class meets 48 cycles (Section 6).
* P5 does not hold over the class of Section 7.12. The two-request case
  of Section 6 breaks it at an aging threshold of 39 (``latency_pair``,
  ``starved_pair``), so the unbounded proof that was planned cannot exist
  for the class as it stands. ``latency`` itself, with the configuration
  free, stays undecided: ``abc bmc3`` found no counterexample to depth 50
  in the round before, and frame 51 did not finish in 20 minutes. The
  latency tasks have no progressive row, no freeze and no fallback,
  although the class of Section 7.12 includes the progressive row and the
  fallback budgets. A wider class cannot remove the counterexample.
* B2 with every order, the level and the aging threshold free is decided
  by ``b2_free`` on the engine alone, to depth 61, with the request
  protocol that ``b2_protocol`` proves on the full B2 harness (Section 7).
  That the engine takes the same inputs in both tops is argued from the
  two top files. Only R at module 0 is run with every order free;
  ``b2_last`` runs R at module 10 in identity order only.
* The commit hold and the commit swap are tied off. Freeze and fallback are
  free inputs, not the droop loop itself, and the activity monitors are
  replaced by free demand, idle and hint.
* In the full harness the progressive row has the count 3 on one module.
  The count is programmable only in ``edges_avail``, ``edges_cover`` and
  the ``props`` test of ``formal_sim``. ``FREE_SUB_COUNT`` of the full
  harness is not set by any task, and its model takes a new count whenever
  its position is 0, which is not the load rule of Section 10.1 of the
  interface specification.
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
