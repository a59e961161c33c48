Protection
==========

hm_prot holds the pin register, the last register before the phase pins. It
cuts single pulses on overcurrent, turns fault sources into a sticky fault
latch and a pin action, and runs the current-balance controller whose trims the
edge generator adds to the designated phase. It also drives ``run_o``, which
starts and stops the loop. The two-flop synchronizer ``hm_sync`` for the stage
fault pins is placed inside it.

Every register of the unit is reset by ``rst_ni`` to zero. Nothing in it has a
second clock or reset. In this note cycle ``c`` is the clock cycle in which an
input is seen, and "in cycle c+1" means the value a register takes at the edge
that ends cycle ``c``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, active-low asynchronous reset
   * - ``tb_i``
     - in
     - ``timebase_t``
     - time base from the modulator
   * - ``cfg_i``
     - in
     - ``prot_cfg_t``
     - enables, actions, clear strobes, thresholds, balance settings
   * - ``mod_cfg_i``
     - in
     - ``mod_cfg_t``
     - ``nph`` in force, ``nph_next``, ``apply_armed`` (other fields unused)
   * - ``enable_i``
     - in
     - logic
     - CTRL.EN
   * - ``active_i``
     - in
     - ``phase_mask_t``
     - active set in force, from the modulator
   * - ``pwm_i``
     - in
     - ``phase_mask_t``
     - registered phase states of the modulator
   * - ``boost_i``
     - in
     - logic
     - boost in progress
   * - ``vs_i``
     - in
     - ``vsample_t``
     - every registered voltage sample, early ones included
   * - ``is_i``
     - in
     - ``isample_t``
     - calibrated current sample of an active phase
   * - ``i_total_i``
     - in
     - ``itot_t``
     - sum of the active phase currents
   * - ``vmiss_i``, ``istale_i``
     - in
     - logic
     - sense fault sources, levels
   * - ``stage_fault_i``
     - in
     - ``phase_mask_t``
     - stage fault pins, asynchronous, active high
   * - ``phase_pwm_o``, ``phase_en_o``
     - out
     - ``phase_mask_t``
     - pin register; en low is tri-state, en high drives pwm
   * - ``hold_o``
     - out
     - ``phase_mask_t``
     - phases that the pin register holds low or tri-states from the next cycle
   * - ``trim_o``
     - out
     - ``[NUM_PHASES-1:0][TRIM_BITS-1:0]``
     - signed whole fine steps, one per phase
   * - ``run_o``
     - out
     - logic
     - loop runs
   * - ``sts_o``
     - out
     - ``prot_sts_t``
     - status and telemetry

Pins
----

The pin register is updated every cycle from the state of cycle ``c``. In
order of priority:

#. ``enable_i`` low: every phase tri-stated (``en = 0``, ``pwm = 0``).
#. A fault in force (see below) whose pin state was not yet a fault state in
   cycle ``c``: every phase tri-stated. This is the first fault cycle.
#. A fault in force otherwise: ``pwm = 0`` on every phase. ``en = 0`` on every
   phase if the action is tri-state, else ``en = active_i``.
#. Normal: ``en = active_i`` and ``pwm = pwm_i & active_i & ~cut_next``, where
   ``cut_next`` is the overcurrent cut state of cycle ``c+1`` defined below.

So a phase follows ``pwm_i`` with one cycle of delay, and hm_prot spends one
cycle of the 10-cycle latency budget. Shed phases are always tri-stated. In
reset and in the first cycle after reset both pin vectors are zero.

``hold_o`` is combinational and gives the hold of the pin state that the edge
ending cycle ``c`` loads. It is all ones when that state is a fault state
(rules 2 and 3), zero under rule 1, and else ``cut_next | suppress_next``. The
edge generator issues no fine strobe for a held phase. We give the hold ahead
of the pins because a strobe decided in cycle ``c`` reaches the delay line in
cycle ``c+1``, and the delay line spends a code only on a fall after its
strobe cycle. A phase cut, or taken to a fault state, at the edge ending
cycle ``c`` falls in cycle ``c+1`` itself, so a strobe decided in ``c`` would
stay loaded and retard a later pulse of that phase.

Overcurrent truncation
----------------------

Overcurrent acts on one phase and one pulse at a time, while the loop runs.
Every phase ``p`` has two state bits, ``cut`` (the pin is held low until the
modulator takes the phase low itself) and ``suppress`` (the next pulse is held
low). A sample is over the threshold when

``over[p] = run_o & is_i.valid & is_i.phase == p & active_i[p] & is_i.current > oc_thr``

with ``oc_thr`` taken as a positive number. The next states are

