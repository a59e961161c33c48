Harmattan-DPC verification
==========================

Top-level testbench
-------------------

``dv/dpc/top/tb_dpc`` drives ``hm_dpc_top`` at 500 MHz through behavioural
models of the die and checks it in every cycle two ways: against a
transaction-level reference model, bit for bit, and against the
architecture's rules 1 to 4 and 6, from the pins alone. The models and the
reference model were written from the specification (the interface,
microarchitecture, droop, grant and power documents) and the top's port list.
No expected value is taken from the design.

Every input changes on or just after a rising edge, so the values seen on the
falling edge are those that the next rising edge samples. The testbench steps
the reference model there, compares the pins of the current cycle with the
model's outputs, runs the rule checkers on the same samples, and then lets the
model take the edge. Test stimulus runs a quarter cycle after an edge, so no
simulator order decides in which cycle a change lands.

.. list-table:: Compared in every cycle
   :header-rows: 1
   :widths: 24 60

   * - Pins
     - Comparison
   * - ``grant_o``
     - Every bit, in every cycle from the first fall of reset.
   * - ``clk_stretch_o``
     - Every cycle.
   * - ``pready_o``, ``pslverr_o``
     - Every cycle.
   * - ``prdata_o``
     - Every cycle. In the access cycle of a read, every bit that the model
       predicts, which with the full power model is every bit of every
       register. The budget in force, the allowance and the ramp cap
       (``BUDGET``, ``RAMP_CAP``) are predicted by the grant path.
   * - ``irq_o``
     - Every cycle, while the power path knows the P-state events or they
       are masked.
   * - ``tgt_*``, ``ratio_*``
     - Every cycle, while the power path predicts them.

Any unknown value on an output after the first fall of reset is an error. A
test passes when it prints ``TB_RESULT: PASS``: no mismatch, no rule error,
no APB protocol error, no error of the design's own assertions, and no
expired watchdog (200,000 cycles unless ``+watchdog=N``).

Behavioural models
------------------

The models in ``dv/dpc/models`` use real arithmetic and take their settings
from the tests through tasks. A setting changes the model at the first
rising edge after the call.

.. list-table::
   :header-rows: 1
   :widths: 18 62

   * - Model
     - Behaviour
   * - ``hm_dpc_engines``
     - 32 engines, each with a queue of up to 64 operations and a class per
       operation. ``ready_o`` is the queue depth saturated at 3, less the
       operation issued in the same cycle, so it follows ``grant_o`` within
       the cycle. A granted engine issues its oldest operation and reports
       its class. Workloads: idle (operations added by a task only), a
       backlog refilled to a fixed depth every cycle, or one arrival per cycle
       with a given probability. A grant to an engine with an empty queue is
       counted as an error. Each operation draws the current of its class for
       one cycle on top of a static current. The model is an issue stage with
       its execution on ``clk_i`` and a current window of 0 cycles, so it has
       no hand-over and no core clock, and neither the stretch nor the ratio
       acts on it. The rail forms of rules 2 and 3 and the core clock
       requirements of the interface document are therefore not checked
       here, nor are the engine requirements on resets.
   * - ``hm_dpc_pdn``
     - The regulator is a voltage source that slews toward the last target
       taken on the target port (0.625 mV/us times ``2^slew``), answering
       ``tgt_ready`` a programmed number of cycles after valid, or never. The
       package is a series L and R, the die a capacitance with its ESR,
       loaded by the engines' current. The network is integrated in 20
       semi-implicit steps a cycle. It keeps the minimum die voltage.
   * - ``hm_dpc_sensors``
     - 16 sensors whose code is ``round((v_die - 0.55 V) / 2.5 mV)`` plus a
       per-sensor offset and uniform noise, saturated to 0 to 127 and sampled
       at every rising edge. A sensor can also be forced to a code or stuck
       at 127.
   * - ``hm_dpc_pll``
     - Takes ``ratio_o`` with ``ratio_valid_o``, drops the lock and raises it
       after the lock time, a quarter cycle after an edge, or never.

.. list-table:: Model parameters used by tb_dpc
   :header-rows: 1
   :widths: 30 18 40

   * - Parameter
     - Value
     - Note
   * - Package inductance, resistance
     - 2 pH, 0.1 mOhm
     -
   * - Die capacitance, ESR
     - 10 uF, 0.3 mOhm
     - resonance near 36 MHz, damped to a Q near 1
   * - Regulator start, target step
     - 0.75 V, 0.25 mV
     -
   * - Static current, class currents
     - 100 A, 2 / 4 / 6 / 8 A
     - per operation and cycle
   * - Sensor zero and step
     - 0.55 V, 2.5 mV
     - 0.75 V reads about 80
   * - PLL lock time
     - 200 ns
     -

Reference model
---------------

The model in ``dv/dpc/model`` is a cycle model of the pins, one class per
path, stepped once a cycle. Each step first forms the values of the cycle
(the ``hm_dpc_cycle_t`` record: configuration in force, access, strobes,
calibrated codes, compares, grants, power budget, events) and only then
updates the registers of every path, so no path sees another's next state.

