Droop sensing and response
==========================

Two units of Harmattan-DPC handle a droop on the die. hm_dpc_sense calibrates
the codes of the droop sensors, judges which sensors can be trusted, and forms
the minimum over them for the release decisions and for telemetry.
hm_dpc_droop compares every trusted code with the emergency and warning
thresholds in the cycle it arrives, raises the clock stretch and the droop cap,
holds and releases them, and counts the events.

Both units run on ``clk_i``. Each sensor drives its code from an output
register on ``clk_i``, so a code changes only at an edge of ``clk_i``, all its
bits together, and the one-cycle compares below take it with no synchronizer.
The code of a measurement is in that register at most one cycle of ``clk_i``
after the measurement ends, so a sensor that measures on another clock must
cross into ``clk_i`` inside itself within that cycle.

The code must not follow the stretch, so a sensor that measures margin
against the engines' core clock takes the unstretched period of the ratio in
force. A code that rose with the stretch would let the release decisions
below end a stretch while the droop lasts. From a ``ratio_valid_o`` pulse
until the P-state unit accepts the lock after it, the sensor takes the
period of the higher of the old and the new ratio. That is the shortest
period the core clock can have during the relock (interface document,
section Core clock), so the code is never above the true margin.

A higher code means more timing margin. Codes are 7-bit unsigned (``code_t``,
0 to 127) and offsets 8-bit signed (``offset_t``). All types are in
``hm_dpc_pkg``. Cycle ``c`` is the cycle in which an input is presented, and
"in cycle c+1" is the value that a register takes at the edge that ends cycle
``c``. The configuration inputs (``cfg_i``) act in the cycle in which they are
presented, unless a section says otherwise. Every register of both units is
reset by ``rst_ni``, to the values given in the sections below.

Calibration and range
---------------------

Each sensor ``s`` has its own offset. In every cycle its code is calibrated
and checked against the valid range:

- ``sum = sensor_code_i[s] + offset[s]``, formed exactly as a 9-bit signed
  number (-128 to 254),
- ``cal = 0`` if ``sum < 0``, ``127`` if ``sum > 127``, otherwise ``sum``,
- ``below = cal < valid_low``,
- ``above = !below && cal > valid_high``,
- ``code[s] = below ? 0 : cal``, the calibrated code.

A code below the range is taken as 0, the deepest droop, because a deep droop
drives every sensor there at once. It is used like any other code and never
counts against the sensor. A code above the range is not used in that cycle
and counts toward the faulty mark. When ``valid_low > valid_high`` a code can
be on both sides, and it is then taken as below. The reset values of the register
file (0 and 127) make every code valid.

``code_valid_o[s]`` is high when the sensor is neither masked nor faulty and
its code is not above the range. A mask bit of 1 leaves the sensor out.
``below_range_o[s]`` is ``below``, whether or not the sensor is valid. Both
outputs are combinational in the same cycle as ``sensor_code_i``. The mask,
offsets and range come from ``cfg_i`` and the faulty bits from registers. The
calibrated code itself stays inside the unit and feeds the minimum tree and
the minimum hold.

.. list-table:: Outcome for one sensor in one cycle
   :header-rows: 1

   * - Sensor and code
     - ``code_valid_o``
     - Above-range run
   * - masked
     - 0
     - set to 0
   * - faulty, not masked
     - 0
     - set to 0
   * - below the range
     - 1
     - set to 0
   * - inside the range
     - 1
     - set to 0
   * - above the range
     - 0
     - counts

Faulty sensors
--------------

Every sensor has an above-range run count (0 to 15) and a sticky faulty bit,
both reset to 0. The run counts the consecutive cycles in which the sensor is
above the range while it is neither masked nor faulty. In every other cycle it
is set to 0. When the run reads 15 and the sensor is above the range again,
that 16th cycle sets the faulty bit at its edge and the run returns to 0. A code above the range in cycles ``t`` to ``t+15`` therefore gives
``status_o.faulty[s]`` high from cycle ``t+16``.

``fault_clear_i[s]`` in cycle ``c`` clears the faulty bit at the edge that ends
``c``. A set in the same cycle wins, so a clear that meets a 16th above-range
cycle leaves the sensor faulty and the fault event is raised. A clear does not
touch the run. Because the run is held at 0 while a sensor is faulty, a sensor
that is still above the range after a clear in cycle ``c`` counts cycles
``c+1`` to ``c+16`` and reads faulty again from ``c+17``.

