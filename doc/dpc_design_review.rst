Harmattan-DPC design review
===========================

The architecture of Harmattan-DPC was reviewed before any RTL was written, by
a reviewer who had only the requirements and the architecture. The review
worked concrete cases through ordinary operation, limits, mode changes and the
budgets, and every finding below was shown with its failing case. The
architecture was changed as the table says, and the unit notes
(``dpc_grant.rst``, ``dpc_droop.rst``, ``dpc_power.rst``) follow the changed
text. Rows 6 to 12 come from the same kind of review of the change that put
the engines' issue stages on ``clk_i`` and the stretch and the P-state ratio
on their core clock.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Ramp step 8. Window k-1 runs 2048 grants, the engines then wait at a
       barrier for cycles 0 to 30 of window k and all request from cycle 31.
       A ramp cap set once per 64-cycle window (520) lets the activity go from
       0 to 32 operations in one cycle, and the window rule still passes. A
       droop cap released in mid-window likewise jumps from 4 to 32
       operations.
     - high
     - The ramp cap is a register updated in every cycle. It rises by at most
       step/64 a cycle, falls toward the granted rate plus a headroom, and
       takes the droop cap while that cap is applied. Rule 3 is stated per
       cycle.
     - ``dpc_barrier``, ``dpc_droop_release``, ``dpc_idle_spell`` (top
       level, allowance checked every cycle), ``grant_barrier``,
       ``grant_droop``, ``grant_idle`` (unit), proof ``dpc_rule3_ramp``
   * - 2
     - Grant pipelined over two cycles against a level request. One operation
       ready in cycle 10 is selected in cycles 10, 11 and 12, so it gets three
       grants, and an engine disabled in cycle 11 is still granted.
     - high
     - ``ready_i`` is a 2-bit count of ready operations that leaves out the
       one issued in the same cycle. The unit subtracts its own grants in
       flight, and an engine is eligible only while its count exceeds them.
       ``grant_o`` is masked with the enable of its own cycle. Fairness is 32
       cycles plus the pipeline latency.
     - ``dpc_single_ops``, ``dpc_enable_mask``, ``dpc_fairness`` (top
       level), ``grant_single``, ``grant_enable``, ``grant_fair`` (unit),
       proofs ``dpc_rule2_budget`` and ``dpc_rule4_fairness``
   * - 3
     - A deep droop holds all 16 codes at 0 to 2 for 300 cycles. Out of range
       for 16 cycles, every sensor is marked faulty, the minimum over no
       sensor reads the empty value and the stretch drops about 270 cycles
       before the rail recovers.
     - high
     - A code below the valid range is taken as 0 and never marks a sensor
       faulty. Only codes above the range for 16 cycles do. When no sensor is
       valid, the droop cap and an interrupt are applied.
     - ``dpc_deep_droop``, ``dpc_stuck_high``, ``dpc_all_faulty`` (top
       level), proof ``dpc_rule1_droop``
   * - 4
     - The block alone is reset while P5 (0.80 V, ratio 40) is in force. The
       state resets to 0, and the first step up sends 0.65 V while the PLL
       stays at 40. A reset value of 7 would instead send a higher ratio at
       0.80 V.
     - high
     - After reset and enable, the P-state unit sends entry 0's ratio and
       awaits lock, then entry 0's voltage and its settle time, before any
       policy step. The highest energy scale of the table is used until then.
       That the rail is never below entry 0's voltage while the die clocks run
       is a stated system assumption.
     - ``dpc_pstate_reset_mid``, ``dpc_pstate_reset_top`` (top level, rule 5
       checked every cycle against the rail), ``pstate_reset_mid``,
       ``pstate_entry`` (unit), proof ``dpc_rule5_vf`` from any state after
       reset
   * - 5
     - A step down from 0.80 to 0.75 V switched the energy scale at the lock
       of the lower ratio, 25 us before the rail had slewed, so the estimate
       was up to 13.8 % low and the fast window ran more than 5 % over its
       limit for longer than its bound. A timeout left it there.
     - medium
     - The scale follows the voltage. The new scale is used from the sending
       of a higher target, the old one until a lower target is accepted and
       settled, and the higher of the two after a timeout.
     - ``dpc_pstate_scale_down`` (top level, power error measured in the die
       model), ``pstate_scale`` (unit), ``dpc_pstate_ready_timeout``
   * - 6
     - Core clock at 1 GHz, period doubled by a stretch, droop cap of 64
       that outlasts the stretch, 32 operations in flight in 8-stage
       pipelines. When ``clk_stretch_o`` falls the core clock returns in one
       step, and the rail goes from 4 to 8 operations per cycle within one
       core period, against one ramp step plus one operation in 64 cycles.
     - high
     - Integration requirement on the clock generator and the PLL: the core
       frequency rises by at most 1/33 in any 64 cycles, derived from the
       reset ramp step and a current window W of at most 64 cycles. Rule 3
       at the rail is stated as the rise of the grants plus one ramp step
       for the speed-up of work in flight.
     - Integration requirement, not checked by the block's testbench (its
       engine model runs on ``clk_i`` with W = 0)
   * - 7
     - Step up from a 250 MHz to a 500 MHz core clock with every 4-entry
       hand-over full. The core clock switches at lock, every queue starts
       at once and the rail goes from 16 to 32 operations per cycle in one
       cycle while the allowance is 18. The hand-over was claimed to prevent
       this.
     - high
     - The bound on the core clock's rise of row 6 covers the PLL's step up
       and its switch-over at lock. The claim is replaced by the bound that
       holds: the charge drawn in cycles a to b lies between that of the
       grants of a to b-W and of a-W to b.
     - Integration requirement, not checked by the block's testbench
   * - 8
     - Engine 5 reports 3 ready and its issue stage is reset for the single
       cycle 100. The grants of cycles 101 and 102, decided before the
       reset, reach an empty queue. A reset of the execution side alone, or
       a flush, lowers ``ready_i`` without an issue in the same way.
     - medium
     - Engine requirements: a grant from the assertion of either reset to
       two cycles after ``ready_i`` first reads 0 issues nothing, whatever
       the length of the reset. ``ready_i`` falls only by an issue or a
       reset, and after a reset of the execution side alone it stays 0 until
       the hand-over's free entries seen on ``clk_i`` are right.
     - Integration requirement, not checked by the block's testbench
   * - 9
     - A reset of the block alone falls inside the setup window of a
       ``clk_i`` edge while target code 0xBB8 is offered with
       ``tgt_valid_o`` high. The link takes the valid with bit 11 already
       cleared (0x3B8, about 0.24 V). ``ratio_o`` and ``grant_o`` can be
       torn the same way.
     - high
     - Integration requirement: for a reset of the block alone ``rst_ni``
       falls from a flop on ``clk_i`` and the path through the reset tree to
       the far ends is closed like data, so each far end sees the old outputs
       whole at one edge and the reset values whole at the next. An
       asynchronous ``rst_ni`` is allowed only when every far end is reset
       with the block.
     - Integration requirement, not checked by the block's testbench
   * - 10
     - ``grant_o`` and ``ready_i`` had the 520 ps delays of every port, which
       left the engine 520 + 520 - 1980 = -940 ps for its same-cycle path
       from ``grant_o`` to ``ready_i``.
     - low
     - Both ports have maximum delays of 1500 ps. The block drives
       ``grant_o`` by 480 ps and takes ``ready_i`` from 1500 ps, and the
       engine's share of 1020 ps is an engine requirement.
     - ``make synth-dpc``, ``make pnr-dpc``
   * - 11
     - The PLL overshoots to 1.1 times ratio 4 while it relocks in a step up
       from entry 3. The engines run faster than the rail allows, while the
       rule 5 model, which follows the ratio pulses, still passes.
     - low
     - System assumption: from a ratio pulse until the accepted lock, the
       core frequency stays between those of the old and the new ratio and
       rises at the bound of row 6. ``ratio_high`` of the rule 5 model is
       the higher of the two during that time.
     - Proof ``dpc_rule5_vf`` and the P-state tests under the assumption,
       which no test of the block checks on a PLL
   * - 12
     - A sensor that crosses into ``clk_i`` through two flops and a clock
       generator that takes ``clk_stretch_o`` on a 250 MHz core clock put
       at least 7 cycles between a droop and a longer core period, while
       rule 1 passes at the pins. What a margin code means while the PLL
       relocks was not given.
     - low
     - Integration requirements: a code is in the sensor's output register
       at most one cycle after its measurement, and the generator lengthens
       every core period that starts 2000 ps after the edge that raises
       ``clk_stretch_o``, so the die reacts within 6 ns. During a relock a
       margin sensor measures against the period of the higher of the two
       ratios.
     - Integration requirement, not checked by the block's testbench. Rule 1
       at the pins: ``dpc_emergency_latency``, proof ``dpc_rule1_droop``
