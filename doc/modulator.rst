Modulator
=========

The modulator turns the 18-bit duty from the compensator into phase states and
one fine edge per window. It has three units:

- hm_sdq requantizes the duty to the 14-bit command and keeps the runt carry of
  every carry slot,
- hm_lsb holds the in-slot counter, prepares the designated phase's fall time
  with its trim, decides the designated rise and fall, drives the fine-delay
  port and reports each judged window back to hm_sdq,
- hm_mpm holds the slot index and the time base, splits the command by the
  phase count, keeps the run of high phases and the per-phase timers, and
  enforces the timing limits.

Throughout this note, N is the phase count in force, ``s = 4 - log2(N)`` the
shed depth, a window is ``2^s`` slots and ``W = 32 * 2^s`` cycles long, and a
fine step is 1/32 of a cycle. "Decided in cycle t" means that the decision is
made from the registers of cycle t and is seen on ``pwm_o`` in cycle t+1. The
numbers are those of the full-size block. The formal size (``HM_SMALL``) has 4
phases, 4 cycles a slot and 4 fine steps a cycle, and every rule below scales
with ``NUM_PHASES``, ``SLOT_BITS`` and ``FINE_BITS``.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 14 10 56

   * - Stage
     - Cycles
     - Work
   * - hm_sdq
     - 1
     - Requantize, add the carry of the window judged three cycles later,
       clamp to the duty limit.
   * - hm_lsb
     - 1
     - Split the command, add the trim of the phase designated two cycles
       later, legalize the fall time, decide the runt skip.
   * - hm_mpm
     - 1
     - Designated rise and fall, the feasible phase count, phase states into
       ``pwm_o``, and the fine-port and report registers of hm_lsb.

A ``duty_valid_i`` in cycle t gives the new command on ``cmd_duty_o`` in cycle
t+1, in the hm_lsb registers in cycle t+2, and in ``pwm_o`` in cycle t+3.
hm_prot adds its pin register, so the pins follow in cycle t+4. A change of k
therefore reaches the pins in the slot in which the command is applied when the
command arrives before cycle 28 of the slot.

Ports
-----

Every unit has ``clk_i``, ``rst_ni``, ``run_i`` and ``cfg_i``
(``hm_pkg::mod_cfg_t``). Types are those of ``hm_pkg``. The ports between
hm_lsb and hm_mpm are internal to the modulator and carry the quantities named
in the rules below.

.. list-table::
   :header-rows: 1
   :widths: 12 26 6 16 40

   * - Unit
     - Port
     - Dir
     - Type
     - Meaning
   * - hm_sdq
     - ``tb_i``
     - in
     - ``timebase_t``
     - For the one-duty-a-slot rule.
   * - hm_sdq
     - ``duty_valid_i``, ``duty_i``
     - in
     - 1, ``comp_duty_t``
     - Duty from the compensator, 1/16 fine step per LSB.
   * - hm_sdq
     - ``des_phase_i``
     - in
     - ``phase_idx_t``
     - Phase designated three cycles later (from hm_mpm).
   * - hm_sdq
     - ``report_valid_i``, ``report_slot_i``
     - in
     - 1, ``carry_slot_t``
     - One window judged, and the carry slot of its judged command (from
       hm_lsb).
   * - hm_sdq
     - ``report_served_i``, ``report_adjust_i``
     - in
     - ``carry_t``
     - Carry contained in the judged command, and the runt adjustment.
   * - hm_sdq
     - ``cmd_duty_o``, ``cmd_served_o``, ``cmd_slot_o``
     - out
     - ``duty_t``, ``carry_t``, ``carry_slot_t``
     - Command in force, the carry it contains and that carry's slot,
       registered. hm_lsb returns the slot with the report.
   * - hm_mpm
     - ``boost_i``
     - in
     - 1
     - Boost level from the compensator.
   * - hm_mpm
     - ``tb_o``
     - out
     - ``timebase_t``
     - Time base for every unit.
   * - hm_mpm
     - ``pwm_o``
     - out
     - ``phase_mask_t``
     - Phase states, registered. hm_prot registers them into the pins.
   * - hm_mpm
     - ``active_o``
     - out
     - ``phase_mask_t``
     - Active set in force.
   * - hm_mpm
     - ``evt_o``
     - out
     - ``mod_evt_t``
     - Runt, limit and clip pulses, registered, and the command in force.
   * - hm_lsb
     - ``trim_i``
     - in
     - ``NUM_PHASES`` x ``TRIM_BITS``
     - Signed trims in whole fine steps, from hm_prot.
   * - hm_lsb
     - ``hold_i``
     - in
     - ``phase_mask_t``
     - Phases that hm_prot holds low or tri-stated in the pin state it loads
       at the end of the same cycle, from the same cycle (combinational from
       its next state). No strobe for them.
   * - hm_lsb
     - ``fine_strobe_o``, ``fine_phase_o``, ``fine_code_o``
     - out
     - 1, ``phase_idx_t``, ``FINE_BITS``
     - Fine-delay port, registered, straight to the top outputs. The code is
       never 0 with a strobe.

