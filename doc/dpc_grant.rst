Issue grant
===========

hm_dpc_grant decides in every cycle of ``clk_i`` which engines may issue one
operation. It takes the smallest of the power budget, the droop cap and its
own ramp cap as the budget in force, turns that budget into a whole number of
grants with a fraction accumulator, and grants the first eligible engines in
round-robin order. A decision starts in every cycle, with no stall, and takes
three cycles from the sample of ``ready_i`` to ``grant_o``. hm_dpc_grant holds
the budget, the ramp cap, the demand count and the output register. The
selection pipeline is in hm_dpc_grant_select.

In this note N is ``NUM_ENGINES`` (32, or 4 at the formal size), budgets are in
1/16 operation per cycle from 0 to ``BUDGET_MAX`` = 16N, and ``D(t)`` is the
decision that ``grant_o`` shows in cycle t, before the enable mask. Every rule
scales with N.

Ports
-----

Types are those of ``hm_dpc_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 18 6 18 58

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - Clock and the block's synchronized active-low reset.
   * - ``cfg_i``
     - in
     - ``grant_cfg_t``
     - ``enable`` (in force at once), ``ramp_step``, ``headroom`` and
       ``ramp_fall`` (shadowed), as the register map gives them.
   * - ``ready_i``
     - in
     - N x ``ready_t``
     - Operations ready in engine e, 0 to 3, saturating, not counting the one
       it issues in the same cycle.
   * - ``power_budget_i``
     - in
     - ``budget_t``
     - Power budget from hm_dpc_limit.
   * - ``droop_cap_i``
     - in
     - ``droop_cap_t``
     - Droop cap from hm_dpc_droop, registered there.
   * - ``grant_o``
     - out
     - ``engine_mask_t``
     - ``D(t)`` and the enable mask of cycle t, a flop and one AND gate.
   * - ``demand_o``
     - out
     - ``count_t``
     - Requested activity, registered (see `Demand and telemetry`_).
   * - ``status_o``
     - out
     - ``grant_status_t``
     - Telemetry, registered (see `Demand and telemetry`_).

Decision rule
-------------

A model of the unit needs this section and those that follow it up to
`Reset`_. The selection pipeline after them is how the RTL meets the clock. For
every cycle t:

- Engine e is eligible for ``D(t)`` when ``cfg_i.enable[e]`` is set in cycle
  t-2 and ``ready_i[e]`` of cycle t-3 is greater than
  ``D(t-2)[e] + D(t-1)[e]``. ``E(t)`` is the set of eligible engines.
- ``n(t)``, the allowance of ``D(t)``, is formed in cycle t-2 as
  `Budget and allowance`_ gives.
- ``D(t)`` holds the first ``min(n(t), |E(t)|)`` engines of ``E(t)`` in the
  order ``p(t), p(t)+1, ..., N-1, 0, ..., p(t)-1``, where ``p(t)`` is the
  round-robin pointer of ``D(t)``.
- ``p(t+1)`` is one past the last engine of ``D(t)`` in that order, modulo N.
  When ``D(t)`` is empty, ``p(t+1) = p(t)``.
- ``grant_o`` in cycle t is ``D(t)`` and ``cfg_i.enable`` of cycle t.

The pointer therefore stays where it is when nothing is granted, whether the
allowance is 0 or no engine is eligible. After reset ``p = 0`` and every
``D`` before the first decision is empty.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Cycle
     - Stage
     - Work for ``D(t)``
   * - t-3
     - sample
     - ``ready_i`` is registered.
   * - t-2
     - A
     - Budget in force, allowance ``n(t)``, eligibility against ``D(t-2)``,
       prefix counts over the rotated vectors.
   * - t-1
     - B
     - Eligibility against ``D(t-1)``, selection, pointer ``p(t+1)``.
   * - t
     - output
     - ``grant_o``. The engine issues. The number of engines granted is
       registered for the ramp cap.

Grants in flight
~~~~~~~~~~~~~~~~