.. list-table::
   :header-rows: 1
   :widths: 22 60

   * - Class
     - Content
   * - ``hm_dpc_reg_model``
     - APB slave with its registered decode, every register of the map, the
       merge of byte strobes and the clamps, shadows and their copy at a block
       start, clear strobes, interrupt status and ``irq_o``. It gives the
       configuration in force as one record.
   * - ``hm_dpc_sense_model``
     - Calibration, valid range, above-range runs and faulty bits, minimum
       tree (three cycles), minimum holds, fail-safe flag, the emergency and
       warning compares, stretch and cap with their hold and release,
       events and counters.
   * - ``hm_dpc_grant_model``
     - Budget in force, fraction accumulator, ramp cap, eligibility with the
       two decisions in flight, round robin, demand and telemetry. A
       decision is formed whole at the end of cycle t-1, which gives the
       same result as the unit's two stages.
   * - ``hm_dpc_power_path``
     - The power path as the grant path sees it (see `Power path`_).
   * - ``hm_dpc_model``
     - Reset synchronizer, block counter, the read multiplexer and the order
       of the steps.
   * - ``hm_dpc_scoreboard``
     - Comparison of the pins, with a count per port.

Model notes
~~~~~~~~~~~

Where the documents leave a choice, the model takes the following reading.
Each one agreed with the design when last run.

- The APB decode is captured in every cycle in which ``psel_i`` is high
  and no access completes. An access phase that straddles the end of reset
  is therefore captured in the first cycle after reset and completes in the
  second, as the microarchitecture document describes.
- A write merges the byte lanes first and then clamps the fields of the
  merged word.
- The block counter is kept in ``hm_dpc_model``, because the register file
  needs it for the apply. It is the one of the power document: cycle 0 is
  the first cycle after reset.
- With ``CTRL.LIMIT_EN`` low the power budget is written in block cycle 29
  of every block but the first after reset, from ``BUDGET_MAX`` in force, and
  is in force from cycle 30 (power document, Limit disabled).
- Telemetry that the base power path does not predict is left out of the
  comparison: ``AVERAGEw``, ``BLOCK_ENERGY``, and the level and requested
  activity of ``THROTTLE``.

Rule checkers
-------------

The checkers in ``tb_dpc_checks.svh`` read only the pins, the engine model
and a software view of the configuration that the register tasks keep from
the writes of the test. They run in every cycle of every test, with the
reference model switched off too (``+rules_only``).

.. list-table::
   :header-rows: 1
   :widths: 10 70

   * - Rule
     - Check
   * - 1
     - A sample below the emergency threshold on a sensor that is valid by
       the software view (not masked, not above the range, not possibly
       faulty) gives ``clk_stretch_o`` high in the next cycle. A warning or
       emergency sample in cycle t bounds the grants of cycle t+3 to
       ``ceil(cap / 16)``. The checks pause for three cycles after a write
       that changes the compares.
   * - 2
     - No grant in reset, no grant to an engine disabled in that cycle, and
       no grant to an engine whose queue is empty (engine model). The number
       of grants stays within the allowance bound of rule 3.
   * - 3
     - An upper bound of the ramp cap follows the ramp rule from 0 at reset
       with the grants seen at the pins, the ramp step, headroom and fall in
       force (the larger step and headroom and the smaller fall while an
       apply is pending). The grants of cycle t never exceed
       ``ceil(floor(U(t-2) / 64) / 16)``. The droop cap and the power budget
       only lower the real cap.
   * - 4
     - An enabled engine with ``ready_i`` nonzero, not granted, in a cycle
       with at least one grant, waits at most 34 such cycles in a row
       (32 plus the grant latency of 3, less one).
   * - 6
     - In a throughput window that the test opens, every enabled engine is
       granted in every cycle.

The rule 1 checker counts a cycle as covered only where every reading
agrees, so a sensor that may have turned faulty is left out. The reference
model covers the rest exactly.

Tests
-----

The list is ``dv/dpc/top/tb_dpc/tests.list``, one test a line, each on its
own fixed seed. Test names carry the prefix ``dpc_`` so that they never meet
a Harmattan-MPM name. Every test of this list runs with ``CTRL.LIMIT_EN`` and
``CTRL.PSTATE_EN`` low, so the power budget is the software maximum, and
each one passes with the base power path as with the full power model.