``fault_event_o`` is registered. It is high for one cycle, the first cycle in
which one or more sensors read faulty after reading not faulty, and sensors
that become faulty at the same edge give one pulse. A clear gives no event.

Minimum tree
------------

The minimum over the valid sensors comes out of a tree pipelined over three
cycles. The codes and validity of cycle ``t`` are registered at the edge that
ends ``t``, the first half of the tree levels is registered at the end of
``t+1``, and the rest at the end of ``t+2``, so the result is on
``status_o.min_code`` and ``status_o.min_valid`` in cycle ``t+3``. The latency
is the same at every size.

- ``min_code`` is the smallest ``code[s]`` of cycle ``t`` over the sensors
  with ``code_valid_o[s]`` high. ``min_valid`` is high when at least one
  sensor was valid.
- With no valid sensor ``min_code`` reads 127 and ``min_valid`` reads 0.
- Every register of the tree resets to the no-valid-sensor value, so
  ``min_code`` reads 127 and ``min_valid`` 0 in the first three cycles after
  reset.

Fail-safe flag
--------------

``status_o.fail_safe`` is registered from the state of the previous cycle. It
is high in cycle ``c+1`` when in cycle ``c`` every sensor is masked or faulty
(the faulty bits as read in cycle ``c``). It resets to 0. A sensor whose
faulty bit is set at the end of cycle ``t`` therefore brings the fail-safe flag
in cycle ``t+2`` at the earliest.

A cycle in which every usable sensor reads above the range has no valid code
and no minimum, but it does not raise the fail-safe flag by itself. If the
codes stay there, the sensors become faulty after 16 cycles and the flag
follows.

Minimum hold
------------

Every sensor keeps the lowest valid code seen since the last clear in
``status_o.min_hold[s]``, for telemetry. The hold is fed from the first
register of the minimum tree, so the sample of cycle ``c-1`` is merged at the
edge that ends cycle ``c``. With ``v`` and ``x`` the sensor's ``code_valid_o``
and ``code`` in cycle ``c-1``:

.. list-table:: Minimum hold update at the end of cycle c
   :header-rows: 1

   * - ``min_hold_clear_i[s]`` in cycle ``c``
     - ``v``
     - ``min_hold[s]`` in cycle ``c+1``
   * - 0
     - 0
     - unchanged
   * - 0
     - 1
     - ``min(min_hold[s], x)``
   * - 1
     - 0
     - 127
   * - 1
     - 1
     - ``x``

The hold resets to 127, which means no valid code was seen. A clear that meets
a new lower code therefore keeps that code, so a read in cycle ``c`` that
clears the hold sees every sample up to cycle ``c-2`` and the next read sees
every sample from ``c-1`` on. No sample is lost or counted twice.

Droop compares
--------------

hm_dpc_droop compares the calibrated code of every valid sensor in the cycle
it arrives. For cycle ``c``, with ``en`` the droop enable (``cfg_i.enable``,
CTRL bit 0) and ``code[s]`` as defined above:

- ``emergency(c) = en && any s: code_valid_i[s] && code[s] < cfg_i.emergency``,
- ``warning(c) = en && any s: code_valid_i[s] && code[s] < cfg_i.warning``,
- ``fail_safe(c) = en && fail_safe_i``,
- ``cap_trigger(c) = emergency(c) || warning(c) || fail_safe(c)``.

Both compares are strictly below, so a threshold of 0 never fires. The
emergency sample raises the cap as well as the stretch, whatever the two
thresholds are. The fail-safe flag raises the cap but not the stretch.

The release decisions use the minimum from the tree, which lags the samples by
three cycles:

- ``stretch_clear(c) = min_valid_i && min_code_i > cfg_i.emergency_release``,
- ``cap_clear(c) = min_valid_i && min_code_i > cfg_i.warning_release``.

A cycle with no valid minimum never counts toward a release.

Clock stretch
-------------

The stretch has three registers, all reset to 0: the output ``stretch``
(``clk_stretch_o``), the remaining hold ``left`` (0 to 254) and the release run
``run`` (0 to 255). With ``H = cfg_i.stretch_hold`` and
``N = cfg_i.stretch_release`` in cycle ``c``, we first form