Time base
---------

hm_lsb counts ``cycle`` from 0 to 31 and hm_mpm counts ``slot`` from 0 to 15
when ``cycle`` is 31. Both run from reset whatever ``run_i``. ``tb_o`` is formed
from these two registers and the phase count in force:
``window_start`` is cycle 0 of a slot whose low ``s`` bits are 0, and
``last_window_start`` is cycle 0 of slot ``16 - 2^s``.

The designated phase in a slot is the slot index with its low ``s`` bits
cleared. Phase p has rotation position ``p >> s``, so position r is designated
in window r, and a phase's place in the period does not move when phases are
shed.

The phase count in force is ``cfg_i.nph``, which hm_regs changes at the edge
that starts a ``period_start`` cycle. A decision made in the last cycle of a
period uses ``cfg_i.nph_next`` while ``cfg_i.apply_armed`` is high, so the new
count governs the ``period_start`` cycle. The look-ahead positions (two and
three cycles later) use the same rule. The limits ``min_on``, ``min_off`` and
``max_on`` are taken as they are in the decision cycle.

Requantizer (hm_sdq)
--------------------

hm_sdq holds a 4-bit residue ``res``, the requantized input ``base`` of the last
accepted duty, and a bank of 18 signed runt carries ``c[j]``, one per carry
slot. ``P = min(max(min_on, 1), max_on) * 32`` is the minimum pulse in fine
steps and ``lim`` is ``duty_limit >> 4``. hm_sdq accepts the first
``duty_valid_i`` of each slot. A second one in the same slot is ignored and its
duty is lost, which is harmless because the compensator issues one a slot.

Every window is judged against the carry of one slot, its carry slot:

- At 2 or more phases the carry slot is the designated phase, 0 to 15.
- At one phase it is 16 in even periods and 17 in odd periods. hm_sdq counts
  periods from reset, whatever ``run_i``, and the first period after reset is
  even.

Slots 16 and 17 are never judged in two consecutive windows, which the runt
carry needs (see Runt carry). A phase that is shed keeps its carry until it is
active again, and slots 16 and 17 likewise keep theirs while the count is above
one.

In every cycle, with ``J`` the carry slot of the window judged three cycles
later, taken at the phase count and in the period of that cycle by the
look-ahead rule of the time base:

- on an accepted duty ``u``: ``base = (u + res) >> 4`` and
  ``res' = (u + res) mod 16``, otherwise both are kept,
- ``q = base + c[J]`` and ``cmd = clamp(q, 0, lim)``,
- ``served = cmd - min(base, lim)``,
- ``cmd_slot = J``.

``cmd``, ``served`` and ``cmd_slot`` are registered together onto
``cmd_duty_o``, ``cmd_served_o`` and ``cmd_slot_o``. So the command in force
always contains the carry of the window that will be judged against it, and
the command changes at the window boundaries even when no duty arrives. hm_lsb
keeps ``cmd_slot`` with the command it prepares, and a report names the slot of
the judged command, not the designated phase. A carry changes only on a report:

``c[report_slot]' = c[report_slot] - report_served - report_adjust``.

Every report therefore settles exactly the carry that its judged command
contained, whatever the phase count or the pipeline latency.

A command does not consume the carry, because a window at fewer than 16 phases
holds several commands and delivers one designated pulse. The carry is paid
once per window, when the pulse is judged. A clamped command leaves the part of
the carry it could not hold in the carry, because ``served`` is only what the
command contained. An input above the limit is clipped to the limit before the
carry is counted, and its excess is dropped. The compensator already clamps to
the same limit, so this happens only in the cycles after a change of the limit.
The adder is 20 bits signed (``u + res + 16 * c``), so nothing wraps. While
``run_i`` is low the residue, every carry, the base and the command are 0.

Properties, asserted in hm_sdq:

- ``res < 16`` in every cycle (invariant 4),
- ``|c[j]| <= P`` for every slot, with ``P`` the largest minimum pulse of
  the last three cycles since every carry was last 0,
- on each report, ``c' = c - served - adjust`` for the reported slot. Over any
  run, the requantized inputs of the judged windows equal the on-time delivered
  plus the change in the carries, and every accepted duty satisfies
  ``u + res = 16 * base + res'``.

Designated fall time
--------------------

