Compensator
===========

hm_comp closes the voltage loop. For every voltage sample that hm_sense passes
to the loop it forms the error against the load-line reference from hm_ref,
runs a PID with an 18-bit unsigned output and sends the duty to hm_sdq four
cycles after the sample. The derivative term passes a first-order low-pass
filter whose pole is set by a shift. The coefficients and the filter shift come
from the bank in force, which hm_regs swaps at a period boundary. The unit also holds the large-undershoot
detector, which asks the modulator to turn every active phase on for a bounded
time, and a manual mode in which a register value replaces the PID output.

Every register of the unit is reset by ``rst_ni`` to zero. In this note cycle
``t`` is the cycle in which ``vloop_valid_i`` is high, and "in cycle t+1" means
the value a register takes at the edge that ends cycle ``t``.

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
     - time base from the modulator, ``cycle`` and ``slot_start`` are used
   * - ``cfg_i``
     - in
     - ``comp_cfg_t``
     - manual mode and duty, coefficients and derivative filter shift of the
       bank in force, boost settings
   * - ``run_i``
     - in
     - logic
     - loop runs
   * - ``duty_limit_i``
     - in
     - ``comp_duty_t``
     - upper clamp of the output, 18-bit format
   * - ``ref_ll_i``
     - in
     - ``vref_t``
     - load-line reference from hm_ref
   * - ``vloop_valid_i``
     - in
     - logic
     - a voltage sample for the loop
   * - ``vloop_i``
     - in
     - ``vrail_t``
     - rail voltage of that sample
   * - ``duty_valid_o``
     - out
     - logic
     - a new duty, at most one per slot
   * - ``duty_o``
     - out
     - ``comp_duty_t``
     - duty to hm_sdq, 1/16 fine step per LSB
   * - ``boost_o``
     - out
     - logic
     - boost in progress, to the modulator
   * - ``evt_o``
     - out
     - ``comp_evt_t``
     - ``boost_start`` (one cycle) and ``boost_active`` (level) for hm_regs

Number formats
--------------

The error LSB is 1/64 mV and the duty LSB is 12 V / 2^18, about 45.8 uV of
average switch-node voltage. A gain of one duty LSB per error LSB is therefore
about 0.34 V/V from rail error to switch node.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bits
     - Format
   * - ``kp``
     - 16 unsigned
     - 6 integer and 10 fraction bits, 0 to 63.999 duty LSB per error LSB
   * - ``ki``
     - 16 unsigned
     - 16 fraction bits, 0 to 0.99998 duty LSB per error LSB and sample
   * - ``kd``
     - 16 unsigned
     - 10 integer and 6 fraction bits, 0 to 1023.98 duty LSB per error LSB
   * - error ``e``
     - 18 signed
     - ``verr_t``, target codes with 4 fraction bits
   * - difference ``de``
     - 19 signed
     - error LSB
   * - integrator ``I``
     - 35 signed
     - duty LSB with 16 fraction bits, plus or minus 2^18 duty LSB
   * - filter shift ``s``
     - 3 unsigned
     - 0 to 4, the filter coefficient is ``2^-s``
   * - derivative term ``D``, filter state ``Z``
     - 40 signed
     - duty LSB with 10 fraction bits
   * - sum ``S``
     - 40 signed
     - duty LSB with 10 fraction bits
   * - ``duty_o``
     - 18 unsigned
     - ``comp_duty_t``

We chose these points from the loop the rail needs. The loop samples at
15 MHz and the output filter of the plant model resonates near 26 kHz. A crossover near 300 kHz
with both PID zeros near the resonance needs roughly kp = 2.5, kd = 150 and
ki = 0.01 in the units above, and the formats cover a crossover from about
100 kHz (kd near 50, ki down to 4e-4) to about 1 MHz (kd near 500). At the low
end ki still has about 25 codes.

Control law
-----------

Each accepted sample ``n`` is processed with the values below. ``R`` is
``ref_ll_i`` and ``V`` is ``vloop_i`` in cycle ``t``. ``kp``, ``ki``, ``kd``
and ``dfilt_shift`` are the ``cfg_i`` fields in cycle ``t``. They are captured
with the sample and used for every step of this computation, so a bank swap
never mixes banks within one computation.