``ready_i`` of cycle t-3 no longer counts the operation issued in t-3, but it
still counts the operations that ``D(t-2)`` and ``D(t-1)`` will take. Those two
decisions are the grants in flight of ``D(t)``, and subtracting them is exact,
so no engine is ever granted an operation that it does not have. A ready count
below the grants in flight, which a correct engine never shows, makes the engine
ineligible.

The case of row 2 of the design review (an engine that holds one operation at
a steady level until it issues it) runs as follows, with the allowance large
enough and the operation ready from cycle 10:

.. list-table::
   :header-rows: 1
   :widths: 20 26 26 28

   * - Decision
     - ``ready_i`` sampled
     - In flight
     - Result
   * - ``D(13)``
     - 1 (cycle 10)
     - 0
     - granted, issues in 13
   * - ``D(14)``
     - 1 (cycle 11)
     - 1 (``D(13)``)
     - not eligible
   * - ``D(15)``
     - 1 (cycle 12)
     - 1 (``D(13)``)
     - not eligible
   * - ``D(16)``
     - 0 (cycle 13)
     - 0
     - not eligible

An engine that shows 3 ready has at most two grants in flight, so it can be
granted in every cycle. One that keeps a single operation ready is granted
once in three cycles.

Grants in flight are decisions, not what ``grant_o`` showed. A decision that
the enable mask drops still counts for the next two decisions, which can only
hold back a grant, never add one.

Enable
~~~~~~

Eligibility reads the enable mask of cycle t-2 and ``grant_o`` is masked with
the one of cycle t, so ``grant_o`` never shows an engine that is disabled in the
same cycle. A bit cleared in cycle c removes the engine from ``grant_o`` from
cycle c on. A bit set in cycle c makes the engine eligible from ``D(c+2)`` on.
An allowance slot that the mask drops is lost for that cycle and is not passed
to another engine.

Issue stage and rail
~~~~~~~~~~~~~~~~~~~~

Every cycle in this document is a cycle of ``clk_i``, on which the engines'
issue stages take ``grant_o`` and drive ``ready_i`` and ``issue_class_i``
(interface document, section Engine issue). The stretch and the P-state ratio
act on the engines' core clock behind the issue stage, so they change no
cycle of the decision rule, and rules 2 to 4 and 6 hold at the issue stage as
stated.

At the rail they hold under the engine and core clock requirements of the
interface document (sections Engine issue and Core clock), with W the largest
current window that the engines state (at most 64 cycles) and H the deepest
hand-over. Rail currents are in operations per cycle, the current of one
operation issued in every cycle. The rail current of a core period is the
charge that the engines draw in it divided by its length in cycles of
``clk_i``.

- Rule 2. Each grant issues exactly one operation, except the grants that
  arrive in the first cycles of an engine's reset, which issue none, and no
  operation issues without one. The charge drawn in cycles a to b is at most
  that of the operations granted in cycles a-W to b and at least that of the
  operations granted in cycles a to b-W. Within that bound the rail current
  can exceed the allowance of the same cycles, while hand-overs filled at a
  slower clock drain. Because ``ready_i`` leaves out the operation of its own
  cycle, never falls except by an issue or a reset, and the hand-over never
  refuses a granted operation, the grants in flight above are exact at every
  core clock.
- Rule 3. Over any 64 consecutive cycles the rail current rises by at most
  the sum of two terms. The first is the rise of the grants over 64 cycles,
  as rule 3 and the ramp cap allow it at the issue stage, which reaches the
  rail up to W cycles later. The second is the speed-up of the work in flight
  by the core clock, at most one ramp step of the smallest programmed
  ``RAMP.STEP`` (1 operation per cycle at the reset step of 16). At a steady
  core clock the second term is 0. While every engine is busy, so that the
  grants are the allowance, the rail thus rises by at most two ramp steps
  plus one operation per cycle in 64 cycles, 3 operations per cycle at the
  reset step. A die whose limit
  is one ramp step at the rail needs ``RAMP.STEP`` at half of that limit, and
  the core clock sized for the halved step.
- Droop cap. A warning sample in cycle t caps ``grant_o`` from cycle t+3, and
  operations granted before that draw current up to cycle t+2+W.

