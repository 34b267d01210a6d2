==========================================
ballet-DIDT di/dt governor: interface
==========================================

1. Design
=========

The governor sits beside one compute cluster and decides, every cycle, which
of its gateable modules may start or stop their clocks. Each module draws
current from one to four power-pin domains. A domain admits clock-gating
transitions only while the signed sum of their weights stays inside the
domain's per-cycle budgets and its 8-cycle window budgets. A transition is
charged as the range of current it can draw, which is wider than one weight
while another domain may still refuse it or when it switches part of a
progressive module, so the current step at every pin group is bounded by
construction.

Demand and predecode hints from the cluster ask for modules to wake, and decay
counters ask for idle modules to gate off. Every pending transition passes a
request register and a two-stage admission engine (S1 and S2) that grants it
atomically in all domains of its module. The availability interface then
drives the clock enable to the module's ICG and the available flag to issue
select. A droop loop per domain throttles issue and freezes admission when
the domain's droop sensor reports a sag. Software programs the block through
an APB4 slave.

The block diagram below shows the units and the main signals between them.

::

   access_i -> activity monitors --+ demand, idle expiry
   hint_i ---> preemptive path ----+ wake hints, bypass
                                   v
                      request formation <---- progressive sequencer
                                   | request register (module, direction)
                                   v
              +------- domain admission engine --------+
              | S1  per-domain scan and budget checks  |<-- freeze, fallback
              | S2  atomic grant, window history, aging|    (droop loop <-- sensor_*_i)
              +-------------------+--------------------+
                                  v grants
                      availability interface --> clk_en_o, sub_clk_en_o, available_o
   APB4 <--> configuration and telemetry --> irq_o

All figures are in cycles of ``clk_i``. A cycle *t* is the interval that ends
with a rising edge. A registered output changes at the start of a cycle and
holds through it. "Cycle *t* + 1" is the cycle after *t*.

2. Parameters and builds
========================

The top level ``bdt_top`` takes the parameters below. The floorplan table and
the progressive map are build-time constants of the package ``bdt_pkg``.

.. list-table:: Top-level parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_MODULES``
     - 64
     - Gateable modules
   * - ``NUM_DOMAINS``
     - 16
     - Power-pin domains
   * - ``NUM_ENTRIES``
     - 12
     - Candidate entries per domain queue
   * - ``NUM_PROGRESSIVE``
     - 5
     - Progressive modules (rows of ``sub_clk_en_o``)
   * - ``FLOORPLAN``
     - ``DefaultFloorplan``
     - Candidate table, domain by entry
   * - ``PROGRESSIVE_MAP``
     - ``DefaultProgressiveMap``
     - Module and largest sub-entry count of each progressive module
   * - ``RESET_CONFIG``
     - ``default_config(FLOORPLAN, PROGRESSIVE_EN, PROGRESSIVE_MAP)``
     - Active configuration after reset
   * - ``PREEMPT_EN``
     - 1
     - Preemptive wake path present
   * - ``PROGRESSIVE_EN``
     - 1
     - Progressive sequencer present
   * - ``DROOP_EN``
     - 1
     - Droop loop present

Two builds are shipped: the full build with all three options at 1, and the
reduced build with all three at 0. The formal build uses 4 domains, 6
entries, 11 modules and ``FormalFloorplan``. The layout top
``bdt_layout_top`` is the full build at 4 domains, 12 entries, 19 modules
and 2 progressive rows, with ``LayoutFloorplan`` and
``LayoutProgressiveMap``.

2.1 Floorplan table
-------------------

Each module lies in one to four domains. A domain's candidate entries are its
modules in ascending module number, entry 0 first. The default table places
the 64 modules on a 4 by 4 grid of pin domains (domain = 4 x row + column).

.. list-table:: Default floorplan, candidates of each domain
   :header-rows: 1

   * - Domain
     - Modules at entries 0, 1, 2 and on
   * - 0
     - 22 36 37 45 48 59 60 62
   * - 1
     - 23 36 37 43 45 47 60 63
   * - 2
     - 38 43 44 46 47 61 63
   * - 3
     - 38 44 46 48 58 59 61 62
   * - 4
     - 0 4 7 8 12 36 37 41 45 48 49
   * - 5
     - 1 4 5 9 45 47 49
   * - 6
     - 2 5 6 10 46 47 50
   * - 7
     - 3 6 7 11 13 38 42 46 48 50
   * - 8
     - 12 14 18 21 30 34 39 41 49 56
   * - 9
     - 15 18 19 31 39 49 51 52 54
   * - 10
     - 16 19 20 32 40 50 51 53 55
   * - 11
     - 13 17 20 21 33 35 40 42 50 57
   * - 12
     - 24 28 30 34 39 41 56 60 62
   * - 13
     - 25 28 31 34 39 51 54 60 63
   * - 14
     - 26 29 32 35 40 51 55 61 63
   * - 15
     - 27 29 33 35 40 42 57 61 62

The modules are, in module-number order: integer ALUs 0 to 7, multipliers 8
to 11, dividers 12 and 13, floating-point units 14 to 21, branch units 22 and
23, address generators 24 to 29, load/store units 30 to 33, data TLBs 34 and
35, the instruction TLB 36, instruction-cache banks 37 and 38, data-cache
banks 39 to 42, the branch predictor 43, the BTB 44, integer register-file
slices 45 to 48, floating-point register-file slices 49 and 50, the vector
register file 51, vector lanes 52 to 57, the crypto unit 58, the prefetcher 59
and L2 banks 60 to 63. There are 21 modules in one domain, 23 in two, 7 in
three and 13 in four.

The progressive modules are the L2 banks 60 to 63 with six sub-entries each
and the vector register file 51 with four, in that order as rows 0 to 4 of
``sub_clk_en_o``. The count in the map is the module's number of sub-clocks
and the largest count software may program. The count in use is a field of
the configuration, reset to the map's count and changed through a commit
(Section 11.2.5).

The formal table has 11 modules in 4 domains of at most 6 entries.

.. list-table:: Formal floorplan
   :header-rows: 1

   * - Domain
     - Modules at entries 0, 1, 2 and on
   * - 0
     - 0 1 6 8 9
   * - 1
     - 2 3 6 8 9 10
   * - 2
     - 4 7 8 9
   * - 3
     - 5 7 9 10

The layout top places its modules as below.

.. list-table:: Layout floorplan
   :header-rows: 1

   * - Domain
     - Modules at entries 0, 1, 2 and on
   * - 0
     - 0 4 7 8 10 11 12 13 14 15 16 18
   * - 1
     - 1 4 5 8 9 11 12 13 14 15 17 18
   * - 2
     - 2 5 6 8 9 10 12 13 14 15 16 18
   * - 3
     - 3 6 7 9 10 11 12 13 14 15 17 18

The progressive map of the layout top holds module 15 with six sub-entries
as row 0 and module 18 with four as row 1. The layout top takes the default
weights of Section 11.3 by module number, so modules 15 and 18 (FPUs in that
table) step 8 per sub-entry.

3. Ports
========

Every input is sampled at the rising edge of ``clk_i`` and every output comes
from a register, except ``prdata_o``, ``pready_o`` and ``pslverr_o`` (Section
11). *M* is ``NUM_MODULES``, *D* is ``NUM_DOMAINS`` and *P* is
``NUM_PROGRESSIVE``.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Cluster clock, 533 MHz
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asserted asynchronously, released synchronously
   * - ``access_i``
     - in
     - *M*
     - Demand per module, a level (Section 6.1)
   * - ``hint_i``
     - in
     - *M*
     - Predecode wake hint per module (Section 8)
   * - ``clk_en_o``
     - out
     - *M*
     - Clock enable to each module's ICG
   * - ``sub_clk_en_o``
     - out
     - *P* x 8
     - Clock enables of the sub-clocks of each progressive module
   * - ``available_o``
     - out
     - *M*
     - Module may be issued to
   * - ``sensor_code_i``
     - in
     - *D* x 8
     - Droop sensor code per domain
   * - ``sensor_valid_i``
     - in
     - *D*
     - Sensor code valid this cycle
   * - ``sensor_parity_i``
     - in
     - *D*
     - Even parity over the code and this bit
   * - ``throttle_o``
     - out
     - *D* x 2
     - Issue throttle per domain: 0 none, 1 light, 2 heavy
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored (Section 11)
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, any enabled sticky flag

4. Reset
========

``rst_ni`` is the only reset and covers the whole block, including the APB4
slave. While it is low every module is OFF, ``clk_en_o``, ``sub_clk_en_o``
and ``available_o`` are low, ``throttle_o`` is none, no request is pending,
both window histories are zero, every flag and counter is clear, ``pready_o`` is
low, and the active and shadow configurations hold ``RESET_CONFIG``
(Section 11.7). An APB transfer is accepted from the first cycle after
``rst_ni`` rises (Section 11.1). Demand and hints seen in that first cycle
are acted on as in any other cycle.

Reset is outside the budget guarantee. Asserting ``rst_ni`` drops every
clock enable in one cycle, and budget checkers restart from an empty history
when it is released.

5. Gating states and availability
=================================

5.1 States
----------

Every module is in one of four gating states. A module leaves reset in OFF.
Transitions into OFF happen only on a grant, and so do transitions into
WAKING, except that a progressive module whose walk down is reversed
re-enters WAKING from PARKING (Section 10.3). The table gives the states of a
module that gates as a single entry.

.. list-table:: Gating states
   :header-rows: 1

   * - State
     - ``clk_en_o``
     - ``available_o``
     - Next state
   * - OFF
     - 0
     - 0
     - WAKING on an ON grant
   * - WAKING
     - 1
     - 0
     - ON when the settle count ends
   * - ON
     - 1
     - 1
     - PARKING on idle expiry without wake
   * - PARKING
     - 1
     - 0
     - OFF on an OFF grant, ON on wake when the OFF is neither registered nor in flight

5.2 Cycle rules
---------------

The rules below use, in cycle *t*, the registered state, the request register
``req(t)``, the in-flight set of Section 7.7 and the S2 grant of cycle *t*.
The next state is written at the end of *t*. They apply to every module that
gates as a single entry. A progressive module follows Section 10.3, whose
rules reduce to these for an effective sub-entry count of 1.

* ``wake(t)`` is ``demand(t)`` (Section 6.1) or ``hint(t)`` (Section 8).
  Without the preemptive path ``hint(t)`` is 0.
* OFF goes to WAKING when S2 grants the module ON in *t*. The settle count is
  loaded with the module's ``settle`` field, or 1 where the field is 0.
* WAKING counts down by one per cycle and goes to ON at the end of the cycle
  in which the count is 1.
* ON goes to PARKING when ``idle(t)`` (Section 6.2) holds and ``wake(t)``
  does not.
* PARKING goes to OFF when S2 grants the module OFF in *t*. Otherwise it goes
  to ON when ``wake(t)`` or the wake latch holds, ``req(t)`` does not hold the
  module's OFF, and the module is not in flight in *t*.
* The wake latch of a module is set in a cycle where ``wake(t)`` holds and the
  next state is OFF or PARKING. It is cleared when the next state is WAKING or
  ON. A wake is never withdrawn before its grant.

``clk_en_o`` is high from the cycle after the state leaves OFF to the cycle in
which it returns to OFF. ``available_o`` is high exactly while the state is ON.
Both are registered, so both change at the start of the cycle after the state
change.

5.3 Timing that follows
-----------------------

* An ON grant in S2 cycle *g* raises ``clk_en_o`` in *g* + 1 and
  ``available_o`` in *g* + 1 + *S*, with *S* the settle field (0 counts as 1).
  ``available_o`` is therefore never high while the clock is off or settling.
  For a progressive module *g* is the grant of the last sub-entry
  (Section 10.5).
* Idle expiry in cycle *t* lowers ``available_o`` in *t* + 1. The OFF request
  is registered in *t* + 2, S1 can accept it in *t* + 2, S2 can grant it in
  *t* + 3, and ``clk_en_o`` falls in *t* + 4 at the earliest. Available is low
  for at least three cycles before the clock stops.
* A wake in PARKING while the OFF is registered or in flight does not return
  the module to ON. The OFF request is dropped from the next request register.
  If S1 has already accepted it, the OFF completes and an ON request follows
  from the wake latch.

5.4 Sub-clock enables
---------------------

Row *r* of ``sub_clk_en_o`` belongs to the module in row *r* of the
progressive map (Section 10.1). Bit *k* of the row is the sub-clock enable of
sub-entry *k*. *P* is the wired count of the row and *c* the effective count
of its module (Section 10.1). The source of each bit is given below.

