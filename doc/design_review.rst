Design review
=============

The plan was reviewed twice before the RTL was written, by reviewers who had
only the requirements and the plan. Each finding below was worked through a
concrete case, and the plan was changed as the table says. A finding whose
covering test has not yet run is marked open.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - At 16 phases the normal point d = 1024 lies on the k = 0/1 boundary.
       A steady 18-bit duty of 1023.5 dithers 1023/1024 each slot. With the
       fall placed at L from the window start, alternate phases got about 24
       and 41 cycles, and 1023.5 delivered 1040.
     - high
     - The designated phase falls when its own on-time reaches d + trim,
       clipped to its window.
     - ``mod_steady``, ``manual_steady`` (top level)
   * - 2
     - The duty limit was worked out in fine steps (16352) but applied to the
       18-bit output, so the command stopped at 1022, below the 6.25% the
       rail needs.
     - high
     - The limit is passed in the 18-bit format, and every format is defined
       once in ``hm_pkg``.
     - ``comp_limit``
   * - 3
     - After shedding 16 to 8 at 200 A, the odd phases' last samples (100 A)
       stayed in ``I_total``. The load line was 100 A off and every trim wound
       to its clamp.
     - high
     - The leaving phases' currents are cleared and taken out of ``I_total``
       at the shed boundary. Out-of-set samples are ignored and not counted.
     - ``sense_directed`` (shed at load)
   * - 4
     - A runt carry added to an input at the duty limit overflowed 14 bits,
       so 16652 wrapped to 268.
     - high
     - Input, residue and carry are summed in 19 bits and clamped to the duty
       limit inside hm_sdq. The excess stays in the carry.
     - ``sdq_runt_full``
   * - 5
     - With min_off = 8, a boost ending at cycle 30 with k = 5 let phase w+6
       fall and rise again 2 cycles later as the new head. Likewise k from 3
       to 15 at cycle 16 after D fell at 15 needed D to rise 17 cycles later
       with min_off = 20.
     - high
     - Boost ends through the decrease rule. A command is applied only if the
       rises it needs now and at the next window start meet the minimum
       off-time, otherwise it is limited and counted.
     - ``mod_boost_end``, ``mod_k_to_top``, proof ``inv1_count``
   * - 6
     - With min_on = 10, D rose at the window start with d = 400 and a runt
       command of 0 at cycle 6 would end its pulse after 7 cycles. After adding
       8 to 16 phases, four phases rise together and a zero command 6 cycles
       later cannot keep the count legal without breaking the minimum on-time.
     - high
     - hm_lsb holds the pulse to the minimum and reports the added on-time,
       which hm_sdq takes from the carry. A low command within the minimum
       on-time of an add is limited and counted.
     - ``mod_runt``, ``mod_add_then_zero``
   * - 7
     - Shed 16 to 8 pending, min_on = 20, last window: an increase at cycle 20
       raised phase 1, which left the set 12 cycles later.
     - medium
     - In the last window before a pending shed, an increase raises only
       phases that stay active.
     - ``mod_shed_increase``
   * - 8
     - In the edge-accuracy sweep, d from 1 to 31 needs a pulse shorter than
       one cycle. d above 16352 was cut by a maximum on-time of at most 511.
     - medium
     - The minimum pulse is at least one cycle. The maximum on-time goes to
       512, which sets no limit. Commands below one cycle are judged on their
       average and listed as a known limitation.
     - ``edge_runt``, ``edge_top``; commands below one cycle are a known limitation
   * - 9
     - A stage fault sampled at E0 drove the pin low at E2, but a fine code of
       31 loaded at E1 retarded that fall to 2.97 cycles.
     - medium
     - The first fault cycle tri-states every phase, then the action state
       follows.
     - ``fault_fine_pending`` (top level)
   * - 10
     - An OV sample arriving less than one slot after the last accepted one was
       dropped, so OV acted about 32 cycles late.
     - medium
     - OV and UV see every registered sample. Only the loop's copy is filtered.
     - ``sense_directed``, ``fault_ov`` (top level)
   * - 11
     - A runt carried into the error and an accumulated error under one LSB
       cannot both hold for a runt carry of hundreds of LSB.
     - medium
     - Residue and runt carry are separate registers, with three properties:
       residue under one LSB, carry within one minimum pulse, and conservation.
     - ``sdq_random`` with the residue, carry and conservation assertions
   * - 12
     - A sweep of 16384 commands over 17 periods each is about 143 M cycles,
       far past the CI budget.
     - medium
     - The manual duty is not shadowed. Each command is measured over one
       period, the 16-period check runs on MSB-boundary commands and a fixed
       sample, and the sweep is split into parallel runs.
     - ``edge_sample``, ``edge_stride`` in ``make test``; ``make sweep``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - A stage fault latched at 0.75 V and the rail fell to 0 V while the loop
       kept running. The integrator wound up to the duty limit, and the clear
       released nearly every phase into the discharged rail.
     - high
     - While a fault is latched the loop is idle. The clear restarts it as at
       enable, with the ramp taken from the sensed rail, a cleared integrator
       and the first rise at a window start.
     - ``ref_restart``, ``fault_restart_loop`` (top level)
   * - 14
     - At d = 1030 a phase is high for about 32 of 512 cycles and its current
       is sampled once a period, mostly while it is low. An over-threshold
       sample was ignored, so a shorted phase never latched a fault.
     - high
     - An over-threshold sample that arrives while the phase is low suppresses
       its next pulse and counts the period as truncated.
     - ``oc_low`` (top level), ``prot_oc_cut``
   * - 15
     - At d = 1025 (k = 1) a trim of -4 on phase 5 was clipped back to 1024,
       and just below the boundary a trim of +4 was clipped too, so trims had
       no effect at the normal operating point.
     - high
     - The designated fall may extend up to 31 fine steps into the next
       window, which keeps the count legal at the pins. Negative trims within
       the trim of an MSB boundary at k of 1 or more still clip, because an
       earlier fall would break invariant 1, and are counted.
     - ``mod_trims``, ``balance_map`` (plant)
   * - 16
     - With min_on = 12 cycles and duty 300, the carry alternated 0 and 600 per
       slot, so at 16 phases every second phase never pulsed and at 8 phases
       possibly none did.
     - high
     - The runt carry is accounted once per window against the pulse actually
       delivered, and the skip pattern moves every rotation.
     - ``mod_runt``, ``manual_runt`` (top level)
   * - 17
     - At 2 phases with min_off = 16, a fall at cycle 254 with fine code 31
       let the phase rise again 16 cycles later on the off timer, but only
       15.03 cycles after the retarded edge.
     - medium
     - After a fall with a nonzero fine code the off timer starts one cycle
       later.
     - ``mod_two_phase``
   * - 18
     - With min_on = 28, k went from 1 to 2 at cycle 10 of slot 15 and raised
       phase 1. An apply to 8 phases at cycle 20 shed phase 1 at the boundary
       after 22 cycles.
     - medium
     - An apply is armed at the start of the last window and copied at the
       next period start, so a late apply waits one more period, whole.
     - ``mod_late_apply``, ``regs_apply_late``, ``late_apply`` (top level)

