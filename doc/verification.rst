Verification
============

Plant and targets
-----------------

The targets of the block are measured at its pins in a closed loop. The
testbench ``dv/top/tb_plant`` connects ``hm_top`` to behavioural models of the
external delay line, the two ADCs, sixteen power stages and a sixteen-phase
buck converter, all in real arithmetic. The models are in ``dv/models`` and
were written from the interface and unit documents only. No expected value in
these tests is taken from the design.

Models
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 60

   * - Model
     - Behaviour
   * - ``hm_delay_line``
     - Exactly the fine-delay contract of the interface document, for 16
       phases. It reads the pins on the falling clock edge and publishes, per
       phase and cycle, the fine steps during which the stage was driven high
       (``phase_en_o`` high and the retarded ``phase_pwm_o`` high), the
       retarded rise and fall times in fine steps, and the running on-time.
       ``phase_en_o`` is not delayed. A strobe that replaces a code not yet
       spent is an error, and strobes for a phase that is not driven high are
       counted.
   * - ``hm_power_stage``
     - One stage and its inductor. A driven stage applies ``Vin`` for the high
       fraction of the cycle and ground for the rest, each through the switch
       on-resistance. A tri-stated stage conducts through a body diode (0.7 V)
       until its inductor current reaches zero, and carries none after that.
   * - ``hm_plant``
     - Sixteen stages, the output capacitor with its ESR and a current-sink
       load with programmable steps and slew. It keeps windowed means of the
       rail voltage and of every phase current. It can start at a preset
       operating point in which the load splits by the phase resistances, and
       holds there while the testbench configures the block.
   * - ``hm_vadc_model``
     - One sample a slot at a fixed cycle (``sample = (v - VADC_CENTER) / 0.5
       mV``), Gaussian noise of one LSB rms from a seeded generator, saturation
       to -512 .. 511. On command it skips samples, sends an extra early
       sample, sends full-scale samples or sends fixed values.
   * - ``hm_iadc_model``
     - Round robin over all 16 phases, one sample a slot. ``tb_plant`` sets it
       to 0.5 A per LSB (127.5 A full scale), so that a phase at 8 phases and
       600 A (75 A) stays in range. Each sample is the phase current averaged
       since that phase's previous sample, one switching period. Every phase
       has an offset of 4 to 12 codes and a gain error within plus or minus
       5 %, both fixed by a seed. The testbench programs the ``CALp`` values
       that cancel them and bring every phase to the block's 0.25 A unit, so
       the gains are near 512. Half an LSB of noise is added. With
       ``+iadc_slot_average`` a sample is the mean over the last slot only,
       which keeps the ripple in it.

Each cycle the plant advances every inductor current by one explicit step
with the switch-node voltage averaged over the cycle, taken from the delay
line. We do not sub-step. The cycle (2.083 ns) is about 10^5 times shorter
than the phase time constant ``L / R`` (214 us) and 2 x 10^4 times shorter than
the LC period (38 us). One cycle moves a phase current by at most 0.16 A and
the rail by well under a microvolt, so the averaged step is exact to first
order. The only event inside a cycle, a tri-stated current reaching zero, is
clamped at zero.

The inductances and DCRs follow a fixed table that holds the two worst
corners side by side. Phases 0 and 3 have +10 % L with -10 % DCR, and phases 1
and 2 have -10 % L with +10 % DCR, so a corner of each kind is a neighbour of
the other in the rotation at 16 phases and also at 8 (phases 0 and 2). The
other twelve phases take L and DCR deviations of plus or minus 1/12, 3/12 up
to 11/12 of 10 %, each value once, in different orders for L and DCR. The
plant parameters are listed once, in the microarchitecture document (section
Plant model).

PID coefficients
~~~~~~~~~~~~~~~~

We derive the coefficients from the averaged plant and the compensator
formats. With sixteen phases in parallel the plant from duty to rail is

``G(s) = Vin (1 + s C R_ESR) / (L_eq C s^2 + (R_eq + R_ESR) C s + 1)``

with ``L_eq = L / 16`` (9.375 nH) and ``R_eq = (R_on + DCR) / 16``
(43.75 uOhm). The resonance is at 26 kHz with a Q of about 16. Above it the
plant falls as ``Vin / (w^2 L_eq C)``.

We place the crossover at 100 kHz, well below the 15 MHz sample rate, and
both PID zeros at 20 kHz, below the resonance, so the derivative term sets
the gain at crossover. In continuous form, in duty per volt,

- ``Kd = 2 pi fc L_eq C / Vin = 1.963e-6 s``,
- ``Kp = 2 Kd (2 pi fz) = 0.4935``,
- ``Ki = Kd (2 pi fz)^2 = 3.10e4 /s``.

One error LSB is 1/64 mV and one duty LSB is 2^-18 of the period, so a gain
of ``g`` duty per volt is ``4.096 g`` duty LSB per error LSB. With the
sample period ``Ts = 66.67 ns`` this gives ``kp = 4.096 Kp = 2.021``,
``ki = 4.096 Ki Ts = 0.00847`` and ``kd = 4.096 Kd / Ts = 120.6`` (codes 2070,
555 and 7721).

This first set regulates well, but without a derivative filter it puts so
much ADC noise on the command that the balance target is missed (see below).
The plant tests therefore use the same design at 75 % of its gains, with the
derivative filter at its slowest setting. One set serves every closed-loop
test of ``tb_plant``, the regulation and balance tests included.

.. list-table:: Coefficients used by the plant tests
   :header-rows: 1
   :widths: 12 26 16 18

   * - Term
     - Value
     - Register
     - Code
   * - ``kp``
     - ``0.75 x 4.096 Kp = 1.516``
     - ``KP1``
     - 1552 (/1024)
   * - ``ki``
     - ``0.75 x 4.096 Ki Ts = 0.00635``
     - ``KI1``
     - 416 (/65536)
   * - ``kd``
     - ``0.75 x 4.096 Kd / Ts = 90.47``
     - ``KD1``
     - 5790 (/64)
   * - filter
     - ``a = 2^-4``, corner 154 kHz
     - ``DFILT1``
     - 4

A double-precision frequency-domain calculation of the averaged loop, with the
discrete PID and filter of the compensator document, the integrator one
sample late and 25 cycles of delay (nine pipeline stages and half a slot of
hold), gives a crossover of 92 kHz, a phase margin of 43 degrees, a gain
margin of 42 dB at 2.4 MHz and a sensitivity peak of 3.5 dB. The unfiltered
first set gives 111 kHz and 74 degrees in the same calculation. The filter
costs phase near the crossover, and a shift of 3 would give 56 degrees, but
it also doubles the command noise.

The balance controller runs at ``BALANCE.SHIFT`` = 6 and ``BALANCE.LIMIT`` =
63 in every plant test.

The coefficients go to bank 1, since bank 0 is in force out of reset, and a
bank select with an apply brings them into force.

Command noise and current balance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Without the filter the loop passes ADC noise to the command with a gain of
about ``kp + 1.4 kd`` duty LSB per error LSB. One ADC LSB is 32 error LSB, so
the unfiltered first set puts about 340 fine steps rms on the command with
one LSB of noise. Each phase takes its on-time from the command in force at
its own fall, so the phases see independent samples of that noise, and a
phase current integrates its own duty error with ``L / R`` = 214 us. A
per-period model of the balance integrator of the protection document, fed
with this noise, gives a spread of about 60 % at 370 fine steps rms, 11 % at
60 and 1.6 % at 8. With that set ``balance16`` measured 6.5 %, and the trims
swung between their limits.

The filter at a shift of 4 takes the noise gain of the derivative term from
``1.41 kd`` to ``0.063 kd``. The command noise is then about 19 fine steps rms
with the first set and 14 with the set in use.

At 16 phases and 600 A the command is about 1019, five fine steps below the
boundary between k = 0 and k = 1, and the noise moves it across that boundary
every few slots. Before the modulator gave the pulse of k = 0 to the head of
the window, a command with k = 1 in force at a window start raised the head
with the designated phase, and the next command at k = 0 took it down again
after about 7 cycles (224 fine steps), a pulse that no clip counted. The
trims absorbed these pulses and kept wandering by about 20 fine steps. Now
k = 0 and k = 1 share their rises, and the walk tests of ``tb_top`` check
every pulse against the command at its fall decision. The balance tests
report the trim wander, the largest peak-to-peak of a phase's ``TRIMp`` over
the 1 ms window, read every two periods. At 8 phases and 600 A the command is
about 1055, far from a boundary of k.

We also run the balance tests with a low-gain set: an integral loop that
crosses near 750 Hz, with just enough derivative to damp the LC resonance
(loop gain 1.4 at 26 kHz, sensitivity peak 3.6 dB) and no filter.

.. list-table:: Low-gain coefficients (``+loop=low_gain``)
   :header-rows: 1
   :widths: 12 16 16

   * - Term
     - Value
     - Code
   * - ``kp``
     - 0.0498
     - 51 (/1024)
   * - ``ki``
     - 0.000107
     - 7 (/65536)
   * - ``kd``
     - 2.5
     - 160 (/64)
   * - filter
     - off
     - 0

This set keeps the command noise near 8 fine steps rms and meets the balance
target, but it regulates within 0.5 mV only after about 1.5 ms. A shed from 16
to 8 phases at 600 A pulls the rail down to about 0.13 V with it, and the
recovery overshoots into the OV fault, so ``shed_balance`` fails with this
set. It is kept only for comparison and is not a tuning of the block.

Compensator and load-line model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The test ``comp_model`` runs the loop open. The current ADC sends a constant
raw code of 100 with unit calibration, so ``I_TOTAL`` is exactly 1600 (400 A),
and the voltage ADC sends a seeded sequence of samples within 7 LSB of the
load-line reference. After the ramp settles the test leaves manual mode,
which loads the integrator with a duty of 131072 and clears the derivative
filter, and reads ``COMP_DUTY`` after every sample. ``+dfilt`` sets the filter
shift of bank 1 (``DFILT1``) before that bank is brought into force.

The model computes, in double precision,

- ``ref = target - R_LL * I_total / 4096`` in target codes, without rounding,
- ``e = 16 (ref - v)`` and ``de = e - e_prev``,
- ``z = z + 2^-s (kd de - z)`` with the shift ``s`` in force,
- ``u = kp e + z + I`` clamped to 0 .. ``duty_limit``, then
  ``I = I + ki e``, with the gains of the compensator document.

The block rounds the reference to 1/16 code, within 1/32 code (half an error
LSB) of the model. That error reaches the duty through ``kp`` once and
through the integrator once per sample. It is the same for every sample, so
it cancels in ``de`` and never reaches the filter. The floor in the block's
filter keeps its state at most ``(2^s - 1) * 2^-10`` duty LSB below ``z``, and
the truncated integrator and the output rounding add less than
``0.5 + 2^-10``. After ``n`` samples, therefore,

``|COMP_DUTY - u| <= 0.5 + 2^(s-10) + kp / 2 + n ki / 2`` duty LSB.

With the filter off (``s = 0``) the second term is ``2^-10``. The test checks
this bound for 200 samples. The samples keep ``u`` well away from both clamps,
so the model and the block make the same anti-windup decisions.

Target tests
~~~~~~~~~~~~

Each closed-loop test starts the plant at its operating point, runs the
block in manual mode at the duty that holds it while the ramp reaches the
target, and then hands over to the PID, which the compensator makes bumpless.
The edge, map and model tests stay in manual mode or open loop. Every test
prints one ``TB_METRIC`` line per target. The tests are listed in
``dv/top/tb_plant/tests.list`` and run by ``make test``. In ``make test`` the
``edge_sweep`` line measures the 16 MSB-boundary commands. ``make sweep`` runs
the same line over all 16384 commands, split into interleaved parts that run
in parallel (``+d_first`` is the part, ``+d_stride`` the number of parts,
``SWEEP_PARTS`` in the Makefile). It also checks every phase over 16 periods
on a fixed random sample of 256 commands (``SWEEP_SAMPLE``, passed as
``+sample_size``), whose first 48 are those of ``edge_sample``.