.. list-table:: Source of sub_clk_en_o[r][k]
   :header-rows: 1

   * - Build and row
     - Bit *k* below *P*
     - Bit *k* at or above *P*
   * - ``PROGRESSIVE_EN`` = 1, *P* of 2 or more
     - High exactly while the sequence position is above the smaller of *k*
       and *c* - 1 (Section 10.5)
     - 0
   * - ``PROGRESSIVE_EN`` = 1, *P* = 1
     - ``clk_en_o`` of the module
     - 0
   * - ``PROGRESSIVE_EN`` = 0, *P* of 1 or more
     - ``clk_en_o`` of the module
     - 0
   * - Unused row (Section 10.1)
     - 0
     - 0

With *c* = 1 every bit below *P* of a sequenced row also equals ``clk_en_o``.
Every bit is registered, so it changes at the start of the cycle after the
grant that switches it.

6. Activity monitors
====================

6.1 Demand
----------

``access_i[m]`` is a demand level. The cluster raises it when work needs
module *m*, before that work issues, and holds it until the module is
available and the work is done. It may stay high while the module is busy.
A single-cycle pulse is a valid demand only with a ``deglitch`` field of 0.

``demand(t)`` holds when ``access_i[m]`` has been high in cycles *t* - *G*
through *t*, with *G* the module's ``deglitch`` field (0 to 3). Cycles in
which ``rst_ni`` is low count as ``access_i`` low.

6.2 Idle expiry
---------------

The idle threshold *T* is the module's 10-bit ``idle_threshold`` field. Every
value from 4 to 1023 is legal, and a smaller value acts as 4. The decay counter of a module is reloaded with
*T* - 1 in every cycle in which ``access_i[m]`` is high (raw, before
deglitch). In any other cycle it counts down by one towards zero, unless the
module is flagged. After reset it is zero.

The residency counter is loaded with the ``residency`` field in every cycle
in which ``available_o[m]`` is low, and counts down by one towards zero in
every cycle in which it is high.

``idle(t)`` holds when both counters are zero and the module is not flagged.
With access last high in cycle *a*, and the module available since at least
*R* cycles, ``idle`` first holds in cycle *a* + *T*. The residency *R* is the
hysteresis of the monitor: a module that has just become available is never
parked before it has been available for *R* cycles, whatever *T* is.

6.3 Chatter and stuck detection
-------------------------------

A falling edge of ``access_i[m]`` (high in *t* - 1, low in *t*) in a cycle in
which ``available_o[m]`` is low withdraws a demand before the module could be
used. The chatter count counts such edges and is cleared in every cycle in
which ``available_o[m]`` is high. The count saturates at 15. The module is
flagged as chattering at the end of every cycle with a counted edge after
which the count is at least ``chatter_limit``. A limit of 0 disables the
check.

The stuck check counts in ticks of one prescaler shared by every monitor.
The prescaler is a free-running counter of 2^12 cycles that starts when
``rst_ni`` rises. Its tick is high in cycle 4096 x *k* for every *k* of 1 or
more, with cycle 0 the first cycle in which ``rst_ni`` is high. The stuck
count counts the ticks that fall in cycles with ``access_i[m]`` high,
saturates at 255, and is cleared in every cycle in which ``access_i[m]`` is
low. The module is flagged as stuck at the end of every cycle in which
``access_i[m]`` is high and the count, after its update in that cycle, is at
least the 8-bit ``stuck_limit`` field *L*. A limit of 0 disables the check.

Let ``access_i[m]`` rise in cycle *r* and let the first tick at or after *r*
fall in cycle *r* + *p*, with *p* from 0 to 4095. A line that stays high is
flagged at the end of cycle *r* + (*L* - 1) x 4096 + *p*, and the flag reads 1
from the next cycle. The flag therefore comes (*L* - 1) x 4096 + 1 to
*L* x 4096 cycles after the rise, and the tick phase decides where in that
range. A line high for (*L* - 1) x 4096 cycles or fewer is never flagged, and
a line high for *L* x 4096 cycles or more always is. The resolution is one
tick of 4096 cycles. The table below gives the range for some limits.

.. list-table:: Cycles from the rise of ``access_i[m]`` to the stuck flag
   :header-rows: 1

   * - ``stuck_limit``
     - Earliest
     - Latest
     - Latest at 533 MHz
   * - 1
     - 1
     - 4,096
     - 7.7 us
   * - 2
     - 4,097
     - 8,192
     - 15.4 us
   * - 128 (reset value)
     - 520,193
     - 524,288
     - 0.98 ms
   * - 255
     - 1,040,385
     - 1,044,480
     - 1.96 ms

The set condition is evaluated in every cycle. A limit lowered to or below
the count of a line that is still high flags the module at the end of that
cycle, and a clear has no effect while the line stays high with the count at
or above the limit.

A flagged module's decay counter holds and ``idle`` stays low, so the module
stays in its state. Demand still wakes a flagged module. Flags are sticky
until software clears them (Section 11).

7. Admission
============

7.1 Pipeline
------------

Admission is a pipeline of a request register and two stages.

.. list-table:: Transition pipeline
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - *t*
     - Request
     - Next request of each module formed from its next gating state and registered
   * - *t* + 1
     - S1
     - Each domain scans, checks budgets and registers its accept bits and their directions
   * - *t* + 2
     - S2
     - Each module accepted by all its enabled domains is granted; history, ages and heads update
   * - *t* + 3
     - Output
     - ``clk_en_o`` changes; this is the cycle charged against the budgets

7.2 Request formation
---------------------

In every cycle the next request of each module is formed from its next gating
state and next wake latch (Section 5.2):

* next state OFF with the wake latch set: ON request;
* current and next state PARKING with the wake latch clear: OFF request;
* otherwise no request.

Because it uses the next state, a transition that S2 grants in cycle *t* is
not in ``req(t + 1)``. The OFF request waits for the first cycle spent in
PARKING, so ``available_o`` is already low when it is registered. A request carries only its module and direction.

7.3 Entries, weights and classes
--------------------------------

Entry *e* of domain *d* is a candidate when the floorplan holds a module there
and the entry's enable bit is set. The enable bit of an entry of a
progressive module of the full build is its effective enable (Section 10.1),
and that of every other entry is the one in the active set. A module's enabled domains are the domains
in which its entry is enabled. A candidate is **pending** in cycle *t* when its
module has a request in ``req(t)`` and is not in flight in *t*.

A pending entry is **certain** when its module has exactly one enabled domain
and is not a sequenced module (Section 10.1), and **shared** otherwise. An
entry of a sequenced module is shared at every count and with any number of
enabled domains, because its weight is only required to cover the largest of
its steps (Section 10.8), so the real current of a step is known only up to
that weight. With *w* the entry's weight in that
domain, its contribution to the domain's bounds is given below. The weight of an entry
is its weight in the active set, except for a progressive module of the full
build, whose entries carry its effective weights (Sections 10.1 and 10.8).

.. list-table:: Interval contribution of a pending entry
   :header-rows: 1

   * - Class
     - Direction
     - Upper bound
     - Lower bound
   * - certain
     - ON
     - +w
     - +w
   * - certain
     - OFF
     - -w
     - -w
   * - shared
     - ON
     - +w
     - 0
   * - shared
     - OFF
     - 0
     - -w

Whatever subset of accepted shared entries is finally granted, and whatever
the size of a progressive step, the domain's real step lies between the two
bounds.

7.4 Scan order
--------------

The active configuration gives each domain a queue order, ``order[p]`` for
positions *p* = 0 to ``NUM_ENTRIES`` - 1, which names the entry at each
position, and two head pointers, one for certain and one for shared entries,
both positions. Heads are 0 after reset.

In a cycle without an urgent module in the domain (Section 7.9) the scan
visits:

1. the positions from the certain head upward, wrapping once through all
   ``NUM_ENTRIES`` positions, taking the pending certain entries;
2. then the positions from the shared head upward, wrapping once, taking the
   pending shared entries.

In a cycle with an urgent module *u* in the domain, the scan visits *u*'s
entry alone, and only if it is pending.

7.5 Checks
----------

For the *k*-th visited entry, let *U(k)* and *L(k)* be the sums of the upper
and lower contributions of visited entries 1 through *k*. Entry *k* passes
when all of these hold:

* *U(k)* <= ``up``
* *L(k)* >= -``down``
* *U(k)* + *SU* <= ``window_up``
* *L(k)* + *SL* >= -``window_down``

The budgets are the domain's normal set, or its fallback set while the
domain is on fallback (Section 7.10). *SU* and *SL* are
the worst window suffixes of Section 7.6.

Acceptance stops at the first visited entry that fails. Every visited entry
before it is accepted and none after it. Nothing is accepted in a cycle in
which the domain is frozen or the commit hold is set.

7.6 Window history
------------------

S2 cycle *c* gives the domain an upper step *hU(c)* and a lower step
*hL(c)*, summed over the modules that S2 grants in *c* with an enabled entry
in the domain, each with its entry's weight *w*:

.. list-table:: Contribution of a granted module to the steps
   :header-rows: 1

   * - Module
     - Direction
     - *hU*
     - *hL*
   * - not sequenced
     - ON
     - +w
     - +w
   * - not sequenced
     - OFF
     - -w
     - -w
   * - sequenced (Section 10.1)
     - ON
     - +w
     - 0
   * - sequenced (Section 10.1)
     - OFF
     - 0
     - -w

A granted module that is not sequenced switches its whole current in every
enabled domain, so its step is exact once granted. A step of a sequenced
module switches one sub-entry or, in the last step, *P* - *c* + 1 of them
(Section 10.2), and its weight only bounds the largest, so only its range is
known. The real step of the domain in *c* lies in *hL(c)* to *hU(c)*, and the
windows charged against the budgets are any 8 consecutive values of *hU* on
the upper side and of *hL* on the lower side. In a domain without an enabled
entry of a sequenced module both steps equal the exact step *h(c)*, the
signed sum of the weights of the modules granted in *c*.

When S1 runs in cycle *t*, the steps *hU(t)* and *hL(t)* that S2 makes in the
same cycle are already fixed by registered state (the accept bits of every
domain from *t* - 1, the accepted directions and the registered freeze), so
S1 uses them exactly, with the older steps back to *t* - 6. Let *EU(i)* be
the sum of the last *i* of the upper steps *hU(t)*, *hU(t - 1)*, and so on,
and *EL(i)* the same sum of the lower steps, with *EU(0)* = *EL(0)* = 0.
Then:

* *SU* = max over *i* = 0 to 7 of *EU(i)*
* *SL* = min over *i* = 0 to 7 of *EL(i)*

A new step accepted in cycle *t* is granted in S2 cycle *t* + 1, so every
window that contains it holds at most seven older steps, those of *t* back to
*t* - 6. Checking only the sum of the last seven steps would be wrong,
because an OFF step followed by two ON steps passes that check while a later
window holds both ON steps.

An accepted entry of a shared module counts in a domain's checks only once
S2 grants it. A module that one domain accepted and another refused leaves
no trace in either domain, so its domains never drift into accepting it in
alternate cycles (design review, finding V1).

7.7 In flight and S2
--------------------

A module is **in flight** in cycle *t* when every one of its enabled domains
accepted it in *t* - 1. An in-flight module is never pending, so it cannot be
accepted twice.

In S2 cycle *t*, a module is granted when every one of its enabled domains
accepted it in *t* - 1 and none of them is frozen in *t*. The grant applies in
all of its domains in the same cycle or not at all, in the direction of the
request that S1 accepted. A request that changes or disappears after S1
accepted it does not cancel the grant.

7.8 Head pointers
-----------------

At the end of an S1 cycle in which the domain is not frozen, not held and has
no urgent module, each head is updated:

* if the scan stopped at an entry of that group, the head moves to that
  entry's position;
* otherwise, if any entry of the group was accepted, the head moves to the
  position after the last accepted entry of the group, wrapping to 0;
* otherwise the head is unchanged.

7.9 Aging and urgency
---------------------

The age of a request is the number of cycles before *t* in which the module
has held a request of the same direction in the request register without a
break, saturating at 255. It is 0 in the first cycle the request is
registered.

A request is **eligible** in cycle *t* when its age is at least the
``aging_threshold`` field, the module is not in flight in *t*, and none of
its enabled domains is frozen in *t*. Requests are ordered by age, the larger
age first, and then by module number, the smaller first. Each domain's
**urgent candidate** is its first eligible module in this order. A module
that is the urgent candidate of every one of its enabled domains in cycle *t*
is **urgent** in cycle *t* + 1. In that cycle each of its domains scans its
entry alone.