The hand-over of each engine holds up to H operations that were granted
faster than a slow core clock executes them. They start as fast as the core
clock then allows, up to one per ``clk_i`` period, whatever the allowance.
With a core clock that rose in one step, every engine would start its queue
at once and the rail could rise by N operations per cycle within a core
period. The bounded rise of the core clock spreads that start over the same
64-cycle windows as the ramp.

Budget and allowance
--------------------

The budget in force in cycle c is

``B(c) = min(power_budget_i, droop_cap_i.cap if droop_cap_i.active, floor(R/64), BUDGET_MAX)``

with every input of cycle c and ``R`` the ramp cap register in cycle c. The
accumulator ``A`` has 4 bits and resets to 0. In every cycle

- ``s = A(c) + B(c)``,
- the allowance formed in cycle c is ``floor(s/16)``, and it is ``n(c+2)``,
- ``A(c+1) = s mod 16``.

Since ``B`` is at most 16N and ``A`` at most 15, ``n`` never exceeds N. Over
any run from reset, 16 times the sum of the allowances plus ``A`` equals the sum
of the budgets, so the allowances sum to the budget sum over 16, rounded down,
and never fall behind by a whole operation.

A droop cap that is active in cycle c bounds ``D(c+2)`` to
``floor((cap + 15)/16)`` grants, and the ramp cap to ``64 * cap`` from cycle
c+1. With hm_dpc_droop's registered cap, a warning sample in cycle t caps
``grant_o`` from cycle t+3.

Ramp cap
--------

The ramp cap ``R`` is a ``ramp_cap_t`` register (16 bits, 10 integer bits of
budget and 6 fraction bits, so 1/1024 operation per cycle per LSB). It resets
to 0 and is updated in every cycle c from

- ``G(c-1)``, the number of engines set in ``grant_o`` in cycle c-1 (the
  granted rate), registered at the end of that cycle,
- the target ``T(c) = 64 * min(16 * G(c-1) + headroom, BUDGET_MAX)``,

as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - ``R1``
   * - ``R < T``
     - ``min(R + ramp_step, T)``
   * - ``R > T``
     - ``max(R - ramp_fall, T)``, with no underflow
   * - ``R = T``
     - ``R``

``R(c+1)`` is ``min(R1, 64 * droop_cap_i.cap)`` when ``droop_cap_i.active`` is
high in cycle c, and ``R1`` otherwise. ``ramp_step`` is the budget rise per 64
cycles, which is exactly the ramp cap's rise per cycle in its own LSBs.
``ramp_fall`` is already in the ramp cap's LSBs per cycle.

These rules give the di/dt bound with no exception. ``R`` never rises by more
than ``ramp_step`` in a cycle, the droop cap only lowers it, and the budget in
force never exceeds ``floor(R/64)``. ``R`` never exceeds ``64 * BUDGET_MAX``,
because it rises only toward a target that does not.

A headroom of 0 holds the ramp cap at the granted rate, so after an idle spell
it never rises again. A headroom below 16 (one operation a cycle) is not enough
either when the fall is faster than the step. After an idle spell the budget
in force is then the headroom, one grant comes every few cycles, the cycle of
the grant raises the cap by the step and the next cycle without one takes it
back by the fall, so the activity stays near idle. With a headroom of 16 or
more every cycle has a grant, the target stays above the cap and the cap
climbs by the step in every cycle. Software must therefore program a headroom
of at least 16 for activity to restart at the ramp rate.

The fall rate sets how quickly the cap follows the activity down, and so how
long an idle spell must last before the full ramp applies again. A fall of
``64 * BUDGET_MAX`` (32768) or more reaches the target in one cycle. The reset
value, 64, takes 480 cycles from 32 operations down to the 2 of the reset
headroom, so a die with short barriers needs a larger value.

Demand and telemetry
--------------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Output in cycle c
     - Value
   * - ``demand_o``
     - Engines with ``cfg_i.enable`` set in cycle c-1 and ``ready_i``
       nonzero in cycle c-2.
   * - ``status_o.budget``
     - ``B(c-1)``.
   * - ``status_o.allowance``
     - The allowance formed in cycle c-1, which is ``n(c+1)``.
   * - ``status_o.ramp_cap``
     - ``R(c)``.