.. list-table::
   :header-rows: 1
   :widths: 22 62

   * - Test
     - Stimulus and checks
   * - ``dpc_reg_reset``
     - Every register's reset value against the interface document's table,
       the first read in the first cycle after reset, and again after more
       than a block.
   * - ``dpc_reg_access``
     - Four patterns and every single byte strobe on every writable
       register, the clamps of the map, CTRL with the droop enable only.
   * - ``dpc_reg_errors``
     - PSLVERR and zero read data on 21 unmapped addresses, PSLVERR on writes
       to read-only registers with nothing changed, byte address bits 1:0,
       refused and taken transfers back to back.
   * - ``dpc_reg_irq``
     - Status set by events, write-one-to-clear with strobes, enables,
       ``irq_o`` timing, clears in every cycle against new events.
   * - ``dpc_apply``
     - An apply in an ordinary cycle; APPLY at the block start with and
       without a pending apply; shadow writes in the last cycle of a block
       and at the block start; a repeated APPLY; the new ramp in force.
   * - ``dpc_counters``
     - Event and stretch counters, clear, clear against an increment.
   * - ``dpc_min_hold``
     - Minimum holds and minimum code with moving codes, back-to-back reads
       that clear, all sensors masked.
   * - ``dpc_emergency_latency``
     - One emergency sample on each sensor, each with its own offset:
       stretch low in the sample cycle and high in the next; a code at the
       threshold does nothing.
   * - ``dpc_warning_latency``
     - One warning sample on each sensor under full traffic: at most 4
       grants three cycles later (cap 64).
   * - ``dpc_single_ops``
     - One to three operations with gaps of 0 to 5 cycles on many engines.
   * - ``dpc_budget_fraction``
     - Ten budgets with every fraction class: grants over 500 cycles equal
       the budget sum over 16 within one operation.
   * - ``dpc_enable_mask``
     - ``ENGINE_EN`` changed at random while every engine requests.
   * - ``dpc_barrier``
     - Review row 1: full activity, a 30-cycle barrier after the queues
       drain, and the restart, with a fall of 65535 and of 64; BUDGET and
       RAMP_CAP read back to back through the restart.
   * - ``dpc_droop_release``
     - A 40-cycle warning under full traffic and the climb back from 4
       operations, with the telemetry read back to back.
   * - ``dpc_idle_spell``
     - 300 idle cycles and the restart, telemetry read back to back.
   * - ``dpc_budget_zero``
     - Power budget 0 with every engine ready (no grant in 300 cycles), then
       the ramp back, with the reset headroom and with a headroom of 1.
   * - ``dpc_fairness``
     - One engine with one operation among 31 busy ones at an allowance of
       1, eight times: its wait is reported and held to 36 cycles.
   * - ``dpc_throughput``
     - Every engine granted in every cycle for 1,000 cycles, then every
       enabled engine with half the mask.
   * - ``dpc_all_faulty``
     - Every sensor above the range: all faulty, fail-safe cap, recovery
       after the clear, and a clear while a sensor stays above the range.
   * - ``dpc_deep_droop``
     - Review row 3: 300 cycles with every code 0 to 2 below the range, no
       sensor faulty, stretch held until the codes recover.
   * - ``dpc_stuck_high``
     - One sensor stuck at 127 turns faulty and leaves the minimum, every
       other sensor still raises the stretch.
   * - ``dpc_droop_pdn``
     - The die model in the loop: sensors follow the die voltage with
       offsets (cancelled by ``SENSOR_OFFSETk``) and noise, a step from idle
       to full activity; the minimum die voltage is reported.
   * - ``dpc_reset_idle``
     - Reset alone, outputs in reset.
   * - ``dpc_reset_traffic``
     - Reset in mid-traffic with a droop handled and transfers under way,
       then a transfer and an engine request in the first cycle after reset.
   * - ``dpc_reset_first_cycle``
     - A write in the first cycle after reset, and a read whose access phase
       straddles the end of reset.
   * - ``dpc_random_traffic``, ``dpc_random_traffic_2``
     - 60 phases of random workloads, enables, ramp settings, budgets,
       thresholds, droops, sensor faults and reads.
   * - ``dpc_random_resets``, ``dpc_random_resets_2``
     - The same with a reset in mid-traffic every four phases.
   * - ``dpc_clear_meets_event``
     - A CNT_CLEAR whose strobe lands one cycle before, in and one cycle
       after an emergency event, then a warning event: the count is 1 when
       the clear meets or precedes the event, else 0.
   * - ``dpc_fault_clear_meets_set``
     - A SENSOR_FAULT clear whose strobe meets the 16th above-range cycle of
       a sensor, from a fresh run and after a clear that took effect: the
       sensor stays faulty.
   * - ``dpc_min_hold_meets_lower``
     - A MIN_HOLD read in the cycle after a single lower sample, on every
       sensor: the read returns the old hold and the next read the new code.
   * - ``dpc_shift_above_max``
     - Window shifts of 25, 28 and 31 read back as 24, with the averages and
       block energy read over four blocks each.
   * - ``dpc_min_code_after_reset``
     - MIN_CODE read in the second, third and fourth cycle after reset.
   * - ``dpc_fail_safe_mask``
     - Fail-safe from the mask alone, and from masked and faulty sensors
       together.
   * - ``dpc_warning_offsets``
     - Signed offsets on every sensor, with codes exactly at and one below
       the warning threshold after calibration.

Power path
----------

The power path is verified in files of its own, so that its tests and model
join without a change to the files above.

- ``dv/dpc/model/hm_dpc_power_model.svh`` is included in the model package
  after ``hm_dpc_power_path``. It defines ``hm_dpc_power_model``, which
  extends ``hm_dpc_power_path``, and the macro ``HM_DPC_POWER_MODEL``. With
  the macro defined, ``hm_dpc_model`` builds that class in place of the base,
  for every test.
- ``dv/dpc/top/tb_dpc/tb_dpc_power_tests.svh`` is included in ``tb_dpc``
  after the other tests. It defines the macro ``HM_DPC_POWER_TESTS`` and the
  task ``run_power_test(input string name, output bit found)``. A name that
  ``run_test`` does not know is passed to it, and a name that neither knows
  fails the test. Its lines go to ``tests.list`` like the others, with
  ``+test=NAME``.

The power path class has these methods, all virtual.