The globally first eligible request is always urgent one cycle later, and
urgent modules whose domains are disjoint progress in parallel.

7.10 Freeze, fallback and hold
------------------------------

Each domain has a freeze input from its droop loop and a fallback input,
both registered inside the admission engine, so a change in cycle *t* acts
from cycle *t* + 1. A frozen domain accepts nothing in either direction, S2
grants nothing that touches it, and its requests are not eligible for
urgency. The fallback input selects the fallback budget set for S1's checks.
A step is always charged against the set that S1 used to accept it, so a
fallback that arrives while a step is in flight does not apply to that step.

The commit hold (Section 11.4) stops every domain's S1 from accepting, and
blocks the bypass.

7.11 Idle-domain bypass
-----------------------

A lone hint in an idle domain skips the request register and the scan. In
each cycle *t* - 1, every domain registers, per entry, a **fit** bit that
holds when the entry is a candidate, the domain is not frozen, not on
fallback and not held, the entry's weight (Section 7.3) is at most ``up``,
the weight plus *SU* of cycle *t* - 1 is at most ``window_up``, and the
module's contribution to *hL* of an ON step (Section 7.6, the weight or 0 for
a sequenced module) plus *SL* of cycle *t* - 1 is at least minus
``window_down``, with *SU* taken with *hU(t - 1)* and *SL* with
*hL(t - 1)*. The bypass also needs an empty S2 in the domain, so both
steps of cycle *t* are 0 and the windows of cycle *t* are covered by *SU* and
*SL* of cycle *t* - 1. The lower check fails only when the history is deeper
than the normal ``window_down`` allows, which a fallback set with a larger
``window_down`` can leave behind, and the scan of Section 7.5 refuses the
same step then.

A hinted module qualifies in cycle *t* when ``hint(t)`` holds, it is OFF, it
has no request in ``req(t)``, it is not in flight, and in each of its enabled
domains: the fit bit of its entry is set, the domain is not frozen, not on
fallback, not held and has no urgent module in *t*, no candidate of the domain has a request in
``req(t)``, and no module of the domain was accepted by the domain in
*t* - 1. A qualifying module that is the only qualifying module in each of its
enabled domains is accepted in all of them in cycle *t*, as if by S1. S2 grants it in
*t* + 1 and ``clk_en_o`` rises in *t* + 2.

The fit bits are computed from registered state one cycle ahead, so the path
from ``hint_i`` is a few gates to the accept register.

A progressive module of the full build can load a new effective pair at the
end of cycle *t* - 1 (Section 10.1), so each of its entries registers a
second fit bit in *t* - 1, computed in the same way with the entry's enable
and weight in the active set of *t* - 1, which are the ones the module loads.
In cycle *t* the entry uses the second bit when the module's pair changed at
the end of *t* - 1 and the first bit otherwise. The selection is a registered
flag per module, so the path from ``hint_i`` is unchanged, and the bypass
qualifies a module under the pair in force in *t* in every cycle.

7.12 Grant latency
------------------

Let *T* be ``aging_threshold``. A request runs from the first cycle *a* in
which its module holds it in the request register to its grant. A withdrawal
by its own module ends it, and the module's next request starts with age 0.
Its age reaches *T* in *a* + *T*, and from then every request ahead of it in
the aging order is eligible unless a domain of its module is frozen. Let *Q*
be the number of requests ahead of it in that order (a larger age, or the
same age and a smaller module number) that are eligible in cycle *a* + *T*.
Later requests come after it and join them only through the age limit
below.

An urgent module's domains admit nothing else. Their last non-zero step is
the one S2 makes in the first urgent cycle *u*, so after at most six further
steps the window histories hold only zeros and the module is accepted by
cycle *u* + 7 and granted by *u* + 8, because every weight fits every budget
alone. The next request in the order is eligible and urgent one cycle later.
This gives the bound

    grant cycle <= *a* + *T* + 9 + 9 x *Q*

with ``clk_en_o`` changing one cycle after the grant and the request
registered one cycle after the demand. Most requests are granted far sooner,
because every domain without an urgent module keeps scanning.

The bound holds unless one of the following occurs between *a* and the
grant:

* a commit (Section 11.4), whose hold stops every scan and whose swap may
  change the weights and the orders;
* a write to ``AGING``, which changes *T*;
* a freeze of an enabled domain of the module, which stops its scans and
  its eligibility;
* a freeze that starts or ends in an enabled domain of a module whose
  request is ahead of it, while that request is open;
* a cycle in which an enabled domain of the module, or of a request ahead
  of it, reloads its scan order after a progressive module loads a pair
  (Sections 10.8 and 11.4), which adds at most one cycle.

A domain that stays frozen through the whole interval only takes the
requests of its modules out of the order, and they are not counted in *Q*.
A freeze that ends puts such a request back ahead of it, and a freeze that
starts can stop an urgent module after part of its slot, so that the module
needs a second slot later. A sensor fault only selects the fallback budgets,
which every enabled weight fits alone (Section 11.4, codes 4 and 7), so the urgent
slot is as above. A fault matters only through the freeze that it lifts or
that its clear restores.

A withdrawal by another module never delays a request. A request ahead that
is withdrawn is no longer eligible, so the next request in the order becomes
the urgent candidate in that cycle and is urgent one cycle later, and the
withdrawn request has used no more than its own slot. If S1 accepted it
before the withdrawal, it is granted anyway (Section 7.7). The module's next
request starts with age 0 and comes after. A withdrawal of a later request
changes nothing ahead of it.

Ages saturate at 255. A request registered after *a* by a module of a
smaller number that reaches age 255 while the request still waits is ahead
of it from then on. It becomes urgent in the middle of another module's
slot and ends that slot early, so each such request adds two slots, 18
cycles, to the bound. This needs a wait of more than 255 cycles, so it
matters only when *T* + 9 + 9 x *Q* is above 255.

The formal build targets a bound of 48 cycles from request to grant over the
following class: the formal floorplan, every weight, budget, enable and
queue order free within the validation rules of Section 11.4 (shared
modules included), the fallback budgets selected freely in every cycle,
every module requesting at most once in the interval (each step of the
progressive row being one request), and no freeze, commit, scan reload, ``AGING`` write
or withdrawn request.

No aging threshold is known for which every request of this class meets
the target. With every weight at its budgets each grant closes its domains
for a window, so up to five requests ahead of a request in a domain of six
entries are served one window apart, and *Q* can reach 10. A request with
nothing eligible ahead of it needs *T* <= 39, and two shared modules
registered in the same cycle and kept out by certain modules until the
first is urgent leave the second waiting past 48 cycles at *T* = 39
(formal verification document, Section 6). At *T* = 0 a request of module 6 has
been seen waiting exactly 48 cycles behind five requests served one window
apart, and a wait past 48 cycles at *T* = 0 is argued but not shown
(formal verification document, Section 6).

The class is therefore restated per request, as the bound requires: the
target applies to a request for which *T* + 9 x *Q* <= 39, with *Q* taken
in cycle *a* + *T*. A lone request is in the class for *T* up to 39, one
with a request ahead of it for *T* up to 30, and one with four ahead for
*T* up to 3. The formal proof of this restated class is open (formal
verification document, Section 9).

The review's shared-module case B2 has two domains of six entries with every
weight at its budgets and needs at least 41 cycles in the best order,
because each domain admits one weight per window. The engine grants every
request of the case within those 41 cycles in every queue order, at every
level and aging threshold, with the shared module numbered first (formal
verification document, Section 7).

8. Preemptive wake path
=======================

A hint for module *m* is a predecode prediction that its work will issue
soon. A qualified hint ``hint(t)`` reloads the module's decay counter, cancels
an OFF that is not yet registered or in flight (as a wake in PARKING does)
and raises a wake for an OFF module with no deglitch. A lone hint in an idle
domain uses the bypass of Section 7.11.

``hint(t)`` is ``hint_i[m]`` in cycle *t* while the module's stuck flag is
clear. A hint high for more than 256 consecutive cycles is stuck. The flag is
set at the end of every cycle from the 257th consecutive cycle with the hint
high, so a clear acts only once the hint has fallen. The hint of the 257th
cycle still acts, and the hint is masked from the next cycle on. The flag is
sticky, masks the hint until software clears it, and raises the interrupt
when enabled. With ``PREEMPT_EN`` = 0 the hints are ignored.

9. Droop loop
=============

Each domain has its own droop loop, built as one ``bdt_droop`` instance with
its own sensor ports, filter, counters and fault flags. The configuration of
Section 9.5 is shared by every domain. The loop of domain *d* takes
``sensor_code_i[d]``, ``sensor_valid_i[d]`` and ``sensor_parity_i[d]``,
drives ``throttle_o[d]``, and drives the freeze and fallback inputs of domain
*d* in the admission engine (Section 7.10). Its fault flags are reported to
the configuration unit (``SENSOR_FAULT`` and interrupt bit 4 of Section 11).

9.1 Samples
-----------

The sample of cycle *t* is the code, valid bit and parity bit on the sensor
ports in cycle *t*. A sample with the valid bit low is ignored, except by the
missing count of Section 9.3. A valid sample falls in exactly one of the
classes below, which are tested in the order of the table. A sample with bad
parity therefore raises only the parity fault, whatever its code.

.. list-table:: Classes of a valid sample
   :header-rows: 1

   * - Class
     - Condition
     - Filter
     - Fault raised
   * - Bad parity
     - The XOR of the eight code bits and the parity bit is 1
     - Discarded
     - ``parity``
   * - Above range
     - Code greater than ``range_high``
     - Discarded
     - ``above``
   * - Below range
     - Code less than ``range_low``
     - Enters as code 0
     - ``below``
   * - In range
     - Any other code
     - Enters as its code
     - None

A below-range or in-range sample is **usable**. Each usable sample shifts its
filter code into the filter, which holds the filter codes of the last three
usable samples. The filter output is the **median** of the three. Every
usable sample forms one new median, and only new medians advance the runs of
Section 9.2. Discarded samples and cycles without a valid sample leave the
filter and the runs unchanged.

9.2 Throttle and freeze
-----------------------

A median at or below ``heavy_threshold`` is a **heavy crossing**. A median at
or below ``light_threshold``, or any heavy crossing, is a **light crossing**.
Each level has a crossing run that counts consecutive crossing medians of
that level and saturates at 7. A crossing median adds one to the run, and any
other new median sets it to zero.

The throttle level is none, light or heavy (``throttle_e``). With each new
median, after the runs have been updated, the loop takes the first rule
below that applies:

1. **Rise.** The target is heavy if the heavy run is at least
   ``persistence``, else light if the light run is at least ``persistence``,
   else none. When the target is above the level, the level becomes the
   target and the release run is set to zero. A level can therefore rise
   from none straight to heavy.
2. **Release.** When the level is above none, no fault flag is set, and the
   median is greater than the level's threshold plus ``hysteresis`` (a 9-bit
   sum), the release run adds one. When the result is at least
   ``release_count``, the level falls by one step and the release run is set
   to zero.
3. Otherwise the release run is set to zero.

A level above none is therefore held until ``release_count`` consecutive
medians have stayed above its release point, and a fall from heavy to light
starts a new release run before light can fall to none. The release run is
also set to zero in every cycle in which any fault flag is set, so the level
never falls while the domain is faulty and a fall after a clear needs
``release_count`` new medians.

``throttle_o`` shows the level. The domain is frozen while the level is above
none and no fault flag is set (Section 9.3). The freeze output is a function
of registers, and the admission engine registers it again, so S1 sees the
freeze one cycle after ``throttle_o`` rises.

The noise model for the throttle figures is: valid samples every cycle,
uniform noise of plus or minus 3 LSB around the nominal code, one-sample
spikes at a rate of one in 1,000 with codes inside ``range_low`` to
``range_high``, and droops whose delivered samples lie deeper than the
threshold by more than the noise. A sample outside the range is a fault
(Section 9.3), not noise. A spike that lands on a droop sample shortens the
droop as delivered.

9.3 Faults and fallback
-----------------------

Each domain has five sticky fault flags, one per kind (``sensor_fault_t``).
The table gives the condition that sets each flag.

.. list-table:: Fault kinds
   :header-rows: 1

   * - Flag
     - Set at the end of a cycle in which
   * - ``parity``
     - The sample is valid and has bad parity
   * - ``above``
     - The sample is valid, has good parity and its code is above range
   * - ``below``
     - The sample is valid, has good parity and its code is below range
   * - ``stuck``
     - ``stuck_count`` is not 0 and the stuck run, after its update in the cycle, is at least ``stuck_count``
   * - ``missing``
     - ``missing_count`` is not 0 and the gap count, after its update in the cycle, is at least ``missing_count``

