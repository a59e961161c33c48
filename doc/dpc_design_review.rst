Harmattan-DPC design review
===========================

The architecture of Harmattan-DPC was reviewed before any RTL was written, by
a reviewer who had only the requirements and the architecture. The review
worked concrete cases through ordinary operation, limits, mode changes and the
budgets, and every finding below was shown with its failing case. The
architecture was changed as the table says, and the unit notes
(``dpc_grant.rst``, ``dpc_droop.rst``, ``dpc_power.rst``) follow the changed
text.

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
