Sensing and reference
=====================

Two units sit at the front of the voltage loop. hm_sense takes in the voltage
and current ADC samples, calibrates the currents and keeps the total, averages
everything for telemetry and judges whether the samples are still arriving.
hm_ref holds the target voltage, ramps towards it at the requested slew rate
and subtracts the load-line drop, giving the reference that hm_comp regulates
to.

Every number format named here (``vrail_t``, ``icur_t``, ``itot_t``,
``vref_t``, ``ramp_t``) is defined in ``hm_pkg``. Cycle t is the cycle in which
an input is presented, and the edge that ends cycle t is called edge t. A
register loaded at edge t shows its new value in cycle t+1. A strobe of the
time base (``slot_start``, ``period_start``) acts at the edge that ends the
cycle in which it is high. Every register of both units is reset to zero by
``rst_ni`` unless a section says otherwise.

Voltage intake
--------------

The voltage ADC gives a 10-bit signed sample about a window centre that
software programs (``sense_cfg_t.vadc_center``). The ADC LSB is 0.5 mV and the
target code is 0.25 mV, so the rail voltage in target codes is

``v = vadc_center + 2 * sample``

computed exactly in the 14-bit signed ``vrail_t`` (range -1024 to 5117, so it
never wraps).

A sample presented with ``vadc_valid_i`` in cycle t is registered at edge t and
appears on ``vs_o`` in cycle t+1 with ``vs_o.valid`` high for that one cycle.
``vs_o`` carries every sample, so OV and UV in hm_prot act on early samples as
well. ``vs_o.v`` holds the last registered sample between valid cycles.

We call a sample *accepted* when it is not early. A sample is early when fewer
than 32 cycles (one slot) separate its valid cycle from the valid cycle of the
last accepted sample. The first sample after reset is always accepted. An
early sample does not restart the spacing, so the next sample 32 or more cycles
after the last accepted one is accepted again.

An accepted sample is loaded into ``vrail_o`` at edge t. ``vloop_valid_o`` is
high in cycle t+1 and ``vloop_o`` carries the same value as ``vrail_o``. This
register is the one cycle that hm_sense takes from the latency budget.

A sample at either end of the 10-bit range (-512 or +511) is full scale. It is
flagged on ``vs_o.full`` and pulses ``evt_o.vfull``, but it is still accepted
and used by the loop when it is not early. We keep it because a rail that has
left the ADC window still needs the loop to act, and a dropped sample would
look like a missing one.

Early and full-scale samples are judged whether or not the loop runs.

.. list-table:: Voltage sample outcome
   :header-rows: 1

   * - Sample
     - ``vs_o.valid``
     - ``vs_o.early``
     - ``evt_o.vdrop``
     - ``vloop_valid_o``, ``vrail_o`` update
   * - accepted
     - 1
     - 0
     - 0
     - yes
   * - early
     - 1
     - 1
     - 1
     - no

``vs_o.full`` and ``evt_o.vfull`` are set for a full-scale sample in either
row.

Current calibration
-------------------

The current ADC delivers one 8-bit unsigned sample a slot, with its phase
index, in round-robin order over all 16 phases. Each sample is calibrated with
the offset and gain of its phase,

``current = ((raw - offset[p]) * gain[p]) >>> 8``

where ``raw - offset[p]`` is formed in 9 bits signed, the gain is unsigned with
8 fraction bits (256 is unity), and ``>>>`` is an arithmetic shift, so the
result is rounded down (towards minus infinity). The result is in 0.25 A
units and lies within -1020 to +1019, so it fits ``icur_t`` without
saturation.

One multiplier serves all phases in a three-stage pipeline. A sample
presented in cycle t is registered at edge t. The difference is formed and the
gain selected at edge t+1, with the offset and gain in force in cycle t+1. The
product is shifted and registered at edge t+2, and ``is_o`` carries the
calibrated sample in cycle t+3.

A sample is kept only if its phase is in the active set in cycle t+2, taken
from ``nph_i`` in that cycle (phase p is active when it is a multiple of
2^s, with s = 4 - ``nph_i``). A kept sample is written into the latest-current
table at edge t+2 and shown on ``is_o`` with ``is_o.valid`` high in cycle t+3.
A sample of an inactive phase is discarded without any event or count, since
the ADC keeps its round robin over all 16 phases after a shed.