The stuck run is the number of consecutive valid samples, of any class, with
the same code. A valid sample sets it to one more than before when the run is
not zero and the code equals the code of the previous valid sample, and to 1
otherwise. It saturates at 4095 and holds in cycles without a valid sample.
The gap count is the number of consecutive cycles without a valid sample. A
valid sample sets it to 0, and any other cycle adds one, saturating at 4095.
Both counts start at 0 after reset, so the first cycle after reset is the
first cycle counted towards a missing fault. With the default counts, a
stuck fault is set by the 64th equal valid sample in a row and a missing
fault at the end of the 64th cycle in a row without a valid sample.

While any fault flag of a domain is set, the domain uses its fallback budgets
instead of being frozen, and usable samples keep feeding the filter and the
crossing runs. The level may still rise but never falls, because the release
run is held at zero. Faults change no other count. A real droop deep enough to
leave the range therefore still reaches heavy throttle, and a single spike out
of range cannot hide later droops.

A flag stays set until the domain's fault clear is asserted. A clear in cycle
*c* clears every flag of the domain at the end of *c*, except a flag whose
set condition holds in *c*, because setting wins over clearing. A stuck or
missing fault therefore cannot be cleared while its run or gap count is still
at or above its limit. A clear changes no count.

With ``DROOP_EN`` = 0 the sensor inputs are ignored, ``throttle_o`` is none,
and no domain is frozen or on fallback.

The fault clear of domain *d* is asserted by a write of 1 to bit *d* of
``SENSOR_FAULT`` (Section 11.2.2).

9.4 Timing and reset
--------------------

The loop is a two-stage pipeline. The table follows a sample presented on the
ports in cycle *t*.

.. list-table:: Droop loop pipeline
   :header-rows: 1

   * - Cycle
     - Work
   * - *t*
     - The sample is classified. At the end of *t* a usable sample enters the filter, the fault flags are set or cleared, and the stuck run and gap count are updated
   * - *t* + 1
     - ``fault_o``, the fallback output and the freeze output show the new flags. The new median is formed from the filter and compared with the thresholds. At the end of *t* + 1 the crossing runs, the release run and the level are updated, using the fault flags of *t* + 1
   * - *t* + 2
     - ``throttle_o`` and the freeze output show the new level
   * - *t* + 3
     - S1 sees the new freeze

The latency from the port sample that completes the persistence condition to
``throttle_o`` is therefore exactly 2 cycles, against a requirement of at
most 3. The fallback budgets apply to S1 from *t* + 2 for a fault raised by
the sample of cycle *t*. Because the flags of *t* + 1 already hold the faults
of the sample that formed the median, a below-range sample can never make the
level fall. Each step reads the configuration in the cycle in which it works,
and a change of configuration changes no register of the loop.

While ``rst_ni`` is low the filter holds three codes of 255, the crossing
runs, the release run, the stuck run, the gap count and the previous code are
0, the level is none and every fault flag is clear. The outputs are then
``throttle_o`` none, no freeze, no fallback and no fault.

9.5 Configuration
-----------------

The droop configuration is the ``droop_cfg_t`` field ``droop_cfg`` of the
configuration (``bdt_pkg``), programmed through the ``SENSOR_*`` registers.
Codes are unsigned, and a lower code means a lower supply. The table gives
each field, its legal values and the default of ``DefaultDroopCfg``.

.. list-table:: Droop configuration
   :header-rows: 1

   * - Field
     - Width
     - Legal values
     - Default
     - Meaning
   * - ``light_threshold``
     - 8
     - Above ``heavy_threshold``
     - 128
     - A median at or below it is a light crossing
   * - ``heavy_threshold``
     - 8
     - Below ``light_threshold``
     - 104
     - A median at or below it is a heavy crossing
   * - ``hysteresis``
     - 8
     - ``light_threshold`` + ``hysteresis`` at most 254
     - 8
     - Release point of a level above its threshold
   * - ``range_low``
     - 8
     - At most ``range_high``
     - 16
     - A usable code below it is a below-range sample
   * - ``range_high``
     - 8
     - Any
     - 240
     - A code above it is an above-range sample
   * - ``persistence``
     - 3
     - 1 to 7
     - 3
     - Crossing medians in a row that raise a level
   * - ``release_count``
     - 8
     - 1 to 255
     - 8
     - Medians in a row above the release point that lower a level
   * - ``stuck_count``
     - 12
     - 0, or 2 to 4095
     - 64
     - Equal valid samples in a row that set the stuck fault, 0 disables
   * - ``missing_count``
     - 12
     - 0 to 4095
     - 64
     - Cycles in a row without a valid sample that set the missing fault, 0 disables

No value is rejected, and every value acts by the rules of Sections 9.1 to
9.3 as written. In particular, a ``persistence`` or ``release_count`` of 0
acts as 1. With ``heavy_threshold`` at or above ``light_threshold`` every
light crossing is also a heavy crossing, so the level goes from none to heavy
directly. A release point of 255 or more is never exceeded, so the level
never falls. With ``range_low`` above ``range_high`` a code above
``range_high`` is still discarded first. A ``stuck_count`` of 1 sets the
stuck fault on every valid sample.

9.6 Ports of the droop unit
---------------------------

``bdt_droop`` has no parameters. Its outputs come from registers, and
``freeze_o`` and ``fallback_o`` are functions of registers only. The table
lists its ports.

.. list-table:: Ports of ``bdt_droop``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asynchronous
   * - ``cfg_i``
     - in
     - ``droop_cfg_t``
     - Droop configuration (Section 9.5)
   * - ``code_i``
     - in
     - ``sensor_code_t``
     - Sensor code
   * - ``valid_i``
     - in
     - 1
     - Sample valid this cycle
   * - ``parity_i``
     - in
     - 1
     - Even parity over ``code_i`` and this bit
   * - ``fault_clear_i``
     - in
     - 1
     - Clears every fault flag of the domain (Section 9.3)
   * - ``throttle_o``
     - out
     - ``throttle_e``
     - Throttle level
   * - ``freeze_o``
     - out
     - 1
     - Level above none and no fault flag set
   * - ``fallback_o``
     - out
     - 1
     - Any fault flag set
   * - ``fault_o``
     - out
     - ``sensor_fault_t``
     - Sticky fault flags, one per kind

10. Progressive sequencer
=========================

The L2 banks and the vector register file are split into sub-entries, each
with its own sub-clock enable, so that the current step of starting or
stopping one of them is spread over several admission steps. Every step is
one request and one grant of the module's entries, charged as the range
from 0 to the entry's weight in each domain (Section 10.8). Steps switch sub-entries on in ascending order and
off in descending order. ``clk_en_o`` follows sub-entry 0. Available rises
only after every sub-entry has been on for the settle time, and falls before
the first sub-entry is switched off.

The number of steps is part of the configuration. A module programmed for
fewer steps than it has sub-entries switches its upper sub-entries together
in the last step, so every sub-entry is on whenever the module is on.

The admission engine treats a progressive module as any other module: it
has at most one request at a time, and the request carries only the module
and the direction. A reversal changes the direction of the next step only. A
step that S1 has accepted completes, and the sequence then walks back from
where it stands, so no sub-entry is skipped, repeated or left out of the
budget.

10.1 Progressive map and effective pair
---------------------------------------

Row *r* of ``PROGRESSIVE_MAP``, for *r* = 0 to ``NUM_PROGRESSIVE`` - 1,
names a module and its wired count *P*, from 1 to 8, which is the number of
sub-clock enables of the row in use. ``NUM_PROGRESSIVE`` is at most 8. A row
with *P* of 0, or whose module lies outside the build, is unused: it names no
progressive module and its sub-clock enables are tied low. Elaboration fails
when *P* is above 8, when ``NUM_PROGRESSIVE`` is above 8, or when a module
appears in two used rows. The default map is given in Section 2.1. The
formal build has one used row, module 7 with three sub-entries.

The number of steps of a module is the sub-entry count of its row in the
active configuration (``config_t.sub_count``), which the configuration unit
passes to the sequencer as ``sub_count_i``. After reset it is
``RESET_CONFIG.sub_count[r]``, which Section 11.4 allows anywhere in 1 to *P*
and which the default sets to *P*. A commit
is rejected when the count of a used row lies outside 1 to *P*
(Section 11.4), and the sequencer asserts that the input of every used row
lies in that range.

Each progressive module walks at its own **effective pair**: an effective
count *c* and an effective enable and weight in each domain of the module.
The domains of a module are numbered by slot *k* = 0 to 3 in ascending domain
order, as the floorplan places them. The table gives the pair of row *r*.

.. list-table:: Effective pair of a progressive row
   :header-rows: 1

   * - Field
     - Range
     - Taken from
   * - count *c*
     - 1 to *P*
     - ``sub_count_i[r]``
   * - weight of slot *k*
     - 0 to 31
     - The weight of the module's entry in its *k*-th domain, 0 for *k* at or
       above the module's number of domains
   * - enable of slot *k*
     - 0 or 1
     - The enable bit of the module's entry in its *k*-th domain, 0 for *k* at
       or above the module's number of domains

The module is **at rest** in cycle *t* when it is OFF (so at position 0),
``req(t)`` holds no request of it, it is not in flight in *t* and
``hint(t)`` (Section 8) does not hold. The module is **idle on** in cycle *t*
when it is ON, ``req(t)`` holds no request of it and it is not in flight in
*t*. At the end of every cycle in which the module is at rest or idle on, the
whole pair takes the values of the active set of that cycle, and a load while
idle on also sets the position to the new count (Section 10.2). In every
other cycle the pair is held. After reset the pair holds the count
``RESET_CONFIG.sub_count[r]`` and the enables and weights of the module's
entries in ``RESET_CONFIG``.

The load excludes every cycle in which the module could be accepted, because
S1 accepts only a module with a request in ``req(t)`` and the bypass only a
hinted OFF one. A hint needs no exclusion while the module is ON, because the
bypass takes only OFF modules. A pair therefore never changes between the
cycle that accepts a step and the S2 cycle that grants it. A walk up keeps one
pair from its first step to its last, and so does a walk down.

The load while idle on changes no output, because every sub-entry below *P*
is on in ON whatever the count. It bounds the time for which a module keeps
an old pair, unless hints keep reversing the walks of a module with a
residency of 0 (Section 10.8), since a module that is accessed in every cycle, or woken again
by its wake latch before it reaches rest, still spends a cycle idle on once
its walk up is complete and S2 has nothing of it in flight. A module that
walked up at one pair can therefore walk down at a later one.

A commit that changes the count, an enable or a weight of a module that is
neither at rest nor idle on takes effect for that module at the end of its
first cycle at rest or idle on after the swap cycle *s*, which is *s* + 1 at
the earliest, because the active set changes only at the end of *s*. This
includes an OFF module with a request registered across the swap, which makes
its next walk up at the old pair. Section 10.8 gives the weight that each
step is charged.

In a used row with *P* = 1, and in every used row of a build without the
sequencer, the module gates as a single entry and its weights act from the
swap like those of any other module. The pair of a used row with *P* = 1
reads *c* = 1 and the active weights of the cycle. The pair of an unused row,
and of every row in a build without the sequencer, reads zero. The pairs
leave the availability interface as ``effective_o`` (Section 10.8) and are
read back through read-only registers of the register unit (Section 11.2).

A module of a used row with *P* of 2 or more in the full build is a
**sequenced module**. In the rest of this section *c* is the effective count
of a sequenced module. A module with *c* = 1 switches
all *P* sub-entries in one step and gates as a single entry. Every other
module behaves as a module with *c* = 1, for which the rules below reduce to
those of Sections 5.2 and 7.2.

10.2 Sequence position
----------------------

The sequence position *p* of a progressive module is the number of its steps
that are on, from 0 to *c*. Step *k*, for *k* = 0 to *c* - 2, switches
sub-entry *k* alone. The last step, *k* = *c* - 1, switches sub-entries
*c* - 1 to *P* - 1 together. Steps 0 to *p* - 1 are on and the others are
off. With *c* = *P* every step switches one sub-entry.

The position changes on a grant, by +1 on an ON grant and by -1 on an OFF
grant, and on a load of the pair while the module is idle on, which sets it
to the new count. S2 grants a module at most once per cycle and never in a
cycle in which its pair loads, so exactly one step changes per grant.

The gating states of Section 5.1 keep their outputs. The table gives the
positions that each state allows.