Reset
-----

Every flop of the unit resets asynchronously to 0: the sampled ready counts,
the decisions and grants, the pointer, the prefix counts, the allowance, the
accumulator, the ramp cap, the grant count, the demand and the telemetry.
``grant_o`` is 0 in reset. After reset the ramp cap climbs from 0, so with the
reset ramp step of 16 and a power budget of 512 the budget in force is
``floor(c/4)`` in cycle c after reset, the first allowance of one operation is
formed in cycle 13 and the first grant can be seen in cycle 15.

Selection pipeline
------------------

The decision rule has a loop of one cycle: ``D(t)`` depends on ``D(t-1)``
through the grants in flight and through the pointer. A prefix count over 32
engines, its compare and the pointer update in one cycle would be far too slow
for 2 ns at the slow corner, so we take all that does not depend on ``D(t-1)``
into stage A.

The key fact is that ``D(t-1)`` holds every engine of ``E(t-1)`` in the circular
interval from ``p(t-1)`` up to ``p(t)``, and nothing outside it. Inside that
interval an engine is eligible for ``D(t)`` only if it still has an operation
after ``D(t-1)``, and outside it ``D(t-1)`` changed nothing. The effect of
``D(t-1)`` on ``D(t)`` is therefore fixed by ``p(t)`` and ``E(t-1)`` alone.

Stage A of ``D(t)`` runs in cycle t-2, while stage B of ``D(t-1)`` runs beside
it. It knows ``q = p(t-1)`` from the pointer register and ``E(t-1)`` from stage
B's registers, and forms for every engine

- ``pre[e]``: enabled and ready above ``D(t-2)[e]``, its eligibility outside
  the interval,
- ``alt[e]``: enabled and ready above ``D(t-2)[e] + 1``, or exactly
  ``D(t-2)[e] + 1`` while e is not in ``E(t-1)``, its eligibility inside.

No vector is rotated. Every count runs in engine order:

- ``cp(e)``, the pre engines below e, so that ``cp(N)`` counts them all,
- ``ca(e)``, the alt engines below e, plus every alt engine when e is below q.

The 32 engines are 4 groups of 8. Each group counts its own engines below e and
adds an offset, the totals of the groups below it, with the whole total added
for ``ca(e)`` when e is below q. Stage A registers ``cp(e)`` complete, with
``cp(N)``, ``cp(q)`` and ``ca(q)``. ``ca(e)`` leaves stage A as the local counts
and the two offsets of each group, and stage B adds them beside its select. At
the formal size the same is done with 2 groups of 2.

Stage B of ``D(t)`` runs in cycle t-1 with ``p = p(t)``. It holds the pointer as
the mask of the engines below it, and the interval of ``D(t-1)`` as the mask of
the covered engines. The order of ``D(t)`` starts at p and puts the covered
engines last, so the rank of an eligible engine e is

- ``cp(e) - cp(p)`` when e is not covered, plus ``cp(N)`` when e is below p,
- ``ca(e) + cp(q) - ca(q) - cp(p)`` when e is covered, plus ``cp(N)`` when q
  is below p,

and e is granted when its rank is below ``n(t)``. When ``D(t-1)`` went round the
whole ring, p equals q and the second form gives the alt engines counted from
q, as it should. Only ``cp(p)`` waits for the pointer. It is one select by the
pointer mask, and every other term comes from a register, so each engine adds
one subtraction and one compare to the loop.

The last engine granted is the highest one granted below p if there is one,
and the highest one otherwise. From it stage B registers the mask of the
engines below ``p(t+1)``, the mask of the engines from p round to it, and
whether p is below ``p(t+1)``, which is the "q below p" of the next decision.
When nothing was granted the pointer stays and no engine is covered. This is the
only loop of one cycle, and it holds neither an adder nor a decode of the
pointer. A held pointer mask is rebuilt from its lowest run of ones. That leaves
every valid mask as it is and clears a corrupted one in one cycle, which the
proofs by induction need.

