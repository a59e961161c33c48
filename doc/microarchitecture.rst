Microarchitecture
=================

Harmattan-MPM is one synchronous block, ``hm_top``, that closes the voltage
loop of a 16-phase buck converter and places every falling phase edge to one
fine step of 65 ps. It runs on one clock, ``clk_i``, at 480 MHz. The time base
is 32 cycles a slot and 16 slots a period, which gives a 937.5 kHz switching
period of 512 cycles. An external delay line with 32 taps retards the falling
edge of one phase at a time by a fraction of a cycle, so one 14-bit command
LSB is one fine step, 1/16384 of the period.

The unit documents hold the detail:

.. toctree::
   :maxdepth: 1

   interface
   sensing
   compensator
   modulator
   protection
   verification
   design_review

Units and data flow
-------------------

.. code-block:: text

    vadc --> hm_sense --> hm_comp --> hm_sdq --> hm_mpm --> hm_lsb --> hm_prot --> phase pins
    iadc -->    |  I_total   ^   | boost          ^  k, L      | trims    ^   |
                +--> hm_ref -+   +----------------+------------+----------+   +--> fine-delay port
    target port --> hm_ref                  runt report (hm_lsb to hm_sdq)
    APB --> hm_regs (configuration, shadows, telemetry, interrupt) --> every unit

.. list-table::
   :header-rows: 1
   :widths: 12 60

   * - Unit
     - Function
   * - hm_sense
     - Voltage sample intake and conversion, per-phase current calibration with
       one multiplier, the latest-current table and ``I_total``, averaging,
       sample validity, missing and stale detection.
   * - hm_ref
     - Target port, clamp to the software limits, slew-limited ramp with a
       pre-biased start, and the load line ``ref_ll = ramp - R_LL * I_total``.
   * - hm_comp
     - PID compensator with an 18-bit output, the duty limit, anti-windup, the
       large-undershoot boost, and manual duty mode.
   * - hm_sdq
     - First-order error-feedback requantizer from 18 to 14 bits and the runt
       carry, clamped to the duty limit.
   * - hm_mpm
     - Slot index, rotation, the MSB/LSB split by phase count, the run of high
       phases, on and off timers and the timing limits, boost, shedding.
   * - hm_lsb
     - In-slot counter, the designated phase's fall with its trim, the
       fine-delay port, and the report of added or skipped on-time.
   * - hm_prot
     - Pin register, overcurrent truncation, OV and UV, stage and sense faults,
       the fault latch and action, and the current-balance integrator.
   * - hm_regs
     - APB4 slave, registers and shadows, telemetry, counters and interrupt.

Two wrappers are used: ``hm_sync`` (two-flop synchronizer, for
``stage_fault_i``) and ``hm_reset_sync`` (asynchronous assertion, synchronous
deassertion of ``rst_ni``). All state is in flops. No array reaches 4,096 bits,
so no RAM macro is used.

Time base
---------

The modulator drives ``hm_pkg::timebase_t`` to every unit. It runs from reset
whatever the enable, so period boundaries exist for the shadow copy while the
loop is idle.

.. list-table::
   :header-rows: 1
   :widths: 20 60

   * - Field
     - Meaning
   * - ``cycle``
     - Cycle within the slot, 0 to 31, kept in hm_lsb.
   * - ``slot``
     - Slot within the period, 0 to 15, kept in hm_mpm.
   * - ``slot_start``
     - High when ``cycle`` is 0.
   * - ``period_start``
     - High in cycle 0 of slot 0.
   * - ``window_start``
     - High in the first cycle of a window. A window is ``2^s`` slots, where
       ``s = 4 - log2(N)`` is the shed depth at the phase count in force.
   * - ``last_window_start``
     - High in the first cycle of the period's last window. At one phase it
       coincides with ``period_start``.

Number formats
--------------