.. list-table:: Gating states of a progressive module
   :header-rows: 1

   * - State
     - Position
     - Meaning
   * - OFF
     - 0
     - Every sub-entry off
   * - WAKING
     - 1 to *c*
     - Walking up while *p* < *c*, settling once *p* = *c*
   * - ON
     - *c*
     - Every sub-entry on and settled
   * - PARKING
     - 1 to *c*
     - Walking down. *p* = *c* until the first OFF grant when entered from ON

10.3 Cycle rules
----------------

The rules use, in cycle *t*, the registered state, position, count, settle
count and wake latch, the request register ``req(t)``, the in-flight set of
Section 7.7, the S2 grant of cycle *t*, ``wake(t)`` of Section 5.2 and
``idle(t)`` of Section 6.2. Let ``park(t)`` be ``idle(t)`` and not
``wake(t)``. The next state and position are written at the end of *t*.

* OFF goes to WAKING with *p* = 1 when S2 grants the module ON in *t*.
* In WAKING, an ON grant in *t* moves *p* to *p* + 1. The grant that brings
  *p* to *c* loads the settle count with the module's ``settle`` field, or 1
  where the field is 0.
* In WAKING with *p* = *c*, the settle count counts down by one per cycle,
  and the module goes to ON at the end of the cycle in which the count is 1.
* In WAKING with *p* < *c*, the module goes to PARKING when ``park(t)``
  holds, ``req(t)`` holds no request of the module, and the module is not in
  flight in *t*.
* ON goes to PARKING when ``park(t)`` holds.
* In PARKING, an OFF grant in *t* moves *p* to *p* - 1, and the module goes
  to OFF when *p* becomes 0.
* Otherwise, PARKING is left when ``wake(t)`` or the wake latch holds,
  ``req(t)`` holds no OFF request of the module, and the module is not in
  flight in *t*. The module goes to ON when *p* = *c* and to WAKING when
  *p* < *c*. The settle count is not loaded on this transition.
* The wake latch is set in a cycle where ``wake(t)`` holds and the next state
  is OFF or PARKING, and cleared when the next state is WAKING or ON.
* The effective pair, *c* included, is loaded as in Section 10.1, only at
  the end of a cycle in which the module is at rest or idle on. A load while
  idle on sets *p* to the new *c*, and the module stays ON.

A reversal therefore waits until the step in the old direction is neither
registered nor in flight. Because request formation (Section 10.4) drops
that step from the next request register in the cycle in which the reversal
is asked for, the wait is at most two cycles: one for the registered step to
leave the request register and one for a step that S1 accepted to be
granted. A reversal of WAKING needs ``park(t)`` to hold through the wait,
while a reversal of PARKING is held by the wake latch.

A step that S1 accepted and S2 drops because a domain of the module is
frozen (Sections 7.7 and 7.10) still holds the module in flight in the cycle
of the drop. A wake in PARKING whose OFF is dropped that way leaves the module
in PARKING for that cycle even though ``req(t)`` no longer holds the OFF, and
the wake latch returns it to ON or WAKING at the end of the next cycle.

In WAKING, ``idle(t)`` can hold only with a ``residency`` field of 0, because
the residency counter is reloaded while ``available_o`` is low (Section 6.2).

10.4 Request formation
----------------------

In every cycle the next request of a progressive module is formed from its
next state, next position *p'* and next wake latch. This list replaces the
one of Section 7.2 for a progressive module.

* Next state OFF with the wake latch set: ON request.
* Next state WAKING with *p'* < *c*, no ON grant of the module in *t* and
  ``park(t)`` false: ON request.
* Current and next state PARKING with the wake latch clear and no OFF grant
  of the module in *t*: OFF request.
* Otherwise no request.

A transition that S2 grants in cycle *t* is therefore never in
``req(t + 1)``, and the next step in the same direction is registered in
*t* + 2 at the earliest. Each step starts with an age of 0 (Section 7.9), so
a module walking up does not carry the age of one step into the next and
hold the urgent slot of its domains for the whole walk.

An ON request is formed only in OFF and WAKING and an OFF request only in
PARKING, and a reversal waits for the old step as above. S2 therefore grants
ON only to a module in OFF, or in WAKING with *p* < *c*, and grants OFF only
to a module in PARKING.

10.5 Outputs and timing
-----------------------

The outputs are registered from the next state, position and count, so each
changes at the start of the cycle after the grant or state change.

.. list-table:: Outputs of a progressive module in row *r*
   :header-rows: 1

   * - Output
     - High exactly while
   * - ``clk_en_o``
     - *p* is 1 or more, which is the state of sub-entry 0
   * - ``sub_clk_en_o[r][k]``, *k* < *c* - 1
     - *p* > *k*
   * - ``sub_clk_en_o[r][k]``, *c* - 1 <= *k* < *P*
     - *p* = *c*
   * - ``sub_clk_en_o[r][k]``, *k* >= *P*
     - never
   * - ``available_o``
     - the state is ON

The sub-clock enables of a row are high from bit 0 upward without a gap, and
every bit below *P* is high while the module is ON, whatever its count. A
lower count committed while the module is on does not strand an upper
sub-entry, because the module keeps its old count through a walk and takes
the new one only at rest, with every sub-entry off, or idle on, with every
sub-entry on (design review, finding L5).

An ON grant of step *k* in S2 cycle *g* raises the sub-clock enables of that
step in *g* + 1, and an OFF grant of step *k* lowers them in *g* + 1. With
the ON grant of the last step in cycle *g*, ``available_o`` rises in
*g* + 1 + *S*, with *S* the settle field (0 counts as 1).

Two steps of one module in the same direction are at least three cycles
apart: a step granted in *g* is followed by a request registered in *g* + 2,
accepted by S1 in *g* + 2 and granted in *g* + 3. A step in the other
direction can follow two cycles after a grant, because the wake latch of a
module that the last OFF step left in OFF forms its ON request in the cycle
after that grant. The table gives the earliest timing of a walk that
meets no refusal, no freeze and no reversal.

.. list-table:: Earliest walk timing
   :header-rows: 1

   * - Event
     - Earliest cycle
   * - ON grant of step *k*, first grant in *g*
     - *g* + 3 x *k*
   * - ``available_o`` rises
     - *g* + 3 x (*c* - 1) + 1 + *S*
   * - Sub-clock enables of step *k* fall, idle expiry in *t* from ON
     - *t* + 4 + 3 x (*c* - 1 - *k*)
   * - ``clk_en_o`` and ``sub_clk_en_o[r][0]`` fall, idle expiry in *t* from ON
     - *t* + 1 + 3 x *c*

With the default configuration, in which *c* = *P*, an L2 bank (*c* = 6,
*S* = 4) is available 20 cycles after its first grant at the earliest, and
the vector register file (*c* = 4) 14 cycles after. ``available_o`` falls in
*t* + 1 after idle expiry in *t*, so it is low for at least three cycles
before the last step is switched off, as for a whole module.

10.6 Reversals
--------------

The table gives the response to demand, hints and idle expiry in each
state. A wake is ``wake(t)`` or the wake latch.

.. list-table:: Reversals of a progressive module
   :header-rows: 1

   * - State and event in cycle *t*
     - Response
   * - OFF, wake
     - ON request as in Section 7.2, or the bypass (Section 10.7)
   * - WAKING, wake
     - None. The walk up continues
   * - WAKING with *p* < *c*, ``park(t)``, no request registered or in flight
     - PARKING in *t* + 1 at position *p*. The first OFF request is registered
       in *t* + 2
   * - WAKING with *p* < *c*, ``park(t)``, ON registered in ``req(t)``
     - The ON is dropped from ``req(t + 1)``. If S1 did not accept it, the
       module is in PARKING in *t* + 2 at position *p*. If S1 accepted it in
       *t*, it is granted in *t* + 1 and the module reverses from *p* + 1 in
       a later cycle, unless *p* + 1 = *c*, in which case the walk is
       complete
   * - WAKING with *p* = *c*, ``park(t)``
     - None. The module settles, becomes available and parks from ON
   * - ON, ``park(t)``
     - PARKING at *p* = *c*, as in Section 5.2
   * - PARKING with *p* = *c*, wake, no OFF registered or in flight
     - ON and ``available_o`` high in *t* + 1. Every sub-entry is still on
       and settled
   * - PARKING with *p* < *c*, wake, no OFF registered or in flight
     - WAKING in *t* + 1 at position *p*. The ON request for step *p* is
       registered in *t* + 1 and ``available_o`` rises *S* cycles after the
       last step is back on (design review, finding L5)
   * - PARKING, wake, OFF registered in ``req(t)`` or in flight in *t*
     - The OFF is dropped from the next request register. An OFF that S1 has
       accepted is granted, and the module then reverses from the new
       position as in the two rows above, or wakes from OFF through its
       wake latch when the position reaches 0
   * - PARKING, wake in *t* - 1, OFF accepted by S1 in *t* - 1 and dropped
       by a freeze in *t*
     - PARKING in *t* + 1 at the same position, because the module is in
       flight in *t*. ON in *t* + 2 when *p* = *c*, WAKING otherwise
   * - PARKING, ``park(t)``
     - None. The walk down continues
   * - Any state, step in flight and its domain frozen
     - S2 drops the step (Section 7.7). The position is unchanged and the
       step is requested again unless a reversal applies

10.7 Hint bypass
----------------

A progressive module can use the idle-domain bypass of Section 7.11 for its
first step only. The bypass needs the module in OFF, so a hint can raise
``clk_en_o`` and the sub-clock enables of step 0 two cycles after the hint,
as for any module, in every cycle including the one after its effective
pair changed (Section 7.11). Every later step of the walk is requested through the
request register. A hint in WAKING or PARKING acts only as a wake.

10.8 Builds, weights and count changes
--------------------------------------

With ``PROGRESSIVE_EN`` = 0 the sequencer is removed and ``sub_count_i`` is
ignored. A progressive module then gates as a single entry whose enable and
weight are those of the active set and cover the whole module, and each of its sub-clock enables below *P* equals
its ``clk_en_o`` (Section 5.4).

The default of ``RESET_CONFIG`` is ``default_config(FLOORPLAN,
PROGRESSIVE_EN)`` of the package. It holds the per-sub-entry weights of
Section 11.3 in the full build (3 for the vector register file and 2 for an
L2 bank) and the whole-module weights (12) in the reduced build. The package
constant ``DefaultConfig`` is the whole-module set.

In the full build every step of a sequenced module (Section 10.1) is
charged, at every count, in each domain whose slot has its effective enable
set, the effective weight *w* of that slot (Section 10.1) as a range: an ON
step from 0 to +w and an OFF step from -w to 0, never the entry enable or
weight of the active set. This holds in every place that uses a weight: the
checks of S1, where every entry of the module is shared (Sections 7.3 and
7.5), the upper and lower S2 steps and the window history (Section 7.6), the
fit bits of the bypass (Section 7.11) and the telemetry of the steps
(Section 11.5), and the effective enables also decide the candidates and the
classes of Section 7.3. Every other entry is charged its weight in the active
set, and a module of a used row with *P* = 1, like every progressive module
of the reduced build, gates as a single entry with an exact step.

The enables are part of the pair because a commit can enable a disabled entry
of a module that is walking. With the enables taken from the active set, an
L2 bank in domains A and B that walked up at count 2 with weights 10 and 0
and entry B disabled is charged 0 in B when a commit enables B at
weight 10. Its first OFF step switches sub-entries 1 to 5, 10
units in B, at a charge of 0. With the enables in the pair, that step is
charged under the set in which B was disabled, where the bank's draw in B is
not counted by the budget, and the bank's next walk is charged under the new
set. A rejection by the validator of every commit that changes the enable of
an entry in use was the alternative. It was not taken, because software would
then have to wait for every progressive module to come to rest before
enabling or disabling one of its domains, while the pair needs only a
4-bit field per row. An enable of the pair changes only at rest or idle on,
so the module is neither registered nor in flight, and the domain's queue
treats the change of its candidates as it treats a swap: the cycle after it
accepts nothing by scan (Section 7.5).

The weight committed with a count bounds every step at that count, and it
must cover the largest of them, the last step, which switches *P* - *c* + 1
sub-entries. Because the count and the weights are loaded together and held
through a walk, every step is charged the weight that was committed with the
count it is made at, whatever the time of the commit. A real-current checker
can model each sub-entry of a row as drawing *u* weight units in each domain
of the module. A committed pair (*c*, *w*) covers its steps when
*w* >= (*P* - *c* + 1) x *u*, and with covering pairs in every committed set
the real step of every grant, the number of sub-entries it switches times
*u*, lies inside the range charged to it. A step can draw less than *w*, every
step but the last at *c* < *P* and any step whose weight is above its
covering value, and because it is charged as a range and not as *w*, an OFF
step never offsets in a sum more current than it removes, nor an ON step
less than it adds.