.. list-table::
   :header-rows: 1
   :widths: 26 60

   * - Method
     - Role
   * - ``reset()``
     - Reset values of the energy, limit and P-state units.
   * - ``comb(in, c)``
     - Values of the cycle: ``c.power_budget`` (the ``power_budget_o``
       that hm_dpc_grant sees in this cycle) and the P-state bits of
       ``c.irq_event``.
   * - ``pins(out)``
     - ``tgt_*`` and ``ratio_*`` of the cycle, and ``power_pins_known``.
   * - ``update(in, c)``
     - Register updates at the end of the cycle. ``c.grant`` (after the
       enable mask) and ``c.issue_class`` are the operations issued in the
       cycle, ``c.demand`` is ``demand_o`` of hm_dpc_grant, ``c.block_start``
       and ``c.block_cycle`` the block counter, ``c.cfg`` the configuration in
       force (weights, shifts, limits, gains, margins, table, timeouts),
       ``c.counter_clear`` and ``c.pstate_error_clear`` the strobes of the
       register file, and ``in.tgt_ready``, ``in.pll_lock`` the pins (the
       lock before its synchronizer).
   * - ``read_word(addr, word, mask)``
     - ``STATUS`` bits 4 to 6, ``AVERAGEw``, ``BLOCK_ENERGY``, ``PI_OUTw``,
       ``THROTTLE``, ``PSTATE``, ``POWER_BUDGET`` and the P-state counters,
       with the mask of predicted bits.
   * - ``pstate_events_known()``, ``budget_known()``
     - Whether ``irq_o`` and the power budget can be compared.

The power budget reaches the grant model only through ``c.power_budget``.
The energy scale stays inside the power path: the grant model does not read
it, and ``PSTATE.SCALE`` shows it. The base class keeps the budget exact while
the limit stays disabled, and makes the whole power telemetry unpredicted
from the first block update with ``CTRL.LIMIT_EN`` set.

The testbench tasks that a power test can use:

.. list-table::
   :header-rows: 1
   :widths: 34 50

   * - Task
     - Action
   * - ``do_reset(cycles)``, ``assert_reset()``, ``release_reset()``
     - Reset. ``do_reset`` returns in the last cycle of the internal reset.
   * - ``wait_cycles(n)``, ``wait_block_cycle(k)``
     - Run n cycles, or up to cycle k of a block, and return a quarter cycle
       after the edge.
   * - ``reg_write(addr, data, strb)``, ``reg_read(addr, data)``,
       ``reg_expect(addr, value, mask)``, ``apply_and_wait()``
     - APB access. Writes keep the checkers' software view.
   * - ``all_backlog(depth)``, ``all_random(permil)``, ``all_idle()``,
       ``all_class_random()``, ``engines.set_backlog/set_random/set_idle/
       set_class/add_ops``, ``engines.class_current_a``
     - Engine workloads and currents.
   * - ``die_preset(volts, amps)``, ``pdn.set_ready(delay, blocked)``,
       ``pdn.min_voltage()``, ``v_die``, ``v_reg``
     - Die and regulator.
   * - ``pll.set_lock(time, blocked)``, ``pll.ratio_in_force``
     - PLL.
   * - ``force_sensor``, ``force_all_sensors``, ``sensors_follow``,
       ``sensors.set_offset``, ``sensors.set_noise``
     - Sensors.

Running
-------

The list runs with the test runner and a job file, the simulator commands as
the make include sets them::

    awk '{print "dv/dpc/top/tb_dpc", $0}' dv/dpc/top/tb_dpc/tests.list >build/dpc_tb/jobs.txt
    KNOWN=dv/dpc/known_issues.list scripts/run_tests.sh build/dpc_tb/run build/dpc_tb/jobs.txt

``make test-dpc`` runs the same list. The testbench also builds and runs
under Verilator 5.052 with the options of the coverage script.
``+trace_from=N +trace_to=M`` prints the pins and the model state of those
cycles.

Results
~~~~~~~

With the committed RTL of every unit and the full power model, all 29 tests of
the list pass on the simulator (about 30 s of simulation on one core for the
whole list) and under Verilator 5.052. The reference model and the design
agreed in every compared cycle and read, and no rule checker fired. The
fairness test measured waits of 27 to 29 cycles, and the budget fractions
summed exactly to the budget over 16 within the one operation that the
accumulator holds.

Line and branch coverage of the DPC units by this list alone, measured with
Verilator:

.. list-table::
   :header-rows: 1
   :widths: 30 16 16

   * - Unit
     - Lines
     - Branches
   * - hm_dpc_sense
     - 98.2 %
     - 98.3 %
   * - hm_dpc_droop
     - 99.1 %
     - 100 %
   * - hm_dpc_grant, hm_dpc_grant_select
     - 100 %
     - 98.7 %
   * - hm_dpc_regs, hm_dpc_regs_shadow
     - 100 %
     - 100 %
   * - hm_dpc_energy
     - 99.1 %
     - 100 %
   * - hm_dpc_limit
     - 89.8 %
     - 88.9 %
   * - hm_dpc_pstate
     - 65.5 %
     - 67.5 %

The limit and P-state units are left to the power tests, since this list
keeps both disabled.

Power path verification
-----------------------

The power tests run ``tb_dpc`` with the full power model and tests of their
own. ``dv/dpc/top/tb_dpc_power`` holds only a file list, which reuses the
sources of ``tb_dpc``, and the list of these tests. Once
``hm_dpc_power_model.svh`` defines ``HM_DPC_POWER_MODEL``, every test of
both lists runs against the full model, so the energy telemetry, the loop
outputs, the P-state pins and counters and ``irq_o`` are predicted in every
cycle of every test.

Reference model
~~~~~~~~~~~~~~~

``hm_dpc_power_model`` follows the power document cycle by cycle: the block
sum, the block scale, the multiply and the three averages at their block
cycles, the three PI loops with the clamp and margin holds, the power budget,
policy flags and throttle level in block cycle 29, and the P-state states with
their waits, the lock synchronizer, ``low_code``, ``ratio_locked``, the scale
rules, the timeouts and the counters. Every word of the power telemetry is
compared bit for bit on every read, and the power budget reaches the grant
model, so a budget that differs by one shows up on ``grant_o`` within a few
cycles.