.. list-table::
   :header-rows: 1
   :widths: 14 34 36

   * - Test
     - Set-up
     - Measure and pass condition
   * - ``regulation``
     - 16 phases, 600 A, balance on, one LSB ADC noise. 100 us to settle.
       ``regulation_noise4`` uses another noise sequence.
     - Mean rail voltage over 500 us within 0.5 mV of
       ``0.75 V - R_LL * 600 A`` (719.97 mV). The rail wanders by a few
       millivolts over tens of microseconds, so a 60 us mean can be 0.9 mV
       off.
   * - ``balance16``
     - As ``regulation``: 16 phases, 600 A, one LSB ADC noise, the same
       coefficients, balance on (shift 6, limit 63), calibration programmed,
       the mismatch table above. 300 us to settle.
     - Mean current of every phase over 1 ms within 3 % of the mean of the
       phases. The phase currents wander on the scale of ``L / R``, so a
       window of 100 us overstates the spread several times.
   * - ``balance8``
     - 8 phases (0, 2, 4 to 14), otherwise as ``balance16``, 600 A
       included.
     - As ``balance16``, over the active phases.
   * - ``shed_balance``
     - As ``balance16``. After 300 us at 16 phases the block sheds to 8, and
       after 300 us more and a 1 ms measurement it adds back to 16. The
       trims are read every 8 periods for 2048 periods after the add.
     - The 8-phase spread over 1 ms and the 16-phase spread over the 1 ms
       after the trim record, each within 3 %. No fault latches. The mean trim
       of the added phases less that of the kept phases starts near 126 fine
       steps (each group at its limit) and must settle, within 1536 periods
       of the add, into a band of 25 fine steps (20 % of the span between the
       limits) around its final value, the mean of the last 512 periods. The
       band is that wide because the difference keeps wandering by about 15
       fine steps.
   * - ``balance16_low_gain``, ``balance8_low_gain``
     - As ``balance16`` and ``balance8``, with the low-gain coefficients.
     - As ``balance16``.
   * - ``latency_up``, ``latency_down``
     - 16 phases, 100 A. A second copy of the block sees the same inputs
       except one voltage sample, moved by -200 or +200 LSB.
     - Cycles from the cycle in which ``vadc_valid_i`` is high to the first
       cycle in which any pin differs, at most 10. The count of driven-high
       phases differs in that cycle, in the same slot as the sample.
   * - ``latency_sweep16``, ``latency_sweep8``
     - 16 or 8 phases, proportional gain only (``KP1`` = 32.0, no load line),
       so that each sample sets its own command, 64 fine steps per sample
       LSB. For each of the steps 128 to 15424, 256 to 11520, 256 to 4352,
       3008 to 9024 and 9024 to 256 the twin takes the step at a sample in
       every cycle of the window and keeps it. Each pair is at least two k
       apart at both counts.
     - The first moved edge, a pin change or a fall with another fine code,
       at most 10 cycles after the sample. The count of driven-high phases
       differs from the block's in the slot that holds the cycle nine cycles
       after the sample, where the microarchitecture document (Latency) puts
       the pins. The log gives the worst of each.
   * - ``edge_*``
     - Manual mode, 16 phases, ``min_on = min_off = 0``, ``max_on = 512``,
       balance off, trims zero. Commands from ``+d_first`` to ``+d_last`` by
       ``+d_stride``, or the 48 fixed random commands with
       ``+random_sample``. The command below each measured one is applied
       for a period first, so every measured step is one LSB, as in the full
       sweep.
     - From the cycle the command reaches the pins (cycle 8 of the slot after
       the write), the next pulse of every phase through the delay line has
       the commanded width, so the 16 pulses sum to ``16 d`` within one fine
       step. After a runt command the pulses are taken instead from the first
       full period in which no runt carry remains (see below). For an
       MSB-boundary command and for the random commands, every phase's next
       16 pulses sum to ``16 d`` within one fine step. Commands 1 to 31 are
       judged on the time driven high over 512 periods. ``edge_top`` covers
       16340 to 16383, ``edge_k15`` the step into k = 15 and
       ``edge_above_runt`` the commands from 25 to 60.
   * - ``balance_map``
     - Manual mode, d = 1536, 16 phases, balance on, plant held. The gain in
       ``CAL5`` is 25 % high, so phase 5 reads about 9 A above the others.
     - After 80 periods the trim of phase 5 is below -8 fine steps, every
       phase that reads more than 1 A off the mean is trimmed towards it, and
       phase 5 has the shortest on-time at the pins. ``+map_d`` sets the
       command and ``+map_noise`` moves it by up to that many fine steps every
       slot.
   * - ``boost_step``
     - 16 phases, 100 A, boost threshold 30 mV, 96 cycles, OV at 1.0 V. A
       500 A load step starts a boost, and a target step to 0.78 V arrives
       while every phase is high.
     - The target is taken during the boost, the boost lasts its count,
       ``CNT_BOOST`` counts it, no fault latches, and the rail ends within
       2 mV of the new load-line reference.
   * - ``full_to_zero``
     - Manual mode, 16 phases, 600 A. Full-scale command for two slots, then
       zero.
     - Every driven-high phase falls in the same cycle, and none rises for two
       periods.
   * - ``comp_model``
     - Open loop, as above, with the filter off. ``comp_model_dfilt`` sets
       ``DFILT1`` to 4, the slowest filter.
     - Every ``COMP_DUTY`` within the bound of the double-precision model.

We sum pulse widths rather than the time driven high in the 512 cycles
after the command, because a change of k moves every rise by one window. At
d = 2048 reached from 2047, for example, every pulse is 2048 fine steps, but
17 of them fall in those 512 cycles.

A runt command leaves carries that later windows pay, as the modulator
document states (Runt carry, Delivery of a runt carry). With ``min_on = 0``
the minimum pulse ``P`` is 32 fine steps and every carry lies in
``[-16, 16)``. We therefore measure a command that follows a runt command
from the period that starts ``m`` periods after it reaches the pins, with

- ``m = 1`` at d = 32, where a negative carry stays but every window
  delivers exactly 32, and at d of 48 or more,
- ``m = ceil((48 - d) / (d - 32)) + 1`` at d from 33 to 47, the windows a slot
  needs from a carry of -16 (16 periods at d = 33, 2 at d = 47).

Every carry is 0 after such a wait at d above 32, so the next command is
measured in its first period again. The periods skipped by the wait are not
measured.

The boost threshold matters in the plant. At 10 mV the rail's normal ripple
after a boost, with the load line, crosses it again, and the block boosts
once every 8 us in a relaxation cycle of about 60 mV.

Regulation and balance results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These figures are from ``make test`` with the coefficients above, on the RTL
with the edge phase of the modulator notes. The wander before it is from the
same tests on the RTL of release 1.0.

.. list-table::
   :header-rows: 1
   :widths: 30 22 16

   * - Test, figure
     - Measured
     - Target
   * - ``regulation``, rail mean from the load-line reference
     - 0.11 mV
     - 0.5 mV
   * - ``regulation_noise4``, the same
     - 0.10 mV
     - 0.5 mV
   * - ``balance16``, spread of the phase means
     - 0.39 %
     - 3 %
   * - ``balance16``, trim wander over 1 ms
     - 4.2 fine steps (20.1 before)
     - none
   * - ``balance8``, spread of the phase means
     - 0.17 %
     - 3 %
   * - ``balance8``, trim wander over 1 ms
     - 3.7 fine steps (4.3 before)
     - none
   * - ``shed_balance``, 8 phases after the shed
     - 0.12 %, trim wander 4.0 fine steps (4.4 before)
     - 3 %
   * - ``shed_balance``, trim settling after the add
     - 328 periods
     - within 1536
   * - ``shed_balance``, 16 phases after the add
     - 0.36 %, trim wander 5.7 fine steps (21.4 before)
     - 3 %
   * - ``balance16_low_gain``, ``balance8_low_gain``
     - 0.39 %, 0.15 %
     - 3 %

On two further noise sequences (``+noise_stream`` 2 and 3, not in the list)
the same set gave at most 0.56 % at 16 phases, 0.19 % at 8 and 328 periods of
trim settling.

Known limitations
~~~~~~~~~~~~~~~~~

- Commands 1 to 31 need a pulse shorter than one cycle. They are delivered
  through the runt carry and are judged only on the time driven high over
  512 periods. Every phase keeps its own carry within half a minimum pulse,
  so the carries move that total by less than 16 x 32 fine steps, one fine
  step a period. Over one carry cycle the total is exact (18 periods at
  d = 31), but the cycle depends on d and on the carries at the start.
- The periods in which commands from 32 to 47 still pay the carries of an
  earlier runt command are not measured. Each phase delivers its carry in
  them, so a period is off by up to 16 x 16 fine steps.
- With these parameters the DCR spread is diluted by the switch resistance,
  and equal duties alone give a current spread of about 2.9 % at 16 phases
  and 3.1 % at 8. The balance tests also print the spread that equal duties
  would give, for comparison.
- The current ADC model averages each phase over one switching period. A
  sample that is the mean of the last slot only keeps the inductor ripple,
  which at 600 A biases the sensed total by about 35 A and the load-line
  reference by about 1.8 mV.

Formal proofs
-------------

We prove each of the five invariants of the block with one SymbiYosys proof at
the formal size (``HM_SMALL``: 4 phases, 4-cycle slots, 4 fine steps a cycle).
Every proof is a ``.sby`` file and a property module of the same name in
``formal/``.

Invariants 1 to 4 are proved on the modulator chain. The environment module
``mod_env`` instantiates hm_sdq, hm_lsb and hm_mpm, wired as in hm_top, and
holds every input assumption, so the four modulator proofs run under the same
assumptions. Each property module instantiates ``mod_env`` and adds its own
observers and assertions. Invariant 5 is proved on hm_prot alone.

The assertions are immediate ones, which the formal front end accepts. They
read the chain at its ports (``pwm_o``, the fine port, the time base, the
command and the window reports) and a few internal registers on which the
modulator document defines the invariants: the designated phase
``des_phase`` in hm_mpm, the window
judgement ``report`` and the designated fall and commit in hm_lsb, and
``base_q``, ``residue_q`` and ``carry_q`` in hm_sdq. The RTL is read with
``SYNTHESIS`` defined, so its own concurrent assertions are left out of the
proofs.

PDR checks the outputs of a model one after another and takes each as its own
induction hypothesis, so a lemma written as a separate assertion does not help
the others. ``inv2_designation`` and ``inv3_timing`` therefore combine all
their assertions into one, and ``inv3_timing`` adds helper lemmas to it. The
helpers tie the history of its observer to the on and off timers, the delayed
off timer and the commit registers of hm_mpm, the commit and tail registers
of hm_lsb to those of hm_mpm, and every fine code to the on time at its fall.
They are part of the asserted property, so nothing is assumed that is not
proved.

``make formal`` runs every task of every ``.sby`` file, and a failed or
undecided task fails the target. A proof listed in ``formal/known_issues.list``
that fails with a counterexample is reported as KNOWN and does not fail it, and
one that passes is reported so that it can leave the list. A ``prove`` task uses ABC's PDR engine, which
ends in an unbounded proof or a counterexample. ABC first merges the registers
that are equal in every reachable state (``scorr``, proved by induction from
the initial state), so PDR works on a smaller model and every result still
holds for the full one. PDR does not converge on
``inv4_requant`` in CI time (after 8 minutes of CPU it had proved 10 of its 28
assertions), so that proof is bounded instead: its ``bmc`` task checks every
cycle up to a depth of 52 from reset with ABC's ``bmc3``, after ``scorr`` and
the combinational rewrite ``dc2``, for the reason given under Bounded depth
below. Its ``cover`` task searches 40 cycles and must reach
every cover point.

Assumptions
~~~~~~~~~~~

The modulator inputs are free apart from what the register file, the
compensator and the balance integrator guarantee:

- The first cycle is in reset. Reset can return in any later cycle.
- The phase count is 1, 2 or 4 (``nph`` and ``nph_next`` at most 2).
  ``min_on`` and ``min_off`` take any value from 0 to 3 and ``max_on`` any
  value from 1 to 16, so ``max_on`` can lie below ``min_on``. The duty limit is
  ``min(max_on, 16 - min_off) * 4`` fine steps in the 18-bit format.
- The set in force (``nph``, ``min_on``, ``min_off``, ``max_on`` and the duty
  limit) changes only in a ``period_start`` cycle that follows an armed cycle,
  and ``nph`` then takes the armed ``nph_next``.
- ``apply_armed`` rises only in a ``last_window_start`` cycle, stays high to
  the end of the period and is low in the first cycle after reset.
  ``nph_next`` equals ``nph`` while nothing is armed and holds while armed.
- A boost or a duty comes only in a cycle that follows one with ``run_i``
  high. A boost lasts at least one slot unless ``run_i`` falls.
- A duty never exceeds the duty limit of the cycle before.
- Every trim lies within plus or minus 63 fine steps, the largest
  ``trim_limit``.

``run_i``, ``hold_i`` and the timing and values of the duties are otherwise
free, so a fault (``run_i`` low) can start and end in any cycle, and the limits
and the phase count can change at any period start within the rules above.

The protection proof assumes only that its first cycle is in reset. Every other
input of hm_prot is free in every cycle, the fault clears and enables included.

Properties
~~~~~~~~~~

Phases are decided one cycle before they appear on ``pwm_o``, so the limits
and the boost level that apply to a cycle of ``pwm_o`` are those of the cycle
before.