For example, an L2 bank (*P* = 6) walks at *c* = 2 with a weight of 10 in
each of its domains and is in PARKING at position 2, with its first OFF
step registered, when a commit sets a count of 6 and a weight of 2. The bank
keeps the pair (2, 10) after the swap. Its first OFF step switches
sub-entries 1 to 5 and is charged -10 to 0, and its second switches
sub-entry 0 and is charged -10 to 0. At the end of its first cycle at rest it
loads (6, 2), and its next walk up makes six steps of one sub-entry, each
charged 0 to +2 (design review, case R2). An OFF bank with an ON request
registered across the swap makes its next walk at its old pair in the same
way.

The S2 steps and the window history use the weights that S1 used. A
module accepted by S1 in cycle *t* - 1 had a request in ``req(t - 1)``, and
one accepted by the bypass had ``hint(t - 1)`` while OFF, so its pair is not
loaded at the end of *t* - 1, and S2 in *t* charges the weight that S1 or the
fit bit used. The fit bit of a module whose pair changed at the end of
*t* - 1 is the one taken under the active set of *t* - 1, which is its pair
in *t* (Section 7.11).

A walk at an old pair needs its old weights to fit the budgets that a later
commit sets, or the module could never be admitted again and would stay in
WAKING or PARKING. A commit is therefore rejected with code 7 when the
effective weight of a progressive entry whose effective enable is set, or the
active weight of an entry enabled in the active set, which the module can
still load before the swap, exceeds a budget of the new set (Section 11.4).
A module whose ``residency`` field is above 0 takes the new pair within one
walk. With a residency of 0, hints without demand can keep reversing its
walk, so it keeps its old pair and code 7 rejects a lower budget for as long
as they continue.

Software can read the effective pairs in the ``EFFECTIVE`` registers
(Section 11.2.6). To lower the budgets of a domain below a weight in use, it
proceeds as follows.

1. Commit the new weights, enables and counts with the old budgets.
2. Read ``EFFECTIVE``\ *r* of every progressive row with an entry in the
   domain until its weights and enables equal the committed ones. A row
   that does not load is given a residency above 0 in ``MODULE_CFG``.
3. Commit the lower budgets.

A commit in step 3 that still finds an old weight is rejected with code 7 and
changes nothing, so software can repeat steps 2 and 3.

The availability interface gives the effective pairs on its output
``effective_o``, one ``prog_effective_t`` per row of the progressive map
(``count`` and ``weight[k]`` for slot *k*), and the top level builds the
admission engine's domain configuration from the active set with the
weights of progressive entries replaced by the effective weights. The
register unit exposes each row's effective count and weights as read-only
registers (Section 11.2). With ``PROGRESSIVE_EN`` = 0 every pair reads zero,
no entry is replaced and the weights of the active set act from the swap for
every module.

10.9 Reset
----------

While ``rst_ni`` is low every progressive module is OFF at position 0 with
*c* = ``RESET_CONFIG.sub_count[r]`` and the enables and weights of its
entries in ``RESET_CONFIG`` as its effective pair, its
sub-clock enables are low, its settle count and wake latch are clear and it
has no request.

11. Configuration and registers
===============================

The configuration and telemetry unit holds the configuration of Section 11.3,
validates and commits the domain settings, collects the flags of the other
units into one interrupt, and counts per-domain events. Software reaches it
through an APB4 slave clocked by ``clk_i``.

11.1 APB4 slave
---------------

The slave has 32-bit data and no wait states: ``pready_o`` is high in the
access phase of every transfer, that is in every cycle with ``rst_ni``,
``psel_i`` and ``penable_i`` high. The slave keeps no state between the
setup and the access phase, so every access phase is one complete transfer
and the access phase alone decides its effect.

``pslverr_o`` is high in the access phase of a transfer to an unmapped
address, a write to a read-only register, or a shadow write refused during a
commit (Section 11.4). A transfer that ends with ``pslverr_o`` changes no
register and, for a read, returns zero. ``pslverr_o`` and ``prdata_o`` are
low in every cycle that is not an access phase, and ``prdata_o`` is zero in
the access phase of a write.

A read returns the value of the register in its access-phase cycle. A write
takes effect at the end of its access-phase cycle, so a read in any later
access phase sees it. Writes honour ``pstrb_i`` byte by byte: a field that
spans two byte lanes is updated in each lane only where that lane's strobe
is set. A write with every strobe low is a valid transfer that changes
nothing. ``pprot_i`` is ignored. A transfer is completed, refused or
answered by its address, its direction and the commit state alone, whatever
its privileged, secure and instruction bits.

``paddr_i[1:0]`` are ignored, and ``paddr_i[11:2]`` select the word.
Reserved bits read as zero and ignore writes. Registers of a unit that the
build removes (Section 11.6) read as zero, ignore writes, and complete
without error, except that a write to a read-only register is still an
error.

``clk_i`` is the only clock and ``rst_ni`` the only reset. The APB4 slave
has no clock or reset of its own, so no part of the block can be in reset
while another part runs. While ``rst_ni`` is low, ``pready_o``,
``pslverr_o``, ``prdata_o`` and ``irq_o`` are low and no transfer completes.
An access phase in the first cycle with ``rst_ni`` high completes normally,
even when its setup phase fell in reset, because the slave needs no setup
state.

11.2 Register map
-----------------

Addresses are byte offsets. Every address that the table does not list is
unmapped. The access types are RO (read-only), WO (write-only, reads as
zero without error), RW (read and write) and W1C (reads the flags, a write
of 1 clears a flag, a write of 0 has no effect).

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - Identification, release and build options
   * - 0x004
     - ``CTRL``
     - WO
     - Commit request and telemetry clear
   * - 0x008
     - ``STATUS``
     - RO
     - Commit busy and hold
   * - 0x00C
     - ``COMMIT_RESULT``
     - RO
     - Result of the last commit
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - Interrupt flags
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables
   * - 0x018
     - ``AGING``
     - RW
     - Aging threshold
   * - 0x01C
     - ``MONITOR``
     - RW
     - Chatter and stuck limits of the activity monitors
   * - 0x020, 0x024
     - ``ACCESS_FLAG0``, ``ACCESS_FLAG1``
     - W1C
     - Chatter or stuck flag, modules 0 to 31 and 32 to 63
   * - 0x028, 0x02C
     - ``HINT_FLAG0``, ``HINT_FLAG1``
     - W1C
     - Stuck hint flag, modules 0 to 31 and 32 to 63
   * - 0x030
     - ``SENSOR_FAULT``
     - W1C
     - Any sensor fault, one bit per domain
   * - 0x040
     - ``SENSOR_THRESHOLD``
     - RW
     - Light and heavy thresholds, hysteresis
   * - 0x044
     - ``SENSOR_RANGE``
     - RW
     - Lower and upper range limits
   * - 0x048
     - ``SENSOR_RUN``
     - RW
     - Persistence and release counts
   * - 0x04C
     - ``SENSOR_STUCK``
     - RW
     - Stuck sample count
   * - 0x050
     - ``SENSOR_MISSING``
     - RW
     - Missing sample count
   * - 0x060 + 4 x *i*, *i* = 0 to 3
     - ``SENSOR_KIND0`` to ``SENSOR_KIND3``
     - RO
     - Fault kinds of domains 4 x *i* to 4 x *i* + 3
   * - 0x070
     - ``SUB_COUNT``
     - RW
     - Sub-entry count of each progressive module, shadow (Section 11.2.5)
   * - 0x080 + 4 x *r*, *r* = 0 to 7
     - ``EFFECTIVE0`` to ``EFFECTIVE7``
     - RO
     - Effective count, enables and weights of progressive row *r* (Section 11.2.6)
   * - 0x400 + 0x40 x *d* + 0x00 to 0x20
     - ``DOMAIN_SHADOW`` block of domain *d*
     - RW
     - Queue order, entry enables and weights, normal and fallback budgets (Section 11.2.4)
   * - 0x800 + 4 x *m*
     - ``MODULE_CFG`` of module *m*
     - RW
     - Idle threshold, residency, settle and deglitch
   * - 0xA00 + 0x10 x *d* + 0x0 to 0xC
     - ``TELEMETRY`` block of domain *d*
     - RO
     - Denied entry-cycles, throttle cycles, peak ramp up and down (Section 11.5)

The words from 0x024 to 0x03C inside each ``DOMAIN_SHADOW`` block are
unmapped. ``DOMAIN_SHADOW`` and ``TELEMETRY`` blocks of a domain at or above
``NUM_DOMAINS`` and ``MODULE_CFG`` words of a module at or above
``NUM_MODULES`` are unmapped. Flag bits of modules at or above
``NUM_MODULES`` and of domains at or above ``NUM_DOMAINS`` are reserved.

11.2.1 Control and status
~~~~~~~~~~~~~~~~~~~~~~~~~

The fields of the control and status registers are given below. Reset
values are those of the full build.

.. list-table:: Control and status fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``ID``
     - [31:24]
     - ``MAGIC``
     - RO
     - 0xBD
     - Block identifier
   * - ``ID``
     - [23:20]
     - ``MAJOR``
     - RO
     - 1
     - Major release number
   * - ``ID``
     - [19:16]
     - ``MINOR``
     - RO
     - 0
     - Minor release number
   * - ``ID``
     - [15:8]
     - ``DOMAINS``
     - RO
     - 16
     - ``NUM_DOMAINS``
   * - ``ID``
     - [2]
     - ``DROOP``
     - RO
     - 1
     - ``DROOP_EN``
   * - ``ID``
     - [1]
     - ``PROGRESSIVE``
     - RO
     - 1
     - ``PROGRESSIVE_EN``
   * - ``ID``
     - [0]
     - ``PREEMPT``
     - RO
     - 1
     - ``PREEMPT_EN``
   * - ``CTRL``
     - [0]
     - ``COMMIT``
     - WO
     - 0
     - Writing 1 requests a commit (Section 11.4); ignored while ``BUSY`` is set
   * - ``CTRL``
     - [1]
     - ``CLEAR``
     - WO
     - 0
     - Writing 1 clears every telemetry counter (Section 11.5)
   * - ``STATUS``
     - [0]
     - ``BUSY``
     - RO
     - 0
     - A commit is in progress and shadow writes are refused
   * - ``STATUS``
     - [1]
     - ``HOLD``
     - RO
     - 0
     - The commit hold is set
   * - ``COMMIT_RESULT``
     - [3:0]
     - ``CODE``
     - RO
     - 0
     - Result code of the last commit (table below)
   * - ``COMMIT_RESULT``
     - [7:4]
     - ``DOMAIN``
     - RO
     - 0
     - Domain of the first failure
   * - ``COMMIT_RESULT``
     - [11:8]
     - ``ENTRY``
     - RO
     - 0
     - Queue position (code 2), entry (codes 3 to 5 and 7) or progressive row (code 6) of the first failure
   * - ``COMMIT_RESULT``
     - [21:16]
     - ``MODULE``
     - RO
     - 0
     - Module without an enabled entry (code 5), of the failing row (code 6) or of the failing entry (code 7), otherwise 0
   * - ``AGING``
     - [7:0]
     - ``THRESHOLD``
     - RW
     - 16
     - ``aging_threshold`` (Section 7.9)
   * - ``MONITOR``
     - [3:0]
     - ``CHATTER_LIMIT``
     - RW
     - 4
     - ``chatter_limit`` (Section 6.3)
   * - ``MONITOR``
     - [23:16]
     - ``STUCK_LIMIT``
     - RW
     - 128
     - ``stuck_limit`` in ticks of 4096 cycles, 0 disables the stuck check (Section 6.3)

Every bit not listed is reserved. The reset values of ``AGING`` and
``MONITOR`` are those of ``RESET_CONFIG``.

The result codes of ``COMMIT_RESULT`` are listed below. ``DOMAIN``,
``ENTRY`` and ``MODULE`` are 0 with codes 0 and 1.