Worked cases
------------

Budget 12.5 operations (200). With ``A = 0`` the first sum is 200, giving 12
and ``A = 8``. The next is 208, giving 13 and ``A = 0``. The allowances
alternate 12 and 13, 25 operations in two cycles, and nothing is lost.

Droop release at 4 operations. Ramp step 16, headroom 32, power budget 512,
every engine ready and a droop cap of 64 (4 operations) released in cycle 0.
While the cap was active ``R`` was held at 4096 and ``A`` stayed at its value,
0 here. From cycle 0 on ``R`` rises by 16 a cycle, since the target of
``64 * (16 * 4 + 32)`` stays above it and grows with the grants, so ``R(c) =
4096 + 16c`` and the budget in force is ``64 + floor(c/4)``. The allowance
formed in cycle c is 4 up to cycle 14, first 5 in cycle 15, 5 in every cycle
from 57 and first 6 in cycle 79. On average it rises by one operation per 64
cycles, as the ramp step says, and never by more than one from one cycle to
the next.

Barrier of row 1 of the design review. Ramp step 8, headroom 32, fall 65535,
power budget 512. All 32 engines run at 32 operations a cycle, report 0 ready
in cycles 0 to 30 and 3 ready from cycle 31. ``D(0)`` to ``D(2)`` grant 32
engines, and ``D(3)`` to ``D(33)`` none. ``G(3)`` is the first zero, so
``T(4)`` is 2048 and ``R(5)`` falls to 2048 in one step. The allowance formed
in cycle 32 is 2, and ``grant_o`` goes from 0 to 2 operations in cycle 34, then
the ramp cap rises by 8 a cycle, half an operation per 64 cycles. With the
reset fall of 64 instead, ``R`` has only come down to 30976 by cycle 32 and the
allowance is 30 or 31. Rule 3 still holds, because the cap never rose, but the
barrier then gets little protection.

Checks
------

The unit carries each rule below as concurrent assertions that run in every
simulation, and each has a proof at the formal size (4 engines in 2 groups)
with the same properties as immediate assertions. The proofs start in reset
and leave every input free.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Proof
     - Properties
   * - ``dpc_rule2_budget``
     - ``grant_o`` shows no disabled engine. A granted engine had a ready
       count three cycles earlier above its grants of the two cycles before.
       The grants never exceed the allowance. ``16 * sum(n) - sum(B)`` stays
       between -15 and 0.
   * - ``dpc_rule3_ramp``
     - The budget in force is at most ``floor(R/64)``, the power budget and
       an active droop cap. ``R`` rises by at most ``ramp_step`` a cycle and
       is at most ``64 * cap`` after a cycle with the droop cap active. A
       droop cap active in cycle c bounds ``grant_o`` of cycle c+2 to
       ``floor((cap + 15)/16)``.
   * - ``dpc_rule4_fairness``
     - An engine that is enabled and has an operation ready in every cycle,
       while ``status_o.allowance`` is at least 1 in every cycle, waits at
       most N + 2 cycles, so it is granted within N + 3 cycles of the first.

The rule 3 proof also carries the steps from which the droop bound follows:
the allowance is at most ``floor((B + 15)/16)``, one cycle later the allowance
of the decision in stage B is within the cap, and the grants are within that
allowance. ``make formal`` runs the three proofs with the others.

.. list-table::
   :header-rows: 1
   :widths: 24 30 22 24

   * - Proof
     - Engine
     - Depth
     - Time, prove and cover
   * - ``dpc_rule2_budget``
     - PDR
     - unbounded
     - 13 s
   * - ``dpc_rule3_ramp``
     - k-induction (yices)
     - unbounded, k = 4
     - 3 s
   * - ``dpc_rule4_fairness``
     - PDR
     - unbounded
     - 7 s

Every cover of the three proofs is reached, among them an engine that waits
exactly N + 2 cycles and is then granted, so the bound of rule 4 is tight. With
the bound lowered to N + 1 the proof fails.