Total current
-------------

``i_total_o`` is the sum of the table entries of the active phases. The table
entry of an inactive phase is always zero, so it is also the sum of the whole
table. The total is kept as a running sum. When a sample is written at edge
t+2, the difference between the new and the old entry is added to the total at
edge t+3, so ``i_total_o`` shows it in cycle t+4.

At a shed, the phases that leave the active set are cleared at the first edge
at which ``nph_i`` shows the new count, and ``i_total_o`` drops their currents
at the same edge. The total is therefore exact from the cycle after the new
count comes into force, with no transient. Phases that join the active set at
an add start from zero and enter the total with their first sample.

To make the shed cost nothing, we keep one running sum for every possible
depth s (0 to 4), the sum over the phases active at that depth. Each written
sample updates every sum whose set contains its phase, and a shed selects the
sum of the new depth. A sample whose total update falls due in the cycle after
its phase has left the set is not added.

Averages
--------

Three averages are kept for telemetry. Each is a first-order IIR filter with a
15-bit fraction accumulator ``acc`` and a shift ``k`` (0 to 15) from the
configuration. At an update with input ``x``

``acc = acc - (acc >>> k) + (x << (15 - k))``

and the average read out is ``acc >>> 15`` (rounded down). With a constant
input the average settles on exactly ``x``. A shift of 0 makes the average
equal the last input. The accumulators never overflow (the voltage one is 29
bits, the per-phase ones 27 and the total one 31), whatever the shift.

.. list-table:: Averages
   :header-rows: 1

   * - Average
     - Input and shift taken in
     - Accumulator written at
     - Shift
   * - ``tlm_o.v_avg``
     - cycle t+1 after an accepted sample (``vrail_o``)
     - edge t+2
     - ``v_avg_shift``
   * - ``tlm_o.i_total_avg``
     - every cycle t with ``slot_start`` (``i_total_o``)
     - edge t+1
     - ``i_avg_shift``
   * - ``tlm_o.i_phase_avg[p]``
     - cycle t+3 after the sample (its calibrated value)
     - edge t+3
     - ``i_avg_shift``

The voltage and total averages write their accumulators one edge after the
cycle that takes the input and shift, because a variable shift and the sum do
not fit one cycle together. Both shift in the first cycle, register the
shifted term and subtract it in the second. The accumulators cannot change in
between, since voltage updates are a slot apart and total updates come once a
slot.

The per-phase accumulator of an inactive phase is held at zero, and is cleared
at the same edge as its table entry on a shed. ``tlm_o.i_total`` repeats
``i_total_o``. The averages run whether or not the loop runs.

Three details of the per-phase average are there for timing, and none of them
is visible at the ports. The accumulator of a sample is read at edge t+2, one
cycle ahead of its update. The update of edge t+3 is held in a pending register
and written into the accumulator at edge t+4, and in cycle t+4 reads and
``tlm_o`` take it from that register. When the previous sample updates the
same phase at the read edge, its new value is taken instead, so samples of one
phase in consecutive cycles chain exactly.

Every average is computed in the equivalent form

``acc = acc - ((acc - (x << 15)) >>> k)``

which gives the same value bit for bit, because ``x << 15`` is a multiple of
2^k. The difference is formed one bit wider than the accumulator, so it is
exact. This form needs one shifter and one subtraction after the shift, where
the defining form needs two shifters and a three-term sum. We use it because the
per-phase update shifts and sums in one cycle, and the three-term form did not
fit that cycle at the slow corner.

The shift of the current averages is not taken from the register file in the
update cycle. hm_regs drives ``cfg_i.i_avg_shift_next`` with the value that
``i_avg_shift`` takes at the next edge, and hm_sense registers it. The register
holds 0 in the first cycle after reset, when every average input is zero, so
the result is the same as with the shift in force. A unit testbench must drive
``i_avg_shift_next`` by the same rule.

Sample validity
---------------

Two levels go to hm_prot as fault sources. Both are registered and loaded low
at every edge that ends a cycle with ``run_i`` low, so they are low from the
cycle after ``run_i`` falls until it rises again. Note that in the cycle in
which ``run_i`` falls they still show the value loaded before. Both restart
their count when ``run_i`` rises.