.. list-table:: Commit result codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``NONE``
     - No commit has finished since reset
   * - 1
     - ``DONE``
     - The shadow set was valid and is now active
   * - 2
     - ``ORDER``
     - The queue order of ``DOMAIN`` is not a permutation; ``ENTRY`` is the first failing position
   * - 3
     - ``WEIGHT_NORMAL``
     - Entry ``ENTRY`` of ``DOMAIN`` is enabled with a weight above a normal budget
   * - 4
     - ``WEIGHT_FALLBACK``
     - Entry ``ENTRY`` of ``DOMAIN`` is enabled with a weight above a fallback budget
   * - 5
     - ``NO_DOMAIN``
     - Module ``MODULE`` has no enabled entry; ``DOMAIN`` and ``ENTRY`` give its first entry in the floorplan
   * - 6
     - ``SUB_COUNT``
     - The sub-entry count of progressive row ``ENTRY`` is outside 1 to the row's count in ``PROGRESSIVE_MAP``; ``MODULE`` is the row's module and ``DOMAIN`` is 0
   * - 7
     - ``WEIGHT_IN_USE``
     - Entry ``ENTRY`` of ``DOMAIN`` is enabled, belongs to progressive module ``MODULE``, and the module's effective weight in ``DOMAIN`` or the entry's weight in the active set is above a normal or fallback budget of the shadow set

Codes 8 to 15 are not used.

11.2.2 Flags and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

``IRQ_STATUS`` and ``IRQ_ENABLE`` have the bits below. Both reset to 0.

.. list-table:: Interrupt bits
   :header-rows: 1

   * - Bit
     - Name
     - Set at the end of a cycle in which
   * - 0
     - ``DONE``
     - A commit swaps the shadow set in (the swap cycle of Section 11.4)
   * - 1
     - ``REJECTED``
     - A commit is rejected (the decision cycle of Section 11.4)
   * - 2
     - ``HINT_STUCK``
     - Any bit of ``HINT_FLAG0`` or ``HINT_FLAG1`` reads 1
   * - 3
     - ``ACCESS_FLAGGED``
     - Any bit of ``ACCESS_FLAG0`` or ``ACCESS_FLAG1`` reads 1
   * - 4
     - ``SENSOR_FAULT``
     - Any bit of ``SENSOR_FAULT`` reads 1

A write of 1 to an ``IRQ_STATUS`` bit clears it
at the end of the access-phase cycle, unless the bit's set condition holds in
that cycle, because setting wins over clearing. Bits 0 and 1 are set by an
event and stay set until cleared. Bits 2 to 4 are set by level: they are set
again at the end of every cycle in which one of their flags reads 1, so a
clear has no effect while a flag stays set. Software clears the flags first
and the ``IRQ_STATUS`` bit in a later transfer. ``irq_o`` is high in exactly the cycles in which some bit reads
1 in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. It comes from a register loaded
with the next values of both, so it rises in the first cycle in which a set
and enabled bit reads 1 and falls in the cycle after the clear or disable.
Bits 31 to 5 of both registers are reserved.

The flag registers are given below. Each reads the sticky flags of the unit
that owns them.

.. list-table:: Flag registers
   :header-rows: 1

   * - Register
     - Bits
     - Reset
     - Meaning
   * - ``ACCESS_FLAG0``
     - [31:0]
     - 0
     - Bit *m*: module *m* is flagged as chattering or stuck (Section 6.3)
   * - ``ACCESS_FLAG1``
     - [31:0]
     - 0
     - Bit *m* - 32, for module *m* from 32 to 63
   * - ``HINT_FLAG0``
     - [31:0]
     - 0
     - Bit *m*: the hint of module *m* is stuck (Section 8)
   * - ``HINT_FLAG1``
     - [31:0]
     - 0
     - Bit *m* - 32, for module *m* from 32 to 63
   * - ``SENSOR_FAULT``
     - [15:0]
     - 0
     - Bit *d*: any fault flag of domain *d* is set (Section 9.3)
   * - ``SENSOR_KIND0`` to ``SENSOR_KIND3``
     - byte *k* of ``SENSOR_KIND``\ *i*
     - 0
     - Fault flags of domain 4 x *i* + *k*: [0] parity, [1] above, [2] below, [3] stuck, [4] missing; bits [7:5] of each byte reserved

A write of 1 to a bit of ``ACCESS_FLAG``, ``HINT_FLAG`` or ``SENSOR_FAULT``
in access-phase cycle *a* asserts the flag clear of that module or domain in
cycle *a* + 1: ``flag_clear_i`` of the module's activity monitor, which
clears both its chatter and stuck flags, ``flag_clear_i`` of the preemptive
path, or ``fault_clear_i`` of the domain's droop loop, which clears every
fault kind of the domain. The owning unit applies its own rule, so a flag
whose set condition holds in *a* + 1 stays set. A cleared flag reads 0 from
cycle *a* + 2, the earliest next access phase.

11.2.3 Sensor settings
~~~~~~~~~~~~~~~~~~~~~~

The ``SENSOR_*`` registers hold the ``droop_cfg_t`` fields of Section 9.5,
shared by every domain. They act directly, from the cycle after the write,
and are not part of the commit. Their reset values are those of
``RESET_CONFIG``, given here for ``DefaultDroopCfg``.

.. list-table:: Sensor setting fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
   * - ``SENSOR_THRESHOLD``
     - [7:0]
     - ``light_threshold``
     - 128
   * - ``SENSOR_THRESHOLD``
     - [15:8]
     - ``heavy_threshold``
     - 104
   * - ``SENSOR_THRESHOLD``
     - [23:16]
     - ``hysteresis``
     - 8
   * - ``SENSOR_RANGE``
     - [7:0]
     - ``range_low``
     - 16
   * - ``SENSOR_RANGE``
     - [15:8]
     - ``range_high``
     - 240
   * - ``SENSOR_RUN``
     - [2:0]
     - ``persistence``
     - 3
   * - ``SENSOR_RUN``
     - [15:8]
     - ``release_count``
     - 8
   * - ``SENSOR_STUCK``
     - [11:0]
     - ``stuck_count``
     - 64
   * - ``SENSOR_MISSING``
     - [11:0]
     - ``missing_count``
     - 64

Every other bit of these registers is reserved.

11.2.4 Domain shadow and module settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each domain *d* has a ``DOMAIN_SHADOW`` block at 0x400 + 0x40 x *d* that
holds the ``domain_cfg_t`` of the shadow set. A read returns the shadow
value, never the active one. After a commit that is swapped in, the two are
equal. After a rejection the shadow keeps what software wrote. The words of
a block are given below.

.. list-table:: Words of a ``DOMAIN_SHADOW`` block
   :header-rows: 1

   * - Offset in block
     - Name
     - Bits
     - Field
     - Reset
   * - 0x00
     - ``ORDER0``
     - [4 x *p* + 3 : 4 x *p*] for *p* = 0 to 7
     - ``order[p]``
     - *p*
   * - 0x04
     - ``ORDER1``
     - [4 x (*p* - 8) + 3 : 4 x (*p* - 8)] for *p* = 8 to 11
     - ``order[p]``
     - *p*
   * - 0x08, 0x0C, 0x10
     - ``ENTRY0``, ``ENTRY1``, ``ENTRY2``
     - byte *k* of ``ENTRY``\ *i*: [7] enable, [4:0] weight
     - entry 4 x *i* + *k*
     - floorplan and default weight
   * - 0x14
     - ``BUDGET``
     - [7:0] ``up``, [15:8] ``down``
     - normal budgets
     - 16, 16
   * - 0x18
     - ``WINDOW``
     - [9:0] ``window_up``, [25:16] ``window_down``
     - normal window budgets
     - 32, 32
   * - 0x1C
     - ``FALLBACK_BUDGET``
     - [7:0] ``up``, [15:8] ``down``
     - fallback budgets
     - 12, 12
   * - 0x20
     - ``FALLBACK_WINDOW``
     - [9:0] ``window_up``, [25:16] ``window_down``
     - fallback window budgets
     - 24, 24

Reset values are those of ``RESET_CONFIG``, given here for
``DefaultConfig``. Every bit not listed is reserved. The order fields of
positions at or above ``NUM_ENTRIES``, and the enable and weight of an entry
that holds no module in the floorplan or lies at or above ``NUM_ENTRIES``,
are reserved: they read as zero and ignore writes, and the shadow and active
sets hold zero there whatever ``RESET_CONFIG`` says. An order field holds any
4-bit value written to it; a value that is not a legal entry is found by the
commit.

Each module *m* has a ``MODULE_CFG`` word at 0x800 + 4 x *m* that holds its
``module_cfg_t``. It is not part of the commit.

.. list-table:: ``MODULE_CFG`` fields
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [9:0]
     - ``idle_threshold``
     - 16
     - Idle threshold (Section 6.2)
   * - [15:10]
     - ``residency``
     - 8
     - Minimum on-residency (Section 6.2)
   * - [21:16]
     - ``settle``
     - 4
     - Settle time (Section 5.2)
   * - [23:22]
     - ``deglitch``
     - 1
     - Deglitch (Section 6.1)

Bits [31:24] are reserved. ``AGING``, ``MONITOR``, ``SENSOR_*`` and
``MODULE_CFG`` are written at any time, also while a commit is busy.
``AGING``, ``MONITOR`` and ``MODULE_CFG`` act directly, from the cycle after
the write.

11.2.5 Sub-entry counts
~~~~~~~~~~~~~~~~~~~~~~~

``SUB_COUNT`` holds the sub-entry count of each row of the progressive map
in the shadow set. Row *r* is row *r* of ``sub_clk_en_o``, and its count
*P*\ :sub:`r` in ``PROGRESSIVE_MAP`` is the number of sub-clocks the module
has (at most 8). A row is used when ``PROGRESSIVE_EN`` is 1, *r* is below
``NUM_PROGRESSIVE``, *P*\ :sub:`r` is 1 or more and the row's module lies
inside the build (below ``NUM_MODULES``), as in Section 10.1. A read returns
the shadow value, as for the ``DOMAIN_SHADOW`` blocks.

.. list-table:: ``SUB_COUNT`` fields
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Module in ``DefaultProgressiveMap``
   * - [4 x *r* + 3 : 4 x *r*], *r* = 0 to 7
     - ``count[r]``
     - ``RESET_CONFIG.sub_count[r]`` for a used row, 0 otherwise
     - rows 0 to 3: L2 banks 60 to 63, reset 6; row 4: vector register file 51, reset 4

The field of an unused row is reserved: it reads as zero and ignores writes,
and the shadow and active sets hold zero there whatever ``RESET_CONFIG``
says. The field of a used row holds any 4-bit value written to it; a value
outside 1 to *P*\ :sub:`r` is found by the commit (code 6).

The active counts go to the progressive sequencer. They change with the rest
of the active set at the end of the swap cycle *s* (Section 11.4). A new
count, and a new enable or weight of a progressive entry, takes effect for a
module only at the end of a cycle in which it is at rest or idle on. A module
that is walking keeps its effective pair until its walk ends (Section 10.1).

11.2.6 Effective counts and weights
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``EFFECTIVE``\ *r* reads the count *c* and the per-domain enables and
weights at which the module of progressive row *r* walks (Section 10.1), as
the sequencer holds them in the cycle of the read. The register lets software
see when a committed count, enable or weight has reached a module that was
not at rest at the swap (Section 10.8).

.. list-table:: ``EFFECTIVE``\ *r* fields
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [5 x *j* + 4 : 5 x *j*], *j* = 0 to 3
     - ``WEIGHT``\ *j*
     - entry weight in ``RESET_CONFIG``
     - Weight that bounds each step in the *j*-th of the module's domains, counted in ascending domain number (Section 2.1); 0 for *j* at or above the module's number of domains
   * - [23:20]
     - ``COUNT``
     - ``RESET_CONFIG.sub_count[r]``
     - Effective count *c*
   * - [24 + *j*], *j* = 0 to 3
     - ``ENABLE``\ *j*
     - entry enable in ``RESET_CONFIG``
     - Effective enable of the module's entry in its *j*-th domain; 0 for *j* at or above the module's number of domains

Bits [31:28] are reserved. The words of an unused row (Section 11.2.5), of a
row at or above ``NUM_PROGRESSIVE`` and of every row in a build without the
progressive sequencer read as zero. The addresses stay mapped for all eight
rows.

11.3 Default configuration
--------------------------

``DefaultConfig`` enables every candidate, uses the identity queue order and
the weights below (per sub-entry where the progressive sequencer is present,
whole module otherwise), and gives every domain normal budgets of 16 per cycle and
32 per window in each direction, and fallback budgets of 12 and 24.
``default_config`` takes the sub-entry counts from its progressive-map
argument, ``DefaultProgressiveMap`` unless given.

