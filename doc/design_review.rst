==========================================
ballet-DIDT di/dt governor: design review
==========================================

1. Scope
========

The architecture was reviewed before design work by reading it against the
requirements and working concrete cases through it. Each finding below has a
failing case that was shown step by step, a severity, the fix taken into the
specification (the interface document), and the test or run that covers it.
A second reading of the plan against the requirements added the cases of
Section 3.

Test names are given as *bench* / *test* and run under ``make test``.

2. Findings on the architecture
===============================

The table lists the findings of the first review.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Cover
   * - L1
     - Three certain modules of weight 10 in one domain with budgets of 10.
       An OFF, then two ONs in the following cycles each pass a check of the
       window ending at the new step, yet a later window holds +20.
     - high
     - S1 checks the worst suffix of the history on each side, with the
       step S2 makes in the same cycle taken exactly (interface, Section
       7.6).
     - adm_formal / l1_window; top_cfg / l1_off_then_two_on; window checker in every
       random test
   * - L2
     - U in {A, F}, X in {A, B}, Y in {B, C}, Z in {C, A}, weights at the
       budgets, F frozen. U holds A's urgent slot forever, so X, Y and Z
       refuse each other in a cycle that no urgency breaks.
     - high
     - A request is eligible for urgency only while none of its domains is
       frozen (Section 7.9).
     - adm_formal / l2_frozen_neighbour; top_droop / droop_l2_frozen_refusal
       with the freeze raised by a real droop
   * - L3
     - A shadow write lands in a domain that the commit has already
       validated. The swap copies an unchecked weight above its budget.
     - high
     - Shadow writes, to the domain blocks and to ``SUB_COUNT``, are refused
       with PSLVERR and a busy bit is set from the commit request to the swap
       or rejection (Section 11.4).
     - top / cfg_l3_busy_refusal and top_reduced / cfg_l3_busy_refusal
       (a shadow write of every word class in every cycle from the request
       to the swap, and the set read back after it); top / cfg_reject_sub_count
       for ``SUB_COUNT``; assertions ``NoShadowWriteWhileBusy``,
       ``NoSubCountWriteWhileBusy``, ``RefusedWhileBusy``,
       ``ShadowStableWhileBusy`` and ``SubCountStableWhileBusy`` in the
       register unit
   * - L4
     - Heavy throttle is active and the code falls below range, pins at zero
       or fails parity. Taking the sensor out of the loop lifts the throttle
       and the freeze in the middle of the droop.
     - high
     - A fault never lowers the throttle level, fallback budgets replace the
       freeze, and a below-range code is a heavy-droop sample (Section 9.3).
     - droop / fault_parity, fault_above, fault_below, fault_stuck and
       fault_missing, each also raised during a heavy throttle;
       droop / stuck_mid_droop; top / droop_l4_fault_kinds; assertions
       ``LevelHeldWhileFaulty`` and ``ReleaseRunClearedWhileFaulty`` of the
       droop unit
   * - L5
     - Four sub-entries, the top one off, the next OFF refused, then a hint
       returns the module to ON with a sub-entry still off. A lower count
       committed while the module is on strands upper sub-entries.
     - medium-high
     - Return straight to ON only while every sub-entry is on, otherwise walk
       back up through WAKING. A committed count takes effect only while the
       module is fully off, so a walk down uses the count of the walk up, and
       the last step of a lower count switches every upper sub-entry
       together (Sections 10.1, 10.3 and 10.5).
     - top_prog / l5_walk_back; top_prog / prog_reversal_on and
       prog_reversal_off; assertions ``ReturnOnOnlyWhenFull`` and
       ``AvailableOnlyWhenFull`` of ``bdt_gate_fsm``,
       ``CountLoadsOnlyWhenEmpty``, ``CountHeldUnlessLoaded`` and
       ``UpperSubClocksTogether`` of ``bdt_prog_seq`` and
       ``AvailableNeedsEverySubClock`` of ``bdt_avail``; for the second
       case, top / cfg_sub_count_commit and top_prog / l5_commit_count
       commit lower counts while the modules are on and check that each walk
       keeps its count and the new one acts only once the module is fully off
   * - L6
     - Reset drops every clock enable in one cycle. A fallback that takes
       effect one cycle after S1 accepted a step lets that step exceed the
       fallback per-cycle budget.
     - low
     - Reset is outside the budget guarantee and the checkers restart at
       release. Every step is charged against the set S1 used (Sections 4
       and 7.10).
     - top / reset_mid_traffic; adm / freeze_fallback;
       top / droop_l6_fallback_mid_window
   * - B1
     - The path from the hint port through the scan to the accept register
       is about 2.7 ns, and about 2.2 ns even from a register.
     - high
     - Request formation is registered ahead of S1, and a per-entry fit bit
       registered one cycle ahead lets a lone hint in an idle domain load the
       accept register directly (Section 7.11).
     - make synth (S1 and bypass paths); top / hint_wake_latency
   * - B2
     - D1 = {R, A1..A5}, D2 = {R, B1..B5}, every weight at its budgets, all
       requesting at once. R at D1's head is refused by D2 and holds D1, so
       A5 is granted near 81 cycles where 41 are enough.
     - high
     - Certain entries are scanned before shared entries, ages tie-break by
       module number, and the specification derives the bound
       (Sections 7.4, 7.9 and 7.12).
     - adm_b2 / b2_shared; top_b2 / b2_shared_latency; make formal
       (b2_first, b2_last, and b2_free with every queue order, level and
       aging threshold free)
   * - B3
     - A proof of depth 60 from reset sees only the default configuration,
       because programming another one over APB takes about 18 cycles.
     - high
     - The formal harness drives the active configuration as free constants
       constrained by the validation rules and held stable.
     - make formal (free configuration, with a cover of a shared module at
       its weight limit)
   * - B4
     - A persistence of three samples counted from the first median
       crossing makes the throttle five cycles late.
     - medium
     - Latency is counted from the port sample that completes the detection
       condition, and the specification states the noise model (Section 9.2).
     - droop / latency (2 cycles), droop / noise and droop / droops on the
       noise model; top / droop_throttle_latency
   * - B5
     - Age compare, 12-way maximum and the cross-domain AND do not fit in S1.
     - medium
     - Urgency is computed one cycle ahead from registered ages and held in a
       register (Section 7.9).
     - make synth (aging paths)
   * - O1
     - A hint held in cycles t and t+1 on an idle OFF module. The bypass bit
       is still set in t+1 and S2 grants the ON twice. A hint on a module
       already ON grants an ON with no request.
     - high
     - The bypass requires the module OFF with nothing registered or in
       flight, from registered state (Section 7.11).
     - adm / o1_held_hint; top / o1_held_hint
   * - O2
     - B's ON is registered in t-1 and A is bypassed in t in the same domain.
       Both are granted in t+1 for +20 against a budget of 16. The window
       side fails the same way because the bypass never loads the bound.
     - high
     - Bypass only while the domain's slice of the request register is empty
       and nothing of it is accepted. The bypassed step enters the exact S2
       step of the next cycle like any other grant (Section 7.6).
     - adm_formal / o2_bypass_and_request; top / o2_bypass_and_request,
       per-cycle and window variants in domain 4 with the port budget
       checker; top_reduced / o2_bypass_and_request, where the hints are
       ignored
   * - O3
     - M's OFF is registered in s and demand arrives in s while S1 accepts
       the OFF. M returns to ON, available rises in s+1, and clock and
       available fall together in s+2.
     - high
     - Return to ON only once the OFF is neither registered nor in flight
       (Section 5.2).
     - top_cfg / o3_parking_race
   * - O4
     - The request register is formed from the state before S2's update, so
       an OFF granted in t+1 is pending again in t+2 and its credit admits
       +22 against a budget of 12.
     - high
     - Requests are formed from the next gating state (Section 7.2).
     - top / o4_back_to_back
   * - O5
     - A commit waits for no transition to be registered, which never
       happens while a request waits for headroom, so admission hangs.
     - high
     - The quiescent boundary is S1 and S2 empty under the commit hold, and
       registered requests carry no configuration (Section 11.4).
     - adm / hold_quiescent for the engine; top / cfg_o5_commit_pending and
       top_reduced / cfg_o5_commit_pending (every module asks to wake, then
       to park, across a swap that changes orders, weights, budgets and
       classes; each pending request is granted once under the new set, with
       budgets checked against the set that accepted each step); random
       commits during top / random and top / droop_random; assertions
       ``SwapOnlyWhenQuiet``, ``ActiveChangesOnlyInSwap`` and
       ``SubCountChangesOnlyInSwap`` in the register unit and
       ``NoAcceptUnderHold`` at the top level