Every quantity that crosses a unit boundary has one format, defined in
``hm_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 22 14 50

   * - Quantity
     - Type
     - Format
   * - Target code
     - ``vcode_t``
     - 12 bits unsigned, 0.25 mV per LSB (0 to 1023.75 mV).
   * - Voltage ADC sample
     - ``vadc_t``
     - 10 bits signed, 0.5 mV per LSB about ``VADC_CENTER``.
   * - Rail voltage
     - ``vrail_t``
     - 14 bits signed, target-code units, ``v = VADC_CENTER + 2 * sample``.
   * - Load-line reference
     - ``vref_t``
     - 16 bits unsigned, target codes with 4 fraction bits, never negative.
   * - Ramp
     - ``ramp_t``
     - 28 bits unsigned, target codes with 16 fraction bits.
   * - Voltage error
     - ``verr_t``
     - 18 bits signed, ``ref_ll - 16 * v``, target codes with 4 fraction bits
       (1/64 mV per LSB), saturated.
   * - Raw current sample
     - ``iadc_t``
     - 8 bits unsigned, nominally 0.25 A per LSB.
   * - Calibrated current
     - ``icur_t``
     - 12 bits signed, 0.25 A per LSB, ``((raw - offset) * gain) >>> 8``.
   * - Current gain
     - ``gain_t``
     - 10 bits unsigned with 8 fraction bits (256 is unity).
   * - Total current
     - ``itot_t``
     - 16 bits signed, 0.25 A per LSB (600 A is 2400).
   * - Load-line resistance
     - ``rll_t``
     - 16 bits unsigned, 2^-12 mOhm per LSB. The drop in target codes is
       ``R_LL * I_total / 4096``.
   * - PID coefficients
     - ``coef_t``
     - 16 bits unsigned each, binary points in the compensator document.
   * - Compensator duty
     - ``comp_duty_t``
     - 18 bits unsigned, 1/16 of a fine step per LSB.
   * - Command
     - ``duty_t``
     - 14 bits unsigned, one fine step per LSB. The MSB field is
       ``k = d >> (10 + s)`` and the LSB field ``L = d mod 2^(10+s)``.
   * - Duty limit
     - ``comp_duty_t``
     - ``min(min(max_on, 512 - min_off) * 32, 16383) * 16``, in the 18-bit
       format, computed by hm_regs.
   * - Minimum on and off time
     - ``min_time_t``
     - 5 bits, cycles, 0 to 31.
   * - Maximum on time
     - ``max_on_t``
     - 10 bits, cycles, 1 to 512. 512 sets no limit.
   * - Runt carry
     - hm_sdq internal
     - Signed fine steps, within one minimum pulse, where the minimum pulse is
       ``max(min_on, 1) * 32`` fine steps.
   * - Trim applied
     - ``trim_t``
     - 7 bits signed, whole fine steps.
   * - Trim integrator
     - ``trim_acc_t``
     - 15 bits signed, fine steps with 8 fraction bits.

Latency
-------

A voltage sample changes a PWM edge at the pins within 10 cycles of the clock
edge that samples ``vadc_valid_i``. The stages are as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 10 50

   * - Unit
     - Cycles
     - Work
   * - hm_sense
     - 1
     - Input register, conversion to the rail voltage.
   * - hm_comp
     - 4
     - Error, multiply, sum, clamp.
   * - hm_sdq
     - 1
     - Requantize, add carry, clamp.
   * - hm_lsb
     - 1
     - Split, trim of the coming designated phase, legal fall time, runt
       decision.
   * - hm_mpm
     - 1
     - Designated fall, run set or repaired set, phase states
       and the fine-port register.
   * - hm_prot
     - 1
     - Pin register.

That is 9 cycles, with one in hand. Only the proportional path has to be this
short. The terms that do not depend on the new sample are prepared during the
rest of the slot. A change of k takes effect at the pins in the slot in which
the command is applied.

Loop run and restart
--------------------

The loop runs while ``CTRL.EN`` is set and no enabled fault is latched. hm_prot
produces this level (``run``). While it is low, hm_comp issues no duty, hm_sdq
clears its residue and carry, hm_mpm holds every phase low and hm_ref holds its
ramp. hm_ref still accepts targets while enabled.

When ``run`` rises, because software set the enable or cleared the last latched
fault, the loop restarts exactly as at enable:

- hm_ref loads its ramp from the sensed rail voltage and ramps to the newest
  target (pre-biased start),