Two rules of the P-state unit shape most timeout cases, and the model
follows the power document on both:

- A timeout leaves the entry that the step started from in force, and
  ``target`` returns to it, in a step down as in a step up. After a lock
  timeout in ``DOWN_LOCK`` the lower ratio is on the pins with the higher
  entry in force, and after a ready timeout in ``DOWN_VOLT`` the lower code
  stays pending. A lowered maximum then steps down again after the clear,
  ratio first.
- A step up is turned back by a lowered maximum only while ``ratio_locked``
  is set. It is cleared by every ratio pulse and set by an accepted lock, so
  a step up that starts after a lock timeout, before the next accepted lock,
  completes and the lowered maximum then steps down.

Where the documents leave a choice, the model takes the following reading.

- The P-state counters change at the edge that ends the cycle in which a
  step completes or times out, so they read the new count together with the
  event.
- ``tgt_slew_o`` is ``PSTATE_CTRL.SLEW`` of the cycle before the first cycle
  with the valid high.
- The timeouts are read in every cycle. They are shadowed, so they change
  only in cycle 1 of a block.
- ``PSTATE.TARGET`` returns to the entry in force from the first
  ``DOWN_VOLT`` cycle of a turned-back step.
- A turned-back step ends with the scale that was in force when the step up
  started. A timeout in its down states keeps the higher of that scale and
  the scale of the entry above.
- Leaving the error state raises no done event.

Double-precision PI model
~~~~~~~~~~~~~~~~~~~~~~~~~

``hm_dpc_pi_double`` runs the three loops of the power document in double
precision on the same averages and configuration, once per update. It takes
the error as ``(limit - average) / 256`` with no floor, saturated like ``x``,
and keeps the integrator and the output as reals, with the same clamps and
holds. Its own outputs decide its margin holds.

Against it the integer loops lose only by truncation:

- ``x`` is at most one step below ``e / 256``, so ``P`` is less than
  ``kp / 4096`` budget units low and an integrator step less than
  ``ki / 4096`` low,
- the clamps are monotone and never widen a difference, so the integer
  integrator is never above the real one and falls behind it by less than
  ``ki / 4096`` in each update in which it moves,
- the floor of the output loses less than one budget unit.

After any sequence of updates in which both took the same hold decisions,
therefore,

``u_int <= u_double < u_int + 1 + (kp + K) / 4096`` budget units,

where ``K`` is the sum of ``ki`` over the updates since the two integrators
were last equal in which the integrator moved. The model checks this bound on
every update of every test with the limit on. A hold decision can differ only
where ``P + I`` lies within the bound of a clamp, or two outputs lie within it
of the windup margin. Such an update is counted and not compared, and the
double integrator then takes the integer value. It also takes it every 32
updates, so ``K`` stays below ``32 ki``. With the slow loop's gains below the
bound is 4.6 budget units, 0.9 % of the full budget.

Rule 5 from the pins
~~~~~~~~~~~~~~~~~~~~

The rule 5 check in ``tb_dpc_power_tests.svh`` reads only the pins, the
regulator model and the table that the test applied. The highest ratio that
the PLL may run at rises to every ratio sent from the cycle after its pulse,
and falls to the last ratio sent once ``pll_lock_i`` has fallen and risen
again after that pulse. In every cycle it must be at most the largest table
ratio whose voltage is at or below the rail voltage of the regulator model.
Its state is kept through a reset of the block, as the PLL and the regulator
keep theirs, and starts at ratio 0 when reset first falls, since the pins are
random before. The check runs in every cycle of every test of ``tb_dpc``.

Die energy meter
~~~~~~~~~~~~~~~~

For review row 5 the testbench weighs every operation that ``grant_o`` and
``issue_class_i`` show, and the static term, as the estimate does, times
``(V / 0.75 V)^2`` with ``V`` the regulator model's rail in that cycle. The
P-state table of the power tests has the matching scales:

.. list-table::
   :header-rows: 1
   :widths: 10 14 12 12

   * - Entry
     - Voltage
     - Ratio
     - Scale
   * - 0 to 3
     - 0.600, 0.625, 0.650, 0.675 V
     - 24, 26, 28, 30
     - 164, 178, 192, 207
   * - 4 to 7
     - 0.750, 0.800, 0.850, 0.900 V
     - 36, 40, 44, 48
     - 256, 291, 329, 369

The regulator slews at code 7 (80 mV/us, 1.5625 cycles per code), so the
tests set 2 settle cycles per code. The PLL model takes the ratio and drops
its lock at the edge that samples every ratio pulse, unchanged ratios
included, and raises the lock 150.5 ns later, away from the clock edges, only
at that ratio. It therefore keeps the PLL assumption of the power document,
and the lock that the unit accepts after its blanking of 8 cycles is never one
left over from before the pulse. A blocked lock stays low until a later pulse.

Closed-loop settings
~~~~~~~~~~~~~~~~~~~~

The closed-loop tests run the die model with every engine backlogged and the
classes drawn at random, and read the averages once a block. The slow window's
time constant is scaled down for simulation.