.. list-table::
   :header-rows: 1
   :widths: 16 54 22

   * - Proof
     - Assertions
     - Concurrent assertion
   * - ``inv1_count``
     - In every cycle decided while running and outside boost, the number of
       high phases is ``k`` or ``k + 1``, where ``k`` is the MSB field of the
       command that hm_lsb held in the decision cycle (``evt_o.duty``), split
       at the phase count in force. A cycle is exempt only in the wait for
       the first window start after ``run_i`` rises and where the limits of
       the decision cycle leave neither count possible (the timing
       exceptions of the modulator document): more than ``k + 1`` phases are
       high and inside their minimum on-time but below the maximum on-time,
       or fewer than ``k`` active phases can be high. A high phase can stay
       high below the maximum on-time unless its fall was committed in the
       cycle before, and a low one can rise after ``min_off`` low cycles, one
       more when its last fall carried a fine code, unless it leaves at an
       armed shed. A low E counts as well, because hm_lsb raises it by a
       count rise when the other phases cannot make k. The phase history is
       the observer of ``inv3_timing``.
     - ``mpm_inv1_count``
   * - ``inv2_designation``
     - The time base follows a cycle counter from reset. The designated phase
       of every cycle is its slot with the low shed bits cleared, and every
       active phase is designated in exactly one window of each period, also
       across a change of the phase count. Each window is judged at most once.
       The edge phase is the designated phase, or the phase after it at k = 0
       with four or more phases and for the rest of a window in which that
       head fell. A strobe names the edge phase of its
       decision cycle or the tail of the window before, has a nonzero code,
       goes to a phase that is high and falls in the strobe cycle or the next,
       and is the only strobe of that phase since its last rise. hm_lsb
       decides at most one designated fall of a phase in each of its
       rotations that runs without boost, a stop or a change of the phase
       count.
     - ``mpm_inv2_hold``, ``mpm_inv2_step``, ``tb_inv2``,
       ``lsb_strobe_code_nonzero``
   * - ``inv3_timing``
     - A rise follows at least ``min_off`` low cycles, one more when the last
       fall carried a fine code. A fall of an active phase while running
       follows at least ``min_on`` high cycles unless the phase reached
       ``max_on``. Unless ``max_on`` is 16, no phase is high for more than
       ``max_on`` cycles, also in the period after ``max_on`` changed, and a
       fall with a fine code ends within ``max_on`` including the code.
     - ``mpm_inv3_min_off``, ``mpm_inv3_min_on``, ``mpm_inv3_max_on``
   * - ``inv4_requant``
     - The residue steps in the cycle in which ``J`` changes. Summed over the
       steps of a run, ``u - 16 * base`` of the command in force at each step
       (the input held before it and its base) equals the residue and lies in
       ``[0, 16)``, and the base is ``(u + res) >> 4`` for the held input
       ``u``, which a run starts at 0. At four phases the command of the
       cycle in which ``J`` changes keeps the base before the step when the
       step would take it from k of 1 or more to k = 0. Every slot's carry
       equals the one followed from the reports
       (``c' = c - served - adjust``) and stays within the largest minimum
       pulse ``P`` since that carry was last 0, with
       ``P = min(max(min_on, 1), max_on) * 4`` fine steps at the formal size.
       The command is ``clamp(min(base, lim) + h, 0, top)`` and the served
       carry ``cmd - min(base, lim)``, where ``J`` is the carry slot of the
       window three cycles ahead (the designated phase, or slots 4 and 5 in
       even and odd periods at one phase), ``h`` is the carry of ``J`` as the
       first command of that window was built, and ``top`` is ``lim``, or
       ``min(lim, 4 * W - 1)`` for a runt input (``W`` cycles a window). Every command carries
       ``J``, every report names the slot of the window it judges, and no
       slot is reported twice within four cycles. A report of a runt window
       that was not clipped has ``adjust`` equal to the on-time measured on
       ``pwm_o`` (with its fine code) minus the command, and a clipped runt
       window and any other window have 0.
     - ``sdq_residue_bound``, ``sdq_requant_exact``, ``sdq_residue_steps``,
       ``sdq_carry_bound``, ``sdq_slot_range``, ``sdq_conservation``,
       ``sdq_window_carry_held``
   * - ``prot_inv5``
     - A stage fault pin high at an edge, with the STAGE enable high two edges
       later, leaves every phase safe (not both enabled and driven high) after
       the next edge. An enabled OV or UV sample, VMISS or ISTALE level, fault
       in force or latched fault in cycle ``c`` leaves every phase safe in
       cycle ``c + 1``. The first cycle of a fault action tri-states every
       phase.
     - ``inv5_stage``, ``inv5_voltage``, ``inv5_sense``, ``inv5_in_force``,
       ``inv5_held``, ``inv5_first_tristate``

Conservation over a run follows from the assertions of ``inv4_requant``: every
command holds its base and the carry, every report moves the carry by what was
served and adjusted, and the adjustment is what was delivered beyond the
command.

Some properties have no concurrent assertion of the same strength yet, so
simulation does not check them:

- the time base against a cycle counter, the absolute designation, and one
  designation of every active phase per period across a change of the phase
  count,
- one judgement per window, one strobe per pulse, one designated fall per
  rotation, and a strobe only to a high phase that falls within a cycle
  (``tb_mod`` checks the strobes and, in its pulse audit, the rotations with
  procedural code),
- ``max_on`` in the period after it changed (``mpm_inv3_max_on`` skips that
  cycle) and a fine fall within ``max_on`` including its code,
- the per-slot carry bound (``sdq_carry_bound`` restarts only when every
  carry is 0), the command, served-carry and slot equations
  (``sdq_command_limit`` checks only the upper clamp), the spacing of the
  reports of one slot, and the runt adjustment against the delivered on-time.

Results
~~~~~~~

The times are wall-clock for the run rules with the count rise of E, from
``make formal-<proof>`` on an eight-core machine that coverage and mutant
runs loaded, so they are a guide. ``inv1_count`` and ``inv4_requant`` ran side
by side, then ``inv2_designation``, ``inv3_timing`` and ``prot_inv5`` one
after another.

.. list-table::
   :header-rows: 1
   :widths: 20 12 44 12

   * - Proof
     - Task
     - Result
     - Time
   * - ``inv1_count``
     - ``limits``
     - Passes to depth 52, with ``scorr`` and ``dc2`` ahead of ``bmc3``.
     - 271 s
   * - ``inv2_designation``
     - ``prove``
     - Proved, unbounded, as one property.
     - 532 s
   * - ``inv2_designation``
     - ``rotations``
     - Passes to depth 52, with ``scorr`` and ``dc2`` ahead of ``bmc3``.
     - 90 s
   * - ``inv3_timing``
     - ``prove``
     - Proved, unbounded, as one property with the helper lemmas.
     - 53 s
   * - ``inv4_requant``
     - ``bmc``
     - Passes to depth 52, with ``scorr`` and ``dc2`` ahead of ``bmc3``.
     - 851 s
   * - ``prot_inv5``
     - ``prove``
     - Proved, unbounded.
     - 1 s
   * - the four modulator proofs
     - ``cover``
     - Every cover point reached within 40 cycles.
     - under a minute each

``inv1_count`` is bounded because PDR did not end on the earlier selector
after 20 minutes (frame 22), nor on this one after 13 minutes (frame 13). Its
depth is that of the other bounded tasks,
which reaches a change of every pair of phase counts at cycle 32 and the
windows around it.

``inv3_timing`` took about 36 minutes with its four limits as separate
assertions and no lemmas. With the assertions as one property and the helper
lemmas it takes under two minutes. Written as separate assertions, the same
lemmas proved quickly but left the limits open for as long as before,
because each output was its own hypothesis. ``inv2_designation`` with the
rotations in its unbounded task had not converged after 30 minutes, so the
rotations have their own bounded task: a rotation lasts a period, 16 cycles
at this size, so 52 cycles hold two whole rotations of every phase after its
first window start, and the count can change at cycle 32. The modulator
document (Designated fall time) gives the argument that holds for longer
runs. ``inv4_requant`` is slower than before the edge phase (517 s) because
the chain has more state. k-induction with yices to depth 20 still fails its
step on the rotations, and a ``bmc`` of ``inv4_requant`` with yices reached
only depth 21 in 3.5 minutes.

Bounded depth
~~~~~~~~~~~~~

Every assertion of ``inv4_requant`` follows from one cycle to the next by the
rules of the modulator document (Requantizer, Runt carry), provided that every
judgement is decided on a command that holds the settlement of the last
judgement of its slot. The new carry then lies in ``[-(P - 1), P/2)`` or
between the old carry and 0, the mirror of the carries and the command
equations hold by construction, and the adjustment is what the pulse
delivered. That proviso is the assertion that no slot is reported twice within
four cycles, together with one judgement per window. A report decided in
cycle t changes the carry in t+2, the commands of the judged window keep the
carry they had, and the first command that holds the settlement is the first
one of the next window of the slot, which starts at least half a period after
the judged window ends.

Whether two judgements of one slot meet within that span depends on the time
base, the phase count before and after a period start, the period parity and
where in its window each judgement falls. The count is free at reset and may
change at every period start. An apply cannot be armed in the first cycle
after reset, which is the last window start at one phase, so every pair of
counts meets at the period start of cycle 32, and every pair that starts from
2 or 4 phases also at cycle 16. The parity only chooses between slots 4 and 5,
so it cannot make two windows of one slot meet. A window lasts at most one
period (16 cycles at one phase), so the two windows around the boundary of
cycle 32 are judged by cycle 47 and reported a cycle later. A depth of 52
therefore reaches every way in which two judgements of one slot can meet. The bounded run does not itself cover carries built up over more
periods than the depth. Those rely on the one-step argument above.

With the slot of every window at one phase set to position 0, as before the
carry slots, the same task fails at cycle 33 on the spacing of the reports
(106 s). Before the change the proof failed at cycle 35 on the carry bound, in
the case that ``sdq_one_phase_double`` now drives: a runt fall in the last
cycles of a window at one phase and a runt fall in the first cycle of the next
were judged against commands with the same old carry, and the carry reached -5
with ``P = 4``. With the slots in place the task then found the limit case of
the design review (row 24) at cycle 36, which the clip of the input before the
carry removed. On the RTL with the tail at k = N - 1 a committed fall can come
later than the next window start, so the proof now measures the delivered
on-time of runt windows only, where the fall still comes at the window start.
With the edge phase, the pulse of a runt window at four or more phases is the
head's, one position after the designated phase, and the proof measures that
phase. Every judgement still falls between the decision before its window
starts and the end of that window, so the depth stays 52.

Requantizer unit tests
----------------------

The requantizer testbench ``dv/unit/tb_sdq`` compares the command, its
carry and its slot with a cycle model of the modulator document
(Requantizer) in every cycle, driven by a report source that acts as the
edge generator. The tests below send no report, so every carry stays 0 and
the port shows the base. They also sum the duty before each step less 16
times the command on the port before it, and that sum must equal the
residue after the step.

.. list-table::
   :header-rows: 1
   :widths: 18 34 36

   * - Test
     - Set-up
     - Pass condition
   * - ``step_cycle``
     - The duty 3000 7/16 in cycle 6 of every slot, at 16, 8, 4, 2 and 1
       phases (``sdq_step_cycle_16`` to ``_1``), over 32 windows.
     - The command changes only in the cycle after a change of the carry
       slot ``J``.
   * - ``two_duties``
     - 8 phases, 3000 15/16 in the first slot of each window and 3000 4/16
       in the second, from a period start.
     - The residue takes only the second duty, so it runs 4, 8, 12, 0, and
       the command of each slot is its duty plus that residue over 16.
   * - ``duty_at_step``
     - 16 phases, the duty in the cycle in which ``J`` changes, 3000 5/16 and
       3100 11/16 in alternate slots.
     - The step takes the duty held before that cycle and the new duty takes
       the stepped residue, worked out in the test for every slot.
   * - ``late_step``
     - The duty ``2^(10 + s) - 1/2`` (1023.5 at 16 phases, 2047.5 at 8,
       4095.5 at 4, 8191.5 at 2 and 1) in cycle 6 of every slot, then in
       the cycle in which ``J`` changes, then there with a quarter LSB more
       in every other slot (``sdq_late_step_16`` to ``_1``).
     - At four or more phases every step down to k = 0 shows a cycle late
       and every other step on time, except a step down that the new duty
       makes without the residue, which shows at once. At 2 and 1 phases
       every step is on time.
   * - ``run_fall``
     - 16 phases at 1023.5. ``run_i`` falls in the cycle after a command
       formed without its step and rises with no duty for two windows or
       more, and falls at a random cycle with the duties on.
     - The command and its carry are 0 while ``run_i`` is low and stay 0
       through the steps of the windows without a duty.

Modulator unit tests
--------------------

The modulator testbench ``dv/unit/tb_mod`` runs hm_sdq, hm_lsb and hm_mpm
with a pin register and a delay-line model. Its checks run in every cycle of
every test: the count of high phases against the k of the command, exempt
only in the wait for the first window start and in the timing exceptions
(from its own pin history, as ``inv1_count`` does), the designated phase of
every strobe, the count rise of E, and the minimum on-time, minimum off-time
and maximum on-time after the delay line. The modulator document lists its
tests. The tests below aim at the runt carry, the step into the top count,
trims at a window boundary and the count rise. ``dv/unit/tb_mod_small``
builds the same testbench at the formal size (``HM_SMALL``).

A low E whose off time allows counts as free in the timing exceptions,
because hm_lsb raises it by a count rise when the other phases cannot make k.
The testbench works out E from the command and the pins. E is the head after
D at k = 0 with four or more phases and for the rest of a window in which the
head fell at k = 0, and D otherwise. The testbench takes every rise of E at k
of 1 or more as a count rise, apart from D at its own window start at one and
two phases, where the window-start rule raises it. It checks that:

- fewer than k other phases can be high in the cycle of the rise,
- a window whose D rises by a count rise at its start is judged there,
- the pulse gets no strobe up to the end of its window, or up to the end of
  the next window when it is a fallen head that is D there at four or more
  phases, whatever the count before and also at k = 0 there, and that next
  window is judged at its start when k is 1 or more there,
- while the pulse is E within that span it falls only at ``max_on``, or once
  it has met ``min_on`` when k + 1 other phases are inside their minimum
  on-time or when k is 0. A fallen head stays E to the window end at any k.
  A count-risen D stops being E when k drops to 0, and its fall is then not
  checked for its cause.

A boost ends these checks for the pulse, which is then one that the boost
raised.

.. list-table::
   :header-rows: 1
   :widths: 18 34 36

   * - Test
     - Set-up
     - Pass condition
   * - ``carry_twice``
     - One phase, ``min_on`` from 0 to 3, ``min_off`` 0 in three trials of
       four and 1 or 2 otherwise. One to three runt windows leave carries,
       window w starts at a command up to three cycles below the duty limit,
       and a runt command is first held by hm_lsb from 4 cycles to 0 cycles
       before the last cycle of w. Half of the trials shed from two phases
       first, and a third change to two phases at the end of w. 400 random
       trials at full size (``mod_carry_twice``) and 2000 at the formal size
       (``mod_small_carry_twice``).
     - Every carry of hm_sdq stays within the largest minimum pulse ``P``
       since all carries were last 0, in every cycle. From the judgement of
       w to the end of the trial, the requantized inputs of the judged
       windows equal the on-time at the pins plus the change in the sum of
       the carries. Window w itself is left out, because the runt command
       cuts its pulse, which is a clip.
   * - ``top_boundary``
     - Steps of one LSB from ``(N - 1) W - 1`` to ``(N - 1) W`` fine steps
       and back, with ``W`` the window, applied in cycles 1, ``W/2`` and
       ``W - 2`` of every window, with ``min_off`` of 0 and 2.
       ``mod_top_boundary_16``, ``_8``, ``_4`` and ``_2`` run 16, 8, 4 and
       2 phases.
     - The first pulse of every active phase that falls at the pins from the
       cycle the command reaches them sums to ``N d`` within one fine step,
       and the first 16 pulses of every phase to ``16 d``.
   * - ``trim_window``
     - Commands from ``W - 8`` to ``W + 8`` fine steps (1016 to 1032 at 16
       phases in ``mod_trim_window_16``, 2040 to 2056 at 8 in
       ``mod_trim_window_8``), each with three arrangements of trims that
       together give every phase count every trim from -8 to +8.
     - Every phase delivers ``16 (d + t)`` over 16 periods within one fine
       step, for its trim ``t``. At k of 1 or more a fall with ``L + t < 0``
       is clipped at the window start, so that phase delivers ``16 (d - L)``.
       The modulator document (Designated fall time, Trims) shows that no
       schedule that keeps invariant 1 on ``pwm_o`` can deliver it.
   * - ``cross``
     - Every boundary between k and k + 1 for k from 1 to N - 3, with
       ``min_off`` of 0 and 8. The command ``b - 1`` for four periods, then
       the duty ``b - 1/2`` (dithered by the requantizer, the duty valid at
       cycle 1, 4, 17 or 31 of the slot) at zero trim, then a command every
       slot at a random cycle, alternately up to 6 below and up to 6 above
       ``b``, with trims from -8 to +8. ``mod_cross_16``, ``_8`` and ``_4``
       run 16, 8 and 4 phases.
     - No phase falls twice in its rotation. The clip events are at least the
       pulses off their ``T``. The constant duty delivers ``N (b - 1/2)``
       within one fine step a period over 16 periods.
   * - ``head_trim``
     - 16, 8 and 4 phases, the phase before D = 4 with a trim of +50 and the
       head after it with -48, ``32 W + 76``, ``32 W + 20`` and then
       ``32 W + 40`` from decision 11 of window 4, so that D's fall is
       committed to the next window start.
     - The head pulses once between window 4 and the end of its own window.
   * - ``tail_limit``
     - k = N - 1 at the duty limit, with ``max_on`` half a window past the
       N - 1 windows in which a phase is high up to the end of its own (496,
       480, 448 and 384 at 16, 8, 4 and 2 phases in ``mod_tail_limit_16`` to
       ``_2``, and 14 at the formal size). Every tail then falls on its
       maximum on-time.
     - No limit and no clip event in two periods, and two pulses of ``d``
       for every phase.
   * - ``cross_run``
     - ``run_i`` rises on the duty ``b - 1/2`` at zero trim, once from each
       of 32 cycles spread over the first window (every cycle of a 4-cycle
       window at the formal size), for ``b`` of 2048, 7168 and 14336 at 16
       phases, 4096 at 8 and 32 at the formal size (``mod_cross16_*``,
       ``mod_cross8_4096``, ``mod_small_cross4_32``). ``mod_cross16_walk``
       moves the command every slot within 6 of 2048 after one start.
     - The audit with the count of falls in a rotation, and every period
       within one fine step of ``N (b - 1/2)``.
   * - ``runt_max_on``
     - 4 phases, ``min_on`` 13 and ``max_on`` 8 (``P = 256``), command 189
       with every carry 0 at the start (``mod_runt_max_on_4``). At the formal
       size ``min_on`` 3, ``max_on`` 2 and command 6.
     - Every window of 12 periods against the runt carry rules worked out in
       the testbench: the pulse of E and no other, one report with its slot,
       served carry and adjustment, the window's command on ``evt_o.duty`` in
       every cycle, one runt event for every nonzero adjustment, and no clip
       or limit event.
   * - ``runt_lift``
     - 16 phases, ``min_on`` 31 (``P = 992``), command 754 with every carry
       0 at the start. Every third window of a slot skips at 278, and the
       next window of that slot reaches the ceiling of 1023.
     - The window checks of ``runt_max_on`` for 16 periods, and 754 a window
       over them within ``P``.
   * - ``step_after_fall``
     - 128 (a head pulse of 4 cycles), then ``(N - 1) W + W/2`` fine steps
       reaching ``pwm_o`` in cycle 8, ``W/2`` or ``W - 6`` of a window, at 16,
       8 and 4 phases. At 4 phases also 14336 to 0 and back inside one
       window, and ``run_i`` rising eight times on the duty 12287.5.
     - k or k + 1 phases high for the command's k in every cycle for two
       windows from the one in which the command reaches ``pwm_o``, or for
       two periods from the first window start after ``run_i`` rises, with
       no cycle excused.
   * - ``cut_top``
     - ``max_on`` 500 and ``min_off`` 0, 300 and then 15400 (k = N - 1)
       from the last decision of window 1, at 16 and 4 phases
       (``mod_cut_top_16``, ``_4``). The step raises the designated phase of
       window 1 with the whole run, and as D of its own window it reaches
       ``max_on`` before the window ends.
     - That phase is high for exactly 500 cycles, its window has one report,
       in the cycle of the cut with ``served`` and ``adjust`` of 0, and the
       cut gives one clip event and no limit event.
   * - ``run_start``
     - ``run_i`` rises on a constant command from every cycle of one window:
       3103, 5150, 7200, 9300 and 13330 at 16 phases (k of 3 to 13), 6300 at
       8 and 8231 at 4 (``mod_run_start16_*``, ``mod_run_start8_6300``,
       ``mod_run_start4_8231``), and 33 at the formal size
       (``mod_small_run_start4_33``).
     - After four periods, every phase delivers ``d`` within one fine step
       in each of two periods.
   * - ``dither`` at 3103.5
     - 16 phases, the duty 49656 (``mod_dither_3103``), which the
       requantizer turns into 3103 and 3104 on either side of a multiple of
       32 in ``L``.
     - Every phase within one fine step of 3103 or 3104 in each of 16
       periods.
   * - ``head_hold``
     - 16 phases, 7200 and then 2100 (k = 2, ``L = 52``) at a random cycle,
       eight times.
     - The heads that were high at the step fall past their ``T`` and after
       the falls of the first decision on 2100, the clip events equal the
       clipped pulses, and every phase delivers exactly 2100 in the second
       and third periods after the step.
   * - ``zero_requant``
     - The duty ``32 W - 1/2`` (16376 at 16 phases, 32760 at 8), valid at
       cycle 1, 6, 17, 29 or 30 of every slot (29 is the cycle of the step).
     - No clip event, no pulse off the ``T`` of its fall decision, one fall
       of each phase in a rotation, and ``N (32 W - 1/2)`` within one fine
       step in each of two periods.
   * - ``requant_noise``
     - One duty a slot at a fixed cycle, for three segments of 64 periods
       after four periods of settling. At 16 phases 16384 less 1 in every
       other slot, 16376 and 8007 plus 2 in every other slot, 16383 plus 1
       in every third, 49144 plus 1 in every other, and 16380 and 32760
       drawn within 8 of the centre. At 8 phases 65528 drawn within 8 and
       plus 1 in every other slot (``mod_requant_noise16_*``,
       ``mod_requant_noise8_*``).
     - From the end of the first segment to the end of the third, the
       on-time of all phases differs from ``N / 256`` times the sum of the
       duties given by at most 128 fine steps, one a period.
   * - ``count_rise``
     - ``min_on`` and ``min_off`` of 2, a command at k = 0 with a shed to one
       phase armed, and a command at k = 1 reaching ``pwm_o`` in cycle 10 of
       slot 15, after phase 0, the head of the last window, fell at its
       ``T``: 80 then 1365 at 16 phases, 1030 then 2730 at 8 and 3078 then
       5461 at 4 (``mod_count_rise_16``, ``_8``, ``_4``). At 4 phases also
       1676 then 8582 (k = 2) with a shed to two phases
       (``mod_count_rise_4_to_2``).
     - Phase 0 rises in that cycle, and the phases that stay (phase 0, and
       phase 8 at the shed to two) are the only phases high up to the
       period start. Phase 0 gets no strobe and no report there. At one
       phase it falls at the ``T`` of the new command counted from its
       rise, with that strobe and one report, and no clip event comes from
       the head's fall on. At two phases (k = N - 1) it falls at the start
       of the second window with no code.
   * - ``count_rise_head``
     - 4 phases, ``min_on`` 20, ``min_off`` 24 and 650, so the head of a
       window falls after 20 cycles with code 10. 12800 from cycle 24
       raises the other phases, 0 from cycle 62 takes them down, and from
       cycle 67 they are inside ``min_off``. Then 4200 (k = 1, ``h = 4``)
       in window 1 (``mod_count_rise_held``), the same in window 3 with
       ``max_on`` 150 applied at the period start
       (``mod_count_rise_max_on``), the same in window 1 with a boost from
       cycle 72 to 79 (``mod_count_rise_boost``), or 12800 and 4608
       (k = 1) from cycle 100 in window 1 (``mod_count_rise_crowd``).
     - The head rises in cycle 67 and is the one phase high until the
       others may rise in cycle 86. In ``held`` and ``max_on`` the phase
       after it rises in cycle 124, where ``rem_w = h``, and the head stays
       high into the next window, which is judged at its start with no
       clip. In ``held`` the head falls at the start of the window after as
       a run fall, and the phase after it, D there, falls past its ``T``,
       two clip events. In ``max_on`` the head is cut after 150 cycles with
       one clip event. Neither has a limit event from cycle 67 on. In
       ``boost`` the boost raises nothing, E is D again after it, and the
       head falls at its ``T`` from the count rise in cycle 198 with code 8,
       where the next window is judged, with no clip event. In ``crowd`` two
       others rise in cycle 86, and the head falls in cycle 100, where they
       fill k + 1 inside ``min_on``, with one clip event. The head gets no
       other strobe and its windows no other report.
   * - ``count_rise_8_to_4``
     - 8 phases, ``min_on`` and ``min_off`` of 2, and 1030 with a shed to 4
       phases armed, so phase 0, the head of the last window, falls after
       32 cycles. 8292 (k = 4 at 8 phases, k = 2 at 4) reaches ``pwm_o`` in
       cycle 10 of slot 15 (``mod_count_rise_8_to_4``).
     - Phase 0 rises by a count rise, and phases 4, 8 and 12 with it. At
       the period start phase 12 falls as a run fall, and phase 0, D of the
       first window at four phases, stays high with no strobe. That window
       is judged at its start with no clip, and phase 0 falls at the start
       of window 1 as a run fall, with one clip event.
   * - ``count_rise_2_steady``
     - 2 phases at 8200 (k = 1), where the fall of the other phase is
       committed in the last cycle of each window, for eight windows
       (``mod_count_rise_2_steady``).
     - D alone is high in every cycle and rises at its window start by the
       window-start rule, with no count rise. In the last cycle of every
       window the port carries D's strobe with code 8 and the report of its
       window. Every pulse is 8200 fine steps after the delay line, with no
       clip or limit event.
   * - ``count_rise_k0``
     - 4 phases, ``min_on`` 20, ``min_off`` 31 and 650. 12800 from cycle 24
       and 0 from cycle 98 of window 0 leave the other phases inside
       ``min_off`` at the start of window 1, where 4200 (k = 1) arrives, and
       650 follows from cycle 40 of window 1 (``mod_count_rise_k0``).
     - Phase 4, D of window 1, rises at its start by a count rise, and the
       window is judged there with no clip. On 650 it falls at once as a
       run fall with one clip event, the head stays low to the window end,
       and phase 12 rises at the start of window 2.
   * - ``count_rise_zero``
     - 8 phases, ``min_on`` 4, ``min_off`` 2, and 160 (k = 0, T of 5
       cycles) with a shed to one phase armed, so phase 0, the head of the
       last window, falls 5 cycles after its start. The duty limit (16320,
       k = 7), valid in the last cycle of slot 14, reaches ``pwm_o`` in
       cycle 2 of slot 15, and 0, valid in its first cycle, in cycle 3
       (``mod_count_rise_zero``). ``mod_count_rise_zero_late`` brings them
       to ``pwm_o`` in cycle 20 of slot 14 and cycle 10 of slot 15,
       ``mod_count_rise_zero_4`` runs 4 phases with the cycles of the first
       line in slots 12 and 13, and ``mod_count_rise_zero_low`` brings 160
       again in place of 0.
     - Phase 0 rises by a count rise and is the one phase high. At k = 0 it
       stays high until it has been high for ``min_on`` and falls then, or
       at once when that has passed, as a run fall with one clip event and
       no strobe or report. No phase is high from then to the period start.
       At one phase 0 keeps every phase low for two periods, each judged at
       its start, and 160 gives a pulse of 5 cycles at each period start,
       judged at its fall, with no clip.
   * - ``count_rise_carried``
     - 8 phases, ``min_on`` 31, ``min_off`` 11, and 992 (k = 0) with a shed
       to 4 phases armed. 8300 (k = 4) from cycle 0 of slot 15, just after
       the head, phase 0, fell, 1500 (k = 0 at 8 and at 4 phases) from
       cycle 12 of slot 15, and 4200 (k = 1 at 4 phases) from cycle 3 of
       the next period (``mod_count_rise_carried``).
     - The repaired set raises phases 4, 8 and 12, and phase 0 rises by a
       count rise in cycle 10 of slot 15, once its off time allows. On 1500
       it stays high inside its minimum on-time and the others fall in the
       last cycle of the period. At the period start phase 0 is D of window
       0, at k = 0 and inside ``min_on``, so the head cannot rise and the
       window is judged there. On 4200 phase 0 is E again with no
       designated fall, and it stays high with no strobe to the end of the
       window and falls as a run fall at the start of window 1. Four clip
       events in all.

A count-risen pulse cannot reach ``max_on`` in the window of its rise. A
count rise needs k of 1 or more, so the command is at least ``32 W`` fine
steps, and the duty limit then keeps ``max_on`` at ``W`` cycles or more. A
pulse that rises in the first cycle of a window reaches ``on1 = W`` in the
last decision of that window, so its cut falls at the next window start at
the earliest. ``mod_count_rise_max_on`` therefore cuts a fallen head in the
next window, where it has no designated fall either.

The edge-phase tests (``zero_step``, ``zero_dither``, ``zero_commit``,
``zero_refall``, ``zero_runt``, ``clip_count``, ``zero_carry`` and
``lazy_head``) use a pulse audit of the testbench. It takes every pulse on
``pwm_o`` with its fine code, works out ``T`` from the fall-time rules for the
command that hm_lsb held in the cycle of its fall decision (one cycle before
the fall, two for a committed fall) and the phase's trim, and counts a pulse
as clipped when its on-time is off that ``T``, or at a ``T`` that differs from
``d + t``. At k from 1 to N - 2 that ``T`` is taken at least as the time from
the pulse's rise to the start of its own window and at most a window and 31
fine steps more. The clip events must equal the clipped pulses once the pending
clips are signalled. Where a test asks for it, the audit also counts each
phase's falls between the starts of the window two after its own and fails on
a second one. A pulse that started with a count rise is not counted, because
at four or more phases, the only counts where rotations are counted, it has
no designated fall.

Every line of ``dv/unit/tb_mod/tests.list`` and
``dv/unit/tb_mod_small/tests.list`` passes in the simulator from random
two-state start values, and every line of ``dv/unit/tb_mod/tests.list`` also
under Verilator, except ``mod_edge_apply`` of the known issues. Against an
hm_lsb that raises E only at a window start, the ``mod_count_rise_*`` tests
other than ``_2_steady`` fail in the cycle where the count rise is due, and
so do ``mod_shed`` (an add from two to four phases at 15399, where phase 0, D
of the first window at four phases, is the one phase free) and, under
Verilator, ``mod_random_b`` (a shed from four phases to one after the head
fell). Every run
start of ``cross_run`` delivers the duty within one fine step a period, at
8 phases as at 16, because the requantizer steps once a window and every
decision of a window sees that window's command. ``mod_edge_apply`` fails
under Verilator, whose random commands there include 12000, and on most other
seeds under the simulator (both are in the known issues). It steps the command
up by one LSB and measures one period from the step. A step to a command at k
from 2 to N - 2 whose L is a multiple of 32 raises ``h`` by one, so the heads
that have not yet risen rise a cycle earlier (a step down across such an L
moves them a cycle later). Every pulse keeps its ``T``, so no on-time is added
or lost, but the period that holds the move is up to k + 1 whole cycles
above ``16 d`` for a step up (12000 gives 192384 for 192000) and below it for
a step down, and the periods after it are exact (modulator document, Known
limitations). Before the carry slots, ``carry_twice`` failed at
both sizes (a carry of -35 against ``P = 32`` at full size, and a runt pulse
delivered with no adjustment, so the accounting was ``P`` off). Before the
k = N - 1 run on the rises of k = N - 2, ``top_boundary`` was off by N - 1
fine steps in the first period at ``min_off = 0`` and by up to ``(N - 1)``
times two cycles at ``min_off = 2``.

``make sweep`` with ``SWEEP_PARTS=4`` measured all 16384 commands within one
fine step of ``16 d`` a period (commands 1 to 31 averaged over 512 periods,
as above). Every phase of the 271 commands with the per-phase check (15 MSB
boundaries and 256 random commands) delivered exactly ``16 d`` over 16
periods.

Reference model and directed tests
----------------------------------

The top-level testbench ``dv/top/tb_top`` runs ``hm_top`` beside a
transaction-level model of the whole block and compares every output port in
every cycle. The model is in ``dv/model`` and was written from the interface
and unit documents, without reading the RTL. Where a document leaves a choice
open the model takes one reading, and the list at the end of this section says
which.

Model
~~~~~

The model is a set of SystemVerilog classes. One class holds every register
that the documents name, unit by unit, and the model class advances it by one
clock edge from the port values of the cycle. All next values are computed from
a copy of the registers of the current cycle, so the order in which the units
are written does not matter. The outputs of a cycle are functions of the
registers, except ``prdata_o`` and ``pslverr_o``, which also take the access
cycle's ``pwrite_i`` for the bank check.

The model covers the reset synchronizer, the register file with its shadows,
apply states, byte lanes, PSLVERR cases, write-one-to-clear bits, counters and
interrupt, the voltage and current intake with averages and validity, the
reference ramp and load line, the compensator with its derivative filter in
both PID and manual mode with boost, the requantizer with its 18 carry slots
and the period parity at one phase, the edge generator and the selector with
the lazy head, the edge phase (the head of the window at k = 0 with four or
more phases), the tail at k = N - 1, the count holds and the count rise of E,
the count of clipped falls, the run set and the repaired set with the spent
marks of phases cut at the maximum on-time before their own window, and
protection with the balance controller and trim dither. It is bit-exact
wherever the documents fix a value and a cycle.

The testbench steps the model on the falling clock edge. Every input changes
just after a rising edge, so the values seen on the falling edge are those the
next rising edge samples. The APB requester in ``dv/common`` follows the same
rule and checks the zero-wait-state protocol with concurrent assertions.

Start from random state
~~~~~~~~~~~~~~~~~~~~~~~

The test runner starts every RTL module from random two-state values. A reset
that is already low at time zero is then no edge, and a flop behind the reset
synchronizer keeps its random value until the first clock edge, where silicon
would reset on the level. The testbench therefore starts as a board does.
``rst_ni`` is high from time zero across two rising edges, which is long
enough for the synchronizer to let go whatever its power-up value, and falls
just after the second. That fall reaches every flop as an edge.

The scoreboard, the unknown-value check, the pin checks and the block's own
assertions start at that fall, because the powered-up state is not one the
design can reach. The checks of reset behaviour are unchanged and run from the
first cycle in reset.

Scoreboard and invariant checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scoreboard compares ``prdata_o``, ``pready_o``, ``pslverr_o``,
``tgt_ready_o``, ``phase_pwm_o``, ``phase_en_o``, the fine-delay port and
``irq_o`` in every cycle, prints the first mismatches with the cycle, the
expected and the seen value, and counts them into the test result. An unknown
value on any output is an error.

Beside the model, the testbench checks these rules at the pins:

- every phase is low or tri-stated from the cycle that starts two edges after
  a stage fault or an out-of-range voltage sample is sampled, at the pins and
  through the delay-line model,
- every phase is low or tri-stated in the cycle after a VMISS or ISTALE level
  or an overcurrent count at its limit, with its source enabled, so an
  overcurrent sample shown to protection in cycle v is safe in cycle v+2,
- every strobe names the designated phase of its cycle, the head of that
  window at four or more phases, or the tail designated in the window before,
  carries a code other than 0, and no phase takes two strobes between two of
  its rises,
- every pulse through the delay line meets the minimum on-time (or the
  maximum on-time where that is lower), the maximum on-time and the minimum
  off-time in force in the cycle in which its edge was decided, two cycles before the pins, where a pulse ended by protection
  or by a stopped loop is exempt from the minimum on-time. Every fall of
  ``phase_pwm_o`` spends a loaded code, also when the phase is tri-stated in
  the same cycle,
- the count of phases driven high is k or k+1 for the command that the
  model's hm_lsb stage held in the decision cycle, two cycles before the pins.
  Only the exemptions of invariant 1 apply: a stopped loop, the wait for the
  first window start, boost, and the timing exceptions, where more than k+1
  phases are high inside their minimum on-time and below the maximum on-time
  or fewer than k active phases can be high in the next cycle. As in Run of
  high phases of the modulator notes, a phase cannot be high there when
  ``min_off`` holds it or ``max_on`` cuts it, when its fall is committed for
  that cycle, or when it is low and leaves at an armed shed. A low E counts
  like any other low phase, because hm_lsb raises it by a count rise when the
  other phases cannot make k. Pins that protection holds are left out as
  well,
- in manual mode, the count of phases driven high is k or k+1 for the k of
  the command that ``MANUAL_DUTY`` gives,

For the sense and overcurrent faults the testbench keeps its own count of
missing voltage slots, the age of each phase's latest current sample and the
consecutive truncated periods, from the port values and the rules of the
sensing and protection documents. It reads the register settings, the time
base and the run state from the model's registers, and nothing else.

For the manual command the testbench takes ``MANUAL_DUTY`` from the bus, clips
it to the duty limit in force and requantizes it, so the 14-bit command is the
duty over 16 rounded down or up. The check applies once the duty, the phase
count, the limits and the run state have been steady for a period and a slot,
by which time every runt carry has been paid. Faults, overcurrent holds, boost
and an armed apply are left out. This check, too, reads the phase count, the
limits and the state of protection and boost from the model's registers.

The modulator tests (``manual_*``, ``shed_trim``, ``late_apply``,
``random_traffic`` and the ``top_tail`` tests) end by reading ``CNT_RUNT``,
``CNT_LIMIT`` and ``CNT_CLIP``, and each value must equal the model's count in
the access cycle.

With ``+invariants_only`` the scoreboard, the counter comparison and the count
against the command's k are off and the other checks stand alone. The count
reads the command and the phase timers from the model, which only tracks the
pins while the scoreboard compares them. The
``_invariants`` lines of the test list run the modulator tests this way.

Tests
~~~~~

The tests are listed in ``dv/top/tb_top/tests.list``. Each runs on a fixed
seed and ends with one ``TB_RESULT`` line, counting test errors, scoreboard
mismatches, APB protocol errors and unknown outputs.

.. list-table::
   :header-rows: 1
   :widths: 18 62

   * - Test
     - What it covers
   * - ``reg_reset``
     - Reset value of every mapped register, unmapped reads and writes.
   * - ``reg_access``
     - Read-back of every plain read-write register, random byte lanes,
       clamped fields, writes to read-only registers, write-only reads,
       coefficient writes to the bank in force, back-to-back transfers.
   * - ``apply``
     - Apply in mid period, at the last window start, in the cycle before it,
       a shadow write in the last cycle of a period while armed, one phase, the
       bank swap and the locked pending bank, and ``APPLY_DONE`` meeting its
       clear and an ``IRQ_EN`` write.
   * - ``counters``
     - A counter clear and a counter read meeting an increment.
   * - ``counter_saturation``
     - A voltage sample in every cycle drives the drop counter to 65535, where
       it stays, and a clear meeting an increment leaves 1.
   * - ``reset``
     - Reset alone, reset with the loop running and in the middle of a
       transfer, an access whose setup cycle is the first cycle after reset,
       and an access phase held across the end of reset.
   * - ``target``
     - Valid held against ready while disabled, every slew code up and down, a
       clamped code, targets back to back.
   * - ``samples``
     - Full-scale samples at both ends, an early sample, missing samples up to
       the VMISS fault and the restart after its clear, and the voltage and
       total averages read around their update edges.
   * - ``fault_ov``, ``fault_uv``, ``fault_stage``, ``fault_oc``,
       ``fault_sense``
     - Each fault source with both actions, the hold until cleared, a clear
       while the source is still active, a fault taken while the loop is
       idle, and the restart after the clear.
   * - ``fault_mixed``
     - OV with the low action and a stage fault with the tri-state action
       latched together, a clear of one of them, and disabling a latched
       source.
   * - ``fault_fine_pending``
     - A stage fault placed from three cycles before to two cycles after a
       strobe. Every phase must be safe at the pins and through the delay-line
       model two edges after the fault is sampled, and no code may be left
       loaded.
   * - ``manual_steady``
     - Steady 18-bit duties of 1023.25 to 1024 at 16 phases and 2046.5 to
       2048 at 8 phases: every phase within one fine step of the command over
       16 periods, and the delivered duty monotonic.
   * - ``manual_boundary``
     - Every MSB-boundary command at 16 phases gives no strobe.
   * - ``manual_zero``
     - Full scale to zero at random slots with a minimum on-time of 6 cycles.
   * - ``manual_runt``
     - Minimum on-time 12 cycles and a command of 300 at 16 and 8 phases:
       every active phase within two minimum pulses of its share over 64
       periods, and ``DUTY`` read at every cycle offset of a slot.
   * - ``manual_random``
     - Random commands and timing limits.
   * - ``manual_start_wait``
     - At 2 phases, a command at k = 1, a nonzero command at k = 0 and a zero
       command followed by k = 1, each arriving while the first rise after
       ``run_i`` waits for a window start.
   * - ``top_tail16``, ``top_tail8``
     - Commands at k = N - 1 with fine codes (15361 to 16383 at 16 phases,
       14337 to 16383 at 8), ``min_off`` of 0 and 2: per-phase on-time over
       two periods equal to the command clipped to the duty limit, within one
       fine step, then a period of balance trims on each command, a shed to
       half the phases and the add back. The tail must strobe in the window
       after its own, also in window 0 for the tail of the last window.
   * - ``manual_late_write``
     - ``MANUAL_DUTY`` written in the last cycle of a slot, in force from the
       next slot like an earlier write.
   * - ``shed_trim``
     - Shedding 16 to 8 and back with the balance controller trimming every
       phase.
   * - ``oc_designated``, ``oc_low``
     - Overcurrent on the designated phase after its strobe, and a sample
       while the phase is low, up to the overcurrent fault.
   * - ``late_apply``
     - An apply requested after the last window began, with the loop running.
   * - ``top_boost_step``
     - Closed loop on fixed samples: an undershoot starts a boost, and a
       target arrives during it.
   * - ``fault_restart_loop``
     - Closed loop held below its target, a stage fault and the restart after
       the clear: at most two phases high in the first slot, the ramp busy
       again from the sensed rail.
   * - ``loop_shed_fault``
     - Closed loop at 16 phases, a shed to 8 and a stage fault with its clear
       and restart at 8, then the add back to 16. Every active phase must be
       driven high within two periods at each phase count, the shed phases
       stay tri-stated, and none is high after the fault. The test reads
       ports only, so ``make netlist`` runs it on the netlist.
   * - ``random_traffic``
     - Random register traffic, commands and current samples, on three seeds
       (``random_traffic_2`` and ``random_init`` are the others).
   * - ``walk16_1019``, ``walk8_2048``
     - A command moved every slot by up to 8 fine steps about 1019 at 16
       phases and about 2048 at 8, written to ``MANUAL_DUTY`` at a random
       cycle of each slot, for 64 periods at ``min_off`` 0 and 8, with the
       trims held at +8 and -8. The ``_samples`` lines bring the command
       with voltage samples at random cycles instead, the loop running on
       ``kp = 0.5`` alone so that one ADC LSB moves the command by one fine
       step. ``walk16_1019_zero_trim`` keeps the trims at zero.
   * - ``cross16_2048``, ``cross16_7168``, ``cross16_14336``,
       ``cross8_4096``
     - The same, with the command alternately below and above the boundary
       in every sample.
   * - ``start_wait_dither``
     - At 4 and 2 phases, commands that go from k = 1 to k = 0 (nonzero or
       zero) and back, or the reverse, while the first rise after ``run_i``
       waits for a window start.
   * - ``strobe_meet16``, ``strobe_meet8``, ``strobe_meet4``
     - At 16, 8 and 4 phases, a command 3 below the boundary of k = 1 and,
       from the last cycle of every window, 1 above it, with the trims held
       at +8 and -8: a head with +8 commits its fall at k = 0 in the second
       last cycle of its window with code 5, and k = 1 in the next cycle
       makes it the phase whose own fall would be decided there. Audited as
       the walk tests, with ``CNT_CLIP`` compared with the model.

   * - ``top_limit_max_on``
     - ``MAX_ON`` 496 and a command of 15872 (the duty limit, 496 x 32) at 16,
       8, 4 and 2 phases, where every phase is at k = N - 1 with an on-time of
       exactly ``MAX_ON``: every phase delivers 15872 fine steps a period, and
       over four settled periods ``CNT_LIMIT`` does not move and
       ``IRQ_STS.CMD_LIMIT`` stays clear.
   * - ``top_const16_2048``, ``top_const16_7168``, ``top_const16_14336``,
       ``top_const8_4096``
     - A constant ``MANUAL_DUTY`` half a fine step below the boundary, so the
       requantizer alternates the commands on either side of it. Every pulse
       is audited as in the walk tests, every phase pulses once a rotation,
       and the total over eight periods is the duty within one fine step a
       period.
   * - ``top_starts16_1024``, ``top_starts16_2048``, ``top_starts16_7168``,
       ``top_starts16_14336``, ``top_starts8_2048``, ``top_starts8_4096``,
       ``top_starts4_4096``, ``top_starts4_8192``
     - A constant ``MANUAL_DUTY`` half a fine step below a boundary of k, with
       ``CTRL.EN`` raised at 32 points spread over a window: every measured
       period delivers N times the duty within one fine step, and every pulse
       is audited as in the walk tests.
   * - ``top_phase16_k2``, ``top_phase16_k3``, ``top_phase16_k5``,
       ``top_phase16_k7``, ``top_phase16_k9``, ``top_phase16_k14``,
       ``top_phase8_k3``, ``top_phase8_k6``, ``top_phase4_k2``
     - A constant ``MANUAL_DUTY`` at the named k, with ``CTRL.EN`` raised at 8
       points of a window: every active phase is on for d within one fine
       step in each of two periods.
   * - ``residue16_2048``, ``residue16_1024``, ``residue8_4096``,
       ``residue4_8192``
     - The loop on ``kp`` alone (1/16 of the error), one rail sample a slot at
       a random cycle of it, so the duty wanders by fractions of an LSB about
       the named command: every cycle against the model, and no fault latched.
   * - ``top_runt_max_on``
     - 4 phases, ``MIN_ON`` 13 and ``MAX_ON`` 8 (P = 256), a command of 189
       from the start of the loop. The testbench runs the carry of one slot by
       the rules of the runt carry: ``DUTY`` read in slot 5 of each of the
       first six periods, ``CNT_RUNT`` equal to the runt windows, no clip, and
       each phase's on-time over 24 periods equal to the sum of the expected
       pulses.
   * - ``top_runt_settled``
     - 16 phases, ``MIN_ON`` 31 (P = 992), a command of 754 from the start of
       the loop, whose carry after a skip takes the input plus carry to 1032,
       across the boundary of k = 1: 16 x 754 fine steps a period over 32
       periods within one minimum pulse per slot, at most one pulse of a phase
       per period, and the count against the command's k.
   * - ``top_kstep16``, ``top_kstep8``, ``top_kstep4``
     - At the reset timing, 128 (a head pulse of four cycles) and then 15400
       (k = N - 1) in the same window after the head fell. At 4 phases also
       14336 to 0 and back inside one window, and the start of the loop on a
       duty of 12287.5. The count is checked against the command's k.
   * - ``top_passed16``, ``top_passed8``, ``top_passed4`` and their
       ``_off31`` and ``_on31`` forms
     - ``MAX_ON`` 512, a head pulse at k = 0 of 4, 35 and 99 cycles (128,
       1120 and 3168 at 16, 8 and 4 phases), and a step to k = N - 1 (15376,
       14500 and 12400) that hm_lsb sees after the head of window w fell, in
       cycle 6 of the last slot of w, four times at random windows. At the
       start of window w + 1 the D of w, raised by the step at
       ``rel = N - 1``, is a passed phase (modulator notes, Run of high
       phases). With ``MIN_OFF`` 2 the fallen head rises there by a count
       rise and the passed phase falls. With ``MIN_OFF`` 31 the head, low for
       28 or 29 cycles, cannot rise, and the passed phase stays high. With
       ``MIN_ON`` 31 (8 and 4 phases) the passed phase is stuck and stays high
       beside the count-risen D. The test checks the model's phases at that
       start against these rules and that the model reached the case in
       every trial, and every cycle is checked against the model.
   * - ``top_kstep_loop``
     - Bank 1 with ``kp`` alone (40000), a rail sample in cycle 4 of every
       slot holding the command near 234, then one sample that steps it to
       about 11484 (k = 11) after the head fell: a phase rises within 10
       cycles of the sample, and the count follows the command's k.
   * - ``top_count_stuck``, ``top_count_rise``, ``top_count_wait``
     - The count holds of E, on bank 1 with ``kp`` alone (40000) and six steps
       a test. Stuck: 16 phases, ``MIN_ON`` 16, a sample in cycle 18 raises
       k from 0 to 11 and ``MANUAL_DUTY`` 1500 takes over in the next slot,
       so D falls before its T. Rise: 8 phases, ``MIN_ON`` 31, samples in
       the two slots of a window take k from 1 to 3 and then to 0 after the
       head rose, so the next E stays low at its start. Wait: 16 phases,
       ``MIN_OFF`` 31, ``MAX_ON`` 200, k = 3 and a boost of 96 cycles, after
       which E is held past its T. Every cycle is checked against the model.
   * - ``top_waiting_head``
     - 8 phases, ``MIN_OFF`` 31, ``MAX_ON`` 80, and bank 1 with ``kp`` alone
       holding the command at the duty limit of 2560 (k = 1, h = 17) with the
       rail sample in cycle 13 of every slot. For each window w in turn, a
       sample of -3 takes k to 0 for one slot, and the step back to k = 1
       after the head of window w - 1 fell raises the head of window w at
       once. A sample of -60 then starts a boost of 40 cycles from cycle 48
       of window w - 1, which raises D of window w. The head of window w is
       cut at ``MAX_ON`` in cycle 37 while D is high, too late to rise by the
       next window start. From the cut to the window end D alone is driven
       high, and neither ``CNT_LIMIT`` nor ``IRQ_STS.CMD_LIMIT`` moves when
       the head is wanted at ``rem_w = h``, because the waiting head keeps
       those cycles limited. The test fails when the cut is not seen in a
       window. Every cycle is checked against the model.
   * - ``top_count_rise_16``, ``top_count_rise_8``, ``top_count_rise_4``
     - ``MIN_ON`` 2, ``MIN_OFF`` 2 and a manual command at k = 0 (80, 1030
       and 3078 at 16, 8 and 4 phases) for three periods. In period P a shed
       to one phase is written in slot 9 and armed at the last window start,
       and 1365, 2730 or 5461 (k = 1) is written in cycle 10 of slot 14,
       after phase 0, the head of the last window, has fallen. The new head
       leaves at the shed, so from cycle 8 of slot 15 phase 0 alone must be
       driven high, raised again by a count rise with no strobe, and across
       the period start it must last the command from that rise, as D of the
       first one-phase window.
   * - ``top_count_rise_4_to_2``
     - The same from 4 phases to 2, with 1676 (k = 0) and then 8582 (k = 2).
       Phases 0 and 8 must be driven high from cycle 8 of slot 15 to the
       period start, phase 0 by a count rise and phase 8 by the repaired set.
   * - ``top_count_rise_8_to_4``
     - The same from 8 phases to 4, with 1030 (k = 0) and then 9000 (k = 4
       at 8 phases, k = 2 at 4). Only phases 4, 8 and 12 stay active and can
       be high, so phase 0 rises again by a count rise, and phases 0, 4, 8
       and 12 must be driven high from cycle 8 of slot 15 to the period
       start. Phase 0 is then D of window 0 at 4 phases, with no designated
       fall there. It must stay high with no strobe to the end of that
       window, which the model judges at its start, and fall as a run fall
       at the start of window 1.
   * - ``top_count_rise_boost``
     - 4 phases, ``MIN_OFF`` 24, ``MAX_ON`` 136, and bank 1 with ``kp``
       alone holding the command at 234 (k = 0) with a rail sample in cycle
       16 of every slot. The samples of slots 0 to 5 (-120, -3, -3, -120, -30
       and -3) give a boost of 128 cycles that ends on the duty limit and then
       a command at k = 0. From slot 6 the sample steps the command to 4218
       (k = 1) and starts a second boost at the end of the hold-off. After it
       phase 0 falls at ``MAX_ON``, phase 8 at the end of the boost, phase 12
       at T and phase 4 at ``MAX_ON``, so at the next period start only phase
       0, D of window 0, has been off for ``MIN_OFF``. It must rise there by
       a count rise, alone on the pins, which is the only count rise that the
       model counts in the test, and its window is judged at the start.
   * - ``top_count_rise_held``
     - 4 phases, ``MIN_ON`` 31, ``MIN_OFF`` 31, and bank 1 with ``kp`` alone
       holding 12500 (k = 3) with a rail sample in cycle 8 of every slot. One
       sample of 0 in slot 0 takes the head, phase 4, down as E, and the
       step back to k = 3 a slot later comes while phase 8 is inside its
       ``MIN_OFF``. The other phases cannot make k, so phase 4 rises again by
       a count rise. Window 1 is its own and is at four phases, so phase 4
       has no designated fall there either. It must stay high with no strobe
       to the end of that window, which the model judges at its start.
   * - ``top_count_rise_boost_mid``
     - The stimulus of ``top_count_rise_held`` with ``BOOST_CFG`` 400 and a
       boost of 32 cycles, started by one sample of -250 in slot 2 while
       phase 4 is high from its count rise. The boost ends the count rise
       and the hold of E, so phase 4 is then a phase that the boost raised.
       As D of window 1 it has a designated fall, committed at the end of
       that window, and it must stay high across the start of window 2. The
       model must see the boost meet the count-risen pulse and must judge no
       window at its start for it.
   * - ``top_count_rise_zero``, ``top_count_rise_zero_4``,
       ``top_count_rise_zero_16``, ``top_count_rise_zero_low``
     - ``MIN_ON`` 4, ``MIN_OFF`` 2 and ``MANUAL_DUTY`` 160 (k = 0, T of 5
       cycles) for three periods at 8, 4 and 16 phases. In period P a shed
       to one phase is armed at the last window start, where phase 0, the
       head, rises and falls 5 cycles later. The duty limit (16320, k =
       N - 1), written in the slot before, reaches the pins in cycle 8 of
       the first slot of that window. The other phases leave at the shed, so
       phase 0 alone must be driven high from there, raised again by a count
       rise. 0 is written in that slot and reaches the pins in cycle 8 of the
       next one. At 8 and 4 phases that is still the last window, where
       phase 0 is E as the fallen head and must fall at once as a run fall.
       At 16 phases, where a window is one slot and ``MANUAL_DUTY`` takes
       effect once a slot, the next slot is the first window at one phase,
       and phase 0 falls there as E at the T of 0. Either way every phase must
       be low from that cycle to the period start and for two periods after
       it, ``CNT_CLIP`` must rise by one across the fall, and no strobe may
       come. ``top_count_rise_zero_low`` brings 160 again at 8 phases, with
       a pulse of 5 cycles at each one-phase period start. The model must
       drop the pulse at k = 0 at 8 and 4 phases. The count against
       ``MANUAL_DUTY`` leaves out, in the last window before an armed shed,
       the low phases that leave.
   * - ``maxon_step4``, ``maxon_start4``, ``maxon_half4``
     - 4 phases, ``MIN_ON`` 3, ``MIN_OFF`` 0 and ``MAX_ON`` 256, whose duty
       limit of 8192 has k = 2 and L = 0. ``MANUAL_DUTY`` steps from 134 to
       8192 after three periods, with its access cycle in cycle 0 of slot 0
       and at seven other points of the period. ``maxon_start4`` starts the
       loop on 8192 by ``CTRL.EN`` at the same points, and ``maxon_half4``
       steps from 4096. From the second whole period after the step every
       pulse through the delay-line model lasts 8192 fine steps, two or
       three phases are driven high in every cycle, every phase falls once
       in each of its rotations, and every period delivers 32768 fine
       steps. From the step on, a phase cut at ``MAX_ON`` before its own
       window does not rise again before its own window has ended, nor fall
       again in that rotation.
   * - ``maxon_step16_k3``, ``maxon_step16_k3_off7``, ``maxon_step16_k5``,
       ``maxon_step16_k12``, ``maxon_step8_k3``
     - The same step to the duty limit at four points of the period, with
       ``TIMING`` (``MIN_ON``, ``MIN_OFF``, ``MAX_ON``) of 3, 0, 96 and 3, 7,
       96 (k = 3), 3, 2, 160 (k = 5) and 3, 7, 384 (k = 12) at 16 phases and
       3, 0, 192 at 8 (k = 3), all with L = 0. The checks of
       ``maxon_step4``, with N d in every period.
   * - ``maxon_step4_top``, ``maxon_step8_top``, ``maxon_step16_top``
     - The step to the duty limit at k = N - 1 with L = 0: ``MIN_ON`` 4,
       ``MIN_OFF`` 0 and ``MAX_ON`` 384 at 4 phases (12288), 448 at 8
       (14336) and 480 at 16 (15360), from 134 with the access cycle at four
       points each (slot and cycle 3.24, 9.12, 12.24 and 15.12 at 4 phases,
       0.0, 11.0, 12.24 and 15.12 at 8, and 0.0, 9.12, 14.6 and 15.12 at
       16). The rule after a cut applies from the step on. From the second
       whole period after the step N - 1 or N phases are driven high in
       every cycle, no pulse exceeds ``MAX_ON`` and every period delivers
       N d. Pulse lengths and the falls in each
       rotation are left out, because at this limit the run keeps the rises
       it starts with (modulator notes, Run of high phases). Before the
       passed phase the phase cut at distance 1 in the cycle of E's cut and
       the tail's fall rose again at once, and the later steps gave periods
       up to 4095, 2047 and 1023 fine steps over N d. With the passed phase
       in the block and the model, all three pass and every step point
       reaches a count rise in place of a passed phase.
   * - ``maxon_chain16_k10``
     - 16 phases, ``TIMING`` 3, 7, 322 and a step from 134 to 10304 (k =
       10, L = 64), where the chains move. No period from the second whole
       period after the step delivers more than N d, no pulse exceeds
       ``MAX_ON``, and no phase falls again in a rotation in which it was
       cut before its own window.
   * - ``maxon_boost4``, ``maxon_boost16_k3``, ``maxon_boost16_below``
     - Bank 1 with ``kp`` alone holds the duty limit (8192 at 4 phases with
       ``MAX_ON`` 256, 3072 at 16 with ``MAX_ON`` 96) or one LSB under it
       (3071), and a rail sample of -120 starts a boost of 96 cycles at
       eight points of the period. From the second whole period after the
       boost the checks of the steps apply, with N d as a bound only under
       the limit. The phases that a boost raised reach ``MAX_ON`` together,
       and where no other phase is free the repaired set raises spent ones,
       so the rule after a cut is left out before that period.
   * - ``maxon_step16_off31_top``, ``maxon_step4_off8_top``
     - The step to the duty limit at k = N - 1 with a long ``MIN_OFF``.
       ``maxon_step16_off31_top`` uses ``TIMING`` 4, 31, 480 at 16 phases
       and steps from 134 to 15360 with the access cycle at 0.6, 9.12 and
       14.6. ``maxon_step4_off8_top`` uses 4, 8, 384 at 4 phases and steps
       from 3900 to 12288 at 6.19. The checks of ``maxon_step16_top``
       apply. At 16 phases the new D is still inside ``MIN_OFF`` at its
       window start, the passed phase is cut at ``MAX_ON`` before its own
       window, and the second whole period has 14 phases high for 19 cycles
       and delivers 800 fine steps under N d. The test is a known issue. At
       4 phases the case was not reached. A scan of all 512 access cycles
       with ``+limit_model`` at ``MIN_ON`` 1, 2, 3, 4 and 8 and ``MIN_OFF``
       8 and 31 found no failure and no passed phase, and the 8-phase case
       (448, from 1900) gave the same.
   * - ``maxon_boost_step4``, ``maxon_boost4_k3``
     - Bank 1 holds 12288 at 4 phases with ``TIMING`` 3, 0, 384 (k = 3,
       L = 0), and a boost of 400 cycles comes into force in cycle 16 or 20
       of each slot in turn, set by ``+limit_at``. In ``maxon_boost_step4``
       a ``CTRL`` write in cycle 1 of slot 8 after the boost sets manual
       mode with 134, and ``MANUAL_DUTY`` goes back to 12288 in cycle 5 of
       slot 10 (``+limit_dip``, ``+limit_dip_at``). The audit starts at
       that write, with the rule after a cut from the second whole period
       on. ``maxon_boost4_k3`` checks the rule after a cut from the end of
       the boost (``+limit_cut_early``). Both fail and are known issues.
       After the dip three boost points give one pulse of 4096 fine steps
       among those of 12288, and a period from the second whole one on
       delivers 52479.
       After the boost alone four points raise a phase cut before its own
       window again in that rotation, while every period delivers 49152.

The count-rise tests check the count in every cycle and compare every port
with the model. Each also checks that its stimulus reached the count rise in
the model.

The ``maxon`` tests compare every port with the model as well. With
``+limit_model`` their audit reads the model's pins through a second
delay-line model and the block is left unchecked, which shows that the
audit holds on the schedule of the modulator notes while the block differs
from it. The audit checks the rise of a phase
after its cut as well as its fall, because a second pulse that ends with
code 31 at the end of the rotation reaches the delay-line model in the first
cycle of the next rotation.

The walk and cross tests audit every pulse through the delay-line model. The
testbench follows the command from its own stimulus (a ``MANUAL_DUTY`` write
in slot n reaches hm_lsb in cycle 6 of slot n+1, an accepted sample in cycle
v reaches it in cycle v+7) and takes the fall decision one cycle before the
fall on ``phase_pwm_o``, or two for an extended fall at a window start. Every
pulse must last the command at its fall decision plus the phase's trim within
one fine step, or be a clip, so the pulses off their command may not exceed
the increase of ``CNT_CLIP``, which counts every clipped fall. Every active
phase must pulse exactly once in each of its rotations, which start with the
window two after its own (its own at two phases), as the modulator notes
define them.

Readings of open points
~~~~~~~~~~~~~~~~~~~~~~~

The documents leave these points open, and the model takes the reading given.

- A phase that a maximum on-time cut or a committed extended fall takes low in
  t+1 is not kept at ``rel = k + 1``.
- The stuck phases (inside the minimum on-time, or a pending tail) are counted
  before the phase at ``rel = k + 1``, so they take part in the "count so far"
  of that rule.
- The phase that the next window start may need (``rel = k + 1``, the phase
  at ``rel = N - 1`` for k = N - 1, or D at one phase) is checked only when
  k is at least 1 or the command is not 0, as for the phase kept at
  ``rel = k + 1``. A low one passes when its off time in the cycle of that
  window start reaches ``min_off``. The refusal at one phase for a D that
  falls too close to the window end applies whatever the command.
- A tail is dropped by a command that leaves k = N - 1, or by a boost that
  comes into force, up to and including the cycle in which its strobe is
  decided, so it then gets no strobe. In the cycle in which its fall is
  decided it falls whatever the command or boost, because the interface
  document (Fine-delay port) issues a strobe only for a fall that will
  happen.
- A runt-mode designated fall of the edge phase in a window already judged is
  a clip whether it is a fall or the commit of an extended fall.
- The pending clips keep draining one a cycle while ``run_i`` is low.
- An extended fall committed with ``x = 0`` in the cycle before a boost still
  happens at the window start, since its strobe is already out.
- The ``FAULT`` interrupt event is the first cycle in which a ``FAULT_STS``
  bit reads one, and its status bit is set in the cycle after.
- ``tgt_ready_o`` is the ``CTRL.EN`` register.
- A shadow write whose access cycle ends at the arming edge does not reach the
  pending set.
- A spent mark no longer acts in the decision for the window start that ends
  its rotation, nor in the decision for a period start that changes the
  phase count. A cut decided there marks its phase for the new rotation. A
  phase that is not active in the next cycle is not marked.

Not covered
~~~~~~~~~~~

- Stage fault lines that change within the setup and hold window of the
  synchronizer. The testbench changes them a quarter cycle after a rising
  edge, so the model and the block sample the same value.
- A maximum on-time below the minimum on-time outside ``top_runt_max_on``.
  The random tests keep ``max_on`` at 32 cycles or more.

Status
~~~~~~

Every line of the test lists of ``tb_top`` and ``tb_plant`` passes under the
test runner in the simulator of record, with every RTL module started from
random two-state values and assertions on, and the model agrees with the
design in every cycle of every test. On an RTL whose hm_lsb raises E only at
a window start, the count-rise tests (``top_count_rise_*``) first differ from
the model on ``phase_pwm_o`` in the cycle that shows the first count rise,
where the model drives the raised phase high. The ``top_*``, walk, cross,
``strobe_meet``, ``manual_*`` and random tests of ``tb_top`` give the same
results on seeds 201 to 204, none of which is in the list.

The testbench builds under Verilator 5.052 with ``--binary --timing --assert``,
and every line of the list gives the same result there from random initial
values (``+verilator+rand+reset+2``). The C++ build of the model takes about
ten minutes on eight cores.

Sign-off flows
--------------

Coverage
~~~~~~~~

``make coverage`` builds every testbench under Verilator with line, branch
and user coverage, since the simulator of record counts none, runs every line
of the test lists from random initial values and merges the data of all
tests. It fails when

- lines or branches of ``rtl/`` are below 90 %,
- a testbench does not build, or a test that is not a known issue fails or
  writes no data,
- a cover point is missed and not excluded.

The cover points are every ``HM_COVER`` of the RTL and every covergroup bin of
the testbenches. They are read from the coverage data and not from the
testbench, because ``get_coverage()`` returns 0 under Verilator. A point
counts once, whichever instance hits it, so the counters of
``hm_regs_events`` share one ``count_saturated`` point. A point that the RTL
declares but the data does not hold counts as missed. A point can be excluded
only in ``dv/cover_exclusions.tsv``, one line each with the point
(``module.name``, or ``covergroup.coverpoint.bin``) and the reason, separated
by a tab. No point is excluded, and the testbenches have no covergroups yet.

``make coverage`` then runs ``make coverage-dpc``, which measures
Harmattan-DPC in the same way on the DPC test lists, with the DPC known
issues, the files of ``rtl/hm_dpc.f`` and its own exclusion list
``dv/dpc/cover_exclusions.tsv``. The two blocks are reported apart, so the
figures of one never include the tests of the other.

The testbenches of long tests (``tb_mod``, ``tb_plant``) are compiled at
``-O1`` and the others at ``-O0``, because the test initial blocks of the
large testbenches take far longer to compile with optimization than their
tests take to run without it. One make runs the builds and the tests in a
pool of ``JOBS`` jobs, and a testbench that only includes another's
``files.f`` reuses its build.

.. list-table::
   :header-rows: 1
   :widths: 30 48 22

   * - Measure
     - Result
     - Make target
   * - Lines of ``rtl/``
     - 99.6 % of 1,938
     - ``make coverage``
   * - Branches of ``rtl/``
     - 99.4 % of 477
     - ``make coverage``
   * - Cover points
     - 67 of 67 hit, none excluded
     - ``make coverage``

All 347 tests of that run passed but ``mod_edge_apply`` of the known issues.
It took 11 minutes with eight jobs on a shared machine.

Mutants
~~~~~~~

The mutant table (``mutants/mutants.tsv``) holds one-line faults of the RTL,
each with the test that must catch it. ``make mutants`` applies every row to
a copy of ``rtl/``, builds the row's test and runs it. A row is killed when
its test fails, and the cycle watchdog of a testbench counts as a failure,
but a build error or a time-out does not. A row whose test passes must be
proved equivalent or waived with its argument in ``mutants/waivers.tsv``,
and a table may have at most two waived rows.

Surviving mutants that are not waived are proved equivalent by a miter in
``mutants/equiv``, which ``make mutants`` runs after the test of the row
passes. Each miter holds the unchanged module and the mutant side by side on
shared inputs, starts both in reset and asserts that every output is equal in
every later cycle. The proof is unbounded (PDR). It stops with an error when
an input of either copy is left unconnected, so a miter that a port change has
left behind cannot pass.

Every row is proved at the full size, with abc's signal correspondence
(``scorr``) merging the registers that are equal in both copies before PDR
starts. Without it, PDR had not finished M35 and M39 after about ten minutes.
M23 and M32 need the correspondence checked by induction over several cycles
(``scorr -F 4`` and ``scorr -F 8``). In M23 the reset value passes through
registers that load in every cycle before a valid flag masks it, and in M32
the integrators of both copies stay equal only through the spacing of the
samples and the slot timing. With one cycle, M23 took 13 minutes and PDR had
not finished M32 after 20 minutes. The pass needs a known start state, so these scripts start every flop at zero. This
hides no behaviour, because every flop of the modules they read has an
asynchronous reset and the miter holds reset in the first cycle, so no start
value is ever seen. Each script stops when it finds a flop other than the
miter's own start flag that has no asynchronous reset. The times are of the
proof step alone, in one run of the mutant script (the one that ``make
mutants`` calls) over the whole table with four jobs, on a shared machine.
The times of M13, M23, M32, M50 and M52 are from runs of the script over
these rows alone with one job.

.. list-table::
   :header-rows: 1
   :widths: 8 30 46 16

   * - Row
     - Mutant
     - Miter
     - Result
   * - M13
     - The shed-depth guard of hm_sense tests ``>`` for ``>=``.
     - ``hm_sense`` and its mutant (``M35_miter.sv``), with every input
       free. The two forms differ only at ``nph_i = PHASE_BITS``, where the
       subtract also gives a depth of zero, so the proof needs no bound on
       the phase count.
     - proved, 8 s
   * - M23
     - ``diff_q`` of the balance integrator resets to all ones.
     - ``hm_prot_balance`` and its mutant. ``diff_q`` and the stage behind
       it load in every cycle, and the integrator reads them only under the
       valid flags, which are clear in the first cycles after reset.
     - proved, 17 s
   * - M32
     - The positive-error flag of hm_comp is also set for an error of zero.
     - ``hm_comp`` and its mutant (``M32_miter.sv`` around the miter of
       M39). One copy of ``hm_sense`` drives the loop samples of both, as in
       hm_top. The miter forms the in-slot count as
       hm_lsb counts it (zero at reset, one step a cycle) and sets
       ``slot_start`` at count zero as hm_mpm does. The other inputs are free.
       The flag only decides whether the integrator holds while the output is
       clamped, and a zero error adds nothing to it. Both choices give the
       same integrator unless it changed between the multiply and clamp
       stages of the sample. A sample a cycle earlier could change it, but
       hm_sense spaces the samples a slot apart. A manual load could change
       it only at cycle 3 of a slot that is manual from its start, and then
       no sample is accepted at cycle 1.
     - proved, 220 s
   * - M35
     - ``pending_valid_q`` of hm_sense resets to one.
     - ``hm_sense`` and its mutant. The pending entry after reset is phase 0
       with the value zero, which the table already holds.
     - proved, 21 s
   * - M38
     - The clamp of the derivative filter shift in hm_regs tests ``>=`` for
       ``>``.
     - ``hm_regs``, with ``hm_regs_shadow`` and ``hm_regs_events`` shared by
       both copies. At the maximum both forms give the maximum.
     - proved, 28 s
   * - M39
     - ``s2_floor_q`` of hm_comp resets to all ones.
     - ``hm_comp`` and its mutant. The register is loaded in every cycle and
       read only when ``s2_valid_q`` is set, which is clear in the first cycle
       after reset.
     - proved, 28 s
   * - M41
     - The derivative filter shift field of hm_regs is taken with ``<<`` for
       ``>>``.
     - ``hm_regs``, with ``hm_regs_shadow`` and ``hm_regs_events`` shared by
       both copies. The field starts at bit 0, so both shifts are by zero.
     - proved, 26 s
   * - M50
     - The record of the last designated fall in hm_lsb resets to set.
     - ``hm_lsb`` and its mutant. The record is first read at a window
       start, and the miter assumes that the first window start after reset
       names a phase other than 0 at two or more phases, as hm_mpm's time
       base gives (proved by ``inv2_designation``). A fall before it writes
       the record in both copies. ``crowd_i`` and ``short_i`` are free.
     - proved, 1 s
   * - M52
     - The committed phase in hm_lsb resets to all ones.
     - ``hm_lsb`` and its mutant. It is read only in the cycle after a
       commit and written in every cycle.
     - proved, 1 s
   * - M58
     - The clamp of the head's whole cycles in hm_lsb tests ``>=`` for
       ``>``.
     - ``hm_lsb`` and its mutant. At the all-ones value both forms give all
       ones.
     - proved, 3 s
   * - M63
     - The register of the largest command at k = 0 in hm_sdq resets to all
       ones.
     - ``hm_sdq`` and its mutant. It is loaded in every cycle and read only
       when ``crossed_q`` is set, which is clear in the first cycle after
       reset.
     - proved, 9 s
   * - M74
     - The stepped base of hm_sdq resets to all ones.
     - ``hm_sdq`` and its mutant. It is loaded in every cycle and read only
       when ``step_q`` is set, which is clear in the first cycle after reset.
     - proved, 9 s
   * - M75
     - The stepped sum of hm_sdq resets to all ones.
     - ``hm_sdq`` and its mutant, for the same reason as M74.
     - proved, 9 s
   * - M78
     - The sum of the fall time before its clamps in hm_lsb resets to all
       ones.
     - ``hm_lsb`` and its mutant. The clip compare reads it only while
       ``none_q`` is clear, and ``none_q`` is set at reset and while
       ``run_i`` is low, so the first value read was loaded while running.
     - proved, 3 s
   * - M79
     - The same register is set to all ones while ``run_i`` is low.
     - ``hm_lsb`` and its mutant, for the same reason as M78.
     - proved, 2 s
   * - M81
     - The one-phase look-ahead of hm_mpm_select tests that D stays high and
       is high now, for either.
     - ``hm_mpm``, with the mutant as the selector of the second copy
       (chosen by the configuration in ``mpm_select_miter.sv``). The miter
       assumes that D rises only when hm_mpm reports that it may, as hm_lsb
       gives. The check is reached only at one phase, where the run set and
       the repaired set give the same phase states. With D high the top rule
       already refuses what the mutant refuses, and a rising D has the off
       time for the next window start.
     - proved, 43 s
   * - M89
     - E's minimum on-time compare, prepared a cycle ahead, takes every
       phase at its minimum on-time when the head falls.
     - ``hm_mpm`` and its mutant (``mpm_miter.sv`` with ``MITER_E_READ``),
       with every output equal but that compare, which must be equal while E
       is high, since hm_lsb reads it only then. The miter assumes what hm_lsb and the time base
       give: D rises only while low and when it may rise, falls only while
       high, and a head that falls is the edge phase of the next cycle. In
       the cycle after a head falls, E is that head and low.
     - proved, 107 s
   * - M91
     - The phase of a count rise resets to all ones.
     - ``hm_lsb`` and its mutant. It is read only while the count-rise flag
       is set, which loads it.
     - proved

The edge-phase change drew ten rows on the lines of hm_lsb and hm_mpm changed
since release 1.0 (M44 to M53) and two more on the lines changed after that
draw (M54, M55). M54 left the table when the hold of a phase in its own
window, the line it was drawn on, was taken out again. M49 and M55 left it
when the edge mask became a choice between two prepared masks and the record
of designated falls moved into the assertions of hm_mpm. M34, drawn before,
was caught by ``mod_dither`` until the edge phase took the head pulse away
at 1023 and 1024, and by ``mod_lazy_head`` after that.

The modulator fixes drew twelve rows on the lines of hm_sdq, hm_lsb, hm_mpm
and hm_mpm_select that they changed (M56 to M67, seed 20261221). M57 and M60
left the table because they do not build: each moves one bit select of
``runt_source`` in hm_sdq onto the other bit, which then has two drivers.
``mod_random`` does not catch M62 and M64, so their rows name
``mod_lazy_head`` and ``mod_trims``, which do. M58 and M63 are proved
equivalent, and so was M59 until its line left the table.

The residue step and the head hold drew twelve rows on the lines of hm_sdq,
hm_lsb, hm_mpm and hm_mpm_select that they changed (M68 to M79, seed
20261222). M73 left the table because it does not build, for the same reason
as M57 and M60. M77 left it with its line: it reset a register of hm_sdq that
only the assertions read, and the assertion now reads the held input and
residue directly. M06 and M37 keep their fault on the clip compare of the fall
time, which is now formed in the decision cycle. ``mod_random`` does not
catch M71, M72 and M76, and ``sdq_random`` does not catch M68 and M70, so
their rows name ``mod_clip``, ``mod_steady``, ``mod_trims`` and
``sdq_late_step_16``, which do. M74, M75, M78 and M79 are proved
equivalent.

The run set and the repaired set replaced the candidate sets of every k in
hm_mpm_select and the applied k of hm_mpm. M28, M34, M40, M59 and M69 left
the table with their lines, and the miters of M28 and M59 with them (M28 and
M59 are back, see below). The
change then drew seven rows on the lines of hm_mpm, hm_mpm_select and
hm_lsb that it changed (M80 to M86, seed 20261223). All of them are in
hm_mpm_select, because the changed lines of hm_lsb are ports, continuation
lines of its fall and rise conditions and a plain connection, which the
draw does not take. The miter of hm_lsb follows its new ports, and M50,
M52, M58, M78 and M79 prove again. ``mod_random`` no longer catches M56,
and it does not catch M82, M84 and M85, so their rows name
``random_traffic``, ``mod_boost_top_min_on``, ``top_kstep16`` and
``mod_random_reset``, which do. M82 moves the off-time check of a waiting
head onto the phase at ``rel = N - 1`` at k = N - 1. No earlier test left
that phase stuck late in its window, so ``mod_boost_top_min_on`` was written
for it. M81 is proved equivalent. The line of M86, the room left for rises,
is now found only in the copy of the repaired set that hm_mpm_select keeps
for simulation, so the row is killed by ``mpm_repaired_order`` rather than by
a wrong phase state.

The count rise of E and the compares made a cycle ahead drew eight rows on
the lines of hm_lsb, hm_mpm and hm_mpm_select that they changed (M87 to M94,
seed 20261221). ``mod_random`` does not catch M87 and M88, so their rows name
``mod_count_rise_held`` and ``mod_count_rise_zero``, which do. M89 and M91
are proved equivalent.

Rows that left the table
^^^^^^^^^^^^^^^^^^^^^^^^

A row that left the table is back, with its id and its first fault moved to
the line that now does the job of its old line, unless its test had killed it
before it left. A row whose logic is gone from the design, or whose fault does
not build, stays out. No row was redrawn, and no row's fault was rewritten
except that M06 and M37 moved with the clip compare of hm_lsb when its
registered ``time_clip_q`` became ``time_clip``, with the same operator on the
same compare. The history of ``mutants/mutants.tsv`` gives the rows below.

.. list-table::
   :header-rows: 1
   :widths: 8 34 28 30

   * - Row
     - Fault when drawn
     - Left, and outcome then
     - Now
   * - M03
     - The commit of a designated fall in hm_mpm's forced fall is ORed with
       the phase compare.
     - Line changed before its first run.
     - Back on the commit mask of hm_mpm (``run_i || des_commit_i``), which
       joins the commit with the phase that the forced fall reads. Killed
       by ``mod_random``.
   * - M09
     - The live condition of hm_lsb ORs the run flag into the rest.
     - Line changed before its first run.
     - Back on the live condition of hm_lsb. Killed by ``mod_random``.
   * - M21
     - The fall distance of hm_ref adds the step.
     - Line changed before its first run.
     - Back on the fall margin of hm_ref, which took over the overshoot
       test when the ramp step was split for timing. Killed by
       ``ref_random``.
   * - M11, M19, M31
     - The report guard of hm_sdq inverted, the largest k of hm_mpm
       shifted the wrong way, the bound on a candidate k made strict.
     - Lines changed. Killed by ``sdq_random``, ``mod_top_head`` and
       ``mod_random``.
     - Out.
   * - M28
     - The applied k of hm_mpm resets to all ones.
     - The applied k left the built logic with the run set. Proved
       equivalent.
     - Back on ``k_command_q``, the command's k that the invariant 1
       assertion keeps. Waived, see below.
   * - M34, M40, M69
     - Compares and masks of the candidate sets of hm_mpm_select.
     - Lines gone with the run set. Killed by ``mod_lazy_head``,
       ``mod_random`` and ``mod_random``.
     - Out.
   * - M49, M55
     - The ahead edge mask of hm_mpm shifted right, the record of designated
       falls ANDed.
     - Lines gone with the two prepared edge masks. Killed by
       ``mod_random`` and ``mod_zero_refall``.
     - Out. M65 and M66 stand on the prepared masks.
   * - M54
     - The mask of the hold of a phase in its own window names the phase
       after the designated one.
     - Drawn and left before the table was committed, when the hold was
       taken out. Never run.
     - Out, the hold is gone.
   * - M57, M60, M73
     - One bit select of ``runt_source`` in hm_sdq moved onto another bit.
     - Does not build (two drivers of one bit).
     - Out, and the same fault on today's lines still does not build.
   * - M59
     - At k = 0 the count check of the command's own candidate allows two
       extra phases.
     - Line gone with the run set. Proved equivalent, since the check fed
       only the invariant 1 assertion then.
     - Back on the count check of the run set in hm_mpm_select, which now
       chooses the run set. Killed by ``mod_boost_k0_min_on``.
   * - M77
     - The residue of the command in force in hm_sdq resets to all ones.
     - The register was taken out, and the assertion that read it reads the
       held input and residue. Proved equivalent.
     - Out, the register is gone.

No test of tb_mod caught M59 on its new line, so its row names
``mod_boost_k0_min_on``, written for it. There a boost at k = 0 leaves both
of two phases inside their minimum on-time, and the run set must be refused
for one stretch with one limit event. The faults of M19, M31 and M40 on the
lines that now do their jobs pass the tests their rows named then and fail
other tb_mod tests (``mod_shed``, ``mod_steady``). They stay out because they
were killed when they left.

M28 is the one waived row (``mutants/waivers.tsv``). Its line stands only in
the simulation checks of hm_mpm, because the built logic keeps no applied k
since the run set rewrite, so no miter that reads the built logic can tell the
copies apart. ``k_command_q`` loads ``k_i`` at every edge, and the invariant 1
assertion that reads it is excused while ``ran_q`` is clear, which holds from
reset to the first edge, where both registers load. The tb_mod and tb_mod_small
tests pass on the mutant. M13 and M32, waived before on the same kind of
argument, are now proved by their miters. A run with more than two waived rows
fails.

Totals
^^^^^^

``make mutants`` runs every row of this table and of the DPC table, in CI
too, and prints the counts of each table. The table holds 81 mutants, of
which 62 are killed by their tests, 18 are proved equivalent and 1 is waived
(M28). ``make mutants`` over both tables took 6 min 12 s with eight jobs on
a shared machine.

Netlist and layout
~~~~~~~~~~~~~~~~~~

The synthesized and the routed netlists are checked at the ports. Every check
below is a make target outside CI, and each of them fails when its tool does
not run or a figure it reads is missing.

- ``make synth`` synthesizes the full design for the ASAP7 slow corner at
  2,083 ps and fails on a negative worst or total setup slack, timed with
  ideal clocks before any repair. Synthesis builds for 90 % of the period by
  its own estimate of the layout, and the check times against the full
  period.
- ``make netlist`` runs ``loop_shed_fault`` and ``reset`` of tb_top on the
  netlist of synthesis with the ASAP7 cell models and without cell delays,
  once with every flop started from a random value and once with every flop
  unknown. tb_top drives and reads ports only. From the first fall of reset
  it compares every output with the model in every cycle and fails on any
  unknown value of ``phase_pwm_o``, ``phase_en_o``, the fine-delay port,
  ``irq_o``, ``tgt_ready_o`` or the APB outputs, so the run from x checks
  them in the first cycle after every reset ends. ``reset`` also starts an
  APB access in that cycle.
- ``make pnr`` places and routes the netlist of synthesis at the WC and BC
  corners. It fails on a router DRC or antenna violation, an open, dead end,
  ring or joint in the routed wiring, or a negative setup or hold slack, and
  then proves the routed netlist (``6_final.v``) equivalent to the RTL that
  synthesis read, from a reset of three cycles.
- ``make equiv`` proves the netlist of synthesis equivalent to the same RTL,
  and ``make equiv-routed`` repeats the proof of the routed netlist alone.

.. list-table::
   :header-rows: 1
   :widths: 30 48 22

   * - Check
     - Result
     - Make target
   * - Setup slack after synthesis
     - +150.7 ps worst, no negative total, 28,995 cells
     - ``make synth``
   * - Netlist of synthesis, random start and x start
     - both tests pass from both starts
     - ``make netlist``
   * - Layout
     - setup +356.2 ps, hold +17.9 ps, no DRC or antenna violation, no
       wiring fault, 33,591 cells
     - ``make pnr``
   * - Routed netlist against the RTL
     - equivalent
     - ``make pnr``
   * - Netlist of synthesis against the RTL
     - equivalent
     - ``make equiv``

These figures come from one run of ``make synth``, ``make pnr``, ``make
equiv`` and ``make netlist`` in turn on this tree, which took about 5 minutes
on eight cores. The same targets take Harmattan-DPC as well, and its figures
are in ``doc/dpc_verification.rst``.