#. ``e[n] = sat18(R - 16 * V)``, where ``sat18`` clamps to
   -131072 .. 131071. Since ``R`` is never negative and ``V`` is at most 8191,
   only the upper bound can be reached.
#. ``de[n] = e[n] - e[n-1]`` if the history holds a previous error, else 0.
#. ``D[n] = 16 * kd * de[n]`` is the unfiltered derivative term.
#. ``Z[n] = Z[n-1] + floor((D[n] - Z[n-1]) / 2^s)``, where
   ``s = min(dfilt_shift, 4)`` and ``Z[n-1]`` is the filter state in cycle
   ``t+1``.
#. ``S[n] = kp * e[n] + Z[n] + floor(I / 64) + 512``, where ``I`` is the
   integrator in cycle ``t+2``.
#. ``y[n] = floor(S[n] / 1024)``. This rounds the exact sum half up, after the
   integrator was truncated to 10 fraction bits.
#. ``duty[n] = 0`` if ``y[n] < 0``, ``L`` if ``y[n] > L``, else ``y[n]``, where
   ``L`` is ``duty_limit_i`` in cycle ``t+3``.
#. The integrator becomes ``sat35(I + ki * e[n])`` in cycle ``t+4``, unless the
   update is held (see below). ``sat35`` clamps to -2^34 .. 2^34-1.
#. The filter state becomes ``Z[n]`` in cycle ``t+3``.
#. The history becomes ``e[n]`` in cycle ``t+1``.

All arithmetic is exact, and every ``floor`` rounds towards minus infinity. No
intermediate value can overflow its width, and the only saturations are
``sat18`` and ``sat35``.

The integral term uses the integrator before this sample's update, so
``ki * e[n]`` first reaches the output with sample ``n+1``. The proportional
and derivative terms use the new sample, and only they sit on the fast path.

Derivative filter
~~~~~~~~~~~~~~~~~

The filter is ``Z[n] = Z[n-1] + a * (D[n] - Z[n-1])`` with ``a = 2^-s``, in the
units of the sum. It acts on the derivative term after the gain, so the state
is in duty LSB. It needs no saturation, because ``|Z|`` never exceeds the
largest ``|D|``, which is below 2^38.

* ``s = 0`` gives ``Z[n] = D[n]`` exactly, so the filter is off and the duty is
  that of the unfiltered PID in every case. 0 is the reset value of the shift
  in both banks.
* ``s`` from 1 to 4 places the pole at ``1 - 2^-s``. At one sample per slot
  (15 MS/s) the corner is 1.65 MHz, 687 kHz, 319 kHz and 154 kHz for
  ``s`` = 1, 2, 3 and 4.
* ``dfilt_shift`` values 5 to 7 act as 4. hm_regs never drives them.
* Because of the floor, a constant ``D`` leaves the state between
  ``D - 2^s + 1`` and ``D``, that is less than 2^-6 duty LSB low.

The shift is limited to 4 because ``D[n] / 2^s = 2^(4-s) * kd * de[n]`` is then
an integer. The law can therefore be computed as

``Z[n] = H + 2^(4-s) * kd * de[n]`` with ``H = Z[n-1] - ceil(Z[n-1] / 2^s)``,

where ``H`` depends only on the state and the new sample enters through a
single product. A larger shift would need more fraction bits in the sum.

The filter state is handled as follows:

* Every sample whose computation reaches cycle ``t+2`` with ``run_i`` high
  updates it, also during a boost and when the output is clamped. The
  anti-windup hold does not apply to it.
* It is kept at a bank swap. The first sample captured with the new bank uses
  the new ``kd`` and ``s``, and the state moves from the old bank's term
  towards the new one at the new rate.
* It is zero after reset, is cleared in every cycle in which ``run_i`` is low
  (see `Run and restart`_), and is cleared by a manual issue (see
  `Manual mode`_).
* It is zero whenever the history is empty, so a sample without a previous
  error has ``D[n] = 0`` and ``Z[n] = 0``.

Anti-windup
~~~~~~~~~~~

The integrator update of sample ``n`` is held, leaving ``I`` unchanged, when
any of these holds:

* ``y[n] > L`` and ``e[n] > 0`` (clamped at the limit and the error pushes up),
* ``y[n] < 0`` and ``e[n] < 0`` (clamped at zero and the error pushes down),
* ``boost_o`` is high in cycle ``t+3``.