hm_lsb prepares the fall time ``T`` of the phase designated two cycles later, so
the add and the clamps are registered before the compare. ``d`` is the command,
``k = d >> (10 + s)``, ``L = d mod 2^(10 + s)`` and ``t`` the designated
phase's trim.

.. list-table::
   :header-rows: 1
   :widths: 26 16 38

   * - Case
     - Mode
     - Fall time ``T`` (fine steps)
   * - k = 0, d = 0
     - none
     - 0. D does not rise, and falls at once if high.
   * - k = 0, 0 < d < P
     - runt
     - ``P``, no trim. D rises only if ``d >= P / 2``.
   * - k = 0, d >= P
     - normal
     - ``min(max(d + t, P), 32 * max_on)``
   * - k >= 1
     - normal
     - ``min(max(d + t, 0), 32 * max_on)``

``Tc = T >> 5`` and ``Tf = T mod 32``. D's on timer ``on`` counts cycles since
its rise (0 in the rise cycle). In decision cycle t, with ``on1 = on + 1`` and
``rem`` the cycles from t+1 to the next window start and
``need = max(min_off, 1)``, the top rule is in force at k = N - 1, where D is
also the next window's head:

- D falls in cycle t+1 when it is high, ``on1 >= min_on`` and either
  ``on1 >= Tc`` or (the top rule is in force and ``rem <= need``). The code
  is ``Tf`` when ``on1 = Tc``, under the top rule only when ``rem > min_off``.
  Under the top rule with ``min_off = 0``, a fall forced by ``rem <= need``
  while ``on1 < Tc`` carries code 31. Every other fall carries code 0. A fall
  at ``on1 >= max_on`` carries no code, because ``T`` was prepared before a
  period start that may have lowered ``max_on``.
- When t+1 is the last cycle of D's window, D is high, does not fall in t+1,
  the top rule is not in force and ``on + 2 >= min_on``, the fall is committed
  to the next window start (extended fall). The code is 0 when
  ``on + 2 >= max_on``, otherwise ``Tf`` when ``on + 2 = Tc``, 31 when ``Tc``
  is later, and 0 when it is earlier. The strobe goes out in cycle t+1, and
  the fall happens whatever command arrives in t+1.
- D rises at its window start when it is low, its off time allows, no boost is
  on, and either k >= 1, or k = 0 in normal mode, or k = 0 in runt mode with
  ``d >= P / 2``. D never rises elsewhere in its window.

A designated fall that is not at ``T`` is a clip. Every clip raises
``evt_o.clip`` once and none is carried. The cases are:

- ``d + t`` below ``P`` at k = 0 (raised to ``P``) or above ``32 * max_on``,
- a fall due before the window start after k changed (it happens at once),
- a fall later than 31 fine steps past the window end (placed there, code 31),
- under the top rule, a fall due later than ``need`` cycles before the
  window end,
- a D still inside its minimum on-time after a decrease, which falls when that
  expires.

With zero trim, a command on an MSB boundary (L = 0, k >= 1) gives ``Tf = 0``
and a fall exactly at the window start, with no strobe.

At k = N - 1 the head is D itself and rises at the window start, so D must be
low before its window ends. With ``min_off`` of 1 or more the latest fall is
``min_off`` cycles before the window end with code 0, which at 16 phases gives
at most ``(512 - min_off) * 32`` fine steps, the duty limit. With
``min_off = 0`` the latest fall is in the last cycle of the window with code
31, and D rises again in the next cycle. The count at the pins stays legal
because a phase is low in the cycle of its coarse fall, and the off time after
the delay line is ``1 - code / 32`` of a cycle. Every command up to the duty
limit of 16383 is then delivered, including d from 16353 to 16383 (L from 993
to 1023 at k = 15).

A command of 15360 (k = 15, L = 0) is delivered exactly in steady state. The
first period after a step into k = N - 1 from below is not. The phases raised
at k = N - 2 are low in the window after their designated one, and at
k = N - 1 they must be low in their designated window instead. Each phase
then either skips a low window, when D falls at ``T`` inside its window and
rises at once as the head (about 32 cycles more per phase), or is cut at the
window end before reaching ``T``. The size and sign depend on where the step
meets the rotation. The first case is what the unit test ``top_step`` sees
(15359 to 15360: 15345 fine steps more than ``16 * d`` over the first period).
The second is what the top-level sweep sees: 15 fine steps short, one for each
phase raised at k = N - 2, which reaches 479 cycles and 31 fine steps by the
end of its window.

Fine port
---------