``run_next = (emergency(c) || !stretch_clear(c)) ? 0 : min(run + 1, 255)``

and then update at the edge that ends ``c``, the first matching row applying:

.. list-table:: Stretch update at the end of cycle c
   :header-rows: 1

   * - Condition in cycle ``c``
     - ``stretch``
     - ``left``
     - ``run``
   * - ``!en``
     - 0
     - 0
     - 0
   * - ``emergency(c) && !stretch``
     - 1
     - ``max(H, 1) - 1``
     - ``run_next``
   * - ``emergency(c) && stretch``
     - 1
     - ``max(left - 1, 0)``
     - ``run_next``
   * - ``stretch && left > 0``
     - 1
     - ``left - 1``
     - ``run_next``
   * - ``stretch && run_next < N``
     - 1
     - 0
     - ``run_next``
   * - otherwise
     - 0
     - 0
     - ``run_next``

In words:

- An emergency sample in cycle ``t`` gives ``clk_stretch_o`` high in cycle
  ``t+1``. This is the fast path, a compare, an OR and a flop.
- The minimum hold counts from the raise. A raise in cycle ``t+1`` keeps the
  stretch high in cycles ``t+1`` to ``t+max(H,1)``, and a hold of 0 acts as 1.
  ``H`` is taken once, in the cycle of the emergency sample that raises it, so
  a later change of the register does not alter a running hold.
- After the hold the stretch stays high until ``run_next`` reaches ``N``, which
  is ``N`` consecutive cycles in which the minimum is valid and above the
  emergency release threshold and no emergency sample is seen, the cycle of
  the decision included. The stretch is low from the cycle after. ``N`` is
  read in every cycle. With ``N = 0`` the stretch falls as soon as the hold
  has elapsed and no emergency sample is seen.
- A new emergency sample during the hold or the release keeps the stretch high
  and sets the run back to 0. It does not restart the hold.
- Because the minimum lags by three cycles, the first two or three release
  cycles after an emergency can see samples from before it. We program ``N``
  to 3 or more to avoid a release on those.

The stretch acts on the core clock of the engines' execution pipelines only.
This block, the sensors' output registers and the engines' issue stages stay
on ``clk_i``, so no cycle count in these notes changes while it lasts. The
stretch gives the execution pipelines timing margin during a droop. It does
not lower the grants, which is the droop cap's job. The operations in flight
draw more current once the core clock is fast again, so when
``clk_stretch_o`` falls the clock generator returns the core clock at the
bounded rise of the interface document (section Core clock), not in one step.

Droop cap
---------

The cap follows the same rules with its own registers (``cap``, ``cap_left``,
``cap_run``, reset to 0), with ``cap_trigger`` in place of ``emergency``,
``cap_clear`` in place of ``stretch_clear``, ``cfg_i.cap_hold`` for ``H`` and
``cfg_i.cap_release`` for ``N``. The fail-safe flag is a trigger in every
cycle it is high, so the cap is never released while it lasts.

``droop_cap_o`` is registered. ``droop_cap_o.active`` is the ``cap`` register,
so a warning, emergency or fail-safe sample in cycle ``t`` gives it high in
cycle ``t+1``. ``droop_cap_o.cap`` is ``cfg_i.cap`` registered in every cycle,
whether the cap is active or not, and resets to 0. hm_dpc_grant applies the
cap to the grants from cycle ``t+3`` at the latest.

Droop enable
------------

While ``cfg_i.enable`` is low every compare reads 0, and the stretch and cap
registers with their hold and run counts are cleared at the end of the cycle.
A stretch or cap in progress therefore ends in the cycle after the enable
falls. No event is raised while the enable is low, so the counters do not
advance, but their clears still act. The fail-safe flag itself is formed by
hm_dpc_sense whatever the enable.

Events and counters
-------------------

An event marks the start of a state, not every sample, so one droop gives one
event however many samples it spans. Each event output is registered and high
for one cycle.