The bound of rule 4 follows from the decision rule. From ``D(s+3)`` on, where
s is the first cycle of the wait, the engine is eligible in every decision.
Each decision that passes it over moves the pointer at least one place closer,
so it is granted at the latest in ``D(s+N+2)``.

Rule 6 holds by construction: no signal stalls the pipeline.

Timing
------

The feedback loop is stage B, from the pointer mask through the select of
``cp(p)``, the rank compares and the search for the last engine granted back to
the masks. Stage A holds the eligibility and the counts. The ramp cap compares
each candidate (the rise, the target and the fall) with the droop limit beside
the choice between them, so the droop cap does not wait for that choice.

The block's constraints hold edges to 120 ps. Synthesis sizes gates against its
own estimate of the layout and trades every spare picosecond for area, so it
leaves weak cells driving wide fanouts with slow edges, which the timing with
ideal clocks then counts against the clock. The limit tightens a design rule
and eases no constraint. We synthesized for the slow ASAP7 corner at 2000 ps
and give the slack with ideal clocks, before repair, as ``make synth-dpc``
reports it. The unit alone has 150 ps of input delay on the ports that come
from other units' flops and 520 ps on ``ready_i``.

.. list-table::
   :header-rows: 1
   :widths: 26 16 38 20

   * - Build
     - Worst slack
     - Grant paths
     - Cells, area
   * - Whole block
     - +42.1 ps, total 0
     - loop +49.5 ps, stage A counts +205.8 ps, ramp cap +277.6 ps
     - 20,798, 3213.7
   * - Whole block, no transition limit
     - -62.0 ps
     - stage A pre counts from the enable mask -62.0 ps, loop +10.2 ps
     - 19,550, 3133.1
   * - Unit alone
     - +28.0 ps
     - loop +28.0 ps
     - 3,842, 561.9
   * - Unit alone, no transition limit
     - -51.4 ps
     - stage A pre counts from ``cfg_i`` -51.4 ps
     - 3,631, 549.7

In the whole block the worst grant path is the loop. The layout estimate of
synthesis meets the clock in every row. These builds aimed at the full period
and were not run again after synthesis was set to build for 90 % of it. In
that build (``make synth``) the worst grant path has +229.3 ps, from the base
of the selection into its below mask.

Unit testbench
--------------

``dv/dpc/unit/tb_dpc_grant`` drives the unit with engine models that keep a
real queue of operations and report it on ``ready_i``, and compares
``grant_o``, ``demand_o`` and ``status_o`` in every cycle with a cycle model
written from the decision rule above.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``grant_single``
     - Single operations at every ready count from 1 to 3 and every gap from
       0 to 5 cycles between them, engines issuing the operation in the
       cycle of its grant.
   * - ``grant_fraction``
     - Budgets with every fraction from 0 to 15/16, and a random budget per
       cycle. The allowances are summed against the budgets.
   * - ``grant_enable``
     - The enable mask changed at random while every engine requests.
   * - ``grant_barrier``
     - The barrier case, with a fast and with the reset fall rate.
   * - ``grant_droop``
     - Droop caps raised and released, the climb back after release.
   * - ``grant_idle``
     - An idle spell of 300 cycles and the restart, with the allowance
       checked in every cycle.
   * - ``grant_fair``
     - One engine among 31 busy ones at an allowance of 1, and its wait
       measured.
   * - ``grant_full``
     - Every engine granted in every cycle at the full budget.
   * - ``grant_zero``
     - A budget of 0 with every engine ready, then the ramp from 0.
   * - ``grant_random``
     - Random queues, budgets, caps, enables and ramp settings.
   * - ``grant_reset``
     - Reset in mid-traffic, with requests from the first cycle after it.

``make test-dpc`` runs the list with the simulator, and the same testbench
builds and passes under Verilator, where the twelve tests reach every line and
branch of both RTL files. Measured in the last run:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Longest wait in ``grant_fair``
     - 33 cycles, bound 34
   * - Allowance at the barrier restart
     - 2 with a fall of 65535, 30 with the reset fall of 64
   * - Largest rise of the ramp cap in a cycle
     - the ramp step in force, at most 512