The strobe of a fall in cycle t+1 is registered with that fall, so it is on the
port in cycle t+1 and the pin falls in cycle t+2. The strobe of an extended
fall is on the port in the last cycle of the window, one cycle before the
coarse fall. When an extended fall and the new designated phase's fall land in
the same cycle, their strobes are therefore one cycle apart, and the port never
carries two strobes in one cycle. No strobe is issued for a code of 0 or for a
phase whose ``hold_i`` bit is set in the decision cycle. The off timer of a
phase whose fall carried a strobe starts one cycle later, and a fall whose
strobe was dropped for ``hold_i`` counts as a fall without a code.

``hold_i`` comes from hm_prot's next pin state in the same cycle, so no strobe
reaches the port in a cycle whose pin state holds the phase. While an enabled
fault is in force every bit is set. For a stage fault sampled by the first
synchronizer flop at the edge that ends cycle c, ``hold_i`` is all ones from
cycle c+2, the pins are tri-stated from cycle c+3, and the port carries no
strobe from cycle c+3 until the fault is cleared. A strobe on the port in
cycle c+2 belongs to a fall of ``pwm_o`` in the same cycle, and the pin
register takes that phase low (or tri-states it) in cycle c+3, which spends
the code. No code is left loaded in the delay line across a fault.

Run of high phases
------------------

With ``rel(p) = ((p - D) mod 16) >> s`` the rotation distance of an active
phase from the designated one, the steady state of a window at k is:

- D (``rel = 0``) is high until its fall,
- ``rel`` from 1 to k - 1 is high,
- the head, ``rel = k``, rose at the window start,
- every other phase is low.

At each window start D advances by one and the phase after the old head rises
as the new head. The count of high phases is k + 1 before D falls and k after,
and the designated fall is the only fine edge in a window.

In decision cycle t hm_mpm builds, for every candidate ``kc`` from 0 to N - 1,
the set of phases it wants high in t+1:

- D if it stays high (it is high and does not fall, or it rises),
- every phase with ``rel`` from 1 to ``kc - 1``,
- the head ``rel = kc`` (a phase other than D) when it is already high, when
  D is low in t+1, when t+1 is a window start and D was high in t (D carries
  over), when ``kc = N - 1``, or when ``rem_w <= L >> 5``. Here ``rem_w`` is
  the number of cycles from t+1 to the next window start (1 in the last cycle
  of a window, up to ``W``), and L is the LSB field of the command held by
  hm_lsb in cycle t, split at the phase count of t+1,
- the phase at ``rel = kc + 1`` when it is high, D is low in t+1, ``kc >= 1``
  or the command is not 0, and the count so far is at most ``kc``,
- every high phase that cannot fall because its on time in t+1 would be below
  ``min_on``.

So on an increase of k inside a window while D is still high, only the
positions ``rel`` from 1 to ``kc - 1`` rise at once, and the new head waits
until ``rem_w <= L >> 5`` or until D falls (at ``kc = N - 1`` it rises at
once, as described with the designated fall). With zero trim, a head raised at
``rem_w = L >> 5`` reaches ``kc * W + (L >> 5)`` cycles, which is ``Tc``, at
the end of its designated window and falls there as an extended fall with
``Tf``, so its on-time is exactly ``T``. A head raised at once would reach
``T`` earlier and fall inside its window, and when the requantizer dithers k
back within the window it would stay high until the next window start (the
decrease rule keeps it), delivering on-time that the command did not ask for.
Raising it lazily keeps the delivered on-time equal to the command, which
matters at 16 phases where the normal operating point dithers between
d = 1023 and 1024. Examples at zero trim:

- 16 phases, duty 16372 (1023.25), command 1023 to 1024 (k = 1, L = 0) in
  slot 4 while D = 4 is high. ``L >> 5 = 0``, so phase 5 does not rise before
  D falls, and ``pwm_o`` stays 0x0010 while D is high.
- Command 1000 to 11534 (k = 11, L = 270) while D is high. Positions ``rel``
  1 to 10 rise at once, and ``rel`` 11 rises at ``rem_w = 8``.
- Adding 8 to 16 phases with d = 1500 (k = 1, L = 476). D = 0 is high at the
  period start, and phase 1 rises at ``rem_w = 14``, which is cycle 18 on
  ``pwm_o`` and cycle 19 at the pins.

The count stays legal in every cycle. For the applied ``kc`` the set holds
``kc - 1`` positions, D and the head. While D is high and the head waits the
count is ``kc``, once the head is up it is ``kc + 1``, and when D is low the
head rises at once and the kept phase at ``rel = kc + 1`` joins only while the
count is at most ``kc``. Stuck phases are counted, and a candidate whose count
exceeds ``kc + 1`` is not feasible.