* ``cut_next[p] = run_o & active_i[p] & pwm_i[p] & (cut[p] | suppress[p] | over[p])``
* ``suppress_next[p] = run_o & active_i[p] & ~pwm_i[p] & (suppress[p] | over[p])``

This gives the following behaviour.

* A sample over the threshold in a cycle where ``pwm_i[p]`` is high takes the
  pin low in the next cycle and holds it low until ``pwm_i[p]`` falls. The next
  pulse is normal.
* A sample over the threshold while ``pwm_i[p]`` is low arms ``suppress``. The
  whole next pulse of ``pwm_i[p]`` is then held low, and the phase is normal
  again after that pulse ends.
* A sample in the cycle where ``pwm_i[p]`` rises cuts that pulse, which
  therefore never reaches the pin.

The calibrated current is 12 bits signed, so ``oc_thr = 2047`` turns
truncation off.

When the designated phase is cut after its fine code was loaded, the fall of
``phase_pwm_o`` is the first fall after the strobe, so the delay line spends
the code on it and retards it by less than one cycle. A sample that cuts the
phase in the decision cycle of its strobe sets ``hold_o`` in that same cycle,
so no code is loaded, and ``hold_o`` keeps the edge generator from loading one
for the remainder of the cut pulse.

``sts_o.oc_trunc`` is high for one cycle, in the cycle after a sample with
``over[p]`` while neither ``cut[p]`` nor ``suppress[p]`` was set. hm_regs
counts it.

Overcurrent fault count
~~~~~~~~~~~~~~~~~~~~~~~

Every phase has a count of consecutive truncated periods (8 bits, saturating at
255) and a flag ``seen`` that marks the current period as truncated. A period
runs from one ``period_start`` cycle to the cycle before the next. A sample with
``over[p]`` is the event, whether it cuts or suppresses. In cycle ``c``:

* Not a period start: an event with ``seen`` clear increments the count and
  sets ``seen``.
* A period start: if ``seen`` is set, the count is kept and incremented by an
  event in this cycle. If ``seen`` is clear, the period that just ended had no
  event, the run ends, and the count becomes 1 with an event and 0 without.
  ``seen`` becomes the event of this cycle.
* ``run_o`` low or the phase shed: count and ``seen`` are cleared.

A run of consecutive periods therefore ends at the first period start after a
whole period without an event on that phase. The phase reaches the fault when
its count is at least ``max(oc_periods, 1)``, and the overcurrent source is
the OR of this over all phases. The count reaches the limit at the end of the
event cycle, so the source is live one cycle after the sample and every phase
is safe at the pins two cycles after it. The cut phase itself is already low
one cycle after the sample. Once the fault is latched ``run_o`` falls, the
counts clear and the source goes inactive.

Fault sources
-------------

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Live condition in cycle c
   * - 0
     - OV
     - ``v > ov_thr``
   * - 1
     - UV
     - ``v < uv_thr``
   * - 2
     - OC
     - some phase count at ``max(oc_periods, 1)`` or above
   * - 3
     - STAGE
     - some bit of ``stage_fault_i`` after ``hm_sync`` is high
   * - 4
     - VMISS
     - ``vmiss_i``
   * - 5
     - ISTALE
     - ``istale_i``

For OV and UV, ``v`` is ``vs_i.v`` in a cycle with ``vs_i.valid``, and the last
valid sample otherwise. Both compare signed 14-bit rail codes with the 12-bit
thresholds taken as positive. Before the first sample after reset neither is
live. We keep the last sample so that a clear while the rail is still out of
range leaves the bit latched, and a threshold write takes effect at once.
Early samples count like any other. Note that UV is live at start-up, while the
rail is still low, so software enables it once the ramp is done.

Stage faults of shed phases are not masked. Every stage is powered and a fault
from any of them is taken.

``sts_o.fault_raw`` is the live vector, combinational in the same cycle, and
does not depend on the enables.

Fault latch and action
----------------------

For every source ``s``:

* ``latch_next[s] = fault_en[s] & (raw[s] | (latch[s] & ~fault_clear[s]))``
* a fault is in force in cycle ``c`` when ``fault_en & (raw | latch)`` is
  nonzero
* the action is tri-state when ``fault_en & fault_act & (raw | latch)`` is
  nonzero, else low

A clear that meets a live source leaves the bit set. A disabled source is
neither latched nor acts, and disabling a source clears its latched bit in the
next cycle. Once set, a bit stays set until a clear or until its source is
disabled. ``sts_o.fault_latch`` is the latch.

``sts_o.stage_latch[p]`` and ``sts_o.oc_latch[p]`` follow the same rule per
phase, with the STAGE and OC enable and clear bits and the per-phase live
conditions.

``run_o = enable_i & ~|(fault_en & latch)``. It is combinational from
registers. Run is high from the cycle after the clear of the last latched
fault, and the loop then restarts as at enable.