3. Cases from the second reading
================================

The table lists the cases found by reading the plan a second time.

.. list-table:: Second-reading cases
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Cover
   * - R1
     - Light threshold 100, heavy 80, lower range 40, persistence 3. A real
       droop delivers 120, 30, 25, 20, 20. The first 30 raises a range fault
       and takes the sensor out of the loop, so the droop never throttles,
       and one spike out of range hides every later droop.
     - high
     - Usable samples keep feeding the filter after a fault, below-range
       codes enter it as code 0, and the held level may rise but never fall
       (Section 9.3).
     - droop / r1_range_droop
   * - R2
     - An L2 bank runs at a count of 2 with a weight of 10, which covers its
       last step of five sub-entries, and is ON. A commit sets a count of 6
       and a weight of 2. The count waits until the bank is at rest but the
       weight acts from the swap, so its first OFF step switches five
       sub-entries and is charged 2, and the real step in each domain is
       five times its charge while every checker of charged weights passes.
       An OFF bank with an ON request registered across the commit does the
       same on the way up.
     - high
     - Each progressive module keeps an effective pair, its count and its
       weight in each of its domains, loaded together from the active set
       at the end of every cycle in which the module is at rest (OFF, no
       request registered or in flight and no hint), so never in a cycle in
       which S1 or the bypass can accept it. S1, S2, the window history and
       the fit bits charge every step of the module its effective weights,
       and a module whose weights changed in the cycle before is not
       bypassed. The register unit exposes the pairs (interface, Sections
       10.1, 10.8 and 7.11). Findings F1, F2 and F4 of Section 5 changed
       this fix.
     - top / r2_commit_during_walk, top / r2_registered_request and top /
       r2_reversal_across_commit, also in top_reduced, with the real-current
       checker of the top-level testbench in every run; assertions ``PairLoadsOnlyWhenIdle``,
       ``PairHeldThroughStep`` and ``PairChangeFlagged`` of ``bdt_avail``
       and ``CountLoadsOnlyWhenEmpty`` and ``CountHeldUnlessLoaded`` of
       ``bdt_prog_seq``; top / cfg_sub_count_commit and top_prog /
       l5_commit_count for the counts
   * - R3
     - In the reduced build the sub-clock enables are held low, so an L2
       bank becomes available with its sub-clocks stopped, or, read as high,
       they run from reset without a grant.
     - high
     - Without the sequencer each wired sub-clock enable of a module follows
       the module's clock enable, whatever the programmed count, and the
       weight covers the whole module (Sections 5.4 and 10.8).
     - top_reduced / sub_clk_follow; top_reduced / random
   * - R4
     - A commit raises M's weight from 2 to 20 with a window budget of 20.
       M's hint in the swap cycle finds a fit bit computed under the old set
       and is admitted with a bound of 2, then S1 accepts 18 more.
     - high
     - The bypass is blocked while the commit hold is set, through the swap
       cycle, and the fit bits are cleared by the hold, so they are
       recomputed under the new set before the bypass resumes (Sections 7.11
       and 11.4).
     - adm_formal / bypass_commit_swap
   * - R5
     - Read as a pulse of use, ``access_i`` never rises for an OFF ALU that
       issue select waits on, so the core hangs. A one-cycle pulse is also
       lost to a deglitch of two cycles.
     - high
     - ``access_i`` is a demand level, raised before issue and held until the
       module is available and the work is done. Chatter counts demands
       withdrawn before the module became available (Section 6).
     - top_cfg / demand_level
   * - R6
     - A progressive module walks at an old weight of 10 when a commit sets
       budgets of 8 in one of its domains. Neither S1 nor the bypass can
       ever admit its next step, so it stays in WAKING or PARKING and its
       domain's aging slot is held.
     - high
     - A commit is rejected with code 7 when the effective weight of an
       enabled progressive entry, or its weight in the active set, which a
       module at rest can still load before the swap, exceeds a normal or
       fallback budget of the new set (interface, Section 11.4).
     - top / r2_reject_weight_in_use, also in top_reduced, where no commit
       ends with code 7, and top / r2_reject_held_pair, with the effective
       weight and the active weight on either side of the budgets; assertions ``ResultCodeLegal`` of
       ``bdt_cfg_validate`` and ``EffectiveWeightWithinBudgets`` at the top
       level

