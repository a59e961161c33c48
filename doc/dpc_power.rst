Power estimate, power limit and P-states
========================================

Three units of Harmattan-DPC keep the die's power under its limits.
hm_dpc_energy turns the operations that the engines issue into an energy per
block and keeps three exponentially weighted averages of it. hm_dpc_limit runs
one PI loop per average and gives the power budget, in the grant unit's budget
units, and a throttle flag once a block. hm_dpc_pstate holds the P-state table,
steps the operating point one entry at a time through the voltage target port
and the PLL ratio, and gives the energy scale back to hm_dpc_energy.

All three run on ``clk_i`` and reset with ``rst_ni`` (asynchronous, active
low). In these notes "cycle ``c``" is the cycle in which a value is on a port,
and a register "set in cycle ``c``" is loaded at the edge that ends cycle
``c``, so it shows the new value from cycle ``c+1``. Cycle ``n`` of a block
counts from 0 at ``block_start``. Every arithmetic value is an unsigned integer
unless it is called signed, ``>>`` on a signed value is arithmetic (floor), and
``floor(x / 2^k)`` is written ``x >> k``.

Timing of a block
-----------------

The block counter lives in hm_dpc_energy. It is reset to 0 and counts every
cycle modulo 256, so the first cycle after reset is cycle 0 of block 0.
``block_start_o`` decodes counter value 0. It is high in cycle 0 of every block,
the first cycle after reset included, and it also reads high while the unit is
in reset, which no other unit sees because they share the reset.

The once-a-block work for block ``k`` runs at the start of block ``k+1``:

.. list-table::
   :header-rows: 1

   * - Cycle of block k+1
     - Unit
     - Step
   * - 0
     - energy
     - ``block_start_o`` high, block scale of block ``k`` in force
   * - 1
     - energy
     - raw energy of block ``k`` complete (set in cycle 1)
   * - 2, 3
     - energy
     - scale multiply, scaled energy ``E`` set in cycle 3
   * - 4 to 12
     - energy
     - averages, fast in 4 to 6, medium in 7 to 9, slow in 10 to 12
   * - 13
     - energy, limit
     - ``average_valid_o`` high, errors taken
   * - 14 to 28
     - limit
     - PI loops, fast in 14 to 20, medium in 18 to 24, slow in 22 to 28
   * - 29
     - limit
     - power budget, selected window, policy flags and throttle level set
   * - 30
     - limit, P-state
     - new ``power_budget_o`` in force, ``policy_o.valid`` high

In block 0 after reset no energy has been summed yet, so none of these steps
runs until block 1. Until the first update, ``power_budget_o`` keeps its reset
value of ``BUDGET_MAX``.

Energy estimate (hm_dpc_energy)
-------------------------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``energy_cfg_t``
     - class weights, static term, one shift per window
   * - ``grant_i``
     - in
     - ``engine_mask_t``
     - grants of the cycle (``grant_o`` of hm_dpc_grant)
   * - ``issue_class_i``
     - in
     - ``[NUM_ENGINES-1:0][CLASS_BITS-1:0]``
     - class of the operation each granted engine issues in the same cycle
   * - ``scale_i``
     - in
     - ``scale_t``
     - energy scale in force, from hm_dpc_pstate
   * - ``block_start_o``
     - out
     - logic
     - cycle 0 of every block
   * - ``average_o``
     - out
     - ``[NUM_WINDOWS-1:0][ENERGY_BITS-1:0]``
     - integer part of each average, index ``window_e``
   * - ``average_valid_o``
     - out
     - logic
     - one cycle, once all three averages hold the last block
   * - ``status_o``
     - out
     - ``energy_status_t``
     - last scaled block energy and the averages

Formats
~~~~~~~

We keep the package's widths. Each one is the smallest that cannot wrap at the
largest weights, static term, scale and shift:

.. list-table::
   :header-rows: 1

   * - Value
     - Format
     - Worst case (full size)
     - Width
   * - class weight
     - unsigned integer
     - 255
     - ``WEIGHT_BITS`` = 8
   * - static term
     - unsigned integer per cycle
     - 4,095
     - ``STATIC_BITS`` = 12
   * - cycle energy
     - unsigned integer
     - 32 x 255 + 4,095 = 12,255
     - ``CYCLE_ENERGY_BITS`` = 14
   * - raw block energy
     - unsigned integer
     - 256 x 12,255 = 3,137,280
     - ``BLOCK_RAW_BITS`` = 22
   * - energy scale
     - unsigned, 8 fraction bits (256 is 1.0)
     - 1,023 (3.996)
     - ``SCALE_BITS`` = 10
   * - product raw x scale
     - unsigned integer
     - 3,209,437,440
     - 32
   * - scaled block energy ``E``
     - unsigned integer, product ``>> 8``
     - 12,536,865
     - ``ENERGY_BITS`` = 24
   * - average accumulator
     - unsigned, 24 fraction bits
     - below (2^24 - 1) x 2^24
     - ``AVG_ACC_BITS`` = 48
   * - average update difference
     - signed
     - magnitude below 2^48
     - 49