Missing voltage sample (``vmiss_o``). A counter of slot starts is cleared at the
edge of every accepted sample and at every edge while ``run_i`` is low, and is
otherwise incremented (saturating at 511) at each edge with ``slot_start``. An
accepted sample at a slot-start edge clears it. ``vmiss_o`` is loaded at each
edge with

``run_i and vmiss_slots != 0 and count > vmiss_slots``

using the count after that edge. With samples arriving once a slot the count
never passes 1, so ``vmiss_slots = 1`` sets the level after one whole slot
without an accepted sample. Early samples do not clear the count. The level
clears at the edge of the next accepted sample, when ``run_i`` falls, or when
``vmiss_slots`` is set to zero or above the count.

Stale current (``istale_o``). Every phase has a 2-bit age, the number of
period starts since its last kept sample, saturating at 3. The age is cleared
at the edge that writes a sample of the phase (the write wins over a
period-start increment), and is held at zero while the phase is inactive or
``run_i`` is low. ``istale_o`` is loaded at each edge with the OR over the
active phases of ``age == 3``, using the ages after that edge. With the round
robin a phase is sampled once a period and its age never passes 1. The level
is set at the third period start after the last sample, that is after two
whole periods without one, and clears at the edge that writes a new sample of
that phase. A phase added to the set starts at age zero. A phase leaving the
set is cleared with its table entry, so a shed never leaves a stale level
behind.

Reference
---------

hm_ref holds the target, ramps towards it and applies the load line.

Target port. ``tgt_ready_o`` is high while ``enable_i`` (CTRL.EN) is high,
except in the first cycle after reset, and low in reset and while disabled. A
target is taken in any cycle with ``tgt_valid_i`` and ``tgt_ready_o`` both
high, whether or not the loop runs, and during a ramp or a boost. The code is
clamped with the limits in force in that cycle,

``target = code > vmax ? vmax : (code < vmin ? vmin : code)``

and a clamped code pulses ``evt_o.tgt_clamp`` in cycle t+1. The target and its
slew code are loaded at edge t, and ``target_o`` shows the target in force from
cycle t+1. A change of the limits later does not touch a stored target.

Ramp. ``ramp_o`` is in target codes with 16 fraction bits. While ``run_i`` is
high, the ramp moves once a slot, at each edge with ``slot_start``, towards
``T = target_o << 16`` by the step of the slew code that came with the target.
With ``ramp < T`` it becomes ``min(ramp + step, T)``, and with ``ramp > T``
it becomes ``max(ramp - step, T)``, so it never passes the target. A target
taken at a slot-start edge is in force from the next cycle, so that edge still
steps towards the previous target with the previous slew code.

``evt_o.ramp_done`` pulses in the cycle after a step that makes the ramp equal
to ``T``. A target equal to the ramp starts no ramp and gives no pulse.
``ramp_busy_o`` is high whenever ``ramp_o`` differs from ``T``, including while
the ramp is held.

The step is 0.625 mV/us times 2^code. A slot is 32 cycles at 480 MHz
(66.67 ns), so code 0 is 1/6 target code a slot. The table holds that value
times 2^code in units of 2^-16 target codes, rounded to nearest.

.. list-table:: Slew steps
   :header-rows: 1

   * - Code
     - Rate (mV/us)
     - Step (2^-16 codes per slot)
   * - 0
     - 0.625
     - 10923
   * - 1
     - 1.25
     - 21845
   * - 2
     - 2.5
     - 43691
   * - 3
     - 5
     - 87381
   * - 4
     - 10
     - 174763
   * - 5
     - 20
     - 349525
   * - 6
     - 40
     - 699051
   * - 7
     - 80
     - 1398101

Pre-biased start. While ``run_i`` is low the ramp holds. At the edge ending the
first cycle with ``run_i`` high (run low in the cycle before, or the first cycle
after reset), the ramp is loaded with ``vrail_i`` of that cycle clamped into
range, ``vmax`` if above it, else ``vmin`` if below it, with zero fraction. No
step is taken at that edge, even with ``slot_start``. From then on the ramp
moves towards the target as above.