Invariant 5
~~~~~~~~~~~

The fault in force acts on the pin register's next state directly, not only
through the latch. Measured from the first clock edge that samples the fault:

.. list-table::
   :header-rows: 1

   * - Source
     - First sampling edge
     - Every phase safe at the pins after
   * - STAGE
     - first flop of ``hm_sync``
     - two edges
   * - OV, UV
     - input register of hm_sense, so ``vs_i.valid`` in the next cycle
     - one edge (the cycle after ``vs_i.valid``)
   * - VMISS, ISTALE
     - the cycle the level is high
     - one edge
   * - OC
     - the cycle of ``is_i.valid``
     - two edges, the cut phase after one

Safe means ``phase_en_o & phase_pwm_o`` is zero. In the first fault cycle every
phase is tri-stated whatever the action, because a fine code already loaded
would retard a fall of ``phase_pwm_o`` by up to one cycle and tri-state is not
delayed. From the next cycle the action state is held until the clear. A
fault overrides boost, because the pin register has the last word.

hm_prot carries the invariant as concurrent assertions in simulation:

* a stage fault pin high at an edge, with the STAGE enable high two edges
  later, leaves every pin safe after the second edge
* an enabled OV or UV sample, VMISS or ISTALE level, fault in force or latched
  bit in cycle ``c`` leaves every pin safe in cycle ``c+1``
* the first fault cycle is tri-stated on every phase

Current balance
---------------

Each phase has its own proportional-integral controller. A phase's average
current follows its duty through a first-order lag of ``L / R``, about 200
periods (150 nH against 0.7 mOhm of DCR and switch resistance), and one fine
step of duty moves it by about 1 A. An integrator alone around that lag gives
closed-loop poles whose real part is ``-1 / (2 L / R)`` whatever its gain, so
an imbalance cannot decay faster than about 400 periods, and at useful gains
the loop rings. The proportional term damps it.

Every phase ``p`` keeps two values:

* ``acc[p]``, the integrator, a signed number of fine steps with 16 fraction
  bits (``TRIM_FRAC_BITS`` + 8) in 23 bits,
* ``cmd[p]``, the trim command, with ``TRIM_FRAC_BITS`` (8) fraction bits in
  ``trim_acc_t``, which the dither below turns into whole steps.

In what follows ``lim = 65536 * trim_limit`` and ``sat(x)`` limits ``x`` to the
24-bit signed range, -2^23 to 2^23 - 1. The controller runs as a four-stage
pipeline on the current samples.

#. Cycle ``c``, with ``is_i.valid``, ``active_i[is_i.phase]``, ``enable_i`` and
   ``bal_en`` high, and ``nph`` equal to its value in cycle ``c-1``:
   ``diff = i_total_i - (is_i.current <<< nph)``, 17 bits signed, and
   ``shift = bal_shift + nph``.
#. Cycle ``c+1``: ``w = (diff * 65536) >>> shift``, arithmetic, so the shift
   rounds towards minus infinity. The integral step is ``delta = sat(w)`` and
   the proportional term ``prop = sat(128 * w)``. ``lim`` is taken from
   ``trim_limit`` in this cycle.
#. Cycle ``c+2``: ``acc[p]`` of the sample's phase becomes
   ``clamp(acc[p] + delta, -lim, lim)``.
#. Cycle ``c+3``: if the update of cycle ``c+2`` was made, ``cmd[p]`` becomes
   ``floor(clamp(a + prop, -lim, lim) / 256)``, where ``a`` is the value that
   ``acc[p]`` took in cycle ``c+2``.

The new ``acc`` is seen in cycle ``c+3`` and the new ``cmd`` in cycle ``c+4``.
A phase carrying more than the mean gets a negative step and so a shorter
on-time.

``diff`` is N times the difference between the mean of the active phases and
the phase's current, with no bit of the total dropped. Over the samples of one
period the differences of all phases then sum to zero for a steady total, so
the integrators have no common drift. A floored mean would bias every sample
by up to one current LSB and pull all integrators onto the negative limit
within a few milliseconds. The integral step is exact while
``bal_shift + log2(N)`` is at most 16.

The gains, with one current LSB of 0.25 A, are as follows.

.. list-table::
   :header-rows: 1

   * - Term
     - Gain
     - At ``bal_shift`` = 6
   * - Integral
     - ``2^-bal_shift`` fine steps per LSB and sample
     - 1/16 step per ampere and period
   * - Proportional
     - ``2^(7 - bal_shift)`` fine steps per LSB
     - 8 steps per ampere

The proportional gain is 128 times the integral gain, which puts the
controller zero at 1/128 of the sample rate, near the pole of the phase
itself. At ``bal_shift`` = 6 the loop has two real poles, with time constants
of about 26 and 118 periods.