.. list-table:: Events
   :header-rows: 1

   * - Output
     - High in cycle ``c+1`` when
   * - ``emergency_event_o``
     - the stretch rises, so ``clk_stretch_o`` is low in ``c`` and high in
       ``c+1``
   * - ``warning_event_o``
     - the cap rises, whatever set it
   * - ``fail_safe_event_o``
     - ``fail_safe(c)`` is high and ``fail_safe(c-1)`` was low

The counters are in ``status_o``. An event counter adds 1 at the edge that
ends a cycle in which its event output is high, and the stretch counter adds
1 at the edge that ends every cycle in which ``clk_stretch_o`` is high. All
four saturate at their maximum and reset to 0.

.. list-table:: Counters
   :header-rows: 1

   * - Field
     - Width
     - Counts
     - ``counter_clear_i`` bit
   * - ``emergency_count``
     - 16
     - emergency events
     - 0 (``CNT_EMERGENCY``)
   * - ``warning_count``
     - 16
     - warning events
     - 1 (``CNT_WARNING``)
   * - ``fail_safe_count``
     - 16
     - fail-safe events
     - 2 (``CNT_FAIL_SAFE``)
   * - ``stretch_cycles``
     - 32
     - cycles with ``clk_stretch_o`` high
     - 3 (``CNT_STRETCH``)

A clear bit high in cycle ``c`` sets its counter to 0 at the edge that ends
``c``, or to 1 when the counter also has an increment in ``c``, so no event is
lost.

Fast path
---------

The compares sit on the path from the sensor pins to ``clk_stretch_o`` and
``droop_cap_o.active``, which must close in one 2 ns cycle at the slow corner.
We therefore never add the offset on that path. Every range test in
hm_dpc_sense and every threshold compare in hm_dpc_droop compares the raw code
with a bound less the offset (for example ``raw < emergency - offset[s]`` in
9-bit signed arithmetic), and over the whole range of the sum this gives the
same result as the test on the clamped code. The bounds depend on
configuration registers only and are formed beside the input path, so a
configuration change still acts in the cycle it is presented. What is left on
the path is one compare per sensor, the OR over the sensors and the flop.

We synthesized the two units alone at the slow corner with a 2.000 ns clock,
520 ps of input delay on the sensor codes and 100 ps on the configuration,
which comes from flops of the register file. The setup slack was 347 ps at the
stretch flop, 315 ps at the cap flop and 181 ps at the worst endpoint, a bit
of the cap hold count. This run is a check of the path and not a CI step. The
block's own constraints time the path at the top.

Ports
-----

.. list-table:: hm_dpc_sense
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, active-low asynchronous reset
   * - ``cfg_i``
     - in
     - ``sense_cfg_t``
     - offsets, mask, ``valid_low``, ``valid_high``
   * - ``sensor_code_i``
     - in
     - ``[NUM_SENSORS][SENSOR_BITS]``
     - raw sensor codes, one per sensor per cycle
   * - ``fault_clear_i``
     - in
     - ``sensor_mask_t``
     - one-cycle clear of the faulty bits
   * - ``min_hold_clear_i``
     - in
     - ``sensor_mask_t``
     - one-cycle clear of the minimum holds
   * - ``below_range_o``
     - out
     - ``sensor_mask_t``
     - code taken as 0 below the range, combinational
   * - ``code_valid_o``
     - out
     - ``sensor_mask_t``
     - sensor used in this cycle, combinational
   * - ``fault_event_o``
     - out
     - logic
     - one-cycle pulse, registered
   * - ``status_o``
     - out
     - ``sense_status_t``
     - ``min_hold``, ``faulty``, ``min_code``, ``min_valid``, ``fail_safe``,
       all registered