Load line. ``ref_ll_o`` is the ramp less the load-line drop, in target codes
with 4 fraction bits. The drop in target codes is ``R_LL * I_total / 4096``.
The computation is exact up to one rounding. From ``R``, ``i_total_i`` and
``r_ll`` in cycle t, edge t registers ``R[27:4]`` and the product
``P = r_ll * i_total_i`` as four partial products of 20 bits signed, one for
each 4-bit nibble of ``r_ll``. ``R`` is ``ramp_o`` when ``run_i`` is high in
cycle t and in the cycle before. Otherwise it is the value that a run rise
loads into the ramp (``vrail_i`` of cycle t, clamped as in the pre-biased
start, with zero fraction). Edge t+1 registers the unclamped sum, and
``ref_ll_o`` shows it clamped in cycle t+2,

``ref_ll = clamp((R[27:4] - P + 128) >>> 8, 0, 65535)``

This equals the exact value rounded half up to the nearest 1/16 code, and it
saturates at zero and at the top of ``vref_t``. Outside the clamps it lies
within 1/32 code of ``R / 65536 - r_ll * i_total / 4096`` computed in double
precision. The load line runs whether or not the loop runs.

Two choices here are for timing at the slow corner. The product is split
because ``i_total_i`` arrives late from hm_sense and a full 16 by 16 multiply
does not fit the first stage. The clamp sits between the second register and
the port, because its selects come from the top of the carry chain and spread
over the whole word, while the error stage of hm_comp that reads
``ref_ll_o`` has time to spare.

We take the clamped rail while the loop is stopped because hm_comp accepts a
sample from the first cycle with ``run_i`` high. Had the load line followed the
held ramp, the samples of the first three cycles of a run would meet the
reference from before the stop, which after a fault can be far above a
discharged rail. With ``run_i`` low for at least two cycles before it rises,
``ref_ll_o`` shows the pre-biased reference from the first cycle of the run.

Reset
-----

In reset every output of both units is low or zero, and so are all their
registers, except the early-sample timer of hm_sense, which resets to one slot
so that the first sample is accepted. In the first cycle after reset every
output is still zero, including ``tgt_ready_o``. The ramp and target start at
zero, so a run that starts before any target is sent ramps towards zero.

Ports
-----

.. list-table:: hm_sense
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, active-low asynchronous reset
   * - ``tb_i``
     - in
     - ``timebase_t``
     - slot and period strobes
   * - ``cfg_i``
     - in
     - ``sense_cfg_t``
     - window centre, average shifts (``i_avg_shift`` also a cycle ahead),
       ``vmiss_slots``, offsets, gains
   * - ``nph_i``
     - in
     - ``nph_t``
     - phase count in force, log2 N
   * - ``run_i``
     - in
     - logic
     - loop running
   * - ``vadc_valid_i``, ``vadc_data_i``
     - in
     - logic, ``vadc_t``
     - voltage ADC sample
   * - ``iadc_valid_i``, ``iadc_phase_i``, ``iadc_data_i``
     - in
     - logic, ``phase_idx_t``, ``iadc_t``
     - current ADC sample
   * - ``vs_o``
     - out
     - ``vsample_t``
     - every voltage sample, cycle t+1
   * - ``vloop_valid_o``, ``vloop_o``
     - out
     - logic, ``vrail_t``
     - accepted sample for the loop, cycle t+1
   * - ``vrail_o``
     - out
     - ``vrail_t``
     - latest accepted rail voltage
   * - ``is_o``
     - out
     - ``isample_t``
     - calibrated sample of an active phase, cycle t+3
   * - ``i_total_o``
     - out
     - ``itot_t``
     - sum of the active phases' latest currents, cycle t+4
   * - ``evt_o``
     - out
     - ``sense_evt_t``
     - ``vdrop`` and ``vfull`` pulses, cycle t+1
   * - ``vmiss_o``, ``istale_o``
     - out
     - logic
     - fault-source levels
   * - ``tlm_o``
     - out
     - ``sense_tlm_t``
     - averages and total current