A clamped output whose error points back into the range still integrates, so
the loop leaves the clamp as soon as the error changes sign.

Pipeline and latency
--------------------

``duty_valid_o`` is high in cycle ``t+4``, four cycles after
``vloop_valid_i``, with ``duty_o = duty[n]``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - error
     - ``t``
     - ``e[n]``, ``de[n]`` shifted left by ``4 - s``, and the coefficient and
       shift capture
   * - multiply
     - ``t+1``
     - ``kp * e``, ``2^(4-s) * kd * de`` and ``ki * e``, each as a carry-save
       pair of a sum and a carry word, and ``floor(Z[n-1] / 2^s)`` with a flag
       for any dropped bit
   * - sum
     - ``t+2``
     - ``Z[n]`` from the derivative pair and the parts of ``H``, ``S[n]`` from
       that, the proportional pair and the integrator, the unsaturated
       integrator candidate ``I + ki * e[n]``, and the filter state commit
   * - clamp
     - ``t+3``
     - ``y[n]``, clamp to ``L``, hold decision, ``sat35`` of the candidate,
       integrator commit

The difference ``de`` is formed in the error stage beside ``e``, not from it,
so that the stage holds one adder depth and not two. The saturated case takes
``131071 - e[n-1]`` instead. The shift by ``4 - s`` follows in the same stage,
so the multiply stage keeps its fixed alignment.

Each product is formed as one row per coefficient bit, and the rows are folded
by 3:2 compressors into a sum and a carry word, which the multiply stage
registers. That stage therefore holds no carry chain. The two words add up to
the product modulo 2^40, which is exact for the sums formed next. The sum stage
reduces the pairs, the integrator and the rounding constant to two words by the
same compressors and adds them in carry-select blocks of 8 bits, since one
carry chain over 40 bits does not fit the cycle. ``H`` is not formed on its
own. It enters the sum stage in three parts, ``Z[n-1]``, the inverted
``floor(Z[n-1] / 2^s)`` and a carry-in of 1 when no dropped bit is set, which
sum to ``H`` modulo 2^40. The derivative pair and these parts are compressed
first, and the resulting pair feeds both the adder of ``Z[n]`` and the tree of
``S[n]``, which keeps that tree at four levels. The integrator saturation sits
in the clamp stage, in parallel with the output clamp, so that it does not
follow the 36-bit add of the sum stage.

The integrator and the filter state are carried between samples. The
integrator is read in the sum stage and written at the end of the clamp stage,
and the filter state is read in the multiply stage and written at the end of
the sum stage, so the pipeline itself needs two accepted samples to be at
least two cycles apart. hm_sense keeps loop samples at least one slot apart, and the
rule of one duty per slot relies on that spacing.

Large-undershoot boost
----------------------

For every accepted sample still in the pipeline, the error is checked in cycle
``t+1``. A boost starts when ``e[n] > 16 * boost_thr`` and no boost or hold-off
is in progress. ``boost_thr`` is taken from ``cfg_i`` in cycle ``t+1``.

* ``boost_o`` is high from cycle ``t+2`` for ``B = max(boost_cycles, 32)``
  cycles. ``boost_cycles`` is taken in cycle ``t+1``.
* ``evt_o.boost_start`` is high in the first of these cycles and
  ``evt_o.boost_active`` equals ``boost_o``.
* After the last boost cycle a hold-off of ``H = holdoff_cycles`` cycles
  follows, with ``holdoff_cycles`` taken in the last boost cycle. ``H = 0``
  gives no hold-off.
* A start check in a boost or hold-off cycle is dropped, not remembered. The
  first check that can start the next boost is in the cycle after the last
  hold-off cycle.

Nothing but the count and ``run_i`` ends a boost. A target change during a
boost is taken by hm_ref at once, and the PID keeps running on the new
reference. Samples during a boost are processed and their duty sent as usual,
but their integrator updates are held (the sample that starts the boost is one
of them). When the boost ends the integrator continues from the value it held
before the boost. Otherwise the undershoot would wind it up, and the rail would
overshoot when the phases are released.

With the reset value 4095 of ``boost_thr`` a boost needs an error above
1023.75 mV, so it is off in practice until software lowers the threshold.