4. Findings from verification
=============================

The admission engine's own testbench found the case below against the
rules as first specified. It changed the architecture, so it carries the
same review as the findings above.

.. list-table:: Verification findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Cover
   * - V1
     - An urgent shared module fits its first domain but not yet its second.
       The first domain accepts it, and the widened bound of that acceptance
       blocks the first domain in the next cycle, when the second domain
       accepts it. The two domains accept it in alternate cycles and it
       misses the grant bound.
     - high
     - S1 takes the step that S2 makes in the same cycle exactly. It is
       summed from the accept registers of every domain, the accepted
       directions and the registered freeze, so an acceptance that another
       domain refused is never counted (interface, Section 7.6).
     - adm / random, adm / hold_quiescent, adm_formal / random,
       adm_formal / l2_frozen_neighbour, formal_sim / props,
       formal_sim / shared_case, top_cfg / v1_alternate_acceptance and the
       formal task latency_case

5. Review of the effective pair
===============================

The specification of the effective pair was read again against the
requirements. The table lists the findings. F1 was worked with concrete
weights and the others from the rules.

.. list-table:: Effective-pair findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Cover
   * - F1
     - An L2 bank in domains A and B walked up at count 2 with entry A
       enabled at weight 10 and entry B disabled, and is ON. A commit
       enables B at weight 10. Code 7 sees weight 0 in B and passes, the
       enables act from the swap and the weights only at rest, so the first
       OFF step switches 10 units in B at a charge of 0. With an OFF step of
       16 by another module in the same cycle, the real step in B is 26
       against a budget of 16.
     - high
     - The entry enables are part of the pair, loaded with the count and
       weights and used by the engine as candidates. Code 7 checks the
       effective weight where the effective enable is set and the active
       weight where the active enable is set. ``EFFECTIVE``\ *r* reads the
       enables in bits [27:24] (interface, Sections 10.1, 10.8, 11.2.6 and
       11.4).
     - assertion ``EffectiveWeightWithinBudgets`` at the top level, under
       every top-level test; top / r2_enable_across_commit, with the
       real-current checker
   * - F2
     - A bank ON at an old pair that is accessed in every cycle, or woken
       again by its wake latch before it reaches rest, keeps the old pair
       without bound, and code 7 rejects every lower budget without bound.
     - medium
     - The pair is also loaded at the end of a cycle in which the module is
       ON with no request registered and nothing in flight, and the position
       is set to the new count. Every sub-entry stays on (interface,
       Sections 10.1 to 10.3).
     - assertions ``FullLoadOnlyWhenFull``, ``FullLoadKeepsSubClocks``,
       ``OneStepPerGrant`` and ``HoldWithoutStep`` of ``bdt_prog_seq`` and
       ``PairLoadsOnlyWhenIdle`` of ``bdt_avail``; avail / random draws
       counts at random and checks the effective count and sub-clock
       enables after loads at rest and while ON; top_prog / random,
       l5_commit_count and top / r2_busy_on_load
   * - F4
     - A hint in the cycle after a load that changed the pair is refused by
       the bypass and takes the request path, so ``clk_en_o`` rises three
       cycles after the hint in an idle domain, at a time unrelated to a
       commit.
     - medium
     - Each entry registers a second fit bit under its active enable and
       weight, and a registered flag per module selects it in the cycle
       after a changed pair. The bypass block is removed (interface,
       Sections 7.11 and 10.7).
     - top / hint_wake_latency; top / r2_hint_after_load aims a hint at the
       cycle after a load at rest
   * - F5
     - ``RESET_CONFIG`` with a count of 1 and a weight of 12 in a row of
       six sub-entries passes Section 11.4, yet the pair reset to count 6
       with weight 12.
     - medium
     - The pair resets to the count, enables and weights of
       ``RESET_CONFIG`` (interface, Sections 10.1, 10.9 and 11.2.6).
     - elaboration check ``ResetCountFits`` of ``bdt_prog_seq``; no build
       with a reset count below the wired count yet
   * - F6
     - Section 7.11 named the wrong cycle as the one in which the bypass
       was blocked.
     - low
     - Moot, because the block is removed by F4.
     - none needed