.. list-table::
   :header-rows: 1
   :widths: 30 50

   * - Setting
     - Value
   * - Weights, static term
     - 48, 64, 80, 96 per operation, 1,024 per cycle
   * - Full activity at scale 1.0
     - 851,968 per block (32 operations a cycle, mean weight 72)
   * - Slow window
     - shift 5 (32 blocks, 16.4 us) in place of the reset value 10 (1,024
       blocks, 0.52 ms), a time constant scaled down by 32
   * - Fast window
     - shift 2 (4 blocks, 2.05 us), the reset value, not scaled
   * - Medium window
     - shift 4 (reset value 6, scaled by 4), limit above full activity
   * - Slow test
     - slow limit 655,360 (full activity is 130 %), kp 7281, ki 227
   * - Fast test
     - fast limit 655,360, kp 2730, ki 341, a step from 8 to 32 engines
   * - Margins, ramp
     - windup margin 64, ramp step and headroom 512, fall 65535

One budget unit is 1,152 energy units per block, 4.5 steps of ``x``, so
kp 7281 gives the slow loop a proportional gain of 8, and ki = kp / 32 puts
the integral zero on the pole of the slow average. The fast loop has a gain
of 3 and ki = kp / 8, which keeps it well damped with the block of delay
between the average and the budget in force.

The settling time is counted from the workload step to the last block whose
average was outside 2 % of the limit. The slow test steps a few blocks after
reset, with the averages near 0, and the fast test from the steady state of 8
engines. Every integrator starts from the full budget.

Tests
~~~~~

The list is ``dv/dpc/top/tb_dpc_power/tests.list``. Every test checks rule 5
in every cycle and the PI bound on every update, on top of the checks of
``tb_dpc``. The timeout and maximum tests also log the targets taken and the
ratio pulses from the pins as entries (``V3`` for entry 3's code taken, ``F3``
for a pulse with its ratio) and compare the log, ``PSTATE`` and the counters
with values worked out from the power document, independently of the model.

.. list-table::
   :header-rows: 1
   :widths: 24 62

   * - Test
     - Stimulus and checks
   * - ``dpc_power_energy``
     - Twelve phases of weights, static terms, shifts (0 and 24 among them)
       and scales, with every workload. The first phase has the widest values
       (weights 255, static 4,095, scale 1,023, full activity). The
       telemetry is read in six blocks a phase at random block cycles.
   * - ``dpc_power_limit``
     - Sixteen phases of limits, gains (0 and 65535 among them), margins,
       software maxima and workloads, the limit switched off and on.
   * - ``dpc_power_slow_loop``
     - 130 % of the slow limit for 16 slow time constants. The slow average
       must be within 2 % from 10 time constants on.
   * - ``dpc_power_fast_step``
     - The step above the fast limit for 30 fast time constants. The fast
       average may be more than 5 % over for at most 4 in a row.
   * - ``dpc_pstate_walk``
     - Every step up from 0 to 7, then every step down by the policy under a
       software maximum below the demand, rail and PLL checked at each entry.
   * - ``dpc_pstate_droop_down``
     - Emergency droops at the ratio pulse, during the lock wait, with the
       target pending and while the rail settles, and one held over a whole
       step down.
   * - ``dpc_pstate_max_up``
     - The maximum lowered with the target pending, while the rail settles,
       in the last settle cycle, after the new ratio was sent, and three
       entries below the one in force.
   * - ``dpc_pstate_ready_timeout``
     - No ready in a step up and in a step down, the error cleared with the
       target pending, the next step up from the old voltage. After the step
       down timeout entry 2 stays in force with entry 1's code pending, and
       the clear lets the maximum step down again (``F1 V1``).
   * - ``dpc_pstate_lock_timeout``
     - No lock in the entry sequence, in a step down and in a step up. The
       step down leaves entry 3 in force at entry 2's ratio and steps down
       again after the clear. The step up sends the old ratio again
       (``V3 F3 F2``).
   * - ``dpc_pstate_down_timeout``
     - Policy steps down from entry 3 with no lock and with no ready, each
       followed by the clear and the next policy step. After the lock
       timeout the next step goes up from entry 3 (``V4``), and the maximum
       lowered while the rail rises does not turn it back (``F4 F3 V3``).
       After the ready timeout the late target lowers the rail with entry 3
       in force, and the next throttled block steps down again with no
       settle time (``F2 V2``).
   * - ``dpc_pstate_max_up_lock``
     - The maximum lowered during a step up after a confirmed lock, which
       turns back (``V3 V2``, no count), and during the step up that follows
       a lock timeout of a step up, which completes and steps down
       (``V3 F3 F2 V2``). Turning back there would lower the rail under the
       ratio that the PLL may still run at, which the rule 5 check sees.
   * - ``dpc_pstate_reset_mid``
     - Resets with the rail rising, with the lock pending on a step down and
       a step up, with a target pending, and in the entry sequence.
   * - ``dpc_pstate_reset_top``
     - Resets at entry 7 and at entry 5 under load, and the entry sequence
       from there.
   * - ``dpc_pstate_scale_down``
     - Review row 5: entry 5, then 130 % of the fast limit at that voltage, so
       the policy steps down under the fast limit. In every block the
       estimate must be at most 0.5 % below the die energy, and the meter's
       own fast average may be more than 5 % over the limit for at most 4
       time constants.
   * - ``dpc_power_random``, ``dpc_power_random_resets``
     - Limit and P-state unit on together with random settings, silent
       regulator and PLL spells, error and counter clears, and with
       ``+resets`` a reset every four phases.

``+power_trace_from=N +power_trace_to=M`` prints the power pins and the
P-state model of those cycles, and ``+power_verbose`` prints the closed-loop
tests block by block.

Results
~~~~~~~