- hm_comp starts from a cleared integrator and history,
- the modulator makes its first rise at the next window start.

We restart this way after a fault because the rail may have discharged while
the phases were held off. Had the compensator kept running, its integrator
would have wound up to the duty limit, and the release would drive nearly every
phase into a discharged rail.

With ``CTRL.EN`` low every phase is tri-stated. While the loop runs, active
phases are driven and shed phases tri-stated.

Shadow registers and phase count
--------------------------------

Software writes the shadowed registers and sets ``APPLY``. hm_regs arms the
apply at the next ``last_window_start`` and copies the shadows into the
registers in force at the next ``period_start``. The phase count in force
therefore changes only at a period boundary, in the same cycle for every unit.
While an apply is armed, the modulator sees the count to come during the whole
last window, so an increase there raises only phases that stay active.

An apply set after the last window has begun waits one more period, whole. We
do this because a phase raised in the last window before the shed was known
could otherwise leave the active set inside its minimum on-time.

Modulator conventions
---------------------

- Invariant 1 counts the phases that ``phase_pwm_o`` drives high in each
  cycle. A phase whose coarse fall is at cycle c is low in cycle c, whatever
  fine code retards that fall.
- Every designated fall is timed from its phase's own rise. It may be placed
  up to 31 fine steps past its window end (an extended fall in cycle 0 of the
  next window, with the strobe one cycle before), and at k = N - 1 with two or
  more phases up to the end of the next window, where the phase is the tail of
  the run. At k of 1 or more a fall due before the window start (before the
  window end at k = N - 1) is clipped there, because an earlier fall would
  leave k - 1 phases high, and the modulator document shows that no schedule
  can deliver such trims period after period.
- At k = N - 1 with two or more phases every phase still rises at the start of
  the window two after its own, as at k = N - 2, so the requantizer can dither
  k across that boundary without moving a rise. At the duty limit that
  ``max_on`` sets the run keeps the rises it starts with instead, and a phase
  need not rise there.
- The off timer of a phase whose fall carried a nonzero fine code starts one
  cycle later, so the off time seen by the power stage after the delay line
  still meets the minimum off-time.
- hm_prot holds a phase low for an overcurrent truncation, a suppressed pulse
  or a fault, and reports it (``hold``). hm_lsb issues no fine strobe for a
  held phase.

The modulator document gives the rules in full, with every case in which a
command is limited.

Conflicts on one resource
-------------------------

- An interrupt event in the same cycle as its write-one-to-clear wins.
- A counter read returns the value before a same-cycle increment.
- A counter clear meeting an increment leaves the counter at 1.
- A fault clear while its source is still active leaves the source latched.

The interface document lists the outcome of every other meeting of two
requests.

Plant model
-----------

The top-level testbench closes the loop around a 16-phase buck converter
modelled in real arithmetic. It integrates once per cycle with the fraction of
the cycle each phase was high after the delay-line model. The parameters are
below, and the verification notes give the tests that use them.

.. list-table::
   :header-rows: 1
   :widths: 34 20 30

   * - Parameter
     - Value
     - Note
   * - Input voltage
     - 12 V
     -
   * - Output target
     - 0.75 V
     - code 3000
   * - Load
     - 0 to 600 A
     - current sink, steps and slew
   * - Inductance per phase
     - 150 nH
     - plus or minus 10 %, fixed pattern
   * - DCR per phase
     - 0.20 mOhm
     - plus or minus 10 %, fixed pattern
   * - Switch on-resistance
     - 0.5 mOhm
     - high and low side
   * - Body diode drop
     - 0.7 V
     - tri-state only
   * - Output capacitance
     - 4 mF
     - total
   * - ESR
     - 0.05 mOhm
     - total
   * - Load line R_LL
     - 0.05 mOhm
     - register value 205
   * - Voltage ADC
     - 0.5 mV per LSB, 10 bits
     - one LSB rms noise, one sample a slot
   * - Current ADC
     - 0.25 A per LSB, 8 bits
     - offset 4 to 12 codes, gain within 5 %, 0.5 LSB noise

With these values the output filter resonates near 26 kHz, and a phase's
average current follows its own duty with the time constant L/R of about
214 us.