.. list-table:: hm_dpc_droop
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, active-low asynchronous reset
   * - ``cfg_i``
     - in
     - ``droop_cfg_t``
     - enable, four thresholds, hold and release counts, cap value
   * - ``sensor_code_i``
     - in
     - ``[NUM_SENSORS][SENSOR_BITS]``
     - raw sensor codes, as at hm_dpc_sense
   * - ``offset_i``
     - in
     - ``[NUM_SENSORS][OFFSET_BITS]``
     - sensor offsets, ``sense_cfg_t.offset``
   * - ``below_range_i``, ``code_valid_i``
     - in
     - ``sensor_mask_t``
     - from hm_dpc_sense, current cycle
   * - ``min_code_i``, ``min_valid_i``
     - in
     - ``code_t``, logic
     - minimum from the tree, three cycles late
   * - ``fail_safe_i``
     - in
     - logic
     - no usable sensor
   * - ``counter_clear_i``
     - in
     - ``[4]``
     - one-cycle counter clears, bits as in the counter table
   * - ``clk_stretch_o``
     - out
     - logic
     - clock stretch request, registered
   * - ``droop_cap_o``
     - out
     - ``droop_cap_t``
     - ``active`` and ``cap``, registered
   * - ``emergency_event_o``, ``warning_event_o``, ``fail_safe_event_o``
     - out
     - logic
     - one-cycle pulses, registered
   * - ``status_o``
     - out
     - ``droop_status_t``
     - ``stretch``, ``cap_active``, the counters

``status_o.stretch`` equals ``clk_stretch_o`` and ``status_o.cap_active``
equals ``droop_cap_o.active``.

.. list-table:: Latencies, from a sensor code in cycle t
   :header-rows: 1

   * - Result
     - Cycle
   * - ``below_range_o``, ``code_valid_o``
     - ``t``
   * - ``clk_stretch_o`` from an emergency sample
     - ``t+1``
   * - ``droop_cap_o.active`` from a warning or emergency sample
     - ``t+1``
   * - emergency and warning events
     - ``t+1``
   * - ``min_code``, ``min_valid``
     - ``t+3``
   * - ``min_hold`` including the sample
     - ``t+2``
   * - ``faulty`` after the 16th above-range cycle ``t``
     - ``t+1``
   * - ``fault_event_o``
     - ``t+1``
   * - ``fail_safe`` when the 16th above-range cycle ``t`` leaves no usable
       sensor
     - ``t+2``

Verification
------------

The proof ``formal/dpc_rule1_droop`` builds both units at the small size (two
sensors) and proves its properties unbounded, by PDR after merging equivalent
registers. It starts in reset and leaves every input free afterwards, so the
configuration can change and a reset can come in any cycle. The specification
side is written in the proof from this note: the calibrated code by the clamp
formula, a count of the cycles above the range, a three-cycle pipe of the
minimum, and the owed hold and the calm count of the stretch and cap tables.

.. list-table:: Proved properties, for the stretch and for the cap
   :header-rows: 1

   * - Property
     - Statement
   * - rule 1, stretch
     - an emergency sample in cycle ``t`` gives ``clk_stretch_o`` high in
       ``t+1``
   * - rule 1, cap
     - a warning, emergency or fail-safe sample in ``t`` gives
       ``droop_cap_o.active`` high in ``t+1``
   * - rise
     - low with no trigger in ``t`` gives low in ``t+1``
   * - minimum hold
     - high, enabled and hold still owed in ``t`` gives high in ``t+1``
   * - no early release
     - high, enabled and release not due in ``t`` gives high in ``t+1``
   * - release
     - high with the enable low, or with no trigger and the release due, in
       ``t`` gives low in ``t+1``
   * - events
     - the emergency and warning events are the rises of the stretch and cap
   * - sensor state
     - the below-range flags, validity, faulty bits, fail-safe flag, minimum,
       minimum valid and minimum holds equal this note in every cycle

Both tasks of the proof took 43 s on one core. The cover task (depth 24)
reaches a hold, a release after a calm count above 1, a trigger during the
hold, a faulty sensor and a fail-safe cap.

Each property is also a concurrent assertion in the RTL and runs in every
simulation: ``rule1_stretch``, ``rule1_cap``, ``rises_on_trigger``,
``min_hold``, ``no_early_release``, ``release_when_due``,
``off_when_disabled`` and the two event checks in hm_dpc_droop, and
``calibration_exact``, ``range_exact`` with the faulty, minimum, fail-safe and
hold checks in hm_dpc_sense.

The two units also ran against a cycle model written from this note, in a
testbench outside the repository: 200,000 random cycles a seed at both sizes,
with short and long droops, stuck-high sensors, clears, configuration changes
and resets, in the simulator with a random start state and in Verilator. Every
output matched in every cycle and no assertion failed. A directed run of
270,000 cycles drove the event counters into saturation. The saturation of the
32-bit stretch counter was not reached. The top-level testbench tests these
units from here on.