Manual mode
-----------

Manual mode and the manual duty are taken from ``cfg_i`` in cycle 0 of every
slot (``tb_i.slot_start``) and hold for that slot. A write therefore takes
effect in the next slot, and a manual slot is one in which ``cfg_i.manual`` was
high in cycle 0.

* In a manual slot ``vloop_valid_i`` is ignored in every cycle.
* In cycle 3 of a manual slot, with ``run_i`` high, the unit issues the manual
  duty. ``duty_valid_o`` is then high in cycle 4 with
  ``duty_o = min(manual_duty, L)``, where ``L`` is ``duty_limit_i`` in cycle 3.
* The same issue loads the integrator with the issued duty times 2^16,
  empties the history and clears the filter state, so the PID takes over
  without a bump when manual mode is left.

A mode change can therefore only take effect at a slot start. Samples accepted
in the last cycles of a PID slot are not discarded when the next slot is
manual. Their duties appear in cycles 0 to 3 of the manual slot, and in that
case the manual issue of this slot is skipped, so ``duty_valid_o`` is still high
at most once per slot. The first manual duty then appears one slot later. Such
a late computation also completes its boost check, integrator update and
filter update, and the manual issue of a later slot overwrites the integrator
and clears the filter state.

When manual mode is left, the first PID slot accepts samples from its cycle 0,
and their duties appear in cycle 4 or later of that slot or after it. The last
manual duty was in cycle 4 of the slot before, so again at most one duty is
issued per slot.

Run and restart
---------------

In every cycle in which ``run_i`` is low the unit discards the computations in
its pipeline, clears the integrator, the history and the filter state, cancels
any boost or hold-off, and accepts no sample. ``duty_valid_o``, ``boost_o`` and ``evt_o``
are registered, so they are low from the next cycle. A value already loaded
for the cycle in which ``run_i`` falls still appears in that cycle, and the
rest of the loop ignores it because it is stopped as well.

When ``run_i`` rises the compensator restarts from a zero integrator, an empty
history and a zero filter state, so the first sample has no derivative kick
and its duty is the rounded ``kp * e`` alone. hm_ref starts its ramp at the sensed rail, so this error is
small. A sample counts from the cycle in which ``run_i`` is high, and its duty
appears only if ``run_i`` stays high up to cycle ``t+3``.

``duty_o`` keeps its value between duties and is meaningful only with
``duty_valid_o``. It is 0 from reset until the first duty.

Reset
-----

.. list-table::
   :header-rows: 1

   * - Output
     - In reset and in the first cycle after it
   * - ``duty_valid_o``
     - 0
   * - ``duty_o``
     - 0
   * - ``boost_o``
     - 0
   * - ``evt_o``
     - 0

The integrator, history, filter state, boost state, manual mode register and
pipeline are zero after reset, which is the state of a restart. A sample in the first cycle
after reset is accepted if ``run_i`` is high and the slot is not manual. Since
the manual mode register is reset to zero, a reset that ends inside a slot
treats the rest of that slot as a PID slot.

Meetings on one resource
------------------------

* Integrator and filter state. A clear by ``run_i`` low beats a manual issue,
  which beats the update of a sample. A manual issue and a sample update cannot
  fall in the same cycle at full size, since the last sample of a PID slot
  writes its filter state at the end of cycle 1 and its integrator at the end
  of cycle 2 of the next slot, and the manual issue is in cycle 3.
* Output. A manual issue is skipped in a slot that has already had a PID duty.
  Two PID duties cannot meet, because accepted samples are a slot apart.
* Boost. A start check during a boost or hold-off is dropped.

Accuracy against a real-valued model
------------------------------------

A double-precision model with the gains ``kp / 1024``, ``ki / 65536`` and
``kd / 64``, the same saturated error and the same hold decisions keeps its
own filter ``z[n] = z[n-1] + 2^-s (kd de[n] - z[n-1])``, cleared where the
hardware clears its state, and computes ``u = kp e + z + I`` without rounding
and clamps it to 0 .. L. Its integrator equals the hardware integrator
exactly, since every ``ki * e`` is a multiple of 2^-16 and the sum stays far
inside a double's mantissa. The output differs through three effects:

* the truncation of ``I`` to 10 fraction bits, less than 2^-10 duty LSB,
* the floor in the filter, which leaves ``Z / 1024`` at most
  ``(2^S - 1) * 2^-10`` duty LSB below ``z``, where ``S`` is the largest shift
  used since the state was last cleared (zero error when ``S = 0``),
* the final rounding.

Therefore

``|duty_o - clamp(u, 0, L)| <= 0.5 + 2^(S-10)`` duty LSB

for every duty, which is ``0.5 + 2^-10`` with the filter off and at most
``0.5 + 2^-6``. Clamping cannot widen the difference.

Assertions
----------

The RTL carries these concurrent assertions:

* ``duty_valid_o`` implies ``duty_o <= duty_limit_i`` of the cycle before,
* two accepted samples are at least two cycles apart,
* ``duty_valid_o`` is high at most once per slot,
* ``duty_valid_o`` and ``boost_o`` are low in the cycle after ``run_i`` is low,
* ``evt_o.boost_start`` is high only in the first cycle of a boost,
* the boost state is one of its three legal values,
* the filter state is zero whenever the history is empty.

Cover points mark a boost start, a start check dropped during a boost or
hold-off, a clamp at each end, a skipped manual issue and a sample taken with
the filter on.

Verification
------------

The unit testbench checks every output in every cycle against a bit-exact
model written from this note, and every PID duty against the
double-precision model with the bound above. It also measures the boost
length, the limit reached at a full error, one duty per slot and the latency
on the ports alone.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``comp_pid_random``
     - random coefficients swapped at period starts, references, limits and
       samples with jitter, boost enabled
   * - ``comp_coef_extremes``
     - every coefficient at 0, 1, 32768 and 65535, the error at saturation
       and at its largest negative value
   * - ``comp_limit``
     - duty limit at 0, 512 (``max_on = 1``), 16384, 261120 (reset timing),
       262128 (the largest value hm_regs gives) and 262143, the output at the
       limit for a full error and at zero for a full negative error
   * - ``comp_windup``
     - long clamps at both ends, then a small reversed error that must bring
       the output back within four slots
   * - ``comp_boost``
     - length floor, lengths 0 to 300, hold-off 0 to 700 and re-arm, a target
       step during a boost, the threshold at 0 and 4095
   * - ``comp_manual``
     - manual duty written every one to four slots, the mode switched at
       random cycles, samples at the end of a slot
   * - ``comp_run``
     - ``run_i`` low in mid-traffic and restart, with boost and manual mode,
       then low for one cycle at each stage of a computation
   * - ``comp_reset``
     - reset in mid-traffic and a sample in the first cycle after reset
   * - ``comp_latency``
     - every duty exactly four cycles after its sample
   * - ``comp_churn``
     - every setting changed in every cycle, so a value used in another cycle
       than the one given here is found
   * - ``comp_random_init``
     - the random test from a random start state of every flop of the unit
   * - ``comp_dfilt_step``, ``comp_dfilt_ramp``
     - error steps and ramps at every shift from 0 to 4
   * - ``comp_dfilt_off``
     - shift 0 in both banks, then one bank filtered and the other off
   * - ``comp_dfilt_extremes``
     - ``kd`` at 0, 1, 32768 and 65535 with shifts 0, 1, 4, 5 and 7
   * - ``comp_dfilt_swap``
     - bank swaps that change ``kd`` and the shift, with a computation of the
       old bank in flight across the swap
   * - ``comp_dfilt_reset``
     - reset with the filter on, and a sample in the first cycle after it
   * - ``comp_dfilt_random``, ``comp_dfilt_churn``, ``comp_dfilt_manual``,
       ``comp_dfilt_run``, ``comp_dfilt_boost``
     - the random, churn, manual, run and boost tests with random shifts

Every test above passes on the simulator of ``make test``, with the assertions
on. Before the derivative filter was added, the tests also passed under
Verilator, the largest difference seen against the double-precision model was
0.5 duty LSB, line and branch coverage of the unit was 100%, and the random
start state was run on three seeds. These four results were not measured again
with the filter. In a synthesis of the whole block at the ASAP7 slow corner and
2083 ps (``make synth``), the worst setup slack of the unit is +240.6 ps, on
the proportional product.