At the small size (4 engines) the cycle energy is 13 bits, the raw block
energy 21, ``E`` 23 and the accumulator 47, by the same formulas.

Block energy
~~~~~~~~~~~~

The energy of cycle ``t`` is

``e(t) = static + sum over engines j with grant_i[j] of weight[issue_class_i[j]]``

with the weights and static term in force in cycle ``t``. A cycle's energy
belongs to the block whose counter value it had, whatever the pipeline delay.
The raw energy of block ``k`` is the sum of ``e(t)`` over its 256 cycles.

The block scale of block ``k`` is the largest ``scale_i`` seen in any of its
256 cycles. Taking the largest value makes the estimate of a block in which the
scale changed err high, never low.

The scaled energy is ``E = (raw x scale) >> 8`` (truncated). The multiply is
split into four partial products of 6 raw bits by the scale in cycle 2, and
their sum in cycle 3.

Clocks of the estimate
~~~~~~~~~~~~~~~~~~~~~~

The estimate counts operations at the engines' issue stages, on ``clk_i``.
Each grant issues exactly one operation, whose class is on ``issue_class_i``
in the grant cycle (interface document, section Engine issue), so every
operation is weighed once, in the cycle of its grant and in the block of that
cycle. Its current reaches the rail within W cycles of the grant, so an
operation granted in the last W cycles of a block draws its current in the
next one. Nothing is lost or counted twice by that shift.