A sample in the first cycle of a new phase count is dropped (the value of
``nph`` before the first cycle after reset counts as zero). In that cycle
``i_total_i`` still holds the phases that left, because hm_sense takes them out
of the total one edge after the new count comes into force (see "Sensing and
reference", section "Total current"). Against the new count, that total would
double the mean at a shed from 16 to 8 phases.

The update in cycle ``c+2`` is dropped when that cycle is frozen, that is
while ``boost_i`` is high, while a fault is latched (``fault_en & latch``
nonzero), or while ``apply_armed`` is high with ``nph_next`` differing from
``nph``. In any cycle where ``enable_i`` or ``bal_en`` is low every ``acc`` and
``cmd`` is cleared, and the ``acc`` and ``cmd`` of a phase outside
``active_i`` are cleared. Clearing wins over an update in the same cycle, and
an update whose phase is cleared in cycle ``c+2`` does not reach ``cmd``. The
clamps are applied only by an update, so a lower ``trim_limit`` takes hold on
each phase at its next sample.

Trim dither
~~~~~~~~~~~

Each phase keeps an 8-bit unsigned residue ``e[p]``. In the last cycle of every
period (``tb_i.slot = NUM_PHASES-1`` and ``tb_i.cycle = SLOT_CYCLES-1``):

* ``x = cmd[p] + e[p]``
* ``trim_o[p] = x >>> 8`` (floor)
* ``e[p] = x mod 256``

So the new trims are in force from the ``period_start`` cycle for the whole
period, and the average of ``trim_o[p]`` over many periods equals
``cmd[p] / 256``. With ``cmd`` within the clamp, ``trim_o`` stays within
plus or minus ``trim_limit``. ``trim_o[p]`` and ``e[p]`` are cleared in every
cycle where ``enable_i`` or ``bal_en`` is low or phase ``p`` is outside
``active_i``. The dither runs while the controller is frozen.

``sts_o.trim_acc`` carries the integrator for telemetry, ``floor(acc / 256)``,
in fine steps with 8 fraction bits.

Reset and enable
----------------

.. list-table::
   :header-rows: 1

   * - Output
     - In reset and the first cycle after it
   * - ``phase_pwm_o``, ``phase_en_o``
     - zero
   * - ``hold_o``
     - zero while ``enable_i`` is low
   * - ``trim_o``, ``sts_o.trim_acc``
     - zero
   * - ``sts_o.fault_latch``, ``stage_latch``, ``oc_latch``, ``oc_trunc``
     - zero
   * - ``run_o``
     - ``enable_i`` (no latch is set)
   * - ``sts_o.fault_raw``
     - live sources; STAGE is zero for two cycles, OV and UV stay zero until
       the first voltage sample

The fault latch works whatever the enable, so a fault that occurs while the
loop is idle is found latched at enable. Run stays low until it is cleared.
While ``run_o`` is low the cut, suppress and count state is cleared. When
enable is set with a fault already latched, the pins go through one
tri-stated cycle before the action state.

The stage fault path has a synchronizer wrapper, ``hm_sync``, with ports
``clk_i``, ``rst_ni``, ``d_i`` and ``q_o`` and parameter ``WIDTH``. It is two
flops reset to zero, so ``q_o`` follows ``d_i`` after two edges.

Verification
------------

The unit testbench (``dv/unit/tb_prot``) compares every output in every cycle
with a cycle model written from this note, and adds directed checks of the
timing above. A formal proof of invariant 5 runs at the small size
(``formal/prot_inv5.sby``).

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives
   * - ``sources``
     - each source from its first sampling edge, with both actions: first
       cycle, action, hold, a clear meeting the live source, release
   * - ``actions``
     - tri-state winning over low, a disabled source, disabling a latched source
   * - ``oc_cut``
     - a cut during a pending fine edge, a suppressed pulse, a sample at the
       threshold
   * - ``oc_count``
     - consecutive truncated periods with and without a gap, ``oc_periods`` 0
   * - ``balance``
     - round-robin samples, freeze on boost and on an armed shed, dither
       average against the command, clears
   * - ``balance_mean``
     - fifteen phases at one current and one phase an LSB above, so the mean
       is not a whole LSB: the integrators keep a zero sum over 64 periods
   * - ``balance_limit``
     - ``trim_limit`` lowered in each cycle from the sample to the command
       stage, for a step above and below the mean
   * - ``shed_mean``
     - a sample in the first cycle of a shed from 16 to 8 phases with equal
       currents leaves the integrator where it was, and the next sample is
       taken
   * - ``random``, ``reset``
     - all inputs at random. The second adds asynchronous resets in
       mid-traffic and is also run from a random initial state.