Measured on the simulator with the committed RTL of the energy, limit and
P-state units.

.. list-table::
   :header-rows: 1
   :widths: 40 18 24

   * - Measure
     - Target
     - Measured
   * - Slow average within 2 % of its limit
     - 10 time constants
     - 2.1 (67 blocks), peak 2.8 % over, -0.02 % at 16
   * - Fast average more than 5 % over its limit
     - 4 time constants
     - 1.0 (4 blocks), peak 7.4 % over
   * - Estimate below the die energy, row 5
     - 0.5 %
     - 0.17 % (rounding of the table scales)
   * - Estimate above the die energy, row 5
     -
     - 23 % while the rail settles after a step down
   * - Die fast average more than 5 % over, row 5
     - 4 time constants
     - 1.0
   * - Integer against double-precision PI loops
     - the bound above
     - at most 0.96 of it, over 3,821 loop updates, one of them skipped for
       another hold decision

The power list takes about 80 s on one core.

Running
~~~~~~~

::

    awk '{print "dv/dpc/top/tb_dpc_power", $0}' dv/dpc/top/tb_dpc_power/tests.list >build/dpc_power_tb/jobs.txt
    KNOWN=dv/dpc/known_issues.list scripts/run_tests.sh build/dpc_power_tb/run build/dpc_power_tb/jobs.txt

``make test-dpc`` runs this list with the other DPC lists. Under Verilator
5.052, with the options of the coverage script, the testbench builds in about
6 to 8 minutes with three jobs and the list gives the same results in about
2 minutes.

Mutants
-------

The rows of ``mutants/dpc_mutants.tsv`` run as the Harmattan-MPM rows do
(Verification, section Mutants). A row whose test passes on its mutant is
proved equivalent by a miter in ``mutants/equiv``, which the mutant script
runs after the test. The miter holds the unchanged unit and its mutant on
shared inputs, holds reset in the first cycle and asserts that every output of
both copies is equal in every later cycle. Every input of both copies is
free, and the DPC miters below need no assumption. They are proved at the full
size, with abc's signal correspondence (``scorr``) ahead of PDR. Every flop
starts at zero, which hides nothing because every flop of the unit has an
asynchronous reset, and each script stops if it finds any other flop without
one than the miter's own start flag.

D04 flags a negative calibrated sum in hm_dpc_sense with
``raw <= -offset`` in place of ``raw < -offset``. The two forms differ only
where the sum is exactly 0, and the flag does nothing but select code 0, which
the sum already is there. No other logic reads the flag, so no output can
change. The miter is ``dpc_sense_miter.sv``.

D14 clamps a window shift of hm_dpc_energy with ``>=`` in place of ``>``.
The forms differ only at a shift of 24, where both give 24. The miter is
``dpc_energy_miter.sv``.

D17 resets ``operand_a_q``, the first operand of the shared average adder in
hm_dpc_energy, to all ones in place of zero. The adder sum is written only in
the difference and add steps of a window, and both operands are loaded in the
cycle before each of them. The step sequence is a shift register that is
cleared at reset, so the first difference step always follows a load, and the
reset value never reaches a register or a port. The mutant departs from the
reset values of the energy unit (Power estimate, power limit and P-states,
section Energy estimate, Reset) only in this internal register. The miter is
``dpc_energy_miter.sv``.

D22 resets ``pre_count_q`` of hm_dpc_grant_select, the pre counts ``cp(e)``
that stage A registers for stage B, to all ones in place of zero. Stage B
reads them only in the ranks and in the select at the pointer, and every grant
is gated by the eligibility. In the first cycle after a reset the pre, alt and
covered masks are 0, so no engine is eligible, nothing is granted and the
pointer stays at 0. The counts are loaded at every edge, so both copies hold
the same counts from the second cycle on. The mutant departs from the reset
values of the unit (Issue grant, section Reset) only in this internal
register. The miter is ``dpc_grant_select_miter.sv``.

D24 resets ``old_scale_q`` of hm_dpc_pstate to all ones in place of zero.
The register is read only in the states of a step up or down, by the error
exits (the higher of the old and new scale) and by a turn back. Those states
are entered only from ``IDLE`` when a step starts, and that transition loads
the register with the scale in force, so the reset value is never read. The
miter is ``dpc_pstate_miter.sv``, in which the configuration and the policy
are free inputs too.

D28 encodes ``ERROR`` of hm_dpc_pstate as 4'd12 in place of 4'd11. No
register, status bit or event shows the state code. The status record carries
``busy`` and ``error``, which compare the register with the state names, and
the events and counters are set by the transitions. 4'd12 is the code of no
other state, and 12 to 15 leave for ``OFF`` through the default branch. The
state register takes only named codes after reset, so neither copy ever holds
the code that the other gives to ``ERROR``. The miter is
``dpc_pstate_miter.sv``. Note that the rule 5 proof (``dpc_rule5_vf``) reads
``state_q`` with its own copy of the codes and must follow any change of the
encoding.

D29 resets ``alt_q`` of hm_dpc_grant_select to all ones in place of zero.
``alt_q`` is read only in the eligibility of covered engines, and no engine is
covered in the first cycle after a reset. It is loaded at every edge, so the
copies agree from the second cycle on. As for D22, only an internal register
departs from the reset values of the unit. The miter is
``dpc_grant_select_miter.sv``.

The two grant proofs run abc's rewriting (``dc2``) on the model ahead of
``scorr``. Without it the sweep took about eight minutes for each row, and PDR
alone had not finished either row after 25 minutes.