.. list-table:: Default weights
   :header-rows: 1

   * - Modules
     - Weight
   * - ALUs 0 to 7
     - 6
   * - Multipliers 8 to 11, FPUs 14 to 21, predictor and BTB 43 and 44
     - 8
   * - Dividers 12 and 13, address generators 24 to 29, prefetcher 59
     - 5
   * - Branch units 22 and 23
     - 4
   * - Vector register file 51 and L2 banks 60 to 63, whole module
     - 12
   * - Vector register file 51, per sub-entry (four)
     - 3
   * - L2 banks 60 to 63, per sub-entry (six)
     - 2
   * - Load/store units 30 to 33, crypto 58
     - 7
   * - Data TLBs 34 and 35, instruction TLB 36
     - 6
   * - Instruction-cache banks 37 and 38, register-file slices 45 to 50
     - 10
   * - Data-cache banks 39 to 42
     - 12
   * - Vector lanes 52 to 57
     - 9

Every module uses an idle threshold of 16, a residency of 8, a settle of 4
and a deglitch of 1. The aging threshold is 16, the chatter limit 4 and the
stuck limit 128 ticks. ``RESET_CONFIG`` must pass the rules of Section 11.4;
an elaboration check fails otherwise.

11.4 Commit
-----------

The shadow set is the ``domain_cfg_t`` of every domain (queue order, entry
enables and weights, normal and fallback budgets) and the sub-entry counts
of Section 11.2.5. A shadow write is a write to a ``DOMAIN_SHADOW`` block or
to ``SUB_COUNT``. The set reaches the admission engine and the progressive
sequencer only through a commit, which validates it and, when it is valid,
swaps the whole set into the active set at a quiescent boundary.

A commit rejects the shadow set when any of the rules below fails. An entry
is enabled when it holds a module in the floorplan and its enable bit is
set.

.. list-table:: Validation rules
   :header-rows: 1

   * - Code
     - Rule
     - A failure at
   * - 2
     - The queue order of each domain is a permutation of 0 to ``NUM_ENTRIES`` - 1
     - Position *p* fails when ``order[p]`` is ``NUM_ENTRIES`` or more, or equals ``order[q]`` for some *q* < *p*
   * - 3
     - No enabled entry has a weight above ``up``, ``down``, ``window_up`` or ``window_down`` of its domain's normal set
     - Entry *e*
   * - 4
     - No enabled entry has a weight above any budget of its domain's fallback set
     - Entry *e*
   * - 5
     - Every module that has an entry in the floorplan has at least one enabled entry
     - Module *m*
   * - 6
     - The sub-entry count of every used progressive row *r* lies in 1 to *P*\ :sub:`r`
     - Row *r*
   * - 7
     - No entry of a progressive module has an effective weight with its effective enable set, or a weight in the active set with its enable set there, above any budget of its domain's normal or fallback set
     - Entry *e*

The reported failure is the first in this order: domain 0 to
``NUM_DOMAINS`` - 1, and within a domain code 2, then code 3, then code 4,
then code 7, each at its lowest failing position or entry; after every
domain, code 5 at the lowest failing module, and then code 6 at the lowest
failing row. Codes 3 and 4 skip disabled entries, and no code checks the
weights of entries without a module. No rule relates the budgets to each other.

Code 7 applies to the entries of the modules of used rows in the full build
(Section 10.1), whether or not the entry is enabled in the shadow set, and
the budgets it uses are those of the shadow set. The effective enable and
weight of a row are the ones in the slot of domain *d*, read in the first
check stage of domain *d*, and the active enable and weight are those of the
same entry in the active set. Between that stage and the swap an effective
enable or weight can change only by a load from the active set, which holds
still while ``BUSY`` is set, so every weight that
a module can walk at after the swap has been checked. The rule keeps every
walk at an old pair admissible under the new budgets (Section 10.8).

A commit runs through the cycles below, with *c* the access phase of the
``CTRL`` write that sets ``COMMIT`` while ``BUSY`` is clear, and *D* =
``NUM_DOMAINS``.

.. list-table:: Commit cycles
   :header-rows: 1

   * - Cycle
     - Work
   * - *c*
     - Commit request. ``BUSY`` is set at the end of *c*
   * - *c* + 1 + *d*, *d* = 0 to *D* - 1
     - The first check stage reads domain *d* of the shadow set and registers its per-position and per-entry failures
   * - *c* + 2 + *d*
     - The second check stage keeps the first failure so far and collects the modules with an enabled entry in domain *d*
   * - *r* = *c* + *D* + 2
     - Decision: code 5 is checked over the collected modules and code 6 over the sub-entry counts. On a rejection, at the end of *r* ``BUSY`` clears, ``COMMIT_RESULT`` takes the code and location and ``IRQ_STATUS.REJECTED`` is set. On a valid set, ``HOLD`` is set at the end of *r*
   * - *r* + 1
     - First held cycle. S1 and the bypass accept nothing
   * - *s*
     - Swap cycle: the first held cycle in which S2 is empty, *r* + 1 when no domain accepted anything in *r*, *r* + 2 otherwise. S1 and the bypass accept nothing. At the end of *s* the active set takes the shadow set, ``HOLD`` and ``BUSY`` clear, ``COMMIT_RESULT`` becomes code 1 and ``IRQ_STATUS.DONE`` is set
   * - *s* + 1
     - S1 and S2 use the new set, and the sequencer sees the new sub-entry counts. A progressive module at rest or idle on in *s* + 1 takes its new effective pair at the end of *s* + 1, and one that is walking keeps its old pair (Section 10.1). The fit bits are 0, because they were computed under the hold
   * - *s* + 2
     - The bypass may accept again, with fit bits computed under the new set

In the full build the rejection is visible from *c* + 19 and the new set
acts from *c* + 20 or *c* + 21. ``BUSY`` reads 1 from *c* + 1 through the
swap or decision cycle. A shadow write whose access phase falls in that
interval is refused with ``pslverr_o`` and changes nothing, whatever its
strobes. In a build without the progressive sequencer ``SUB_COUNT`` is the
register of a removed unit, so a write to it completes without error also
while ``BUSY`` is set, and changes nothing (Section 11.6). A ``CTRL`` write
with ``COMMIT`` set in that interval is ignored
without error, and its ``CLEAR`` bit still acts. Reads of the shadow set
are allowed while busy.

Requests, ages, heads, both window histories and the sequence position and
effective pair of every progressive module survive a commit, and pending
requests are scanned under the new set, with the effective weights of
progressive modules that have not yet loaded the new pair. In cycle *s* + 1, a domain whose queue order, entry
classes (of every entry that holds a module, enabled or not) or candidates differ from those of *s* accepts nothing, because S1 reloads its copy of the scan order in that cycle. The
hold raises no freeze and no fallback, and a commit changes no counter.

11.5 Telemetry
--------------

Each domain *d* has four read-only counters at 0xA00 + 0x10 x *d*. Each
counts one event per cycle from the admission engine or the droop loop. An
event of cycle *t* is taken into its counter at the end of *t* + 1, so a read
in cycle *t* shows the events of every cycle up to *t* - 2.

.. list-table:: Telemetry counters of domain *d*
   :header-rows: 1

   * - Offset in block
     - Name
     - Bits
     - Event of cycle *t*
     - Update
   * - 0x0
     - ``DENIED``
     - [31:0]
     - Number of pending entries of the domain (Section 7.3) that S1 does not accept in *t*, for any reason: budget, window, freeze, hold, urgency or an order reload
     - Adds the number, saturating at 2^32 - 1
   * - 0x4
     - ``THROTTLE``
     - [31:0]
     - ``throttle_o[d]`` is not none in *t*
     - Adds 1, saturating at 2^32 - 1
   * - 0x8
     - ``RAMP_UP``
     - [15:0]
     - The upper step *hU(t)* of Section 7.6 made by S2 in *t*
     - Takes *hU(t)* when it is larger
   * - 0xC
     - ``RAMP_DOWN``
     - [15:0]
     - The lower step *hL(t)* of Section 7.6 made by S2 in *t*
     - Takes -*hL(t)* when it is larger

``RAMP_UP`` and ``RAMP_DOWN`` therefore hold the largest upper step and the
deepest lower step charged to the domain's budgets, in weight units, and never exceed
``NUM_ENTRIES`` x 31. Bits [31:16] of both are reserved. A module granted
with a bypass is counted in the step like any other grant, and is never
counted as denied.

``DENIED`` and ``THROTTLE`` are ``COUNT_WIDTH`` bits wide, a parameter of the
telemetry unit that the block sets to 32, and saturate at
2^\ ``COUNT_WIDTH`` - 1. A smaller width is used only to test saturation in a
unit testbench, and the ramp peaks keep their width at every
``COUNT_WIDTH``.

Every counter is zero after reset. A write of 1 to ``CTRL.CLEAR`` in
access-phase cycle *a* sets every counter of every domain to zero at the end
of *a*, discarding the events of *a* - 1 not yet taken in, and the counters
then count the events of cycles *a* and later. A commit does not clear them.

11.6 Build options
------------------

``ID`` reports the build options. The table gives the registers that read as
zero and ignore writes in a build that removes a unit. The telemetry
counters stay, but ``THROTTLE`` stays zero without the droop loop.

.. list-table:: Registers of removed units
   :header-rows: 1

   * - Option at 0
     - Registers and bits that read as zero
   * - ``PREEMPT_EN``
     - ``HINT_FLAG0``, ``HINT_FLAG1``, bit 2 of ``IRQ_STATUS`` and ``IRQ_ENABLE``
   * - ``DROOP_EN``
     - ``SENSOR_FAULT``, ``SENSOR_THRESHOLD``, ``SENSOR_RANGE``, ``SENSOR_RUN``, ``SENSOR_STUCK``, ``SENSOR_MISSING``, ``SENSOR_KIND0`` to ``SENSOR_KIND3``, bit 4 of ``IRQ_STATUS`` and ``IRQ_ENABLE``
   * - ``PROGRESSIVE_EN``
     - ``SUB_COUNT``, ``EFFECTIVE0`` to ``EFFECTIVE7``; no row is used, so codes 6 and 7 never occur

The addresses of removed registers stay mapped, so a read or write of them
completes without error, except a write to a read-only ``SENSOR_KIND`` or
``EFFECTIVE`` register.

11.7 Reset
----------

While ``rst_ni`` is low the shadow and active sets (sub-entry counts
included), ``AGING``, ``MONITOR``, ``SENSOR_*`` and ``MODULE_CFG`` hold
``RESET_CONFIG``, with reserved fields at zero, ``BUSY`` and
``HOLD`` are clear, ``COMMIT_RESULT``, ``IRQ_STATUS``, ``IRQ_ENABLE`` and
every telemetry counter are zero, no flag clear is asserted and ``irq_o`` is
low. A reset in the middle of a commit abandons it. The first transfer after
reset follows Section 11.1.

12. Errors and corner cases
===========================

The table gives the response to each error and to each corner case the
requirements name.

.. list-table:: Errors and corner cases
   :header-rows: 1

   * - Case
     - Response
   * - Shared entry with budget in one domain only
     - Not granted anywhere; the other domain's entries continue under interval accounting; aging bounds the wait
   * - ON and OFF cancelling within a window
     - Both admitted when every window stays inside budget
   * - All modules waking from deep idle
     - Admitted at the budget rate in every domain, each within the bound of Section 7.12
   * - Access line chattering or stuck
     - Flagged, idle timer stopped, module stays in its state
   * - Hint high for more than 256 cycles
     - Flagged, hint masked until cleared
   * - Sensor fault
     - Sticky flag, fallback budgets, usable samples still filtered, throttle never lowered
   * - Invalid configuration committed
     - Rejected with code and location, active set unchanged
   * - Commit while transitions are pending
     - Pending requests survive and are admitted once under the new set
   * - Sub-entry count, progressive enable or progressive weight committed while its module is walking
     - The module ends its walk at its old effective pair, charged the old enables and weights, and takes the new pair at the end of its first cycle at rest or idle on
   * - Budget committed below a progressive module's effective or active weight
     - Commit rejected with code 7 and the entry, active set unchanged
   * - Sub-entry count outside 1 to the map's count
     - Commit rejected with code 6 and the row, active set unchanged
   * - Budget tightened mid-window
     - The window keeps its charged histories, so admission pauses until the history fits

13. Targets
===========

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - Figure
   * - Hinted wake in an idle domain to ``clk_en_o``
     - at most 2 cycles
   * - Filtered sensor crossing to ``throttle_o``
     - at most 3 cycles
   * - Sensor noise of plus or minus 3 LSB with spikes at 1 in 1,000
     - no false throttle in 10^6 cycles, every droop of 3 or more samples caught
   * - Worst per-cycle current step per domain on the power-virus trace
     - at least 3 times lower than ungoverned gating
   * - Grant latency at 4 domains and 6 entries
     - at most 48 cycles, proved to depth 60
   * - Clock at the ASAP7 slow corner
     - 533 MHz