Unit review
-----------

The finished sensing, reference, compensator and protection units were read
against their documents by a reviewer who had not written them. Each fault was
shown by a directed test that failed before the fix.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - A phase is high and an overcurrent sample or a fault arrives in the
       cycle hm_lsb decides its strobe. The registered hold was still low, so
       the strobe went out while the pin was already low, and the code stayed
       loaded to retard a later fall.
     - medium
     - hm_prot exports the hold of the pin state it is loading, so hm_lsb sees
       it in the same cycle.
     - ``prot_strobe`` in the protection testbench
   * - 20
     - After a restart the load-line stage still held the ramp from before the
       stop for two cycles, so the first samples saw an error of up to 3000
       codes.
     - high
     - While the loop is stopped, and at the edge that restarts it, the load
       line takes the value a restart loads into the ramp.
     - ``ref_restart`` in the reference testbench
   * - 21
     - In the first cycle of a shed, ``I_total`` still held the leaving phases
       while the mean was taken with the new shift, and one sample moved a
       trim by about 37 fine steps.
     - medium
     - A current sample in the cycle the phase count changes is not used by
       the balance integrator.
     - ``prot_shed_mean`` in the protection testbench

Runt carry review
-----------------

The change that gave the runt carry its own slots at one phase was reviewed the
same way, by a reviewer who had the requirements and the modulator document
only. The first two rows are the faults that led to the change, and row 24 was
found by the invariant 4 proof after it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - At one phase every window belonged to position 0. A window judged in
       its last cycles and the next one judged 1 to 3 cycles later used a
       command prepared before the first report reached the carry, so the
       runt adjustment was decided on a stale command. At the formal size the
       carry reached -5 with ``P = 4``. The same happened across a change of
       the count from one phase.
     - high
     - Two extra carry slots, used only at one phase and alternating by
       period. hm_sdq sends the slot with the command, and the report names
       the slot of the judged command.
     - proof ``inv4_requant``, ``sdq_one_phase_double``,
       ``sdq_leave_one_phase``, ``mod_carry_twice``, ``mod_small_carry_twice``
   * - 23
     - After a runt command, d = 33 to 37 read up to 45 fine steps off in their
       first period, because the carries left by the runts were paid in it.
     - medium
     - None in the design, since the charge is conserved. The modulator
       document states when a runt carry is delivered, and the edge-accuracy
       sweep measures each command from the first period without runt carry.
     - ``edge_above_runt``
   * - 24
     - The limit fell to 4 at a period start while the base stayed 11 with no
       new duty, and ``c = -9`` from ``P = 12``. The command used the unclipped
       base (2 = 11 - 9) while ``served`` counted from the clipped one, so a
       runt at ``P = 8`` took the carry to -13, beyond the largest ``P``.
     - medium
     - The input is clipped to the limit before the carry is added
       (``q = min(base, lim) + c``), so its excess never pays the carry.
     - proof ``inv4_requant``, ``sdq_limit_drop``
   * - 25
     - A runt-mode fall that is not after exactly ``P`` (a command that turned
       runt while D was high, or D raised by a boost) could be read as a runt
       (``adjust = P - d``) or as a clip (0). At one phase a fall after 301
       cycles would have left ``-22`` in the carry.
     - medium
     - Such a fall or commit is a clip and reports ``adjust = 0``. hm_lsb
       takes the extended adjustment only when the fall is not a clip.
     - proof ``inv4_requant`` (a clipped runt reports 0)
   * - 26
     - At k >= 1 D is high at its window start, so "judged at the window
       start when D does not rise" read literally judged every such window
       there, and a window whose start lay in a boost had two readings.
     - medium
     - The window start judges only a D that is low and does not rise. A D
       high at its start is judged at its fall or commit, and a window whose
       start lies in a boost at the first fall after it.
     - proof ``inv2_designation`` (one judgement per window),
       ``inv4_requant``
   * - 27
     - With ``min_on = 12`` a rise decided at d = 300 and a fall judged at
       d = 50 after a new duty left ``c = -334``, below the stated range
       ``[-P/2, P/2)``, so the settling figures were too low.
     - medium
     - The document gives the reachable range ``[-(P - 1), P/2)``, keeps
       ``[-P/2, P/2)`` for a steady input, and recomputes the settling rule.
     - proof ``inv4_requant`` (``|c| <= P``)
   * - 28
     - An apply armed in cycle 510 or 511 would give the first window of the
       new count a command built on the old count's slot.
     - medium
     - None needed. An apply is armed at the start of the last window, at
       least one slot before the period start, so the look-ahead sees it. The
       document says so.
     - ``sdq_leave_one_phase``, ``sdq_random_shed``, proof ``inv4_requant``
       (slot of every command and report)
   * - 29
     - After a runt command, d = 33 to 62 at ``P = 32`` stays off for up to 17
       periods, which the known limitations did not list.
     - medium
     - Listed in the known limitations, with the wait per command. The sweep
       measures after the carries are gone.
     - ``edge_above_runt``
   * - 30
     - The conservation property was stated without its exemptions (trims,
       clips, boosts, the clear while stopped).
     - medium
     - Only ``c' = c - served - adjust`` is unconditional. ``adjust`` equals
       the delivered on-time minus ``d`` for runt windows that are skipped or
       fall after exactly ``P``.
     - ``sdq_conservation``, proof ``inv4_requant``
   * - 31
     - The window of ``P`` in the carry bound ("the last three cycles since
       every carry was last 0") had two readings.
     - low
     - Stated as the largest ``P`` from two cycles before every carry was last
       0.
     - ``sdq_carry_bound``
   * - 32
     - "A clamp at ``lim`` leaves ``q - lim``" was wrong when the base is
       above the limit.
     - low
     - The clamp is given by the formula only.
     - ``sdq_random``
   * - 33
     - "A model needs no count of periods" contradicted the slot parity.
     - low
     - Only the one-phase slot needs the parity from reset.
     - ``sdq_random_shed``
   * - 34
     - The cycles in which ``DUTY`` changes were given for ``cmd_duty_o``.
     - low
     - Stated for ``evt_o.duty``.
     - none (text)
   * - 35
     - The spread between phases over a run of 1.5 periods reached ``P``.
     - low
     - Stated over whole periods at a steady input.
     - ``mod_runt``
   * - 36
     - The formal-proof text still gave the result for the old rules.
     - low
     - Rerun and updated.
     - proof ``inv4_requant``
   * - 37
     - With ``run_i`` low for one cycle and a report in flight, it was open
       whether the clear or the report wins.
     - low
     - The clear has priority and the registers read 0 from the next cycle.
     - ``sdq_reset``

Run rules review
----------------

The change of the run at k = N - 1 and a proposed early fall for negative trims
at k of 1 or more were reviewed the same way, by a reviewer who had the
requirements and the modulator documents only. Row 40 showed that the trims
the early fall was meant for cannot be delivered at all, so the early fall was
dropped, and the rows that concern it give that as their fix.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 38
     - With commands 1023, 1024, 1024, 1024, 1023 and trims of -8, 0 and +8 in
       turn, an early fall before a window at k = 0 kept the early head high
       for that whole window, so it delivered 1056 against 1024, and the
       window's own command was neither delivered nor judged. With a runt
       command the runt was neither delivered nor carried.
     - high
     - The early fall is dropped. A fall due before D's window start happens
       at the window start, as before.
     - ``mod_trim_window_16``, ``mod_trim_window_8``, ``mod_dither``
   * - 39
     - At d = 1025 with trims of -8, 0, -8, D's fall with code 1 and the next
       phase's early fall with code 25 put two strobes and two reports in one
       cycle with k unchanged, and the early fall lost 23 fine steps.
     - high
     - The early fall is dropped. A strobe names D or the tail of the window
       before, and two strobes cannot meet.
     - proof ``inv2_designation``, ``mod_trim_window_16``
   * - 40
     - At 16 phases, d = 1025 and a trim of -4 on one phase, the phases cover
       ``15 * 32 + 31 = 511`` whole cycles of ``pwm_o`` in a period, one short
       of what k = 1 needs, so no schedule delivers the trim. The early fall
       gave 1021 for two periods and 1024 after.
     - high
     - The clip at the window start is kept, the proof and the set of trims
       that act in full are in the modulator document (Trims), and the
       per-phase target for trims with ``L + t < 0`` at k of 1 or more is a
       known limitation.
     - ``mod_trim_window_16``, ``mod_trim_window_8``
   * - 41
     - At k = N - 1, a tail falling at ``x = 31`` and D falling early in the
       last cycle of its window left 14 phases high at k = 15.
     - medium
     - At k = N - 1 with two or more phases D does not fall inside its
       window. A fall due before its window end is the extended fall with
       ``x = 0`` and code 0, a clip.
     - proof ``inv1_count``, ``mod_top_boundary_16``, ``mod_top_edge``
   * - 42
     - At k = N - 1 with ``min_off = 31`` and a negative trim, the extended
       fall gave ``x = Tc - on2 = -1``, which the rules did not define.
     - medium
     - ``x < 0`` is ``x = 0`` with code 0, a clip.
     - ``mod_top_trim_16``, ``mod_top_trim_8`` (``min_off = 31``)
   * - 43
     - 16383 and then 15359 kept the tail of k = 15 high for 31 cycles, so 16
       phases were high at k = 14, and at 2 phases 16000 and then 8000 kept
       both phases high for 244 cycles at k = 0.
     - medium
     - The tail is held only while the command stays at k = N - 1. When the
       command leaves, the tail falls in the next cycle with no code, a clip.
     - ``mod_tail_drop_16``, ``mod_tail_drop_2``, proof ``inv1_count``
   * - 44
     - With ``min_on = 31``, d = 1024 and a trim of -40 the early fall came
       after 30 cycles.
     - medium
     - The early fall is dropped. Every designated fall, extended or not,
       is at an on time of at least ``min_on``.
     - proof ``inv3_timing``
   * - 45
     - A shed from 16 to 8 phases at d = 14336 over-delivered up to 62 cycles
       per staying phase in the first period, and an add from 8 to 16 at
       d = 15400 under-delivered 33 cycles per staying phase.
     - medium
     - None in the design. The figures (64 cycles over at the shed with the
       fall kept to the window end, 1065 fine steps short at the add) are
       in the known limitations.
     - ``mod_shed`` (legal counts), open for the figures
   * - 46
     - An early fall in the last window before an apply had two readings of
       the count that governs it.
     - medium
     - The early fall is dropped, and no fall is deferred past a period start
       while an apply is armed.
     - ``mod_shed``, ``mod_late_apply``
   * - 47
     - The order of the ``hold_i`` rule and the strobe priority was not
       given.
     - low
     - Two strobes cannot meet without the early fall, so there is no
       priority. ``hold_i`` is taken in the cycle the strobe is decided.
     - ``mod_hold``, proof ``inv2_designation``
   * - 48
     - Early-fall reports named the slot of D's window 31 cycles after D's
       own report, against the stated spacing of judgements of one slot.
     - low
     - The early fall is dropped, and every report is its window's own.
     - ``mod_carry_twice``, proof ``inv2_designation`` (one judgement per
       window)
   * - 49
     - The formal proof text still said one strobe per window on the
       designated phase.
     - low
     - Stated per judged window, with the tail's strobe in the next window,
       and rerun.
     - proof ``inv2_designation``
   * - 50
     - A boost raising a D whose window was judged at an early fall left its
       fall open.
     - low
     - The early fall is dropped.
     - ``mod_boost_end``

Edge phase review
-----------------

The change that gives the pulse of k = 0 to the head of the window, so that
k = 0 and k = 1 share their rises, was reviewed the same way, by a reviewer who
had the requirements and the changed modulator document only. The reviewer
worked the crossing of 1023 and 1024 at every decision cycle of the window in
both directions with ``min_off`` of 0 and 8, the dither of 1019 and 1024, runt
to normal near ``P``, shed and add at the period start, boost entry and exit,
``max_on``, one and two phases and 8 phases at 2047 and 2048, and found the
faults below. Rows 51 to 57 are faults and rows 58 to 61 readings that the
text left open.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 51
     - 300 and then 1100 from cycle 10 of slot 3, after the head (phase 4)
       fell at cycle 9: phase 4 rose again at once as the head of k = 1, so
       it had two pulses and two strobes in one rotation and neither counted.
     - high
     - A phase that had a designated fall in a window does not rise again in
       it outside boost. The stretch is limited, and the next window, whose D
       is low at its start, is judged there.
     - ``mod_zero_refall``, proof ``inv2_designation``
   * - 52
     - ``min_on = 12``, 1100 and then 300 after D fell: the head, high since
       the window start, fell after exactly ``P`` in a window already judged,
       so 84 fine steps were neither carried nor counted.
     - high
     - A fall of E in runt mode in a window already judged is a clip.
     - ``mod_zero_runt``
   * - 53
     - 5000 to 1100 with D still high: D's clip and two run falls in one
       decision cycle raised ``CNT_CLIP`` by one, and so did a boost exit at
       k = 0 with 14 clipped falls.
     - high
     - ``evt_o.clip`` signals every clipped fall, one a cycle, from a count of
       pending clips.
     - ``mod_clip_count``
   * - 54
     - 1024 to 1023 with the first decision in the last cycle of a window:
       the head fell at the window start after 1024 fine steps as a run fall,
       against the examples, which said every step was exact.
     - medium
     - No rule can deliver 1023 there, since the fall was due a cycle
       earlier. The examples name the case, and it is a clip.
     - ``mod_zero_step_16``, ``mod_zero_step_8``, ``mod_zero_step_4``
   * - 55
     - Base 1019 with a carry of +10 in slot 5: window 5 at 1029 found D = 5
       low at its start, so it was never judged, the carry stayed for ever
       and every period gave a run fall.
     - medium
     - A D that is low at its window start at k of 1 or more is judged there
       (``adjust = 0``), which settles its carry, and a carry settled so is a
       clip.
     - ``mod_zero_carry``
   * - 56
     - The add from 8 to 16 phases at 1500: window 0 delivered one phase for
       1024 fine steps where 1500 was asked, with no event.
     - medium
     - A window judged at its start with D low is a clip when D had no
       designated fall in the window before or a carry is settled. Phase 0
       fell as E of the last 8-phase window, so this window is no clip, and
       the first period after an add stays a known limitation.
     - ``mod_shed``, ``mod_zero_carry``
   * - 57
     - The assertion that D does not fall inside its window at k = N - 1 is
       broken by a head committed at k = 0 in the cycle before.
     - low
     - The assertion covers the falls that hm_lsb decides, and a committed
       fall is never decided again.
     - ``mod_zero_commit``, proof ``inv1_count``
   * - 58
     - A runt skip was read as not judged, so the runt table stuck at a carry
       of -168 with no pulse.
     - medium
     - A window start with E low and no rise is judged, as before.
     - ``mod_runt``, ``mod_add_then_zero``
   * - 59
     - A boost in force from the cycle after an ``x = 0`` commit had two
       readings: the committed fall happens, or the code stays loaded.
     - medium
     - The committed fall happens, and the boost raises the phase again.
     - ``mod_zero_commit``
   * - 60
     - For a limited ``kc = 0`` while the command has k of 1 or more, the
       phase that must rise at the next window start was either D + 1 or
       D + 2.
     - low
     - ``rel`` is counted from E for every candidate, so it is D + 1.
     - proof ``inv1_count``
   * - 61
     - Once a period or once a rotation: with a trim of +3, phase 0 had two
       strobes in one period and none in the next.
     - medium
     - A phase's rotation runs from the start of the window two after its
       own, and every designated fall lies in it.
     - ``mod_zero_dither``, proof ``inv2_designation``

Limit, runt carry and run rules review
--------------------------------------

Three changes of the modulator were reviewed together from their changed
specification, while their RTL was written, by a reviewer who had the
requirements and the changed modulator and interface documents only: the limit event and the fall at the maximum on-time with the
window carry of hm_sdq, the edge phase held at a fallen head with rises again
after a designated fall, and the lazy head that lets the commands on the two
sides of every MSB boundary above k = 1 share their rises. The reviewer also
worked the cases with no fault listed below the table. Rows 62 to 72 are the
findings. Row 73 is a limit found while testing the lazy head, and row 74 a
regression that the unit tests found after the review.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 62
     - 8 phases, 5000 in window w - 1, then 500 taken so that its first
       decision is the last cycle of w - 1, then 3000 one slot later. The
       head of window w falls in its first cycle, no hold follows because
       the fall was decided in w - 1, and the step to k = 1 raises it again,
       so it gets a second designated fall in its rotation.
     - high
     - The hold belongs to the window in which the head's fall is in force,
       so a fall decided in the last cycle of a window holds E through the
       next one.
     - ``mod_head_carry_16``, ``mod_head_carry_8``, ``mod_head_carry_4``
   * - 63
     - 16 phases, ``max_on`` 500, a step into k = N - 1 behind a fallen head.
       D reaches ``max_on`` inside its own window, where hm_lsb decided no
       fall at k = N - 1, so the cut was a run fall and the window was never
       judged.
     - medium
     - hm_lsb decides E's maximum on-time cut as its designated fall at
       every k, and the window is judged there.
     - ``mod_cut_top_16``, ``mod_cut_top_4``
   * - 64
     - The timing table of a report put the new carry on ``cmd_duty_o`` and
       in hm_lsb one cycle early.
     - low
     - Table corrected to the cycles of the window carry.
     - tb_sdq (cycle model of every command), proof ``inv4_requant``
   * - 65
     - ``DUTY`` also changes three cycles after a period start that changes
       the duty limit, and when ``run_i`` falls, which the text did not say.
     - low
     - The ``DUTY`` rules list every kind of cycle in which it changes.
     - ``top_runt_max_on`` and the tb_top scoreboard
   * - 66
     - k = 1, 1064 after 1044 with trims of +50 before D and -48 on the
       head. ``h`` was 0, D's fall was committed to the next window start,
       so E never fell in the window, the head never rose and the next
       phase had no pulse in its rotation.
     - high
     - ``h`` is at least 1, so a waiting head rises in the last cycle of its
       window at the latest.
     - ``mod_head_trim``
   * - 67
     - A dither held by a transient loses N / 2 times the span of the two
       commands a period (40 fine steps for 2048 and 2043), not N / 2 fine
       steps as the limitation said.
     - low
     - Bound corrected in Known limitations. The limitation itself went with
       the repair of row 73.
     - ``mod_cross16_2048``
   * - 68
     - "See Clips" in the modulator and interface documents named a section
       that did not exist.
     - low
     - The clip rules have their own heading.
     - Document only
   * - 69
     - The new head raised after the head's fall runs past ``T`` by about
       ``W - c0`` cycles for a step in cycle ``c0``, while the text said the
       raised phases fall short.
     - low
     - Text corrected.
     - ``top_kstep16``, ``top_kstep8``, ``top_kstep4``,
       ``mod_step_after_fall_16``
   * - 70
     - The lazy-head assertion did not say which head. At ``kc = N - 1`` the
       head at ``rel = N - 2`` rises at once, which its plain reading forbids.
     - low
     - The notes and the assertion name the head at ``rel = kc`` for
       ``kc`` up to N - 2.
     - Assertion ``mpm_lazy_head`` in every tb_mod test, ``mod_top_head``
   * - 71
     - A head committed at k = 0 becomes E after a step in the last cycle of
       the window and reaches ``max_on`` at its committed fall. The
       assertion on E's cut read false unless committed falls count.
     - low
     - The assertion and its text take committed falls as decided.
     - Assertion ``mpm_edge_cut_designated`` in every tb_mod test
   * - 72
     - The examples of the limits of invariant 1 were formal-size cases that
       read as full-size numbers.
     - low
     - Marked as formal-size examples.
     - Document only
   * - 73
     - A run start on 2047.5 at 16 phases with the duty valid in cycles 0 to
       5 of the slot: the head of every second window rises before that
       window's command arrives, reaches ``T`` of the lower command, falls on
       it and raises the next such head in the same cycle, so every period
       delivers 32,752 fine steps for 32,760.
     - medium
     - Repaired by the requantizer step once a window (rows 75 to 81): every
       decision of a window sees its own base, so the falls that come before
       the window's duty are timed by its command.
     - ``mod_cross16_2048``, ``top_starts16_2048``
   * - 74
     - A one-LSB step up to a command whose ``L + t`` is a multiple of 32
       raises ``h`` by one, so every waiting head rises a cycle earlier and
       the first period after the step delivers up to k + 1 whole cycles
       more than ``N * d`` (12000 gives 192384 for 192000). Each pulse keeps
       its ``T``, and the later periods are exact.
     - medium
     - None yet. The lazy head ties each rise to ``L``, so a step across a
       multiple of 32 moves the rotation by a cycle. The check is kept at one
       fine step.
     - ``mod_edge_apply`` (known issue)

Cases worked with no fault: ``max_on`` below ``min_on`` at 4 phases with a
steady 189, the window carry at a skip, a runt pulse, one phase with slots 16
and 17, every change of the phase count and ``run_i`` falling, the runt
ceiling for ``P`` from 704 to 992, a tail's committed fall at ``max_on``,
steps to k = 1, 2, N - 2 and N - 1 after the head's fall at 16, 8 and 4
phases in the middle and in the last cycle of a window and back to k = 0,
two phases with no hold, a boost inside the hold, a shed or add at the next
period start, dithers at 2047/2048, 7167/7168, 14335/14336, 4095/4096 and
8191/8192 at every arrival cycle with trims up to 20, and 15359/15360.

Requantizer step and head hold review
-------------------------------------

Two changes of the modulator were reviewed from their changed specification,
by a reviewer who had the requirements and the modulator document only, and
reviewed again after the answers by a second reviewer with the same documents
and the first findings: the requantizer residue stepped once a window, so that
every decision of a window sees that window's base, and the head hold, which
keeps E high at its ``T`` at k from 2 to N - 2 until the head may rise. The
first review ran on a rule that stepped on the last duty of the window, and
the answer to its row 77 stepped on the judged command. The second review and
the invariant 4 proof found rows 82 and 83 in that rule, and the residue now
steps on the command in force at the step. Row 84 is a fault of the lazy head
that tests from a run start found before these changes.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 75
     - 16 phases at k = 13, ``run_i`` low for two slots and high again. The
       held duty was not cleared with the residue, so the first step after
       the restart brought back the duty from before the stop and raised 13
       phases before the compensator issued a duty.
     - high
     - The held input is cleared with the residue while ``run_i`` is low and
       is in the reset list.
     - ``sdq_run_fall``, ``sdq_reset``
   * - 76
     - 16 phases, 1023.5 with the duty accepted in the cycle in which ``J``
       changes. The delay of a step into k = 0 keyed on the absence of a
       duty, so every 1024 to 1023 window start became a run fall with its
       trim lost.
     - medium
     - The first command of a window is formed without a step into k = 0
       whatever duty arrives in that cycle, and the step is kept in the base.
     - ``sdq_duty_at_step``, ``mod_zero_requant``
   * - 77
     - 16 phases, a duty alternating 8007 and 8009 in cycle 20 at k = 0,
       with the head's fall in cycle 15. A residue stepped on the window's
       last duty was said to leave the delivered base out of the sum.
     - high
     - Answered first by the judged command's residue, which rows 82 and 83
       withdrew. The step takes the command in force, which is exact for a
       constant input. The fraction of a pulse decided on an earlier command
       of its window is listed as a limitation, and the case itself stays
       within the drift bound of ``mod_requant_noise``.
     - ``mod_requant_noise``, ``residue16_1024`` (top level)
   * - 78
     - The step identity was written with the base after the step and read
       false every second window at 2047.5.
     - low
     - Stated with the base before the step.
     - Assertion ``sdq_requant_exact`` in every test
   * - 79
     - Three statements did not match the rules: every decision sees the
       window's base (the delayed step is an exception), the delay happens
       where the base crosses ``2^(10 + s)`` (it is the command, carry
       included), and a 512-cycle period at k = 1.
     - low
     - Text corrected. The k = 1 statement went with row 81.
     - Document only
   * - 80
     - 16 phases, d = 3077 with trims of -15 and +40 three positions apart:
       the negative trim is delivered, because the next head with
       ``L + t >= 32`` rises before the last cycle, while the text said it
       is always clipped.
     - low
     - The clip is stated for a next head with ``h = 1``.
     - ``mod_head_hold``
   * - 81
     - 1108.5 and then a duty of 1023.5 in cycle 17 at 16 phases: the
       delayed step kept a late-risen D high at the window start, the k = 0
       head missed its only rise, and the window was never judged.
     - medium
     - At k = 1 the head rises at the window start, where it is E of k = 0,
       so both commands share that rise and the head of a step down is up.
     - ``mod_zero_requant``, ``top_starts16_1024``
   * - 82
     - 16 phases, a duty alternating 16384 and 16383 at the k = 0/1
       boundary. With the residue taken from the judged command, the pulse
       of the shared schedule that no window judges and the window judged
       with D low at its start put commands into the sum that the pins never
       carried, and the delivered on-time drifted up to 7.5 fine steps a
       period.
     - high
     - The residue steps on the command in force at the step, which keeps
       the drift of these cases within the bound of ``mod_requant_noise``.
     - ``mod_requant_noise``, ``residue16_1024`` (top level)
   * - 83
     - 4 phases, three duties in five cycles: a window judged in its last
       decisions was reported after its step, and its correction replaced a
       residue already formed into the next window's judged command, so the
       sum lost more than one LSB (a counterexample of the invariant 4 proof).
     - high
     - Withdrawn with row 82: no report takes part in the residue.
     - Proof ``inv4_requant``
   * - 84
     - 16 phases, a constant 3103 (k = 3, L = 31) from ``run_i`` rising in
       any cycle: the lazy head left chains of heads at several positions,
       which at ``L + t < 32`` never move, so each phase's on-time per period
       swung by up to a window (2335 to 3871 for 3103). At 7200 and 9300 the
       period totals were off as well.
     - high
     - The head hold brings every early chain back to ``rem_w = h`` within a
       rotation, at the cost of one clip each. At the duty limit that
       ``max_on`` sets E cannot be held, and a chain comes back only by
       ``(L + t) >> 5`` cycles every k windows (modulator document, Known
       limitations).
     - ``mod_run_start16_3103``, ``mod_run_start16_7200``,
       ``top_phase16_k3``, ``top_phase16_k9``

Cases worked with no fault: 2047.5, 7167.5 and 14335.5 at 16 phases and
4095.5 at 8 phases in steady state and from a run start; 1023.5 and 1023.25
at 16 phases with the duty in cycles 0, 8, 20 and 28 to 31; constant inputs
across 2048 at 16 and 8 phases and across 4096 at 4 phases; k = 3 from a run
start; steps inside one window from 7200 to 2100, 7200 to 7100, 2100 to 1100
and 15400 to 14400 and back; a shed from 16 to 8 phases at 7200 and an add
from 8 to 16 at 3112; steady trims at k = 3 and 15359/15360 with a trim of
-40; the residue bound and the sum; 2 phases and 1 phase, where neither the
delay nor the hold acts. Not worked in depth: runts and the carry bound, the
head hold after boosts, sheds and adds, the timing limits at their extremes
and the formal size beyond how the rules scale.

Repaired set review
-------------------

The change that replaced the search over other phase counts by the repaired
set was reviewed from its changed specification by a reviewer who had the
requirements and the modulator document only. The answers added the count
holds of E. Rows 91 to 93 were found after the review, by the modulator tests
with their strict count check and by the invariant 1 proof.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 85
     - 16 phases, ``min_on = 16``, 2528 (k = 2), then 5600 (k = 5) from
       cycle 28 of a window and 2528 again from cycle 2 of the next: the
       three phases raised by the step are inside their minimum on-time and
       E stays high before its ``T``, so four phases are high with k = 2,
       although E could fall.
     - high
     - E falls, and does not rise at a window start, while the stuck phases
       without it already number k + 1.
     - ``mod_on_recent_16``, ``mod_on_recent_8``, proof ``inv1_count``
   * - 86
     - The last window before a shed from 16 to 8 phases at k = 2: E falls at
       ``T`` with ``rem_w <= h`` while the head leaves the active set, and the
       head hold assertion, stated as "the head may rise", would fail.
     - medium
     - The assertion is stated as the head high or ``rem_w <= h``.
     - ``mod_shed_last_16`` with ``lsb_head_hold``
   * - 87
     - 8 phases, three run phases cut at ``max_on`` in the decision that also
       starts a limited stretch: the document asked for one ``limit`` pulse
       for each, which a one-bit event cannot give.
     - medium
     - One pulse a cycle, however many causes meet in it.
     - ``top_max_on_together`` (``CNT_LIMIT`` against the model)
   * - 88
     - Text kept the candidate search in the pipeline table and the known
       limitations, and gave two wordings of the phases that can be high.
     - low
     - Text corrected.
     - Document only
   * - 89
     - The causes of a rise before ``rem_w = h`` left out the repaired set,
       which raises the head of the next window early in case (b).
     - low
     - Text corrected.
     - Document only
   * - 90
     - Step 2 of the repaired set did not exclude E, and a committed fall and
       a stuck tail were not tied to cycle t+1.
     - low
     - Text corrected: a fall committed for t+1 is not stuck, and step 2
       leaves E out.
     - Document only
   * - 91
     - A shed from 4 phases to 1 at k = 2 armed: E falls at ``T`` in the last
       window while phase 0 is the only other phase that stays, so one phase
       is high for the rest of the period, although E could stay high to the
       period start.
     - high
     - E waits past ``T`` while the other phases that can be high cannot
       make k.
     - ``mod_shed``, ``mpm_inv1_count``
   * - 92
     - 4 phases after a boost that raised every phase: the phases are cut at
       ``max_on`` together at a window start whose D is low, and only E could
       rise, but E rises only at its own window start.
     - medium
     - Answered later by the count rise of E (see Count rise review).
     - ``top_count_rise_boost``, proof ``inv1_count``
   * - 93
     - 4 phases: the fall of E committed with ``x = 0`` lands while every
       other phase is inside ``min_off``, so no phase is high with k = 1.
     - medium
     - No change of the rules: a phase whose fall was committed in the cycle
       before is one that cannot be high, because its window was judged at
       the commit.
     - ``mod_small_commit_count``, proof ``inv1_count``

Cases worked with no fault: the two cases that led to the change, a shed from
16 to 8 phases at k = 4 and an add from 8 to 16 at 15400, a pending tail at
k = N - 1 with a cut, E's committed fall at a window start after k left 0,
k = 0, 1 and 2 phases, the head hold under a repaired set, invariant 2 (the
repaired set raises D only behind a fallen head at ``rel = N - 1``) and
invariant 3.

Count rise review
-----------------

The count rise of E, and the compares of the timers with the timing limits
made a cycle ahead, were reviewed from the changed modulator document by a
reviewer who had the requirements and that document only. The case that led
to the change (a shed to one phase after the head of the last window fell, and
a step to k = 1 whose new head leaves) and its 8-phase, 4-phase and 4-to-2
forms were worked with no fault.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 94
     - A shed from 8 phases to 4 armed, the head of the last window falls and
       a step to k = 4 raises it again by a count rise. At the period start
       it is D of its own window at 4 phases, and a fall timed from the count
       rise gives it a second designated fall and strobe in one rotation.
     - high
     - The pulse has no designated fall in the window of its own either,
       unless that window is at one or two phases, where a new rotation
       starts.
     - ``top_count_rise_8_to_4``
   * - 95
     - 2 phases at 8200: in the last cycle of a window the other phase's fall
       is committed, so the rise of D at the window start also met the count
       rise, and a pulse read as a count rise would get no designated fall.
     - high
     - A rise that the window-start rule gives is never a count rise.
     - ``mod_top_step``, ``mod_two_phase``
   * - 96
     - 4 phases: a count rise at the window start of a D that is low, or a
       fallen head raised again and high at the start of its own window, left
       the window judged at no point by the runt carry rules.
     - medium
     - Both windows are judged at their start, listed in Runt carry and
       Clips.
     - ``top_count_rise_boost``
   * - 97
     - A boost in the window of a count rise: the text did not say whether
       the pulse keeps its lack of a designated fall after the boost.
     - medium
     - A boost ends the count rise, as it ends the hold of E.
     - ``top_count_rise_boost_mid``
   * - 98
     - Sentences that still said E stays low after its fall, that a D low at
       its window start stays low, that E's cut at ``max_on`` is its
       designated fall, and "number k + 1" where at least k + 1 is meant.
     - low
     - Text corrected.
     - Document only
   * - 99
     - A compare made a cycle ahead for the off time of a phase whose fall
       with a fine code is decided in the same cycle must include that code,
       or the extra cycle of ``min_off`` is lost.
     - low
     - Stated in Run of high phases.
     - Proof ``inv3_timing``

A bounded proof of invariant 2 then found that a fallen head raised by a count
rise, D of the next window, lost its lack of a designated fall when k was 0 at
that window start and E moved to it only after a later step, so it had a
second designated fall in its rotation. The carry was keyed on D instead of
E, and the amended text was reviewed again by a reviewer with the
requirements and the document only.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 100
     - 4 phases at the formal size: the head of window 0 falls at k = 0, is
       raised by a count rise at k = 1, and k is 0 again at the start of
       window 1, where it is D but not E. Once k rises it is E, high, and
       had a second designated fall.
     - high
     - The carry follows the phase that is D of the next window, whatever
       k is at that start.
     - Proof ``inv2_designation`` (rotations), ``mod_count_rise_carried``
   * - 101
     - 16 phases, a shed to one phase armed, a fallen head raised by a count
       rise at full scale, then a command of 0: the pulse would stay high to
       the period start, against the rule that a command of 0 takes every
       phase down at once.
     - medium
     - A count-risen pulse also falls as a run fall at k = 0 once
       ``on1 >= min_on``.
     - ``top_count_rise_zero``, ``mod_count_rise_zero``
   * - 102
     - 4 phases: a carried count-risen pulse inside its minimum on-time at a
       window start with k = 0 keeps E from rising there, so the window is
       judged at its start and delivers nothing, and no clip is counted.
     - medium
     - No change of the rules in this release: the same happens to any phase
       held inside its minimum on-time at a k = 0 window start. Listed in the
       modulator's Known limitations.
     - None (listed)
   * - 103
     - A carried pulse dropped in the decision cycle of its window start: the
       three judgement rules of Runt carry did not say whether the window is
       judged there.
     - low
     - The rule reads E high in the decision cycle, also when hm_lsb drops
       the pulse there.
     - Document only
   * - 104
     - The rotation of Invariants checked was not defined across a change of
       the phase count, which the carry rule relies on.
     - low
     - A change of the phase count ends every rotation at that period start.
     - Document only
   * - 105
     - Five sentences still said that D is low at that start, that a window
       with E high at its start is judged at its fall, that every pulse gets
       a strobe, where a carry is delivered twice, and that a carried pulse
       always stays high through its own window.
     - low
     - Text corrected.
     - Document only


Spent phase review
------------------

The spent marks (a phase cut at ``max_on`` before its own window is not
raised again by the run in its rotation while other phases can make the
count) were reviewed from the changed modulator document by a reviewer who
had the requirements and that document only. The reviewer built a cycle model
of the run rules at zero trim with no shed, add or apply. With the marks
turned off it gave every figure of the reported defect. With them, the
reported cases at k from 1 to N - 2 were worked by hand or swept over the
cycle of the step: 4 phases at 8192, 16 phases at 3072, 5120 and 12288, 8
phases at 6144, and the moving chain at 10304, with no fault. About 2700
random runs of steps and boosts at 4, 8 and 16 phases broke no count or
timing limit outside the timing exceptions. Sheds and adds were read from the
text only.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 106
     - 4 phases, ``min_on = 4``, ``min_off = 0``, ``max_on = 384``, a step
       from 134 to 12288 (k = N - 1) after the head of the window fell: a
       committed tail fall, E's cut and a cut at distance 1 meet in one
       cycle, step 4 raises the spent phase, and it pulses a second time in
       its rotation. The second whole period is about 4095 fine steps over
       ``N * d``. The same at 8 and 16 phases.
     - high
     - The D of the step window is a passed phase at the next window start.
       The count rise does not count it, so the fallen head rises there in
       its place and the passed phase falls (modulator notes, Run of high
       phases).
     - ``maxon_step4_top``, ``maxon_step8_top``, ``maxon_step16_top``,
       ``mod_maxon_passed``, ``top_passed16``, ``top_passed8``,
       ``top_passed4`` and their ``_off31`` and ``_on31`` forms
   * - 107
     - After a boost at the duty limit (4 phases, k = 1 and k = 2; 8 phases,
       k = 6) every free phase can be spent, so step 4 or a count rise raises
       a spent phase before its own window, and at 4 phases with
       ``min_off = 12`` and 8192 held the schedule keeps every pulse ending
       at a cut with no designated fall.
     - medium
     - Not repaired. No legal count avoids the rise, and the schedule
       delivers ``N * d``. Listed in Known limitations.
     - ``maxon_boost4``, ``maxon_boost16_k3`` (from the second whole period
       after the boost)
   * - 108
     - The example at 4 phases and 8192 said that no phase pulses twice in
       its rotation. From the second cut on, step 4 raises the spent phase
       after its own window, in the same rotation.
     - low
     - Text corrected, with the counter growth per period.
     - ``maxon_step4``, ``mod_maxon_spent``
   * - 109
     - A spent phase rises again as the E of k = 0 at the start of window
       p - 1, not at its own window start, and that is a second pulse in its
       rotation.
     - low
     - Text corrected and listed.
     - Document only
   * - 110
     - The periods that hold a move of an early chain are short, and the
       periods after them deliver exactly ``N * d``, so the cycles moved are
       not made up later, as the text had said.
     - low
     - Text corrected in the modulator document and the README.
     - ``maxon_chain16_k10``
   * - 111
     - At k = N - 1 from a run start at the duty limit (4 phases, 12288,
       ``max_on = 384``) the first period is not ``N * d``: the phases that
       rise together do not all reach ``T`` in it.
     - low
     - Text limited to the periods after the first.
     - Document only

Passed phase review
-------------------

The passed phase at k = N - 1 (the D of the window of a step from k = 0 after
the head's fall, which gives way at the next window start to the fallen head
raised by a count rise) was reviewed from the changed modulator document. The
reviewer added the rule to the cycle model of the spent phase review, with a
switch back to the old rules, at zero trim with whole-LSB commands. A step
from 134 to the duty limit at every cycle of two periods, at 4, 8 and 16
phases with ``min_on = 4`` and ``min_off = 0`` (3072 cases), met every
criterion from the second whole period after the step. The passed phase
occurred in 2792 of them, and the new D always rose. ``min_on`` of 1, 8 and
20, steps to 12288 from twelve other commands at 4 phases, steps out of
k = N - 1 at every delay over three windows of the exchange, targets just
below the duty limit and run starts at it passed as well. Below the duty
limit no period was over ``N * d``, and the short periods of moving chains
were those of the old rules. The worked example at 4 phases and 12288 was
checked cycle by cycle. Sweeps of ``min_off``, 1200 random runs of a boost,
a step to k = 0 and a step back, and 1500 random single steps found the faults
below. Sheds, adds and applies were not modelled.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 112
     - 16 phases, ``min_on = 4``, ``min_off = 31``, ``max_on = 480``, a step
       from 134 to 15360 in cycle 10 of slot 1: the fallen head is inside
       ``min_off`` at the next window start and cannot rise, so the passed
       phase stays high and is cut at ``max_on`` before its own window in the
       cycle of E's cut (spent, two clips). The count is 13 and 14 at k = 15
       for 31 cycles, and the next two whole periods are 1568 and 608 fine
       steps short. From 134 at 16 phases 405 of 512 step points are short
       with ``min_off`` of 28 to 31, from 600, 60 of 128 with ``min_off`` of
       16 and up, and at 8 and 4 phases 28 and 18 of 512 with ``min_off`` of
       8 or 31. None is over ``N * d``. The text said only that the pulse is
       longer than ``T``.
     - high
     - Not repaired in this tree. Listed in Known limitations, and Run of
       high phases corrected.
     - ``maxon_step16_off31_top`` (a known issue), ``maxon_step4_off8_top``
       (passes, because the 4-phase case was not reached on this tree)
   * - 113
     - 4 phases, ``min_on = 3``, ``min_off = 0``, ``max_on = 384``, 12288
       held, a boost of 400 cycles, and two periods later 134 and 12288
       again: the new D is spent, so no phase is passed. The phase at
       ``rel = N - 1`` is cut before its own window, step 4 raises it again,
       and a period delivers 3487 fine steps over ``N * d``. Of the 1200
       random runs, 173 met a spent new D, 9 a second pulse after a cut and 4
       a period over ``N * d``. The change had dropped the limitation that
       described this.
     - high
     - Not repaired in this tree. Listed in Known limitations.
     - ``maxon_boost_step4`` (known issue)
   * - 114
     - 4 phases at the duty limit with a boost of 400 cycles: the new rule
       changes no boost outcome, and a phase cut before its own window
       pulses again in its rotation in 206 of 2880 cases at k = 3 and 932 of
       2880 at k = 2. At k = 3 with ``min_on = 3``, ``min_off = 0`` and
       ``max_on = 384`` phase 4 is cut in the last cycle before its window
       and rises again at its start by a count rise as a spent E, for 128
       cycles.
     - high
     - Not repaired in this tree. Listed in Known limitations with the
       reason: in the cycle of the cut every count allowed raises a phase
       that has pulsed.
     - ``maxon_boost4_k3`` (known issue)
   * - 115
     - Known limitations said that the new D pulses twice in its rotation.
       The passed phase does as well, as the head at k = 0 of the window
       before the step and again from the step.
     - low
     - Text corrected.
     - Document only
   * - 116
     - Clips said that the phase at ``rel = N - 1`` falls at the next window
       start. That holds only when the new D rises there, and a passed phase
       still inside its minimum on-time falls when that ends (16 phases, a
       step in cycle 28 of slot 13). The sentence on the new head at
       ``rel = k`` holds only for k up to N - 2.
     - low
     - Text corrected.
     - Document only
   * - 117
     - Clips said that every phase the step raises is a clip. At the duty
       limit a phase that reaches exactly ``max_on`` as E's cut or with a
       committed tail fall is not, and at 4 phases and 12288 the only clips
       after the step are the two falls of the exchange.
     - low
     - Text corrected.
     - Document only