D30 resets ``correction_q`` of hm_dpc_limit, the ``-gain x 2^15`` term of a
negative error in the shared multiplier, to all ones in place of zero. The
register is written in every cycle and reaches another register only through
the product sum, which the adder operands take in update cycles 3 + 4w and
4 + 4w. The step sequence is cleared at reset, so the earliest of these is the
third cycle after a reset, and the first edge after the reset has reloaded
the register by then. The miter is ``dpc_limit_miter.sv``.

D19 was drawn as a fault on the code of ``OFF`` in hm_dpc_pstate (4'd1 in
place of 4'd0). That code belongs to ``ENTRY_LOCK``, so the mutant does not
build, and the row left the table before it ever ran. The same fault on
today's line still does not build, so it stays out. It is counted neither as
killed nor as survived. No other row has left the DPC table, and no row was
redrawn or rewritten.

The test of each row passes on its mutant. The times are of the proof step
alone (clock time), in one run of the mutant script over the rows of each
unit with two jobs, on a shared machine. The grant and limit miters were also
run once against a mutant that does change an output (``pre_q`` of
hm_dpc_grant_select reset to all ones, and the fault of D05 in hm_dpc_limit),
and both proofs failed with a counterexample.

.. list-table::
   :header-rows: 1
   :widths: 8 30 46 16

   * - Row
     - Mutant
     - Miter
     - Result
   * - D04
     - The negative clamp of hm_dpc_sense tests ``<=`` for ``<``.
     - ``hm_dpc_sense`` and its mutant, full size. At a sum of 0 both
       forms give code 0.
     - proved, 10 s
   * - D14
     - The window shift clamp of hm_dpc_energy tests ``>=`` for ``>``.
     - ``hm_dpc_energy`` and its mutant, full size. At the maximum both
       forms give the maximum.
     - proved, 12 s
   * - D17
     - ``operand_a_q`` of hm_dpc_energy resets to all ones.
     - ``hm_dpc_energy`` and its mutant, full size. It is read into a
       register only in the cycle after a load, and the step sequence is
       clear after reset.
     - proved, 8 s
   * - D22
     - ``pre_count_q`` of hm_dpc_grant_select resets to all ones.
     - ``hm_dpc_grant_select`` and its mutant, full size, every input free.
       No engine is eligible in the first cycle after reset, and the counts
       are loaded at every edge.
     - proved, 80 s
   * - D24
     - ``old_scale_q`` of hm_dpc_pstate resets to all ones.
     - ``hm_dpc_pstate`` and its mutant, every input free. The register is
       loaded when a step starts, before any state that reads it.
     - proved, 10 s
   * - D28
     - ``ERROR`` of hm_dpc_pstate is encoded 4'd12.
     - ``hm_dpc_pstate`` and its mutant, every input free. No output shows
       the code, and the state register holds named codes only.
     - proved, 10 s
   * - D29
     - ``alt_q`` of hm_dpc_grant_select resets to all ones.
     - ``hm_dpc_grant_select`` and its mutant, full size, every input free.
       It is read only for covered engines, and none is covered in the first
       cycle after reset.
     - proved, 72 s
   * - D30
     - ``correction_q`` of hm_dpc_limit resets to all ones.
     - ``hm_dpc_limit`` and its mutant, full size, every input free. It is
       reloaded at every edge and read into a register only in update cycles
       3 + 4w and 4 + 4w, and the step sequence is clear after reset.
     - proved, 8 s

``make mutants`` runs the 29 rows of the DPC table after the Harmattan-MPM
table, in CI too, and prints their counts: 21 killed by their tests, 8 proved
equivalent and none waived.

Netlist and layout
------------------

The block goes through the same targets as Harmattan-MPM, outside CI, with
its own file list, constraints (``syn/hm_dpc_top.sdc``, 2000 ps) and layout
configuration (``syn/dpc_config.mk``). ``make synth`` fails on a negative
worst or total setup slack with ideal clocks. ``make pnr`` lays the block out
whole at the WC and BC corners, fails on a negative setup or hold slack, a
router DRC or antenna violation or a fault in the routed wiring, and then
proves the routed netlist equivalent to the RTL. ``make equiv`` proves the
netlist of synthesis. ``make netlist`` runs ``dpc_reset_first_cycle``,
``dpc_random_resets`` and ``dpc_power_random_resets`` of tb_dpc on the netlist
of synthesis with the ASAP7 cell models and without cell delays, once with
every flop started from a random value and once with every flop unknown. tb_dpc
drives and reads ports only, compares the outputs with the model, and fails
on an unknown value of any output from the first fall of reset on, so the run
from x checks every output in the first cycle after reset. The power test is
there because no test of the tb_dpc list moves the target and ratio outputs.

.. list-table::
   :header-rows: 1
   :widths: 30 48 22

   * - Check
     - Result
     - Make target
   * - Setup slack after synthesis
     - +188.1 ps worst, no negative total, 21,020 cells
     - ``make synth``
   * - Layout
     - setup +123.2 ps, hold +19.1 ps, no DRC or antenna violation, no
       wiring fault, 28,676 cells
     - ``make pnr``
   * - Routed netlist against the RTL
     - equivalent
     - ``make pnr``
   * - Netlist of synthesis against the RTL
     - equivalent
     - ``make equiv``
   * - Netlist of synthesis, random start and x start
     - all three tests pass from both starts
     - ``make netlist``

These figures come from one run of the targets on this tree.