A candidate is feasible when every rise it needs meets the minimum off-time in
t+1, its count is at most ``kc + 1``, and the head it leaves low can rise at the
next window start. A head that falls in t+1 needs ``rem >= min_off`` (one more
when its fall carried a strobe), and a low head needs its off time at the next
window start to reach ``min_off``. At ``kc = N - 1`` the phase at
``rel = kc + 1``, the next window's head, is D itself. In
the last window before an armed shed, a phase that leaves the active set may
not rise.

hm_mpm applies the command's own k when it is feasible. Otherwise it takes the
nearest feasible candidate below k when k is at least the k applied in the
cycle before, and above k when it is lower, falling back to the other side.
When no candidate is feasible every phase other than D keeps its state, except
for a maximum on-time cut or a committed fall, and the applied k becomes the
number of phases high in t+1 less one (0 when none is high). Each stretch of
limited cycles raises ``evt_o.limit`` once. The known cases are the head
wrapping onto a D that fell late near k = N - 1, a low command inside the
minimum on-time after an add, an increase in the last window before a shed,
and ``max_on`` cuts after a boost.

The maximum on-time is a separate cut: a phase whose on time in t+1 would reach
``max_on`` falls, unless ``max_on`` is 512. With the duty limit only D reaches
it, where ``T`` already stops at ``32 * max_on``. Phases that a boost raised in
the same cycle reach it together. A cut phase is forced low, so every
candidate that wants it high is not feasible, and the applied k drops to a
candidate without it or to the count above. Invariant 1 therefore holds for
the applied k in every cycle outside boost, and the cut raises
``evt_o.limit``.

hm_mpm builds the candidate sets twice, for D high and for D low in t+1, and
the decision from hm_lsb picks one set at the end. The on timer holds ``on1``
(1 in the rise cycle), the off timer is compared with ``min_off - 1``, and the
timers are updated from the phase states of cycle t rather than t+1, since
each is read only while its phase is high or only while it is low. All of
this is for timing and changes no result.

Runt carry
----------

A runt window is one whose command, as hm_lsb holds it in the decision cycle,
has k = 0 and lies strictly between 0 and ``P``. ``P`` is taken with the limits
of the cycle in which hm_lsb registered the command, the cycle before the
decision. Each window is judged once, at the first of:

- D's fall, or the commit of an extended fall,
- the window start, when D does not rise there.

A boost can raise D after a start without a rise. Its later fall in the same
window is not judged again.

The report carries the carry slot of the judged command, ``served`` from the
judged command and ``adjust``:

.. list-table::
   :header-rows: 1
   :widths: 44 36

   * - Judged window
     - ``adjust``
   * - runt mode, D not risen at the window start
     - ``-d``
   * - runt mode at D's fall or commit
     - ``P - d``
   * - anything else, clips included
     - 0

The judged command is the one in force in the decision cycle, which contains
the carry of that window's slot. When k changes inside a window, the judgement
takes the command at the fall, and a clip that follows from it is counted and
not carried. Windows inside a boost and while ``run_i`` is low are not judged,
and the carries wait.

The rise at D's window start is decided in the cycle before it. In runt mode D
rises when ``d >= P >> 1`` and then falls at ``on1 = P >> 5``, that is after
exactly ``max(min_on, 1)`` cycles (or ``max_on`` when that is lower), with no
code and no trim. When ``d < P >> 1`` D stays low and the window is judged
there. The threshold is ``P >> 1`` in every window. It has no period count and
no dither, so a model needs no count of periods or windows.

Every slot j has its own carry ``c[j]``, changed only by a report that names
j. The timing, for a report decided in cycle t, is:

.. list-table::
   :header-rows: 1
   :widths: 16 60

   * - Cycle
     - Effect
   * - t+1
     - Report on ``report_valid_i`` with the slot, ``served`` and ``adjust``.
   * - t+2
     - ``c[j]`` holds ``c - served - adjust``.
   * - t+3
     - ``cmd_duty_o`` contains the new carry when j is the carry slot of the
       window of cycle t+5.
   * - t+4
     - hm_lsb holds that command, and a judgement decided in t+4 sees the new
       carry.
   * - t+5
     - ``evt_o.duty`` shows it.

Because ``cmd_duty_o`` in cycle u carries ``c`` of the slot of the window of
cycle u+2, the command held by hm_lsb in decision cycle t carries ``c`` of the
window of t+1, and ``evt_o.duty`` in cycle t carries ``c`` of the window of t.
It therefore changes inside a slot twice: when the window's own report lands,
and in the last cycles of the window, when it takes the carry of the next
window. The ``DUTY`` register reads ``evt_o.duty``.

Judgements of one slot
~~~~~~~~~~~~~~~~~~~~~~