6. Review of the queue scan rebuild
===================================

The S1 scan was rebuilt in position order, with the entries gathered into
scan slots from registered copies of the order and the heads, prefix sums,
rooms formed once per domain, a first-failure search and a scatter back to
the entries. The new structure was read against
the admission rules for cases in which it would accept or move heads
differently, or miss its area or timing budget. The table lists the
findings.

.. list-table:: Scan rebuild findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Cover
   * - Q1
     - Budgets up = down = 40, window_up = 20, window_down = 40, an empty
       history and a certain OFF of weight 15 granted by S2 (h = -15).
       Certain ONs of weights 12 and 10 are pending at positions 3 and 4
       with the head at 3. The rules accept position 3 and stop at 4,
       because a window that holds the new step may leave h out. Rooms of
       up and window_up - h accept both, a step of +22 against a window
       budget of 20.
     - high
     - The per-cycle rooms are min(up, window_up) and min(down,
       window_down), for the scan and the urgent entry alike.
     - adm_directed / q1_window_room_up and q1_window_room_down; assertion
       ``ScanMatchesRules`` of the queue under every test
   * - Q2
     - A commit permutes a queue order, or an L2 bank at rest loads an
       effective enable that adds a candidate in one domain and changes its
       class in another. The rules accept nothing in that cycle in those
       domains. An order copy loaded only at a commit would scan under the
       old or the new order.
     - high
     - The copies of the order, classes and candidates load every cycle,
       and a cycle in which they differ from the live values accepts
       nothing and holds the heads.
     - top / q2_commit_permutes_order and q2_effective_enable_load,
       top_reduced / q2_commit_permutes_order
   * - Q3
     - Prefix levels in carry-save, a head correction, a room adder after
       the step tree and two crossbars add up to more logic than the flat
       trees that missed the clock.
     - high
     - The order copy is held already rotated to each head, so the gather
       selects come from registers and no head correction is needed. The
       prefix sums stay in carry-save form, and the step and the certain
       total reach every check through rooms kept as carry-save pairs, so
       the only carry chain of a check is its sign. The first failure is a
       log-depth OR network.
     - path table of ``make synth`` in the README; the queue still misses
       the clock before placement (README, known issues)
   * - Q4
     - Four 12-entry queues of about 8,000 cells and the rest of the block
       exceed the 60,000-cell layout limit.
     - medium
     - A queue budget of about 12,000 cells, and layout unit by unit from
       the one configuration and SDC when the reduced size is larger.
     - cells per unit in ``make synth``; ``make pnr``
   * - Q5
     - Two superseded rules (heads moved in S2, and the accepted bound
       charged instead of the exact S2 step) were left in the architecture.
     - medium
     - Both rules now read as the interface states them, heads at the end
       of S1 and the exact step.
     - the V1 and head tests, unchanged: top_cfg / v1_alternate_acceptance,
       adm_directed / aging_shared and the adm random tests