The energy of an operation is set by its class and the rail voltage, which the
energy scale follows. It does not depend on the core clock, so neither the
ratio nor the stretch changes a weight. Power that follows the core clock
rather than the operations (the engines' clock trees and idle pipeline stages)
rises with the ratio and falls during a stretch. The static term is scaled
with the rest, so it must cover that power at the highest ratio of the table.
The estimate then errs high at lower ratios and during a stretch.

Averages
~~~~~~~~

Each window ``w`` keeps an accumulator ``A[w]`` with 24 fraction bits, and
``average_o[w] = A[w] >> 24`` (truncated). Once a block, with ``s`` the window's
shift in force and shifts above 24 taken as 24:

``A[w] = A[w] + (((E << 24) - A[w]) >> s)``

The difference is signed and the shift is arithmetic. ``A`` then stays between
``min(A, E << 24)`` and ``max(A, E << 24)``, so it never wraps. A shift of 0
makes the average the last block's energy. Approached from above the average
reaches ``E`` exactly, approached from below it can stay up to one unit short,
because the integer part is truncated.

One 49-bit adder serves all three windows, in the order fast, medium, slow, in
three cycles each (cycle ``b`` = 4, 7 and 10 of block ``k+1``). Its operands
are loaded one cycle ahead, and it is split into three carry-selected segments
of 16, 16 and 17 bits, so the add runs from flop to flop within a cycle:

* cycle ``b``: the difference ``(E << 24) - A[w]`` is registered (adder),
* cycle ``b+1``: it is shifted by ``s`` and registered,
* cycle ``b+2``: ``A[w]`` plus the shifted difference is written (adder).

``average_o[w]`` changes at the end of cycle ``b+2`` of its window.
``average_valid_o`` is high in cycle 13, when all three hold block ``k``.
``status_o.block_energy`` holds ``E`` from cycle 4 and ``status_o.average``
equals ``average_o``.

Reset
~~~~~

Every register is reset to 0: the counter, the pipeline, the sums, the block
scale and the accumulators. The averages therefore start at 0 and rise with
their own time constants after reset, and the power limit is blind for that
time.

Power limit (hm_dpc_limit)
--------------------------

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``limit_cfg_t``
     - enable, limits, gains, software maximum, margins
   * - ``block_start_i``
     - in
     - logic
     - from hm_dpc_energy
   * - ``average_i``
     - in
     - ``[NUM_WINDOWS-1:0][ENERGY_BITS-1:0]``
     - averages, read in the ``average_valid_i`` cycle
   * - ``average_valid_i``
     - in
     - logic
     - starts one update
   * - ``demand_i``
     - in
     - ``count_t``
     - engines requesting, from hm_dpc_grant
   * - ``power_budget_o``
     - out
     - ``budget_t``
     - registered, 0 to ``BUDGET_MAX``
   * - ``policy_o``
     - out
     - ``policy_t``
     - ``valid`` one cycle per update, ``throttled`` and ``headroom`` held
   * - ``status_o``
     - out
     - ``limit_status_t``
     - loop outputs, budget, selected window, requested activity, throttle level

Each window's limit is an energy per block in the units of ``average_o``
(24 bits). The budget unit is 1/16 of an operation per cycle, and
``BUDGET_MAX`` is 512 at full size and 64 at the small size.

PI law
~~~~~~

In the update's cycle ``j`` (``j = 0`` is the cycle of ``average_valid_i``) we
take for every window ``w``:

* error ``e = limit[w] - average_i[w]``, signed, exact (25 bits),
* pre-shifted error ``x = e >> 8``, saturated to 16 bits signed
  (-32,768 to 32,767), so one step of ``x`` is 256 energy units,
* proportional term ``P = kp[w] x x``, signed, 32 bits,
* integral step ``D = ki[w] x x``, signed, 32 bits.

The gains are unsigned with 12 fraction bits (Q4.12), so ``kp = 4096`` gives one
budget unit per 256 energy units of error. The integrator ``I[w]`` carries the
same 12 fraction bits and is clamped to ``0 .. BUDGET_MAX x 4096`` (22 bits).
Sums are 33 bits signed and never wrap.

With ``Iold`` the integrator before the update:

#. ``clamped = (P + Iold < 0) or (P + Iold > BUDGET_MAX x 4096)``,
#. ``held = clamped or margin_held[w]`` (see anti-windup),
#. ``I[w] = Iold`` if held, else ``Iold + D`` clamped to ``0 .. BUDGET_MAX x 4096``,
#. output ``u[w] = (P + I[w]) >> 12`` (rounded toward minus infinity), clamped
   to ``0 .. BUDGET_MAX``.

The power budget is the minimum of ``u[0]``, ``u[1]``, ``u[2]`` and the software
maximum, where a ``budget_max`` above ``BUDGET_MAX`` counts as ``BUDGET_MAX``.
The selected window is the one with the smallest ``u``, and on a tie the lower
index (fast before medium before slow). It is still the smallest loop output
when the software maximum is lower.

Anti-windup
~~~~~~~~~~~

An integrator is held in two cases:

* its loop is clamped, by the rule above, with the proportional term of this
  update and the integrator before it. Because the integrator stays within
  ``0 .. BUDGET_MAX`` and the gains are not negative, a loop clamped high
  always has a positive error and one clamped low a negative error, so the
  hold never stops an integrator from leaving a clamp,
* ``margin_held[w]``: the window is not the selected one and its output exceeds
  the selected window's output by more than ``windup_margin``, both taken from
  the previous update (``u_prev[w] > u_prev[sel_prev] + windup_margin``). This
  keeps a quiet window from winding up while another one limits.

Schedule
~~~~~~~~

One 16 x 16 multiplier and one 33-bit adder are shared by the three loops. The
multiplier forms eight unsigned 4 x 8 partial products in the cycle after its
operands. The error's sign bit weighs -2^15, so a negative error also gives the
term ``-gain x 2^15`` in that cycle. All nine terms are summed in the next
cycle. The adder's operands are loaded one cycle ahead, and it is a carry
select of a 16-bit and a 17-bit half. The output step registers
``(P + I[w]) >> 12`` and the clamp to ``0 .. BUDGET_MAX`` follows that flop, so
``u[w]`` changes at the same edge. With ``w`` = 0, 1, 2:

.. list-table::
   :header-rows: 1

   * - Cycle j
     - Step
   * - 0
     - errors ``x`` of the three windows, ``margin_held``, ``cfg_i.enable`` sampled
   * - 1 + 4w, 2 + 4w
     - multiplier operands ``kp x x`` and ``ki x x``
   * - 4 + 4w
     - ``P`` ready, adder: ``P + Iold``
   * - 5 + 4w
     - ``D`` ready, adder: ``Iold + D``, clamp flag
   * - 6 + 4w
     - ``I[w]`` written
   * - 7 + 4w
     - adder: ``P + I[w]``, ``u[w]`` written
   * - 12
     - smaller of ``u[0]`` and ``u[1]`` and its window registered
   * - 16
     - power budget, selected window, policy flags and throttle level written
   * - 17
     - ``policy_o.valid`` high, new ``power_budget_o`` in force

At the top level ``j = 0`` is cycle 13 of a block, so the budget changes in
cycle 30. The shadowed limit settings change only at ``block_start`` and so are
constant through an update. An ``average_valid_i`` that arrives while an update
runs is ignored, which never happens at the top level.

Requested activity, policy flags and throttle level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``demand_i`` is summed over the 256 cycles of a block, from one ``block_start_i``
cycle to the cycle before the next. In a ``block_start_i`` cycle the requested
activity is set to ``sum >> 4`` and the sum restarts with that cycle's
``demand_i``. The result is the average number of engines requesting, in
budget units (0 to ``BUDGET_MAX``).

In update cycle 16, with ``B`` the power budget in force before the update (the
budget in force over most of the block just summed) and ``R`` the requested
activity:

* ``throttled = B < R``,
* ``headroom = B > R + up_margin``,
* the throttle accumulator ``T`` (12 bits) takes
  ``T + (((throttled ? 4096 : 0) - T) >> 4)``, and
  ``throttle_level = T >> 4`` (0 to 255).

``throttle_level`` is therefore the share of throttled blocks in 1/256, with a
time constant of 16 blocks. ``policy_o.throttled`` and ``policy_o.headroom``
keep their values between updates.

Limit disabled
~~~~~~~~~~~~~~

When ``cfg_i.enable`` is low in update cycle 0, the loops are not computed.
In cycle 16 every integrator is set to ``BUDGET_MAX x 4096``, every output to
``BUDGET_MAX``, the selected window to fast and the power budget to the software
maximum (at most ``BUDGET_MAX``). The policy flags and throttle level are
updated as usual. Enabling the limit later therefore starts every loop from the
full budget.

Reset
~~~~~

Integrators reset to ``BUDGET_MAX x 4096``, outputs and the power budget to
``BUDGET_MAX``, the selected window to fast, the requested activity, the demand
sum, the throttle accumulator and the policy to 0.

P-states (hm_dpc_pstate)
------------------------

The ratio sets the core clock of the engines' execution pipelines, through
their PLL, and nothing on ``clk_i``. ``ratio_o`` and ``ratio_valid_o`` are
flops on ``clk_i``, and the PLL's control logic takes them on ``clk_i``.
``pll_lock_i`` is the only port of the unit that is asynchronous. At every
ratio the grants, the issue stages and the estimate keep their cycles, and an
engine issues at most one operation per cycle of ``clk_i``. At a lower ratio
the execution takes operations more slowly, and the engine reports fewer
operations ready as its hand-over fills.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``pstate_cfg_t``
     - enable, maximum, slew, settle factor, timeouts, dwells, table
   * - ``policy_i``
     - in
     - ``policy_t``
     - from hm_dpc_limit
   * - ``error_clear_i``
     - in
     - logic
     - one-cycle pulse, PSTATE_CTRL write with the clear bit
   * - ``counter_clear_i``
     - in
     - ``[2:0]``
     - clears of the up, down and timeout counters (bits 0, 1, 2)
   * - ``tgt_valid_o``, ``tgt_code_o``, ``tgt_slew_o``
     - out
     - registered
     - voltage target in Harmattan-MPM's format (code in 0.25 mV)
   * - ``tgt_ready_i``
     - in
     - logic
     - the target is taken in a cycle with valid and ready both high
   * - ``ratio_o``, ``ratio_valid_o``
     - out
     - registered
     - new PLL ratio with a one-cycle valid
   * - ``pll_lock_i``
     - in
     - logic
     - asynchronous, through ``hm_sync``
   * - ``scale_o``
     - out
     - ``scale_t``
     - energy scale in force, registered
   * - ``done_event_o``, ``error_event_o``
     - out
     - logic
     - one-cycle events toward the interrupt
   * - ``status_o``
     - out
     - ``pstate_status_t``
     - entry in force, target, busy, error, entry done, scale, counters

Table, interfaces and system assumptions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Entry ``i`` of the table holds a voltage code, a PLL ratio and an energy scale.
Entry 0 is the lowest. Software must keep the table monotone (voltage codes and
ratios never decrease from one entry to the next) and must change the entry in
force and the target of a transition only while the unit is disabled. The unit
latches the values it uses at the start of every transition, so a table write
that lands during a transition takes effect at the next one.

The design relies on the following, which the system must guarantee:

* The rail is never below entry 0's voltage while the die clocks run.
* A reset of this block alone leaves the regulator and the PLL where they were.
* After every ``ratio_valid_o`` pulse in cycle ``r``, ``pll_lock_i`` falls in
  one of cycles ``r+1`` to ``r+4`` and rises again only when the PLL runs at
  that ratio. This holds also when the ratio is unchanged.
* From every ``ratio_valid_o`` pulse until the unit accepts the lock after
  it, the engines' core clock keeps running at a frequency between those of
  the old and the new ratio, and it rises no faster than the interface
  document allows (section Core clock). An overshoot above the higher of
  the two would run the engines faster than the rail allows, and no check of
  this block would see it.
* After a target is taken, the rail reaches it within
  ``|dV| x settle_per_code`` cycles, with ``dV`` in codes, and a rail that is
  rising never falls below where it started. ``settle_per_code`` must match the
  regulator's slew setting ``tgt_slew_o``.

``pll_lock_i`` goes through ``hm_sync``, so the unit sees the lock of cycle
``c`` in cycle ``c+2``. It ignores the lock in the first 8 cycles after a
ratio pulse (``wait < 8``, ``LOCK_BLANK``), so the lock it accepts was sampled
after the fall.

Registers
~~~~~~~~~

Besides its state, the unit keeps:

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - ``in_force``
     - entry in force
   * - ``target``
     - target entry of the transition, equal to ``in_force`` outside one
   * - ``low_code``
     - lowest voltage code the rail may have, as far as the unit knows
   * - ``tgt_code_o``
     - last voltage code sent
   * - ``ratio_o``
     - last ratio sent
   * - ``scale_o``
     - energy scale in force
   * - latched at a transition's start
     - new voltage code, new ratio, new scale, old scale (``scale_o``), old
       ratio (``ratio_o``), old voltage code (the entry in force), the settle
       codes and ``settle_per_code``
   * - ``ratio_locked``
     - the last ratio sent was confirmed by an accepted lock
   * - ``wait``
     - cycles since a ready or lock wait began, 16 bits, saturating
   * - ``down_run``, ``up_run``
     - dwell counts, 8 bits, saturating

``low_code`` is lowered to a code ``T`` in every cycle in which a target ``T``
at or below it is taken, in any state. It is raised only at the end of a settle
wait that was counted from it (step up and entry sequence). A higher target
taken late, after a timeout, therefore leaves it low, and the next step up
waits the whole settle time.

States
~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Left when
     - Next state
   * - ``OFF``
     - ``cfg_i.enable``
     - ``ENTRY_LOCK``, ratio pulse with entry 0's ratio
   * - ``ENTRY_LOCK``
     - lock accepted
     - ``ENTRY_VOLT``, target entry 0's code
   * - ``ENTRY_VOLT``
     - target taken
     - ``ENTRY_SETTLE``
   * - ``ENTRY_SETTLE``
     - settle done
     - ``IDLE``, entry 0 in force
   * - ``IDLE``
     - a step starts (see policy)
     - ``UP_VOLT`` or ``DOWN_LOCK``
   * - ``UP_VOLT``
     - target taken
     - ``UP_SETTLE``, or ``DOWN_VOLT`` if turned back
   * - ``UP_SETTLE``
     - settle done, or turned back
     - ``UP_LOCK`` with the new ratio, or ``DOWN_VOLT``
   * - ``UP_LOCK``
     - lock accepted
     - ``IDLE``, target in force
   * - ``DOWN_LOCK``
     - lock accepted
     - ``DOWN_VOLT`` with the new code
   * - ``DOWN_VOLT``
     - target taken
     - ``DOWN_SETTLE``
   * - ``DOWN_SETTLE``
     - settle done
     - ``IDLE``, target in force
   * - ``ERROR``
     - clear, with no target pending
     - ``IDLE`` if the entry is done, else ``ENTRY_LOCK`` if enabled, else ``OFF``

Every ``*_LOCK``, ``*_VOLT`` and ``*_SETTLE`` state can also be left for
``ERROR`` by its timeout, as given below, except the settle states, which have
none. A step up sends the voltage, waits the settle time and then sends the
ratio. A step down sends the ratio and awaits lock, then sends the voltage and
waits the settle time, because the old, higher energy scale stays in force
until the rail can have reached the lower voltage. Only one transition runs at
a time.

Outputs by state
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - ``tgt_valid_o``
     - ``ratio_valid_o``
     - ``scale_o``
     - ``busy``
   * - ``OFF``, ``ENTRY_*``
     - high in ``ENTRY_VOLT``
     - first cycle of ``ENTRY_LOCK``
     - largest scale of the table
     - 0 in ``OFF``, else 1
   * - ``IDLE``
     - low
     - low
     - held
     - 0
   * - ``UP_VOLT``, ``UP_SETTLE``, ``UP_LOCK``
     - high in ``UP_VOLT``
     - first cycle of ``UP_LOCK``
     - new scale from the first ``UP_VOLT`` cycle
     - 1
   * - ``DOWN_LOCK``, ``DOWN_VOLT``, ``DOWN_SETTLE``
     - high in ``DOWN_VOLT``
     - first cycle of ``DOWN_LOCK``
     - held, new scale from the first ``IDLE`` cycle
     - 1
   * - ``ERROR``
     - high while a target is still pending
     - first cycle, after a lock timeout of a step up only
     - higher of the old and new scale, or the table's largest before the entry
       is done
     - 0

A ``*_VOLT`` state holds ``tgt_valid_o`` high from its first cycle up to and
including the cycle with ``tgt_ready_i``, and ``tgt_code_o`` and ``tgt_slew_o``
stay constant meanwhile. ``tgt_slew_o`` is ``cfg_i.slew`` at the cycle that
raises the valid. ``ratio_o`` and ``tgt_code_o`` keep the last value sent.
Before the entry is done, ``scale_o`` is the largest scale of the table in the
previous cycle. ``status_o.in_force`` and ``status_o.target`` are the registers
above, ``status_o.error`` is high in ``ERROR`` and ``status_o.entry_done`` from
the end of the entry sequence until a reset.

Waits
~~~~~

**Ready.** A ``*_VOLT`` state starts with ``wait = 0``. The target is taken in
the first cycle with ``tgt_ready_i`` high. If ``ready_timeout`` is not 0 and a
cycle without ready has ``wait >= ready_timeout - 1``, the timeout occurs in
that cycle. A ready in the last cycle wins over the timeout. ``ready_timeout =
0`` means no timeout.

**Lock.** The ratio pulse is in the first cycle of a ``*_LOCK`` state, which
starts with ``wait = 0``. The lock is accepted in the first cycle with
``wait >= 8`` and the synchronized lock high. If ``lock_timeout`` is not 0 and a
cycle without an accepted lock has ``wait >= lock_timeout - 1``, the timeout
occurs in that cycle, so a lock timeout below 9 always expires. An accepted
lock wins over the timeout.

**Settle.** A settle state lasts exactly ``S + 1`` cycles, with
``S = codes x settle_per_code`` from the values latched at the transition's
start, and the step continues at the end of the last of them. If the target is
taken in cycle ``a``, the next ratio pulse of a step up is in cycle ``a + S +
2``. Two nested counters (codes left, cycles left of the current code) count
it, so no multiplier is needed. The codes are:

* step up: ``new code - low_code`` if positive, else 0, taken at the start,
* step down: ``|tgt_code_o - new code|``, taken at the start,
* turned-back step: ``|tgt_code_o - old code|``, taken when it turns back,
* entry sequence: ``|code of entry 7 - code of entry 0|``, the longest fall
  between two table voltages, so entry 0's scale is used only once the rail can
  have come down from any table voltage.

Policy and the software maximum
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The policy runs in ``IDLE`` while ``cfg_i.enable`` is high. In a cycle with
``policy_i.valid``:

* ``down_run = policy_i.throttled ? down_run + 1 : 0``,
* ``up_run = policy_i.headroom ? up_run + 1 : 0``,

both saturating at 255. In every ``IDLE`` cycle with the unit enabled, in this
order of priority:

#. ``in_force > max_entry``: a step down to ``in_force - 1`` starts, without
   waiting for a dwell and whatever the policy says,
#. ``policy_i.valid`` and ``policy_i.throttled`` and the new ``down_run >=
   down_blocks`` and ``in_force > 0``: a step down to ``in_force - 1``,
#. ``policy_i.valid`` and ``policy_i.headroom`` and the new ``up_run >=
   up_blocks`` and ``in_force < max_entry``: a step up to ``in_force + 1``.

A step starts at the end of the deciding cycle, so its first output is in the
next cycle. Both dwell counts are cleared when any transition starts, and they
stay 0 outside ``IDLE`` and while disabled. ``policy_i.valid`` outside ``IDLE``
is ignored. A lowered maximum keeps stepping down one entry after another until
the entry in force is at or below it.

A step up whose target is above ``max_entry`` in the cycle its target is taken,
or in any ``UP_SETTLE`` cycle, is turned back, provided ``ratio_locked`` is set.
The new ratio has not been sent, so the unit sends the old entry's code in
``DOWN_VOLT``, waits its settle time in ``DOWN_SETTLE`` and ends in ``IDLE``
with the old entry in force and the old scale, and ``target`` returns to the
entry in force when the step turns back. A target that is still pending
is never withdrawn, so a step up whose maximum falls in ``UP_VOLT`` turns back
once its target is taken. Once the new ratio is sent (``UP_LOCK``) the step
completes and the step down follows. A turned-back step counts as neither up
nor down.

``ratio_locked`` is set when a lock is accepted and cleared by every ratio
pulse, and reset clears it. After a lock timeout the PLL may still run at a
higher ratio than the one last sent, and lowering the voltage then would break
rule 5, so a step up that starts before the next accepted lock is not turned
back. It completes, and the lowered maximum then steps down, ratio first.

Energy scale
~~~~~~~~~~~~

The scale follows the voltage:

* until the entry sequence is done, the largest scale of the table,
* at the end of the entry sequence, entry 0's scale,
* step up: the new scale from the cycle its target is first sent,
* step down and turned-back step: the old scale until the end of
  ``DOWN_SETTLE``, then the new one (the old entry's for a turned-back step),
* timeout: the higher of the scale in force at the start and the new entry's,
  kept until a later transition changes it.

Timeouts and the error
~~~~~~~~~~~~~~~~~~~~~~

A timeout stops the transition on its safe side, which is the lower ratio with
the voltage left where it was or going up. It moves to ``ERROR``, pulses
``error_event_o`` in the first ``ERROR`` cycle and counts once. The entry in
force stays the one the step started from, and ``target`` returns to it. Its
voltage then still lies between the codes of its neighbours and ``low_code``,
so a later step up never lowers the voltage, even when a step down has left a
lower ratio that no lock has confirmed. Then:

.. list-table::
   :header-rows: 1

   * - Timeout in
     - Ratio
     - Target pending
     - Entry in force
   * - ``UP_VOLT`` (ready)
     - old, unchanged
     - the new code, until taken
     - old
   * - ``UP_LOCK`` (lock)
     - old ratio sent again
     - none
     - old
   * - ``DOWN_LOCK`` (lock)
     - new (lower), sent
     - none, the voltage is not lowered
     - old
   * - ``DOWN_VOLT`` (ready)
     - new (lower), locked
     - the new code, until taken
     - old
   * - ``ENTRY_LOCK``, ``ENTRY_VOLT``
     - entry 0's
     - entry 0's code in ``ENTRY_VOLT``, until taken
     - none, entry not done

A pending target is held until it is taken, with no further timeout. An
``error_clear_i`` pulse in ``ERROR`` is remembered until no target is pending,
and the unit leaves ``ERROR`` at the end of the first cycle with a clear seen
and no target pending after that cycle (a target taken in that cycle counts as
done). A clear outside ``ERROR`` is ignored. No transition starts in ``ERROR``,
and the policy counts stay 0. After a clear before the entry was done, the
entry sequence starts again from its ratio.

Entry sequence
~~~~~~~~~~~~~~

After reset the unit is in ``OFF`` and sends nothing. In the first cycle with
``cfg_i.enable`` high it latches entry 0 and the settle factor, and sends entry
0's ratio. Once the lock is accepted it sends entry 0's code, and once that is
taken it waits the entry settle time, after which entry 0 is in force, its
scale is used, ``low_code`` is entry 0's code and ``status_o.entry_done`` is
set. Because the rail is never below entry 0's voltage and entry 0's ratio is
the lowest, the ratio in force is safe at every step of the sequence, wherever
the rail and the PLL were before the reset. Disabling the unit during the
entry sequence or a transition does not stop it. Disabling it later stops the
policy and the maximum, and the entry sequence runs only once after a reset.

Events and counters
~~~~~~~~~~~~~~~~~~~

``done_event_o`` is high in the first ``IDLE`` cycle after the entry sequence
and after every step, turned-back steps included. ``up_count`` counts completed
steps up, ``down_count`` completed steps down (``DOWN_SETTLE`` with a target
below the entry in force), ``timeout_count`` timeouts. Each count moves at
the edge that starts the first ``IDLE`` or ``ERROR`` cycle of its transition.
Each is 16 bits and saturates. A clear that meets an increment leaves the
count at 1.

Requests that meet
~~~~~~~~~~~~~~~~~~

* Ready, or an accepted lock, in the cycle a timeout would occur: the handshake
  wins.
* A lowered maximum and a policy step in the same ``IDLE`` cycle: the step down
  of the maximum wins.
* A target taken in a cycle where the maximum is below the step up's target:
  the step turns back (with ``ratio_locked`` set).
* The last settle cycle of a step up with the maximum below its target: the
  step turns back (with ``ratio_locked`` set).
* ``error_clear_i`` in the cycle of a timeout: the unit is not yet in
  ``ERROR``, so the clear is ignored.

Reset
~~~~~

Reset puts the unit in ``OFF`` with every output low or 0 (``tgt_code_o``,
``tgt_slew_o``, ``ratio_o``), ``scale_o`` at 256 (1.0), ``in_force``,
``target`` and ``low_code`` at 0, the counters and the dwell counts at 0 and no
entry done. A reset in the middle of a transition drops a pending valid. From
the first cycle after reset ``scale_o`` follows the largest scale of the table.

Rule 5 (V/F order)
~~~~~~~~~~~~~~~~~~

The proof and the unit testbench check rule 5 against a model of the rail and
the PLL that sees only the unit's ports and the table:

* ``rail_low``, the lowest code the rail may have. A target ``T`` taken in cycle
  ``a`` at or below it sets it to ``T`` at once. A higher ``T`` starts a rise,
  and ``rail_low`` becomes ``T`` from cycle ``a + S + 2`` with
  ``S = (T - rail_low) x settle_per_code``, unless another target is taken
  first.
* ``ratio_high``, the highest ratio the PLL may run at. A ratio pulse raises it
  to at least the new ratio from the next cycle. It falls to the last ratio sent
  once the lock has fallen and risen again after the last pulse. During a
  relock it is thus the higher of the old and the new ratio, which the
  system assumption on the relock makes the highest frequency of the core
  clock.

Rule 5 is ``ratio_high <= allowed(rail_low)``, where ``allowed(v)`` is the
largest table ratio whose voltage code is at most ``v``. The model keeps its
state through a reset of the unit, as the regulator and the PLL do.

Timing
------

The energy and limit units run at 500 MHz. We measure them in the synthesis
of the whole block (``make synth-dpc``: ASAP7 slow corner, 2000 ps clock, ideal
clocks, the constraints of ``syn/hm_dpc_top.sdc``). Synthesis trades spare
time for area, so a 33-bit add that only just fits the cycle is built as a
ripple chain and misses by a few ps. The carry selects above keep every carry
chain to about 17 bits for that reason.

.. list-table::
   :header-rows: 1

   * - Path
     - Setup slack
   * - ``u_limit``: partial products to the adder operand (product sum)
     - 278.1 ps
   * - ``u_limit``: adder operands to ``pre_sum_q``, ``step_sum_q``, ``output_sum_q``
     - 254.8 ps
   * - ``u_energy``: adder operands to ``diff_q``
     - 312.1 ps
   * - ``u_energy``: adder operands to the accumulators
     - 271.8 ps

Synthesis builds for 90 % of the period by its own layout estimate, and the
block as a whole meets the clock with 188.1 ps, on the input path from
``sensor_code_i`` into the droop unit. Results move by some tens of ps from
one synthesis to the next, so we keep at least 50 ps on every path of these
two units.

Verification
------------

The P-state unit has a testbench of its own (tb_dpc_pstate). It compares every
output and status field in every cycle with a cycle model written from these
notes, and it checks rule 5 in every cycle with the rail and PLL model above,
written as a concurrent assertion. It runs the same tests under the simulator
and under Verilator.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``pstate_steps``
     - every step up from entry 0 to 7 and down again, the order and the
       cycle of each target and ratio, the step counts
   * - ``pstate_dwell``
     - dwell counts that break and restart
   * - ``pstate_up_ready_timeout``
     - no ready in a step up, the pending target, a clear that waits for it,
       the whole settle time of the next step up
   * - ``pstate_down_lock_timeout``
     - no lock in a step down, no voltage sent, recovery
   * - ``pstate_up_lock_timeout``
     - no lock in a step up, the old ratio sent again, a step up that is not
       turned back and the step down that follows
   * - ``pstate_max_lowered``
     - the maximum lowered in ``UP_VOLT``, ``UP_SETTLE`` and ``UP_LOCK``, and
       far below the entry in force
   * - ``pstate_reset_mid``
     - a reset in every phase of both steps and of the entry sequence, and at
       the highest entry, with the rail and PLL kept
   * - ``pstate_scale``
     - the scale rules with scales in no order
   * - ``pstate_entry``
     - entry timeouts, a clear with a pending target while disabled, the
       policy while disabled
   * - ``pstate_counters``
     - a counter clear that meets an increment
   * - ``pstate_random``, ``pstate_random_b``, ``pstate_reset``
     - 150,000 cycles of random policy, maximum, ready and lock behaviour,
       timeouts and clears, the last with resets

The proof of rule 5 (``formal/dpc_rule5_vf``) holds the table and the settle
factor constant and leaves the maximum, enable, timeouts, dwells, policy,
clear, ready, lock and the reset free. It starts from any rail and PLL state
allowed by the system assumptions, with the unit in reset, and is unbounded:
it states the facts that make the rule inductive and proves them together in
one step of induction. Its covers reach the end of the entry sequence, a ratio
of a step up, a turned-back step and a timeout. It takes about 90 s on a loaded
machine.

The energy and limit units have no testbench of their own. They are checked
by the top-level tests against the reference model.