A judgement decided in cycle t is first seen by a judgement decided in t+4. A
second judgement of the same carry in t+1 to t+3 would be decided on a command
without the first settlement, so the runt adjustment would be decided on a
stale command and the carry could leave its bound. With the carry slots above,
two judgements of one slot are always at least half a period plus one cycle
apart (257 cycles, 9 at the formal size):

- Phase p is designated in a window that starts at slot p of the period at
  every count, and a window at 2 or more phases lasts at most half a period,
  so at 2 or more phases a slot comes back no sooner than half a period after
  the end of its last window, also across a change of the count.
- At one phase a slot is used in every second period only, so its windows are
  at least a period apart.

If the carry slot were the designated phase at one phase as well, phase 0
would be judged in every window. Two windows of phase 0 also meet across a
change of the count from one phase, where the last window at one phase and the
first at the new count both designate phase 0. Under the top rule at one phase
D falls at the latest in the cycle with ``rem = need``, and the next window is
judged at its start when D skips, or one cycle later at its runt fall when D
pulses with ``min_on`` at most 1. The second judgement then follows the first
by ``need`` or ``need + 1`` cycles, which is within three cycles for
``min_off`` up to 3 (skip) or up to 2 (pulse).

This is reachable at the full size with its 512-cycle window. A command near
the duty limit keeps D high to the end of its window, and a runt ``d1`` that
reaches hm_lsb by the forced fall makes D fall at once as a runt extended to
``P``, with ``adjust = P - d1``. With ``min_on`` at most 1 and ``min_off`` at
most 2, a runt ``d2`` in the next window rises at the window start and is
judged a cycle later against a command without the first settlement. A carry
of 0 then ends at ``d1 + d2 - 2P``, beyond ``-P`` when ``d1 + d2 < P``. The two
extra slots remove the case for any latency below half a period.

Delivery of a runt carry
~~~~~~~~~~~~~~~~~~~~~~~~

A runt window leaves ``d - P`` in its carry when D pulses and ``d`` when it is
skipped, so with ``P`` unchanged every carry stays in ``[-P/2, P/2)``. The
carry is paid in the next window of its slot, one period later at 2 or more
phases and two periods later at one phase. A window judged in normal mode
settles its carry to 0, because ``served`` is the whole carry and ``adjust`` is
0, unless the command was clamped at ``lim``, which leaves ``q - lim`` in the
carry.

When the requantized input steps from a runt command to ``b`` and stays there,
a carry ``c`` is settled as follows:

- When ``b + c >= P`` (and ``b + c <= lim``), the first window of the slot is
  in normal mode. It delivers ``b + c`` at zero trim, and the carry is 0 after it.
- When ``P <= b`` and ``b + c < P``, the window is still a runt and D pulses
  (``b + c >= P/2``), delivering ``P``. The carry becomes ``c + b - P``, so it
  rises by ``b - P`` a window. After ``n = ceil((P - b - c) / (b - P))`` such
  windows the next one is in normal mode and settles it.
- At ``b = P`` a negative carry is never settled, but every window of its slot
  delivers exactly ``P = b``.

Every carry left by earlier runt commands is therefore 0 once each slot has
been judged once at a requantized input ``b`` with ``b + c[j] >= P`` for every
slot and no clamp. With ``P`` unchanged since the carries were 0 this holds for
every ``b`` from ``3P/2`` to ``lim - P/2``, and takes one period at 2 or more
phases. For ``b`` from ``P + 1`` to ``3P/2 - 1`` a carry can stay for up to ``n + 1``
windows of its slot, ``P/2`` of them at ``b = P + 1`` from ``c = -P/2`` (16
periods at 16 phases with ``P = 32``). Each of its runt windows delivers
``b - P`` less than ``b``.

A period delivers ``16 * b`` exactly when every window in it is judged with a
carry of 0, or at ``b = P`` with no carry above 0. At 16 phases with
``min_on`` of 0 or 1 (``P = 32``) this applies to d = 32 to 47 after a runt
command.

Example at 16 phases, ``min_on = 12`` (``P = 384``, threshold 192) and a
steady duty of 4800 (base 300), with every carry starting at 0. Each position
runs the same cycle of four periods:

.. list-table::
   :header-rows: 1
   :widths: 12 12 14 20 12

   * - ``c[j]``
     - Command
     - Mode
     - Pulse
     - New ``c[j]``
   * - 0
     - 300
     - runt
     - 12 cycles
     - -84
   * - -84
     - 216
     - runt
     - 12 cycles
     - -168
   * - -168
     - 132
     - runt
     - none (skip)
     - 132
   * - 132
     - 432
     - normal
     - 13.5 cycles
     - 0

The four pulses sum to 1200 fine steps, four times the command. In the
skipped window ``DUTY`` reads 132 in cycles 0 to 3 of its slot and 432 from
cycle 4, when the new carry reaches ``evt_o``.