7. Review of the progressive charge
===================================

The charge of a progressive step was read again against the real current of
its sub-entries, with each sub-entry of an L2 bank drawing 2 weight units in
each of its domains. The table lists the two cases. Both hold every charged
sum inside the budgets while the current at the pins exceeds them.

.. list-table:: Progressive-charge findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Cover
   * - C1
     - Full build, L2 bank 60 at a count of 2 with a weight of 10 in its one
       enabled domain 0, whose budgets are ``up`` = ``down`` = 16, and
       budgets of 255 per cycle and 1023 per window in every other domain. Its first
       OFF step switches sub-entries 1 to 5. Its second switches sub-entry 0
       alone, a real step of -2, and is charged -10, so S1 accepts ONs of
       modules 36, 37 and 45 (+26) beside it with a charged sum of 16. The
       real step of domain 0 is +24.
     - high
     - Every step of a progressive module is charged as a range, 0 to +w
       ON and -w to 0 OFF, so its entries are shared in S1 whatever their
       number of enabled domains (interface, Sections 7.3 and 10.8).
     - top / prog_charge_cycle, with the real-current checker of the
       top-level testbench; assertion ``ScanMatchesRules`` of the queue
   * - C2
     - As C1 with ``window_up`` = 20, the bank certain or shared. The second
       OFF step is granted with module 37, then 45 and 48 follow in the next
       two cycles. The exact steps 0, +10 and +10 keep every charged window
       at 20, while the real steps +8, +10 and +10 put +28 in one window.
     - high
     - S2 gives each domain an upper and a lower step, and the window
       keeps the suffix maximum of the upper steps and the suffix minimum of
       the lower steps, which the S1 checks, the fit bits of the bypass and
       the telemetry ramps use (interface, Sections 7.6, 7.11 and 11.5).
     - top / prog_charge_window, with the real-current checker of the
       top-level testbench; assertions ``SuffixMaxMatchesHistory`` and
       ``SuffixMinMatchesHistory`` of the window

Since every entry of a sequenced module is shared, a pair load can no
longer change the class of an entry, and the class change of case Q2 does
not arise. A pair load still changes candidates, which case Q2 covers with
the same reload.

The changed rules were then worked through again with concrete cases: a
mix of certain, shared and sequenced entries in one scan, the urgent path,
both histories across a fallback switch and a commit, the two fit bits
around a pair load, a sequenced module shared between domains, reversals in
mid-walk, the counts 1 and *P*, the telemetry ramps, the grant bound and the
validation codes 3, 4 and 7. Every rule is at least as strict as before, no
step of a valid configuration is refused for good, and no further fault was
shown. The reading found terms that still spoke of one exact step, and the
specification now uses the term sequenced module for the range charge
throughout.