.. list-table:: hm_ref
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, active-low asynchronous reset
   * - ``tb_i``
     - in
     - ``timebase_t``
     - slot strobe
   * - ``cfg_i``
     - in
     - ``ref_cfg_t``
     - ``vmin``, ``vmax``, ``r_ll`` in force
   * - ``enable_i``
     - in
     - logic
     - CTRL.EN
   * - ``run_i``
     - in
     - logic
     - loop running
   * - ``tgt_valid_i``, ``tgt_code_i``, ``tgt_slew_i``
     - in
     - logic, ``vcode_t``, ``slew_t``
     - target port
   * - ``vrail_i``
     - in
     - ``vrail_t``
     - sensed rail voltage for the pre-biased start
   * - ``i_total_i``
     - in
     - ``itot_t``
     - total current for the load line
   * - ``tgt_ready_o``
     - out
     - logic
     - target port ready
   * - ``ref_ll_o``
     - out
     - ``vref_t``
     - load-line reference, 4 fraction bits
   * - ``target_o``
     - out
     - ``vcode_t``
     - target in force after the clamp
   * - ``ramp_o``
     - out
     - ``ramp_t``
     - ramp, 16 fraction bits
   * - ``ramp_busy_o``
     - out
     - logic
     - ramp differs from the target
   * - ``evt_o``
     - out
     - ``ref_evt_t``
     - ``ramp_done`` and ``tgt_clamp`` pulses

Latency
-------

.. list-table::
   :header-rows: 1

   * - From (cycle t)
     - To
     - Cycle
   * - ``vadc_valid_i``
     - ``vs_o``, ``vloop_valid_o``, ``vrail_o``, ``evt_o``
     - t+1
   * - ``vadc_valid_i``
     - ``tlm_o.v_avg``
     - t+3
   * - ``slot_start``
     - ``tlm_o.i_total_avg``
     - t+2
   * - ``iadc_valid_i``
     - ``is_o``
     - t+3
   * - ``iadc_valid_i``
     - ``i_total_o``, ``tlm_o.i_phase_avg``
     - t+4
   * - ``nph_i`` (new count)
     - ``i_total_o`` without the leaving phases
     - t+1
   * - ``tgt_valid_i`` with ready
     - ``target_o``, ``evt_o.tgt_clamp``
     - t+1
   * - ``slot_start``
     - ``ramp_o``, ``evt_o.ramp_done``
     - t+1
   * - ``R``, ``i_total_i``, ``r_ll``
     - ``ref_ll_o``
     - t+2

Conflicts
---------

Where two things meet on one register the outcome is as follows.

- An accepted voltage sample at a slot-start edge clears the missing-sample
  count.
- A current sample written at a period-start edge clears the age of its phase.
- A current sample of a phase that is inactive in cycle t+2 is dropped, and a
  total update of a phase that is inactive in cycle t+3 is not added.
- At a run-rise edge the ramp loads and does not step.
- A target taken at a slot-start edge is used from the next slot.
- ``nph_i`` values above 4 are outside the register range and are not
  supported (an assertion flags them).

Testbenches
-----------

Each unit has a testbench that compares every output in every cycle with a
cycle model written from this note. The models compute the total as a plain
sum over the table, the averages with integer floor division, the slew steps
from the rate in floating point, and the load line in double precision, so
none of them repeats the structure of the RTL. Every test starts from a random
register state and applies reset first.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``sense_directed``
     - early sample on ``vs_o`` with an over-voltage value, full scale at both
       ends, shed 16 to 8 at load with the total checked one slot later, no
       drop counted for the round robin, add back to 16, missing and stale
       detection and their clearing, run low
   * - ``sense_random`` (three seeds)
     - jittered, early, late and full-scale voltage samples, round-robin
       current with gaps, back-to-back and out-of-order samples, random phase
       counts at period starts, run toggles, configuration changes and two
       resets in mid-traffic
   * - ``ref_slew``
     - every slew code, with valid held while ready is low, ramp time in slots
       and one ``ramp_done`` per ramp
   * - ``ref_clamp``
     - codes below, above and at the limits, crossed limits
   * - ``ref_prebias``
     - start from a rail below, inside and above the limits, run rising in a
       slot-start cycle and elsewhere, ramp held while stopped
   * - ``ref_loadline``
     - extreme and random ``r_ll`` and ``i_total``, within 1/32 code of the
       double-precision value and saturated at both ends
   * - ``ref_during_ramp``
     - a target reversing a ramp, a target in a slot-start cycle, exact
       landings in both directions
   * - ``ref_restart``
     - a stop after a ramp, the rail below, inside and above the limits, then
       ``ref_ll_o`` at the pre-biased value in each of the first four cycles of
       the run
   * - ``ref_random`` (two seeds)
     - random targets, enables, runs, rail, current and limits, with a reset
       in mid-traffic