Because every active phase has its own carry slot, each phase runs its own
first-order loop on the runt command, and every active phase takes its share.
With the threshold at ``P / 2`` a carry stays in ``[-P/2, P/2)``, so over any
run the delivered on-times of two phases differ by less than one minimum pulse
when their carries start equal. At one phase the two slots run two interleaved
loops, one on the even periods and one on the odd ones.

Boost, run and shedding
-----------------------

While a boost is in force every active phase is high. A low phase rises as soon
as its off time allows, and nothing falls except for the maximum on-time. No
window is judged and no strobe is issued.

A boost is in force while ``boost_i`` is high, except that a ``boost_i`` that
is high in any cycle in which ``run_i`` is low or the first rise after
``run_i`` rose still waits for a window start is ignored until it falls. hm_mpm
and hm_lsb keep the same gate. We ignore such a boost because the phases it
would raise together at the first window start could still be inside their
minimum on-time when it ends, and the count would then stay above k + 1 for
the command in force. A boost that starts in the window-start cycle itself is
in force.

When boost ends the rules above apply to the command in force. D is usually overdue and falls at once, so the phase at
``rel = k + 1`` stays high and nothing falls and rises again across the next
window start.

While ``run_i`` is low every phase is low, the registers of the hm_lsb stage
hold a command of 0, and nothing is judged. When ``run_i`` rises the first rise
waits for the next window start.

At a period start with a new phase count, phases that leave the active set fall
and hm_prot tri-states them. Phases that join are low and rise by the rules
above. A shed phase keeps its carry until it is active again.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 14 60

   * - Field
     - Pulse
   * - ``runt``
     - One cycle for every report with a nonzero ``adjust``.
   * - ``limit``
     - One cycle when a stretch of limited cycles starts, and one for every
       maximum on-time cut of a phase other than D.
   * - ``clip``
     - One cycle for every designated fall not at ``T``.
   * - ``duty``
     - The command in force at the fall decision (level).

Reset
-----

Every register is reset: counters 0, phase states low, on timers 0, off timers
31, residue, carries, base and command 0, the fine port and the report idle,
and the first rise blocked until a window start.

Invariants checked
------------------

hm_mpm asserts in every cycle with ``run_i`` high, no boost in force in that
cycle or the one before, and the first window after ``run_i`` rose behind it:

- the count of high phases is ``kc`` or ``kc + 1`` for the applied ``kc``,
  with no other exception,
- the designated phase is fixed inside a window and moves by one position at
  every window start,
- a rise has an off time of at least ``min_off``, and a fall other than a shed
  or a maximum on-time cut has an on time of at least ``min_on``.

The unit testbench checks the same on ``pwm_o`` and, through its delay-line
model, the minimum off-time after the fine delay.

Verification
------------

The modulator testbench (dv/unit/tb_mod) runs the three units with a pin
register and a delay-line model that implements the contract of the
architecture, and flags a strobe whose phase does not fall within two cycles.
Expected on-times come from the fall-time rules above, computed in the
testbench. The requantizer testbench (dv/unit/tb_sdq) compares hm_sdq with a
cycle model of the rules above, driven by a report source that acts as the
edge generator at 16 phases.

.. list-table::
   :header-rows: 1
   :widths: 22 58

   * - Test
     - Checks
   * - steady, edge, edge_apply
     - Per-phase and total on-time over one period for fixed commands at 16
       phases, within one fine step, also over the first period after a step
       of one LSB. No strobe on MSB boundaries.
   * - trims
     - Trims at +63 and -64 and random trims against the clip rules.
   * - dither
     - Duties of 1023.25 to 1024.5 at 16 phases and 2047 to 2048.5 at 8: every
       phase within one fine step of the command, delivered duty monotonic.
   * - runt
     - ``min_on = 12``, d = 300, at 16 and 8 phases: every phase pulses, spread
       within one minimum pulse over 2N periods, total equal to the command.
   * - full_to_zero
     - Full scale to zero mid-slot: every phase falls at once except the one
       inside its minimum on-time, which falls when it expires.
   * - shed, shed_fine, shed_increase, late_apply
     - Shed and add through every count, a pending trimmed edge, an increase in
       the last window before a shed (limited), an apply set late.
   * - boost_end, k_to_top, decrease_window, add_then_zero, two_phase
     - The review cases of boost exit with ``min_off = 8``, k from 3 to 15
       after a late fall with ``min_off = 20``, decreases around a window
       start, a zero command after an add (limited) and the runt carry at
       ``min_on = 10``, and two phases with ``min_off = 16``.
   * - hold, random, random_reset, random_init
     - No strobe for a held phase. Random commands, limits, trims, boosts, run
       drops and applies, with reset in mid-traffic and from a random start
       state.
   * - top_edge
     - ``min_off = 0`` at 16 phases: commands from 15360 to 16383 delivered
       exactly per phase and in total, over the first period after a step of
       one LSB inside k = 15, and with trims of +40 and -40.
   * - top_step
     - ``min_off = 0``, a step from 15359 to 15360: total on-time over the
       first period. Fails (see the k = N - 1 rules).
   * - boost_enable
     - ``min_on = 31``, ``max_on = 40``, command 1000, a 32-cycle boost
       starting before the first window start after ``run_i`` rises, at it,
       and inside the first window: k or k + 1 phases high in every cycle for
       two periods after the boost, with k from the command.
   * - clip
     - 16 phases with zero trim, then trims of +63 and -64, then random trims:
       per-phase on-times, one clip event for every phase whose on-time differs
       from d plus its trim, and every strobe's code and count.
   * - top_head
     - 8, 4 and 2 phases, a step from k = N - 2 to N - 1 at cycle 10 of a
       window while D is high: the phase behind D is low before the step and
       every active phase is high in the step cycle.

Formal proofs
-------------

Invariants 1 to 4 are proved on the three units together at the formal size,
one proof per invariant in ``formal/``. The proofs share the environment
``formal/mod_env.sv``, which connects hm_sdq, hm_lsb and hm_mpm as in hm_top
and leaves the duty, boost, run, trims, holds and configuration free within
what the register file, the compensator and the balance integrator guarantee.
The verification notes (Formal proofs) list the assumptions and every
assertion. Invariant 5 is proved on hm_prot (``prot_inv5``).

.. list-table::
   :header-rows: 1
   :widths: 18 46 28

   * - Proof
     - Properties
     - Result
   * - inv1_count
     - ``k`` or ``k + 1`` phases high for the applied MSB field in every cycle
       decided while running and outside boost, with no other exemption.
     - Proved, unbounded (29 s).
   * - inv2_designation
     - Every active phase designated in exactly one window of each period, one
       judgement per window, and at most one strobe per window, on the
       designated phase.
     - Proved, unbounded (39 s).
   * - inv3_timing
     - ``min_off`` with the extra cycle after a fine fall, ``min_on`` except
       for a maximum on-time cut, and ``max_on`` including a fine code.
     - Proved, unbounded (132 s).
   * - inv4_requant
     - Residue under one LSB, every carry within ``P``, and conservation (the
       command and served-carry equations and the runt adjustment against the
       on-time measured on ``pwm_o``).
     - Bounded at 40 cycles. Fails at cycle 35 (172 s).

``inv4_requant`` is bounded because PDR does not converge on it in CI time. It
fails on the carry bound at one phase, where position 0 is judged in every
window. When a fall late in one window is followed by a runt fall in the first
cycle of the next, hm_lsb judges the second against a command it prepared
before the first report reached the carry, so the adjustment is counted twice
and the carry reaches ``-5`` with ``P = 4``. The verification notes give the
case cycle by cycle.

Maximum on-time below the minimum on-time
------------------------------------------

When ``max_on`` is set below ``min_on``, the maximum on-time wins. The minimum
pulse ``P`` is then ``max_on * 32``, so the duty limit stays at or above it and
the runt carry stays bounded, and a pulse is cut at ``max_on`` before its
minimum on-time.

A fall carries a code only when it happens at ``on1 < max_on`` (or, for an
extended fall, ``on + 2 < max_on``), so a pulse never exceeds ``max_on * 32``
fine steps after the delay line, whatever the code. A ``max_on`` lowered at a
period start is applied from that cycle's decision. A phase already high whose
on time in t+1 would reach the new limit is cut then, with no code, even
though its ``T`` was prepared with the old limit.

Known limitations
-----------------

- Commands below one cycle (d from 1 to 31 at 16 phases) cannot be met in one
  period. They are delivered through the runt carry and hold on average only.
- In the runt regime all phases that start with equal carries skip in the same
  periods, so the total on-time ripples at a fraction of the switching
  frequency.
- The feasibility check looks at the next window start at the phase count in
  force. Across a shed or add boundary the first window is not looked ahead.
- Trims do not act on runt windows.
- After an increase or a boost the head may rise late in its window and make
  an extended fall, so a positive trim on that one pulse can be clipped.
- A boost that starts before the first window start after ``run_i`` rises is
  ignored as a whole.
- After a boost, phases that rose together reach ``max_on`` together, and the
  applied k is limited below the command until the rotation has restored the
  run.
- The first period after a step into k = N - 1 from below does not deliver
  ``16 * d``, as described with the designated fall. Steady state is exact.
