Modulator
=========

The modulator turns the 18-bit duty from the compensator into phase states and
one fine edge per window. It has three units:

- hm_sdq requantizes the duty to the 14-bit command and keeps the runt carry of
  every carry slot,
- hm_lsb holds the in-slot counter, prepares the edge phase's fall time
  with its trim, decides the edge phase's rise and fall, drives the fine-delay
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
     - Requantize with the residue of the window judged three cycles later,
       add that window's carry, clamp to the duty limit, and a runt input
       below k = 1.
   * - hm_lsb
     - 1
     - Split the command, add the trim of the edge phase two cycles later,
       legalize the fall time, decide the runt skip.
   * - hm_mpm
     - 1
     - Designated rise and fall, the run set or the repaired set, phase states into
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
in the rules below. Only the drop of a count pulse is listed, because hm_mpm
counts that fall as a run fall although hm_lsb decides it.

Besides the limits in force, ``cfg_i`` carries the limits of the next cycle
(``min_on_ahead``, ``min_off_ahead`` and ``max_on_ahead``). They differ from
the limits in force only in the last cycle of a period at whose end an apply is
copied. A unit testbench that drives ``cfg_i`` must give them by the same rule.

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
     - Command in force, the carry it contains and that carry's slot. The
       command and the slot are registered, and the carry is formed from
       registers (see Requantizer). hm_lsb returns the slot with the report.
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
     - ``des_drop_o``
     - out
     - 1
     - E falls in the next cycle as a run fall (to hm_mpm). Its pulse
       started with a count rise and has no designated fall in the window,
       and either ``on1 >= min_on`` with the other stuck phases at least
       k + 1 or with k = 0, or the pulse reaches its maximum on-time. No
       strobe and no judgement.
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

hm_sdq holds the last accepted duty ``u``, a 4-bit residue ``res``, the
requantized input ``base``, and a bank of 18 signed runt carries ``c[j]``, one
per carry slot. ``P = min(max(min_on, 1), max_on) * 32`` is the minimum pulse
in fine steps and ``lim`` is ``duty_limit >> 4``. hm_sdq accepts the first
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

- ``base`` and ``res`` follow the residue rules below,
- ``h`` is the window carry, the value that ``c[J]`` had in the cycle in which
  ``J`` took its present value. It stays the same for as long as ``J`` does,
  which is to the end of the window because two consecutive windows never
  share a carry slot,
- ``q = min(base, lim) + h`` and ``cmd = clamp(q, 0, top)``. ``top`` is
  ``lim``, or ``min(lim, 32 * W - 1)`` when ``min(base, lim) < P`` (a runt
  input), with ``W`` the window length at the phase count of the window of
  ``J``,
- ``served = cmd - min(base, lim)``,
- ``cmd_slot = J``.

``cmd`` and ``cmd_slot`` are registered onto ``cmd_duty_o`` and
``cmd_slot_o``, and ``min(base, lim)`` is registered with them.
``cmd_served_o`` is the registered ``cmd`` minus the registered
``min(base, lim)``, and all three outputs change in the same cycle. The
command in force therefore always contains the residue and the carry of the
window that will be judged against it, and the command changes at the window
boundaries even when no duty arrives.

A window delivers one designated pulse, so the residue steps once a window.
hm_sdq keeps ``base = (u + res) >> 4`` in every cycle, with ``res`` the
residue of the window of ``J``, and every command carries
``r = (u + res) mod 16`` for the ``u`` it was formed from and the ``res`` of
its window. The residue rules are:

- In the cycle in which ``J`` takes a new value, ``res`` steps to the ``r`` of
  the command in force, ``(u + res) mod 16`` for the ``u`` held before that
  cycle.
- An accepted duty ``u'`` sets ``u = u'``, and ``res`` is kept (apart from a
  step in the same cycle, which the new base takes).

Every decision of a window, from the one in the last cycle of the window
before (which belongs to it, see Edge phase) to its last, sees the window's
own residue, with the one exception below, so a fall decided early in a window
is timed by that window's command. At 8 phases and fewer, where a window holds
several slots and several duties, a constant input gives the same command in
all of them. Between steps a new duty changes the command at once, which keeps
the latency of the Pipeline section. Summed over the steps of a run,
``u - 16 * base`` of the command in force at each step equals the residue, so
the bases that the steps settle average the inputs with an error below one LSB
(invariant 4), and a constant input is delivered exactly. A pulse decided on
an earlier command of its window is outside this sum (see Known limitations).

At four or more phases the command of the cycle in which ``J`` changes is
formed without the step when the step would take it from k of 1 or more to
k = 0 (k at the phase count of the window of ``J``), with or without a duty
accepted in that cycle. ``res`` and ``base`` still step there, so the command
of the next cycle has the step, and the command formed without it carries the
``r`` of the one with it. The decision in the last cycle of the window
before then sees the command before the step. That decision is where the D of
the schedule that k = 0 and k = 1 share falls at the window start (see Edge
phase and Examples), and it falls there on the command it rose under, as when
a duty arrives later in the window. E moves to the head from the window's first
cycle on. Without this the head would be E already in that decision, and D
would fall as a run fall without its code. A step changes the base by at most
one LSB, so this happens only where the command crosses ``2^(10 + s)``.

hm_lsb keeps ``cmd_slot`` with the command it prepares, and a report names the
slot of the judged command, not the designated phase. A carry changes only on a
report:

``c[report_slot]' = c[report_slot] - report_served - report_adjust``.

Every report therefore settles exactly the carry that its judged command
contained, whatever the phase count or the pipeline latency. The look-ahead
always sees a change of the count, because an apply is armed at the start of
the last window of a period, at least one slot (32 cycles) before the period
start that copies it.

The window carry keeps a judgement from changing the commands of its own
window. A window is judged once, and the run rules of its later cycles see the
command that the judgement saw, up to a new duty. The settled carry is first
contained in the next window of the slot, which starts at least half a period
after the judged window ends (see Judgements of one slot). Because a slot is
judged only in its own windows, the carry of a slot never changes between the
first command of its window and the judgement of that window.

The ceiling of ``32 * W - 1`` keeps the carry of a runt input from lifting its
command to k = 1. At four or more phases D of such a window has normally
pulsed already, as the head of the window before at k = 0, so a window at
k = 1 would be judged at its start and delivered by no pulse (see Clips). The
clamped window is in normal mode, delivers ``32 * W - 1`` and keeps the rest
of its carry, so the loop of the slot stays exact on average. The ceiling can
act only where ``3P/2`` exceeds ``32 * W``, which at the full size is 16
phases with ``P`` of 704 or more (``min_on`` and ``max_on`` of 22 or more).

A command does not consume the carry, because a window at fewer than 16 phases
holds several commands and delivers one designated pulse. The carry is paid
once per window, when the pulse is judged. A command clamped at ``top`` or at 0
serves only ``cmd - min(base, lim)`` and leaves the rest in the carry. An input
above the limit is clipped to the limit before the carry is added, so its
excess is dropped and never pays the carry. The compensator already clamps to
the same limit, so this happens only between a change of the limit and the
next duty. The adder is 20 bits signed (``u + res + 16 * c``), so nothing
wraps.

In a cycle with ``run_i`` low the held input ``u``, the residue, every carry,
the window carry, the base and the command are cleared at the end of the cycle,
so they read 0 from the next cycle on, and a report that arrives in that cycle
is dropped (the clear has priority). ``cmd_slot`` keeps following ``J`` while
``run_i`` is low, so the first window judged after ``run_i`` rises names its
own slot.

Properties, asserted in hm_sdq:

- ``res < 16`` in every cycle (invariant 4),
- ``res`` changes only in a step, and ``base = (u + res) >> 4`` in every
  cycle with ``run_i`` high in the cycle before,
- ``|c[j]| <= P`` for every slot, with ``P`` the largest minimum pulse in force
  from two cycles before the last cycle in which every carry was 0 up to the
  cycle before (the edge generator prepares a pulse two cycles ahead of its
  report),
- every command other than one formed without its step satisfies
  ``u + res = 16 * base + r`` for the values it was formed from, and a step
  sets ``res`` to the ``r`` of the command in force,
- on each report, ``c' = c - served - adjust`` for the reported slot, with no
  exception,
- ``h`` does not change from one cycle to the next while ``J`` stays the same
  and ``run_i`` is high in both.

The accounting of the delivered on-time holds per report only where the rules
give it: a runt window judged at the window start or at a fall at exactly
``P`` has ``adjust`` equal to the on-time delivered minus ``d``. Trimmed
windows, clips, boosts and the clear while ``run_i`` is low are outside it.

Edge phase
----------

The fall that hm_lsb decides in cycle t belongs to the edge phase ``E`` of that
cycle. With ``D`` the designated phase of cycle t+1 and k taken from the
command that hm_lsb holds in cycle t:

- ``E = D`` when k is 1 or more, or when N is 1 or 2,
- ``E = D + 1``, the active phase one position after D (the head of D's
  window), when k is 0 and N is 4 or more, in every mode (none, runt and
  normal).

At k = 0 with four or more phases, phase p therefore pulses in window p - 1,
the window before its own. It rises at the start of that window, where it
rises as the head at k = 1, and falls ``T`` after that rise. At k = 1 it rises
at the same window start and falls ``T`` after it, in its own window. Commands
on the two sides of the boundary between k = 0 and k = 1 share every rise and
differ only in the falls, as k = N - 2 and k = N - 1 do, so the requantizer
can dither k across that boundary in consecutive slots and no phase is taken
down before its edge. At two phases the boundary between k = 0 and k = 1 is
the one between k = N - 2 and k = N - 1 (see Run of high phases), and at one
phase k is always 0, so E is D at those counts.

E moves inside a window when k changes between 0 and 1 or more, and every
cycle takes the edge phase of its own command, with one exception at four or
more phases. Once hm_lsb has decided the head's fall (E's fall at k = 0, a
command of 0 included), the head stays E for the rest of the window in which
that fall is in force, whatever k the command takes. A decision belongs to
the window of the cycle after it, as E does. A fall in force in the first
cycle of a window therefore counts for that window: when the head of the
next window carried over and its fall is decided in the last cycle of the
window before, E is held at it for the whole of its window. A maximum on-time
cut that hm_lsb did not decide is a run fall and does not hold E. The hold
ends with the window (the decision for the next window start takes E from k
again), when a boost comes into force or when ``run_i`` falls. We hold E
there for two reasons:

- The fallen head is D of the next window, so the positions counted from it
  are those of the next window, and a step to k of 1 or more can raise the
  run at once (see Run of high phases).
- The head has delivered the pulse of its rotation. As E it gets no second
  designated fall and no second strobe until the window ends, and it rises
  again only by a count rise.

D stays the designated phase of the window: it names the carry slot and moves
once a window (invariant 2). The run of high phases is built around E.

Designated fall time
--------------------

hm_lsb prepares the fall time ``T`` of the edge phase two cycles later, so the
add and the clamps are registered before the compare. ``d`` is the command,
``k = d >> (10 + s)``, ``L = d mod 2^(10 + s)`` and ``t`` the trim of the edge
phase that the same command gives, so the trim follows E when k changes.

.. list-table::
   :header-rows: 1
   :widths: 26 16 38

   * - Case
     - Mode
     - Fall time ``T`` (fine steps)
   * - k = 0, d = 0
     - none
     - 0. E does not rise, and falls at once if high.
   * - k = 0, 0 < d < P
     - runt
     - ``P``, no trim. E rises only if ``d >= P / 2``.
   * - k = 0, d >= P
     - normal
     - ``min(max(d + t, P), 32 * max_on)``
   * - k >= 1
     - normal
     - ``min(max(d + t, 0), 32 * max_on)``

``Tc = T >> 5`` and ``Tf = T mod 32``. E's on timer ``on`` counts cycles since
its rise (0 in the rise cycle), so a phase that rises in cycle r and falls in
cycle u with code f is high for ``32 * (u - r) + f`` fine steps after the delay
line. Every designated fall is timed from E's own rise. In decision cycle t,
with ``on1 = on + 1``, ``on2 = on + 2``, ``rem`` the cycles from t+1 to the
next window start and ``need = max(min_off, 1)``:

- E falls in cycle t+1 when it is high, its fall is not committed, and either
  ``on1 >= Tc`` and ``on1 >= min_on``, or ``on1 >= max_on`` with ``max_on``
  below 512. The second is E's maximum on-time cut, which hm_lsb decides at
  every k and also below ``min_on``. Otherwise, at k = N - 1 with two or more
  phases, E (which is D) stays high through its window. The code is ``Tf``
  when ``on1 = Tc`` and ``on1 < max_on``, and 0 otherwise. A fall at
  ``on1 >= max_on`` carries no code because ``T`` was prepared before a
  period start that may have lowered ``max_on``.
- At k from 2 to N - 2 (four or more phases), a fall at ``on1 >= Tc`` also
  waits for the head, the phase at ``rel = k``: E falls only when the head is
  high in cycle t or ``rem_w <= h`` in t+1 (see Run of high phases). Until
  then E stays high, and it falls in the first cycle that allows it, which is
  the last cycle of its window at the latest, with code 0 unless
  ``on1 = Tc`` there. The maximum on-time cut does not wait. This head hold
  keeps the rises of the run at ``rem_w = h``.
- Count holds keep E in step with the repaired set (see Run of high
  phases). E falls in cycle t+1, with ``on1 >= min_on``, when the phases
  other than E that are stuck in t+1 already number k + 1 or more, with code ``Tf``
  when ``on1 = Tc`` and 0 otherwise. This happens when the command drops
  while the phases that the step before raised are still inside their
  minimum on-time, and without it k + 2 phases would stay high. A fall at
  ``on1 >= Tc`` also waits while the phases other than E that can be high in
  t+1 (stuck, high and not forced low, or low and free to rise) number fewer
  than k, because the count would drop below k with E's fall. E then falls
  in the first cycle that allows it, or by the extended fall at the window
  end.
- When t+1 is the last cycle of the window, E is high, its fall is not
  committed, it does not fall in t+1 and ``on2 >= min_on``, the fall is
  committed in cycle t to cycle ``x`` of the next window, counted from 0 at
  its start (extended fall). The window is judged at the commit, and the fall
  happens whatever command arrives later. The place and the code are given in
  the table below.
- E rises in cycle t+1 when t+1 is a window start, E is low, its off time
  allows, no boost is on, the phases other than E that are stuck in t+1
  number at most k, and the command asks for a pulse that starts there:
  k = 0 in normal mode, k = 0 in runt mode with ``d >= P / 2``, or, at one and
  two phases, k of 1 or more.
- E also rises in cycle t+1, in any cycle of the window, when the rule above
  does not raise it, it is low, its off time allows, it stays in the active
  set (in the last window before an armed shed), no boost is on, the first
  rise after ``run_i`` does not wait for a window start, k is 1 or more, and
  the phases other than E that can be high in t+1 by their limits (stuck,
  high and not forced low, or low with an off time that meets ``min_off`` and
  staying in the active set) number fewer than k, whatever set hm_mpm then
  takes. At k = N - 1 with four or more phases, when t+1 is a window start
  and E is not spent, a passed phase (see Run of high phases) is not among
  them. We call this a count
  rise. It is the third count hold, and the count would stay below k without
  it. E rises nowhere else.

A pulse that starts with a count rise has no designated fall in the window of
its rise. hm_lsb decides neither its fall at ``T`` nor a head hold or an
extended fall for it there, and issues no strobe and no judgement for it. The
pulse falls in that window only when the phases other than E that are stuck in
t+1 number at least k + 1 and ``on1 >= min_on`` (as for the first count hold),
when the command held by hm_lsb is at k = 0 and ``on1 >= min_on`` (the count
no longer needs it, and a command of 0 takes every phase down), or at its
maximum on-time cut, and each of these falls is a run fall. Otherwise
hm_lsb keeps it high while it is E, to the end of the window, and the run set
counts it as an E that stays high. When k drops to 0 and E moves from D to
the head, the pulse is no longer E, and the run keeps or drops it like any
other phase (a D still high then falls as a run fall). When k returns to 1 or
more in the same window while that D is still high, it is E again and still
has no designated fall in that window. A fallen head stays E
to the window end at any k.

When the next window starts and the phase is D there (a fallen head raised
by a count rise, now D of its own window), the pulse has no designated fall
in that window either, unless that window is at one or two phases. This also
holds when k is 0 at that start, where the phase becomes E only once k rises
to 1 or more. When it is E and high at that start, the window is judged there
as when D stays low (see Runt carry and Clips), and the run drops the phase
at the following window start like any other phase. At one and two phases a
window of the phase starts a new rotation of it (see Invariants checked), so
there the pulse takes the rules of E and its designated fall is timed from
the count rise. A phase that is not D of the new window is kept or dropped
by the run like any other phase. A count rise at a window start at four or
more phases is not the rise of D's pulse, so D's window is judged at the
start as well. A boost ends the count rise, as it ends the hold of E, and
after the boost the phase is one that the boost raised. As E its fall is then
timed from its rise, as for any E after a boost.

At four or more phases and k of 1 or more, D rose as the head of an earlier
window, so it does not rise at its own window start. A D that is low there has
either pulsed already as the edge phase of the window before, at k = 0, or
missed its rise after a step or a boost, and raising it would give it a second
pulse or a clipped one. Its window is judged at the start, and it is a clip
when D's pulse is missing or a carry is settled there (see Clips). A count
rise can still raise it there, which at k = N - 1 takes the place of a passed
phase (see Run of high phases).

Only E is bound by its own designated fall: once it has fallen in a window, E
rises there again only by a count rise, which carries no designated fall. Any
other phase may rise again in the window of its designated fall
when the run needs it and its off time allows. This happens to a tail that
fell at ``x``, to a phase whose committed fall was in force in the first cycle
of the window, and to a D that fell before E moved to the head.

A phase p is E only in window p - 1 (the head at k = 0 with four or more
phases) and in its own window p, and a fall committed at the end of window p
is its tail fall in window p + 1. All three windows lie in one rotation of p,
and p never has a second designated fall in it:

- After its fall as the head in window p - 1, p stays E to the end of that
  window. It stays low there unless a count rise raises it again, and that
  pulse has no designated fall in window p - 1.
- At the start of window p it does not rise, because it is D at k of 1 or
  more or it is not E at k = 0. When a count rise raised it again in window
  p - 1, it can be high at that start, and at four or more phases the pulse
  has no designated fall in window p either, also when E moves to it only
  after a step from k = 0.
- Inside window p it can rise only as the phase at ``rel = N - 1`` from a
  head that has fallen, at k = N - 1 or in a repaired set (see Run of high
  phases), or by a count rise while it is E. The repaired set never raises E
  and raises nothing at k = 0. E is held at a fallen head, and a pulse of p
  that starts with a count rise has no designated fall in window p, so nothing
  is decided for p in window p, and nothing is committed for it at the end.
- In window p + 1 it is not E.

A phase can therefore rise twice in a rotation, but it has at most one
designated fall and one strobe there (see Invariants checked).

A fall committed in cycle t-1 is in force on ``pwm_o`` in cycle t+1 (with
``x = 0``). Its phase is still high in cycle t, and when it is E of cycle t
(the head committed at k = 0 in the cycle before, and k of 1 or more now) it
neither falls nor commits again there, so one pulse never gets two
decisions or two strobes. A committed fall also happens when a boost comes
into force in the cycle before it, because its code is already on the port,
and the boost then raises the phase again as its off time allows.

.. list-table::
   :header-rows: 1
   :widths: 34 50

   * - Extended fall
     - Place ``x`` and code
   * - k <= N - 2, or the last window of a period while an apply is armed
     - ``x = 0``. The code is ``Tf`` when ``on2 = Tc``, 31 when ``Tc`` is
       later and 0 when it is earlier.
   * - k = N - 1 with two or more phases, other windows
     - ``x = Tc - on2`` with code ``Tf``, when ``0 <= x <= W - need`` and, for
       a nonzero code, ``x <= W - 1 - min_off``. When ``Tc < on2``, ``x = 0``
       with code 0. When ``Tc`` is later than allowed, ``x = W - need`` with
       code 31 when ``min_off = 0`` and code 0 when it is not.

In both cases the code is 0 when ``on2 + x >= max_on``. Every designated fall,
extended or not, therefore happens at an on time of at least ``min_on`` or at
the maximum on-time. At k = N - 1 E is D, so the tail below is always the
designated phase of the window before.

A phase whose extended fall is committed with ``x >= 1`` is the tail until it
falls. At most one fall is pending at a time, because a tail falls before its
window ends and the next commit is made in the last cycle of that window. The
tail is dropped, and falls by the rules of the run with no code, when the
command held by hm_lsb leaves k = N - 1 before the tail's strobe is decided
(a clip), and it is dropped and stays high when a boost comes into force.
``run_i`` falling drops it with every phase.

At one phase the window is the period and D is also the next window's head, so
D must be low ``need`` cycles before its window ends (top rule). D then also
falls in t+1 when ``rem <= need``. The code is ``Tf`` when ``on1 = Tc`` only
while ``rem > min_off``, a fall forced by ``rem <= need`` while ``on1 < Tc``
carries code 31 when ``min_off = 0``, and no extended fall is committed.

Trims
~~~~~

At k from 2 to N - 2 D rose as the head of window D - k, at the latest in the
cycle with ``rem_w = h``, and at k = 1 at the start of window D - 1 (see Run of
high phases). Its own trim is in ``h``, so
at a steady command D reaches ``T`` in its own window and falls there, in the
last cycle at the latest. At k = N - 1 D rose at the start of the window
N - 2 windows before its own, so its fall ``L + t`` fine steps after its window
end is reached from its own rise. At k = 0 with four or more phases E rises at
the start of the window before its own and falls ``d + t`` after it, in that
window or with an extended fall at the start of its own. A trim ``t`` that is
the same at D's rise and at its fall therefore acts in full when:

- k = 0 in normal mode: ``P <= d + t <= 32 * W + 31`` and
  ``d + t <= 32 * max_on``,
- k from 1 to N - 2: ``L + t <= 32 * W + 31`` (1055 at 16 phases) and
  ``L + t >= -32 * r`` for a D that rose in cycle r of window D - k,
- k = N - 1 with two or more phases: ``L + t >= 0`` and within the extended
  fall table,
- one phase: ``d + t`` within the top rule.

Runt windows take no trim. A fall due before D's window start at k from 1 to
N - 2 happens at the window start, and one due before D's window end at
k = N - 1 is the extended fall with ``x = 0``, both clips. At 16 phases and
d = 1025 (L = 1), a trim of -4 gives 1024, a clip of 3, once D rises at the
start of window D - 1, and every trim from -1 up acts in full.

The balance integrator gives new trims at every period start, so a trim can
change between D's rise and its fall. At k from 2 to N - 2 the rise follows
``h`` of the trim registered with the command at the rise, and ``T`` takes
the trim of the command at the fall, so a trim that changes in between moves
``T`` but not the rise. The fall can then be clipped (the extended fall with
``x = 0`` when the trim rose, or E held past ``T`` for the next head when it
fell), and the clip is counted. At 8 phases and 12126 (k = 5, L = 1886), for
example, phase 2 rises as the head in cycle 5 of the window of phase 8 with a
trim of 1 (``h = 59``). When the next period start gives it a trim of 59,
``T = 12185`` ends two cycles after its own window, and it falls with the
extended fall at ``x = 0`` and code 31, after 12159 fine steps.

The negative trims that are clipped cannot be delivered period after period
by any schedule. ``pwm_o`` counts a phase low in the cycle of its coarse fall,
and rises are on clock edges, so a pulse of ``T`` fine steps covers exactly
``floor(T / 32)`` whole cycles, and a cycle that a pulse covers only with its
fine code must be covered by another phase. At k of 1 or more every one of the
512 cycles of a period needs k high phases, so the active phases need
``sum floor(T_p / 32) >= 512 * k`` in every period, which is
``sum floor((L + t_p) / 32) >= 0``. At 16 phases, d = 1025 and a trim of -4 on
one phase and 0 on the others, the sum of ``floor(T_p / 32)`` is
``15 * 32 + 31 = 511``, one cycle short. A phase can give a cycle back only
with ``L + t_p >= 32``, which trims of -8 to +8 never reach at L of 7 or less.
At k from 2 to N - 2 such a fall is held until the head k positions on may
rise (``rem_w <= h`` for that head's own ``L + t``). When that head has
``L + t < 32`` (``h = 1``) this is the last cycle of D's window, and the pulse
is clipped at ``32 * k * W`` in every period. A head with ``L + t >= 32``
rises earlier and lets D fall at its ``T``, which the count above allows. At
k = 1 D rose at the start of its head window, so the fall is clipped at D's
window start in every period. Either way the balance integrator sees a phase
whose negative trim has no effect (see Known limitations).

Clips
~~~~~

A designated fall that is not at ``T`` is a clip, and so is every other fall
that the run rules decide (a run fall, see Run of high phases). None is
carried. Every clipped fall counts once. The designated cases are:

- ``d + t`` below ``P`` at k = 0 (raised to ``P``) or above ``32 * max_on``,
- E's maximum on-time cut before ``T``, at k = N - 1 or after ``max_on`` was
  lowered below ``T``,
- at k from 1 to N - 2, a fall due before D's window start (it happens at
  the window start, or at once after k changed),
- at k from 2 to N - 2, a fall held for the head past ``T`` (also one due
  before D's window start, which then happens when the head may rise),
- at k = N - 1, a fall due before D's window end (the extended fall with
  ``x = 0`` and code 0),
- an extended fall placed at ``x = 0`` with code 31 or 0 at k from 0 to N - 2,
  or in the last window before an armed apply, when ``T`` lies beyond,
- at k = N - 1, an extended fall due later than the table allows,
- at one phase, under the top rule, a fall due later than ``need`` cycles
  before the window end,
- an E that falls before ``T`` because the phases stuck without it number
  k + 1 or more, or that is held past ``T`` because the others cannot make k,
- an E still inside its minimum on-time after a decrease, which falls when
  that expires,
- in runt mode, a fall or commit that does not end the pulse at exactly ``P``
  (E was high before the command became a runt, or a boost raised it),
- in runt mode, a fall of E in a window already judged, which the carry does
  not see (see Runt carry),
- at four or more phases and k of 1 or more, a window judged at its start
  because D is low there or is high with a pulse that started with a count
  rise (see Designated fall time), when D had no designated fall in the window before
  (its pulse is missing) or when the command holds a carry, which the
  judgement settles without delivering it. A D that fell as E of the window
  before has delivered its pulse with that window's command, so a step from
  k = 0 to 1 or more in the last cycle of a window is not a clip.

A step to k of 1 or more after the head's fall adds no clip of its own. The
window was judged at the head's fall on the command in force then, and the
on-time that the run adds after the step is neither judged nor carried. The
phases that the step raises did not rise at the times of the steady run, and
they fall by the cases above, usually as clips. A phase at ``rel`` from 1 to
``k - 1`` that rose later than in the steady run falls short of ``T``, and
one that rose earlier can be held past it. At k up to N - 2 the new head at
``rel = k`` rose earlier and can run past ``T``. At the duty limit that
``max_on`` sets, a phase that reaches ``max_on`` as E's cut or with a
committed tail fall ends at exactly ``T`` and is not a clip, so at 4 phases
and 12288 (see Run of high phases) the only clips after the step are the two
run falls of the exchange below.

At k = N - 1, when the new D rises at the next window start by a count rise,
the phase at ``rel = N - 1`` falls as a passed phase, a run fall. It falls at
that start, or when its minimum on-time ends if it is still inside it there.
The pulse that the count rise gives D is a run fall at the window start after
it. When the new D cannot rise there, the passed phase stays high (see Known
limitations).

A run fall is a fall of an active phase, decided while ``run_i`` is high and
no boost is in force, that is neither E's fall decided by hm_lsb nor a
committed fall (an extended fall or a tail's fall). These are the falls of a
decrease, of the end of a boost and of a repaired set, the fall of a D
still high when k drops from 1 or more to 0 and E moves to the head, the fall
of a tail dropped because the command left k = N - 1, every maximum
on-time cut that is neither E's fall nor committed, and every fall of a pulse
that started with a count rise before it has a designated fall (hm_lsb
decides some of these, and they stay run falls). The fall of a shed phase
and a fall while ``run_i`` is low are not run falls.

A maximum on-time cut of a phase before its own window is a run fall and a
clip, also when the pulse it ends has exactly ``T``. The phase is then spent
for the rest of its rotation (see Run of high phases). Unless the count
needs it there, it is low at the start of its own window, where its window is
judged with no designated fall in the window before, a second clip.

``evt_o.clip`` signals the clipped falls one a cycle (see Events), so
``CNT_CLIP`` counts every clipped fall, also when one decision cycle decides
several.

With zero trim, a command on an MSB boundary (L = 0, k from 1 to N - 2) gives
``Tf = 0`` and a fall exactly at the window start, with no strobe, and at
k = N - 1 an extended fall with ``x = 0`` and code 0.

Examples
~~~~~~~~

At 16 phases and zero trim, 1023 (k = 0, ``Tc = 31``, ``Tf = 31``) and 1024
(k = 1, L = 0) share one schedule. Phase p rises at the start of window p - 1.
At 1023 it is E of that window and falls in its last cycle with code 31. At
1024 it is the head of window p - 1, and as D of window p it falls at the
start of window p with code 0 and no strobe. A step between the two commands,
in either direction and at any cycle of the window, moves only these falls, by
one fine step, and every phase's first pulse that falls after the step has the
new ``T``. The one exception is a step from 1024 to 1023 whose first decision
is the last cycle of a window. The head's fall was then due in the cycle
before, when 1024 kept it high, so it falls at the window start with 1024
fine steps as a run fall, one clip, and the next head rises there. The
requantizer shows its own residue steps of this kind a cycle later (see
Requantizer), so only a new duty or a window carry that lowers the command in
that cycle gives it. The same holds at 8 phases for 2047 and 2048 (``W = 64``)
and at 4 phases for 4095 and 4096. With ``min_off = 8`` nothing changes,
because the phase that rises at a window start fell a period earlier.

At 16 phases and zero trim, 2047 (k = 1, L = 1023, ``h = 32``) and 2048 (k = 2,
L = 0, ``h = 1``) share their rises within a cycle. At 2047 phase p rises at
the start of window p - 1 as the head and falls in the last cycle of window p
with code 31. At 2048 it rises in the last cycle of window p - 2 as the head
and falls in the last cycle of window p with code 0. A step between the two, in
either direction and at any cycle, moves only falls. A phase that rose at the
window start falls at 2048 with the extended fall at ``x = 0`` and code 0, and
one that rose a cycle earlier falls at 2047 in the cycle before with code 31.
Every pulse has the ``T`` of the command at its fall decision, and no phase
falls as a run fall, so the requantizer can dither the two every slot. Every
decision of a window sees that window's base (see Requantizer), so each
window's fall is decided on that window's command, and a constant duty of
2047.5 (32760) delivers 16 x 2047.5 fine steps a period. The same holds at
every boundary between k and k + 1 for k from 1 to N - 3 (7167 and 7168, 14335
and 14336 at 16 phases, 4095 and 4096 at 8, 8191 and 8192 at 4), with trims
while each phase's ``L + t`` at its fall is within 32 of the one it rose under.
``min_off`` does not matter there, because a phase is low for at least a window
before it rises again.

At 600 A the requantizer dithers between about 1019 and 1024 at 16 phases,
with a new command at cycle 8 of every slot. When 1024 is in force at the
start of window w, D = w falls there (L = 0, no strobe) and phase w + 1 rises
as the head. When 1019 follows at cycle 8, phase w + 1 becomes E and falls
1019 fine steps after its rise, in cycle 31 with code 27. When 1024 follows
again, it stays high as the head and falls at the start of window w + 1 as D.
Either way phase w + 1 pulses once, with the ``T`` of the command in force at
its fall decision, and no other phase falls. With a trim of +10 on phase
w + 1 and 1019 in force, ``T = 1029`` is an extended fall with ``x = 0`` and
code 5, committed in cycle 30 of window w. When the command of cycle 31 has
k = 1, which a carry of slot w + 1 can give, E of that cycle is D = w + 1,
whose fall is already committed, so nothing more is decided for it: it falls
at the start of window w + 1 with the one strobe of code 5.

At 16 phases, zero trim and ``min_off = 0``, 15359 (k = 14, L = 1023) and
15360 (k = 15, L = 0) share one schedule. Phase p rises at the start of window
p + 2 as the head and is high through its own window p + 16. At 15359
(``T = 479 * 32 + 31``) it falls in the last cycle of window p + 16 with code
31. At 15360 (``Tc = 480``) the extended fall is committed with ``x = 0`` and
code 0, so it falls at the start of window p + 17, which is p + 1, and rises
again at the start of p + 2. A step between the two commands, in either
direction and at any point of the rotation, moves only these falls, by one fine
step. Every phase's first pulse that falls after the step then has the new
``T``, the sum over the 16 phases is ``16 * d``, and so is the time the phases
are driven high in any 512 cycles that start after the first such fall. The
same holds at 8, 4 and 2 phases for the step from ``(N - 1) * 32 * W - 1`` to
``(N - 1) * 32 * W`` (14335 to 14336, 12287 to 12288 and 8191 to 8192), because
each phase rises at the start of the window two after its own at k = N - 2
and at k = N - 1. At 2 phases that window is the phase's own, so D rises at
its window start at both k = 0 and k = 1.

With ``min_off = 8`` at 16 phases the duty limit is 16128. At 15360 the tail
falls with ``x = 0`` and is low for 32 cycles. At 16128
(``Tc = 504``, ``Tf = 0``) it falls with ``x = 24 = W - min_off`` and is low
for 8 cycles. At 16127 (``Tf = 31``) the fall at ``x = 23`` keeps its code,
and the off timer starts one cycle later, at cycle 24.

Fine port
---------

Every pulse has at most one designated fall and one strobe. The strobe of a
fall in cycle t+1 is registered with that fall, so it is on the port in cycle
t+1 and the pin falls in cycle t+2. The strobe of an extended fall is on the
port in the cycle before its coarse fall on ``pwm_o``, that is, in the last
cycle of the window when ``x = 0`` and in cycle ``x - 1`` of the next window
otherwise. A strobe therefore names the edge phase of its decision cycle (D,
or the head at k = 0) or the tail of the previous window. A window can carry
two strobes, when E moves from D to the head after D fell, or none, when E
moves from the head to D after the head rose, and every phase still gets one
strobe for each of its pulses, apart from a pulse that starts with a count
rise and ends as a run fall, which gets none.

The port never carries two strobes in one cycle, because a cycle decides at
most one fall or commit, for E only. A tail is pending only while the command
has stayed at k = N - 1 since its commit, and then E is D and does not fall
inside its window, while D's own commit is decided in the last cycle of the
window, after the tail's strobe. When an extended fall with ``x = 0`` and the
next edge phase's fall land in the same cycle, their strobes are one cycle
apart, and when they are the same phase (k = 0 at the commit and k of 1 or
more in the cycle after), the committed fall is not decided again. hm_lsb
asserts both.

No strobe is issued for a code of 0 or for a phase whose ``hold_i`` bit is set
in the cycle in which the strobe is decided. The off timer of a phase whose
fall carried a strobe starts one cycle later, and a fall whose strobe was
dropped for ``hold_i`` counts as a fall without a code.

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

With ``rel(p) = ((p - E) mod 16) >> s`` the rotation distance of an active
phase from the edge phase of the decision cycle, the steady state of a window
at k from 1 to N - 2, where E is D, is:

- D (``rel = 0``) is high until its fall,
- ``rel`` from 1 to k - 1 is high,
- the head, ``rel = k``, rises in the cycle with ``rem_w = h`` or when D
  falls, whichever comes first, and at k = 1 with four or more phases at the
  window start,
- every other phase is low.

At each window start D advances by one. ``h`` is one more than the whole
cycles of ``L + t`` for the head's own trim, and at least 1, so a head that
rises at ``rem_w = h`` reaches ``T`` in the last cycle of its designated
window. At a steady command D therefore falls in the last cycle of its
window, and the next window's phases at ``rel`` from 0 to k - 1 are high at
its start. The count of high phases is k until the head rises, k + 1 until D
falls and k after, and the designated fall is the only fine edge in a window.
When
``L + t >= 32 * W - 32`` (``h >= W``) the head rises at the window start.

At k = 0 with four or more phases E is the head of the window. It rises at the
window start and falls at ``T``, and every other phase, D included, is low. At
k = 0 with one or two phases E is D, which rises at its own window start.

At k = N - 1 with two or more phases the run keeps the rises of k = N - 2, and
D's fall moves into the next window:

- D is high through its window,
- ``rel`` from 1 to N - 2 is high, and the head, ``rel = N - 2``, rose at the
  window start,
- the tail, ``rel = N - 1``, was designated in the previous window and is high
  from the window start until its extended fall in cycle ``x``.

The count is N = k + 1 until the tail falls and k after. The tail rises again
at the next window start, where it is the head. Near the boundary, at
k = N - 2 with ``h >= W``, and at k = N - 1 every phase rises at the start of
the window two after its own. Commands on the two sides of the boundary
therefore differ only in the fall of each pulse, and the requantizer can
dither k across the boundary in consecutive slots without moving a rise.

At ``T = 32 * max_on`` (the duty limit that ``max_on`` sets) a pulse at
k = N - 1 ends at its maximum on-time wherever it rose, so the run keeps the
rises it starts with, and a phase need not rise two windows after its own.
After the first period every pulse keeps its ``T``, but the rises can take
several periods to repeat, and a phase can pulse twice in one period. The
first period after the run start can differ, because the phases that rise
together there do not all reach their ``T`` in it. At 4 phases with
``min_on = 4``, ``min_off = 0`` and ``max_on = 384``, for example, 12288
(k = 3, L = 0) from a run start gives pulses of 384 cycles whose rises repeat
every three periods. A phase can be high for 384 cycles, low for one and high
for 384 again, and every period still delivers ``N * d``. Where ``L > 0`` a
rise can move later from one period to the next, and the period that holds
the move delivers ``N * d`` less the cycles moved. Every other period
delivers ``N * d``.

In decision cycle t hm_mpm builds the run set, the phases that the command
held by hm_lsb wants high in t+1 at its k. It is built around the E of cycle
t:

- E if it stays high (it is high and does not fall, or it rises),
- every phase with ``rel`` from 1 to ``k - 1``,
- for k up to N - 2, the head ``rel = k`` (a phase other than E) when it is
  already high, when E is low in t+1, when ``rem_w <= h``, or at k = 1 with
  four or more phases when t+1 is a window start. Here ``rem_w`` is the
  number of cycles from t+1 to the next window start (1 in the last cycle of
  a window, up to ``W``), and ``h = max(floor((L + t_h) / 32) + 1, 1)``. L is
  the LSB field of the command held by hm_lsb in cycle t, split at the phase
  count of t+1, and ``t_h`` is the trim that hm_lsb registered with that
  command for the head (for E itself at k = 0),
- for k = N - 1 with two or more phases, the phase at ``rel = N - 1`` when E
  is low in t+1,
- the phase at ``rel = k + 1`` when it is high, E is low in t+1, k is at
  least 1 or the command is not 0, and the count so far is at most k,
- every high phase that cannot fall, because its on time in t+1 would be below
  ``min_on`` or because it is the tail, its extended fall is still to come and
  the command held by hm_lsb is at k = N - 1. We call these phases stuck. A
  phase whose fall is committed for t+1 is not stuck.

A phase whose fall was committed in cycle t-1 falls in t+1 whatever set is
taken, and when it is E it counts as an E that does not stay high. Every other
high phase that the set taken leaves low falls in t+1, and when the cycle runs
outside boost that fall is a run fall, a clip (see Clips). A rise that the run
set needs is bound by the minimum off-time and, before an armed shed, by the
active set, but not by an earlier designated fall in the window (see
Designated fall time).

At k = 0 with four or more phases E is the head, so when k drops from 1 or
more to 0 inside a window, D is at ``rel = N - 1``. It has already fallen when
its ``T`` came at the window start, and otherwise it falls at once as a run
fall, as the designated D of a decrease does at k from 1 to N - 2. The head
keeps the rise it made at the window start and now falls at its own ``T``.
When k rises from 0 to 1 or more before the head has fallen, E moves back to
D, and the head is again at ``rel = k`` and stays high.

When k rises from 0 to 1 or more after the head has fallen, E stays at the
head, which is low (see Edge phase), and the run set counts from it. The
positions ``rel`` from 1 to ``k - 1`` and the new head at ``rel = k`` rise at
once because E is low, so the count is k from the first decision on the new
command. The fallen head is D of the next window, and the run already has the
positions of that window, so at k up to N - 2 nothing rises or falls at its
start. D is low there, unless a count rise raised it, and its window is
judged at the start, which is a clip only when a carry is settled. A tail
that fell earlier in the window, or any other phase that the new count needs,
rises again in the same way when its off time allows.

At k = N - 1 the phase at ``rel = N - 1`` is the D of the current window,
which rises with the others. Its window was judged at the head's fall, so it
has no designated fall there, and at the next window start it is a passed
phase. At k = N - 1 with four or more phases we call a phase passed in the
decision for a window start when it lies at ``rel = N - 1`` from the new D, is
high, and has neither a pending extended fall nor a fall committed for t+1,
while E is low and not spent. hm_lsb does not count a passed phase among the
phases that can be high when it decides a count rise, so the new D (the fallen
head) rises at its window start by a count rise when its off time allows.
The run set then counts E as staying high and no longer wants the phase at
``rel = N - 1``, so the passed phase falls there as a run fall and the count
stays k. At the following window start the passed phase is the head at
``rel = N - 2`` and rises again, and the count-risen D lies at ``rel = N - 1``
and falls as a run fall. When D cannot rise at its window start, the passed
phase stays high at ``rel = N - 1`` and moves on with the run. It then falls
by the rules of k = N - 1 after its own next window, with an on-time above
``T``, unless ``max_on`` cuts it earlier. At the duty limit that ``max_on``
sets it reaches ``max_on`` together with the phases that rose at the step,
which at L = 0 is in the cycle of E's cut, one window before its own. It is
cut there at exactly ``T`` and is spent (see Known limitations).

So on an increase of k inside a window while E is still high, only the
positions ``rel`` from 1 to ``k - 1`` rise at once, and the new head waits
until ``rem_w <= h`` or until E falls. At k = N - 1 those positions
include the head at ``rel = N - 2``, which therefore rises at once. A head
raised at ``rem_w = h`` reaches ``k * W + h - 1`` cycles, which is ``Tc``,
in the last cycle of its designated window and falls there with ``Tf``. The
cycle of margin lets a command that is up to 32 fine steps higher at the fall
still be delivered, at the latest as the extended fall with ``x = 0``. A head
raised at once would reach ``T`` earlier and fall inside its window, and when
the requantizer dithers k back within the window it would stay high until the
next window start (the decrease rule keeps it), delivering on-time that the
command did not ask for.

Apart from k = 1, a head never rises only because a window starts. For a
command at k + 1 with a small L the phase at ``rel = k + 1`` would rise there,
but k does not want that phase, so a step back to k inside the window would
take it down as a run fall, and it would pulse again in its rotation. With
``h``, a phase that is the head of window w at k with ``L + t >= 32 * W - 32``
(``h >= W``) rises at the start of window w. At k + 1 with ``L + t < 32`` (``h
= 1``) the same phase is the head of window w - 1 and rises in its last cycle,
or with D's fall when that comes earlier. In that case E is low, so a step back
to k keeps it as the phase at ``rel = k + 1``. The rises on the two sides of
the boundary are thus at most a cycle apart in steady state, and a step between
them moves only falls. At k = 1 the head is the phase that is E at k = 0, which
rises at the window start, so there k = 0 wants it, and both commands share
that rise. hm_mpm asserts, for k up to N - 2 and the run set taken, that the
phase at ``rel = k`` rises in a cycle in which E stays high only when
``rem_w <= h``, or at k = 1 at a window start. At k = N - 1 the head at
``rel = N - 2`` is one of the positions that rise at once, and on an increase of k the
old head becomes such a position too, so neither is covered.

A head that rose before ``rem_w = h`` (after a run start, a repaired set, an increase, a
boost, an add, a shed or a lower command) reaches its ``T`` before the last
cycle of its designated window. If it fell there, the count would need the
head k positions on to rise with that fall, and that head would reach its own
``T`` early in turn. Such a chain of heads moves later by only
``(L + t) >> 5`` cycles every k windows, and not at all while
``0 <= L + t < 32``. At k of 3 or more with 16 phases, several chains at
different positions take turns at the same windows, so a phase's period
would swing by up to a window and its on-time per period with it, for as long
as the chains stay apart. We avoid this with the head hold: at k from 2 to
N - 2, E that reaches ``T`` while the head is low and ``rem_w > h`` stays high
until ``rem_w = h``, when the head rises and E falls in the same cycle. The
count is k meanwhile. E's pulse is longer than ``T`` once, a clip of the
cycles the chain was early, and from then on the chain rises at ``rem_w = h``
and every phase has a period again. At ``T = 32 * max_on`` (the duty limit
that ``max_on`` sets) E is cut at ``max_on`` and cannot be held, so an early
chain moves back only ``(L + t) >> 5`` cycles every k windows, and not at all
while ``L + t < 32``. At k of 3 or more a phase's period then swings by the
cycles its chain is early, until the chain is back at ``rem_w = h`` or, while
``L + t < 32``, until the command changes. Every pulse keeps its ``T``, and a
period that holds a move of a chain delivers ``N * d`` less the cycles moved.
A period without a move delivers ``N * d``, so the cycles moved are not made
up while the command is held. At 16 phases with ``min_on = 7``, ``min_off = 2``
and ``max_on = 385`` (duty limit 12320, k = 12, L = 32), for example, a step
from 254 to 12320 leaves early chains that move back a cycle at a time, and
the periods that hold a move are 32 or 64 fine steps short for 13 to 18
periods, until every chain is back. After a decrease the heads already high
let the first D fall at once. The chains they lead are held one window later.

At k = 1 the head rises at the window start, as E does at k = 0 (see Edge
phase), so the two commands share every rise. D rose at the start of the
window before its own and falls at ``T``, ``L + t`` fine steps into its
window, and the head rises at that window start at the latest. E falls at
``T`` whatever the head does, because the head is up from the window start,
and every rise of the rotation stays on a window start whatever L is. A head
with ``L + t < 0`` at k from 2 to N - 2 still rises in the last cycle of its
window at the latest, so it has its pulse even when D's fall is committed to
the next window start. Examples at zero trim:

- 16 phases, duty 16372 (1023.25), command 1023 to 1024 (k = 1, L = 0) in
  slot 4. Under 1023 E = 5 rose at the start of slot 4 and D = 4 is low.
  Under 1024 E = D = 4 is low, and phase 5 at ``rel = 1`` is the head, which
  is high already and stays high, so ``pwm_o`` stays 0x0020 until phase 5
  falls at the start of slot 5.
- Command 2000 (k = 1) to 11534 (k = 11, L = 270, ``h = 9``) while D is
  high. Positions ``rel`` 1 to 10 rise at once, and ``rel`` 11 rises at
  ``rem_w = 9``.
- Adding 8 to 16 phases with d = 1500 (k = 0 at 8 phases, k = 1 and L = 476
  at 16). Phase 0 was E of the last 8-phase window and fell 46 cycles and 28
  steps after the start of slot 14, so D = 0 is low at the period start and
  phase 1 rises there as the head. It falls at ``T`` in window 1 as D.
- 16 phases, ``min_off = 0``, command 3000 (k = 2) to 15400 (k = 15) at
  cycle 10 of slot 4 while D = 4 is high. Positions ``rel`` 1 to 14 (phases 5
  to 2) rise at once and phase 3 stays low. D rose as the head of slot 2 in
  its cycle 2 (``h = 30``), so at the end of slot 4 it has been high 94
  cycles and its extended fall would need ``x = 387``. It is placed at
  ``x = 31`` with code 31 (a clip). Phase 3 rises at the start of slot 5 as
  the head, and phase 4 rises again at the start of slot 6.

The run set keeps the count legal. It holds ``k - 1`` positions, E and the
head (or at k = N - 1 the tail). While E is high and the head waits the count
is k, once the head is up it is k + 1, and when E is low the head rises at
once and the kept phase at ``rel = k + 1`` joins only while the count is at
most k. A tail is held only while the command is at k = N - 1. When the
command falls below, the tail is no longer stuck and falls in the next cycle
unless the set taken wants it.

The run set is taken when every phase it wants high can be high in t+1 (a
low phase meets the minimum off-time, is not spent and, in the last window
before an armed shed, stays in the active set, and a high one has no maximum
on-time cut or committed fall), a head at k up to N - 2 that it does not want yet could rise
by the next window start (its off time there would reach ``min_off``, one
cycle more after a fall with a strobe), its count with the stuck phases is at
most k + 1, and the phase that the next window start may need can rise there. That phase is the
one at ``rel = k + 1`` for k up to N - 2 (at k = 0 with four or more phases,
the next window's E), the one at ``rel = N - 1`` for k = N - 1 with two or
more phases, and D itself at one phase. When it falls in t+1 it needs
``rem >= min_off`` (one more when its fall carried a strobe), and when it is
low its off time at the next window start must reach ``min_off``. At one
phase the run set is also refused when D falls in t+1 with ``rem`` below that
bound.

Otherwise hm_mpm takes the repaired set, which keeps the count for the
command's k with whatever phases the limits leave free. It is filled in this
order:

1. E when it stays high, and every stuck phase,
2. every high active phase other than E with no maximum on-time cut and no
   fall committed for t+1, in order of ``rel``, while the count is below
   k + 1,
3. every low active phase other than E that may rise in t+1 (its off time
   meets ``min_off`` and, in the last window before an armed shed, it stays
   in the active set) and is not spent, in order of ``rel``, while the count
   is below k,
4. every spent low active phase other than E that may rise in t+1, in order
   of ``rel``, while the count is below k.

The phases that the rotation reaches first are therefore kept and raised
first, and a spent phase rises only where the other phases cannot make k. A high phase that the repaired set leaves low falls as a run fall, and
a phase that it raises falls later by the same rules as any other, usually as
a run fall once the run set is taken again. The repaired set looks at cycle
t+1 only and never at the next window start. It never raises E, whose rise
is decided by hm_lsb (a count rise raises E when the other phases cannot make
k), and it raises nothing at k = 0. In the last window
before a shed to 8 phases at k = 2, for example, the head of D = 15 is phase
1, which leaves the active set. When D falls at ``T`` only phase 0 is high,
and the repaired set raises phase 2, the next phase in order of ``rel`` that
stays active, so two phases are high to the period start, where phases 0 and
2 are D and the head of the first 8-phase window. In the last window before a
shed from 16 phases to one, a step from k = 0 to k = 1 after the fall of
phase 0, the head of D = 15, leaves phase 0 as the only phase free to be high,
because the new head, phase 1, leaves at the shed. hm_lsb raises phase 0 by a
count rise once its off time allows. It stays high to the period start, where
it is D of the first one-phase window, and falls at ``T`` from that rise.

The repaired set has k or k + 1 phases unless step 1 already holds more than
k + 1 phases or fewer than k phases other than E may be high in t+1. The count
holds of hm_lsb (see Designated fall time) take E down while the stuck phases
alone fill k + 1, keep it high past ``T`` while the others cannot make k, and
raise it by a count rise while it is low and free and the others cannot make
k. These cases are therefore left only where no legal count exists in t+1:
more than k + 1 phases must stay high inside their minimum on-time, or fewer
than k phases can be high. Two kinds of phase cannot be high in t+1 besides
those held by ``min_off`` or cut at ``max_on``:

- a low phase that leaves the active set at an armed shed, in the last
  window before it, because it would fall at the period start,
- a high phase whose fall was committed in cycle t-1, because its window was
  judged at the commit.

These are the timing exceptions of invariant 1. Each
stretch of cycles in which the run set is not taken (limited cycles) raises
``evt_o.limit`` once. A cycle with a boost in force is not a limited cycle, so
a boost ends a stretch, and a stretch after it raises ``limit`` again. The usual causes are an increase in the last window
before a shed, maximum on-time cuts of phases that rose together, a phase
needed again less than ``min_off`` cycles after it fell, and a low command
inside the minimum on-time after an add.

The maximum on-time is a separate cut: a phase whose on time in t+1 would reach
``max_on`` falls, unless ``max_on`` is 512. In a steady run under the duty
limit only E and the tail reach it, because ``T`` stops at ``32 * max_on``, and
both falls are designated. hm_lsb decides every cut of E as E's fall (a run
fall for a pulse that started with a count rise and has no designated fall in
the window), and the tail's fall was committed for that cycle. Phases that a boost raised in the
same cycle reach it together, and a phase raised early by a step of k or by a
repaired set can reach it as well. A cut phase is forced low, so a run set
that wants it high is not taken, and the repaired set replaces it with other
phases. A cut of a phase that is not E and has no fall committed for that
cycle also raises ``evt_o.limit``. A cut of E raises none, also for a pulse
that started with a count rise.

A phase is cut only at ``max_on`` and ``T`` never exceeds ``32 * max_on``, so
a phase that the cut takes down before its own window has been high for at
least ``T``. If the run raised it again, that second pulse would end only
at its designated fall. hm_mpm therefore marks phase p spent when, in
decision cycle t:

- p falls in t+1 by its maximum on-time cut, is not the E of cycle t and has
  no fall committed for t+1 (the cuts that raise ``evt_o.limit``),
- ``run_i`` is high and no boost is in force,
- p lies before its own window, at a rotation distance
  ``((p - D) mod 16) >> s`` from 1 to N - 2 from the D of cycle t+1.

Only four or more phases have such distances. The mark lasts to the end of
p's rotation, the window start at which p lies at distance N - 2 from the new
D (the start of window p + 2, see Invariants checked). It no longer acts in
the decision for that window start, and a mark made in that decision stays
for the new rotation. Every mark is cleared when ``run_i``
falls, when a boost comes into force and at a period start at which the
phase count changes, also in the decision for that period start. A spent phase that is low is not raised by the run: a
run set that wants it high is not taken, as for a phase that ``min_off``
holds, and the repaired set raises it only in step 4, so the count stays k
or k + 1 wherever it did without the mark. A spent phase that is high is
kept or dropped like any other. The mark does not act on E, whose rises
hm_lsb decides, so a spent phase still rises as the E of k = 0 at the start
of window p - 1 and by a count rise, which gives it a second pulse in its
rotation, and it counts among the phases that may be high
in hm_lsb's count holds. A spent D is low at its own window start, and its
window is judged there (see Clips).

At the duty limit that ``max_on`` sets and k from 1 to N - 2, phases that a
step raised together reach ``max_on`` together, and at L = 0 each pulse is
exactly k windows. A phase that rose in the window k before its own is cut there as E,
at its ``T``. One that rose earlier is cut before its own window and is
spent, so the repaired set raises the next phases in order of ``rel`` in
that cycle and the count stays k. The early phases pass on round the ring in
this way, every pulse is ``T``, no phase rises again before its own window
has passed, and while the chains cannot move (``L + t < 32``) the count is k in every
cycle, so every period delivers ``N * d``. At 4 phases with ``min_on = 3``,
``min_off = 0`` and ``max_on = 256`` (duty limit 8192, k = 2, L = 0), for
example, a step from 134 to 8192 in slot 0 raises phases 8 and 12 together
in slot 1. 256 cycles later phase 8 is cut in its own window as E, phase 12
is cut before its own window and is spent, and the repaired set raises
phases 0 and 4. At the next cut, 256 cycles later, the repaired set raises
phase 8 in step 3 and phase 12, still spent, in step 4, after its own
window. From then on two phases are high in every cycle, every pulse is 256
cycles, two of the four pulses of each period end at a cut before their own
window, each rotation holds 256 cycles of every phase, and every period
delivers 32768 fine steps. CNT_CLIP grows by 4 and CNT_LIMIT by 2 every
period while the command is held.

At k = N - 1 only one phase is low while the count is k. When two high
phases reach ``max_on`` in one cycle and no head has risen beside them, the
count therefore needs one of them again in the next cycle, and when it was
cut before its own window, the repaired set raises it in step 4 as a second
pulse in its rotation. The mark cannot prevent this in that cycle. After a
step from k = 0 after the head's fall, the D of the step window would stay
high with the phases that rose with it, and at the duty limit it would be
cut before its own next window in the cycle of E's cut and the committed
fall of the tail. It is a passed phase at the next window start, and when
the new D rises there in its place it falls instead. At the duty limit the
last phases of the step then reach ``max_on`` as E and as a tail whose fall
is committed for that cycle, while the head of that window is already high.
Only the tail rises again, and no phase is cut before its own window. When
the new D cannot rise there, the passed phase is cut with E as above. At 4
phases with ``min_on = 4``, ``min_off = 0`` and ``max_on = 384`` (duty limit
12288, k = 3, L = 0), for example, a step from 134 to 12288 written in cycle
24 of slot 12 raises phases 4, 8 and 12 together in slot 13, after phase 0,
the head, has fallen. At the start of slot 0 phase 12 is
passed and falls, and phase 0 rises by a count rise. At the start of slot 4
phase 0 falls and phase 12 rises as the head, and at the start of slot 8
phase 0 rises as the head. 384 cycles after the step phase 4 falls by its
committed tail fall and phase 8 by its cut as E, in its own window. Phases
12 and 0 alone can be high in the next cycle (a timing exception), and phase
4 rises again a cycle later. From the second whole period after the step
every pulse is 384 cycles, three phases are high in every cycle, each phase
falls once in each of its rotations, and every period delivers 49152 fine
steps.

hm_mpm builds the run set and the repaired set twice, for E high and for E
low in t+1, and the decision from hm_lsb picks one at the end. The two
repaired sets differ only in E and in the count that E adds, so the order of
``rel`` is worked out once for both. Each phase is ranked by a count from E
around the ring rather than in rotated masks. Its rank plus the phases that
come before its group (the stuck phases for a phase that stays, every high
phase that may stay for a rise) is compared with k + 1 or k, one less for E
high, so no subtract follows the counts. A copy for simulation builds the
repaired set by turning the masks and comparing ranks with the room left, and
hm_mpm_select asserts in every cycle that both sets are equal. E, its on timer
and every ``rel`` are
registered a cycle ahead from the k of the command that hm_lsb loads in that
cycle, and so is every test of that k which the two sets read (k = 0, k = 1,
k = N - 1 and the limits k + 1, k and k - 1). The cycle and the slot two
cycles ahead are registered from the in-slot count of the cycle before, which
steps in every cycle from reset. The phase count two cycles ahead is
registered from the counts of the cycle before, because the register file
arms an apply only at a slot end and copies it into force only at the period
end. After each of the last three cycles of a period it is that cycle's
``nph_next``, after any other cycle its ``nph``, and in the first cycle after
reset the ``nph`` of that cycle. The timing limits of cycle t come from the register file a cycle
ahead, and each compare of a timer with a limit that the set choice reads in
cycle t is made in cycle t-1 from the timer values and limits of cycle t and
registered. These are the compares of the on timer with ``min_on`` and
``max_on``, for every phase and for E as hm_lsb reads them, of the off timer
with ``min_off`` for a rise in t+1 and by the next window start, and of ``rem``
with ``min_off``. A fine fall is decided late in cycle t-1, so for its phase,
whose off timer is 0 in cycle t, it only picks one of two prepared compares.
After reset the registers hold the compares of the reset timers with the reset
limits of the register file. hm_mpm asserts that each of them equals the
compare of its own cycle, from the second cycle after reset where the reset
value rests on the reset limits, because a unit testbench may start with other
limits. The on timer holds ``on1`` (1 in the rise cycle), the off timer is
compared with ``min_off - 1``, and the timers are updated from the phase
states of cycle t rather than t+1, since each is read only while its phase is
high or only while it is low. All of this is for timing and changes no
result.

Runt carry
----------

A runt window is one whose command, as hm_lsb holds it in the decision cycle,
has k = 0 and lies strictly between 0 and ``P``. ``P`` is taken with the limits
of the cycle in which hm_lsb registered the command, the cycle before the
decision. The pulse of a window is E's, and its carry slot is that of D, so at
k = 0 with four or more phases the head's pulse is judged against the carry
of the window in which it falls. Each window is judged once, at the first of:

- E's fall, or the commit of an extended fall,
- the window start, when E is low in the decision cycle and does not rise
  there by the window-start rule. This covers a runt skip (``adjust = -d``),
  a command of 0, an E that cannot rise, and at four or more phases a D that
  is low at its window start at k of 1 or more, also when a count rise raises
  it there (see Clips),
- the window start, when E is high in the decision cycle with a pulse that
  started with a count rise and has no designated fall in the window (a
  fallen head raised again, at four or more phases), also when hm_lsb drops
  that pulse there.

When E is high at its window start (k >= 1, or E carried over), its window is
judged at its fall or commit, apart from the carried count-risen pulse above. At one phase, a D that is still high when its window ends and falls in
the first cycle of the next window judges that next window there, and it does
not rise again in it. A window whose start lies inside a boost is judged at
E's first fall or commit after the boost ends, if one comes in the window, and
is otherwise not judged, so its carry waits. A boost can also raise E after a
start without a rise, and its later fall in the same window is not judged
again.

When E moves inside a window, the window is still judged once. A fall of the
new E in a window already judged is a designated fall that is not judged: when
k drops from 1 to 0 after D's fall, the head falls at its ``T`` in the same
window. The head's command still contains the window carry that D's
judgement settled (see Requantizer), and the head's pulse is not carried.
When that command is a runt, its pulse of ``P`` (or longer) is a clip. A
window whose head rose at its start as E and in which E then moves to a D that
has already pulsed (k from 0 to 1 or more) has no fall of its own, and its
carry waits for the next period.

The report carries the carry slot of the judged command, ``served`` from the
judged command and ``adjust``:

.. list-table::
   :header-rows: 1
   :widths: 44 36

   * - Judged window
     - ``adjust``
   * - runt mode, E not risen at the window start
     - ``-d``
   * - runt mode, E falls after exactly ``P`` (``on1 = P >> 5`` at a fall or
       a maximum on-time cut, ``on2 = P >> 5`` at a commit)
     - ``P - d``
   * - runt mode, any other fall or commit (a clip)
     - 0
   * - normal mode and none, clips included
     - 0

The judged command is the one in force in the decision cycle, which contains
the carry of that window's slot. When the command changes inside a window, the
judgement takes the command at the fall, and a clip that follows from it is
counted and not carried. A runt-mode fall or commit that does not end the pulse
at exactly ``P`` is such a clip: E was already high when the command became a
runt, or a boost raised it. Its pulse is counted by ``evt_o.clip`` and the
carry is settled as for a normal window (``adjust = 0``).

The rise of E at the window start is decided in the cycle before it. In runt
mode E rises when ``d >= P >> 1`` and then falls at ``on1 = P >> 5``, that is
after exactly ``max(min_on, 1)`` cycles (or ``max_on`` when that is lower),
with no code and no trim. When ``d < P >> 1`` E stays low and the window is
judged there. The threshold is ``P >> 1`` in every window, with no dither, so the
runt mode needs no count of periods or windows. Only the choice between slots
16 and 17 at one phase needs the period parity from reset.

Every slot j has its own carry ``c[j]``, changed only by a report that names
j. The timing, for a report decided in cycle t and with ``s`` the first cycle
of the next window of slot j, is:

.. list-table::
   :header-rows: 1
   :widths: 16 60

   * - Cycle
     - Effect
   * - t+1
     - Report on ``report_valid_i`` with the slot, ``served`` and ``adjust``.
   * - t+2
     - ``c[j]`` holds ``c - served - adjust``. The window carry of j keeps
       the old value, so the commands of the judged window do not change.
   * - s-2
     - ``cmd_duty_o`` contains the new carry.
   * - s-1
     - hm_lsb holds that command, and the decisions for the window see the
       new carry.
   * - s
     - ``evt_o.duty`` shows it.

``evt_o.duty`` in cycle t holds the command built for the window of cycle t,
with that window's carry. The ``DUTY`` register reads ``evt_o.duty``, so it
changes in the first cycle of each window, when it takes the carry of the new
window's slot, and three cycles after a duty is accepted or after a period
start that changed the limits. A cycle with ``run_i`` low clears it two
cycles later. A report leaves it unchanged.

Judgements of one slot
~~~~~~~~~~~~~~~~~~~~~~

A judgement is first seen by the next window of its slot, whose first command
is built three cycles before that window starts. A second judgement of the
same carry before then would be decided on a command without the first
settlement, so its mode and its adjustment would be decided on a stale
command. Each window is judged once, and with the carry slots above, two
judgements of one slot are always at least half a period plus one cycle apart
(257 cycles, 9 at the formal size):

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
``min_off`` up to 3 (skip) or up to 2 (pulse), before the first settlement
can reach the second command. This is reachable at the full size with its
512-cycle window: a command near the duty limit keeps D high to the forced
fall, which settles the carry, and a runt in the next window is then judged on
a command that still holds the settled carry. The two extra slots
remove the case for any latency below half a period.

Delivery of a runt carry
~~~~~~~~~~~~~~~~~~~~~~~~

A runt window leaves ``d - P`` in its carry when E pulses and ``d`` when it is
skipped, where ``d`` is the command at the judgement. With a steady input and
``P`` unchanged every carry therefore stays in ``[-P/2, P/2)``. A duty that
changes between the rise decision and the fall can make ``d`` at the fall lower
than at the rise, so the reachable range is ``[-(P - 1), P/2)``.

A carry is first judged in the next window of its slot, one period later at 2
or more phases and two periods later at one phase. A window judged in normal
mode settles its carry to 0, because ``served`` is the whole carry and
``adjust`` is 0, unless the command was clamped (see the requantizer). When the
requantized input steps from a runt command to ``b`` and stays there, a carry
``c`` is settled as follows:

- When ``b + c >= P`` (and ``b + c <= top``), the first window of the slot is
  in normal mode. It delivers ``b + c`` at zero trim, and the carry is 0 after
  it. At four or more phases an input ``b >= P`` also needs
  ``b + c < 32 * W`` or a window before it at k of 1 or more (see Known
  limitations). A runt input with ``b + c`` above ``top`` delivers ``top`` and
  keeps the rest.
- When ``P <= b`` and ``b + c < P``, the window is still a runt. E pulses when
  ``b + c >= P/2`` and delivers ``P``, and the carry becomes ``c + b - P``, so
  it rises by ``b - P`` a window. After ``n = ceil((P - b - c) / (b - P))``
  such windows the next one is in normal mode and settles it. A carry below
  ``P/2 - b`` first skips once and becomes ``b + c``.
- At ``b = P`` a negative carry is never settled, but every window of its slot
  delivers exactly ``P = b``.

Every carry left by earlier runt commands is therefore 0 once each slot has
been judged once at a requantized input ``b`` with ``b + c[j] >= P`` for every
slot and no clamp. This takes one period at 2 or more phases for every ``b``
from ``2P - 1`` to ``lim - P/2``, and for ``b`` from ``3P/2`` when the input
was steady. For ``b`` from ``P + 1`` to ``2P - 2`` a carry takes ``n + 1``
windows of its slot by the rule above, or two when it skips first, and each of
its runt windows delivers ``b - P`` less than ``b``. The longest wait is
``ceil(P / (2 * (b - P))) + 1`` windows, from the lowest carry that still
pulses (``c = P/2 - b``), and ``ceil(P / (2 * (b - P)))`` windows from
``c = -P/2`` at a steady input (16 at ``b = 33`` with ``P = 32``).

A period delivers ``16 * b`` exactly when every window in it is judged with a
carry of 0, or at ``b = P`` with no carry above 0. After a runt command this is
the second period at 2 or more phases for ``b`` from ``2P - 1``, and can be
later for ``b`` from ``P + 1`` to ``2P - 2``.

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
skipped window ``DUTY`` reads 132 to the end of the window, and 432 in the
next window of the slot.

Because every active phase has its own carry slot, each phase runs its own
first-order loop on the runt command, and every active phase takes its share.
At four or more phases the loop of slot j drives the pulses of phase j + 1.
At a steady input, over any whole number of periods, the delivered on-times of
two phases whose carries started equal differ by less than one minimum pulse,
because each carry stays in ``[-P/2, P/2)``. At one phase the two slots run two
interleaved loops, one on the even periods and one on the odd ones.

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

When boost ends the rules above apply to the command in force. E is usually
overdue and falls at once, so the phase at ``rel = k + 1`` stays high and
nothing falls and rises again across the next window start. The other phases
that fall there are run falls. A tail pending when
a boost starts is dropped and stays high with the others.

While ``run_i`` is low every phase is low, the registers of the hm_lsb stage
hold a command of 0, and nothing is judged. When ``run_i`` rises the first rise
waits for the next window start.

At a period start with a new phase count, phases that leave the active set fall
and hm_prot tri-states them. Phases that join are low and rise by the rules
above. A shed phase keeps its carry until it is active again.

No fall is deferred past a period start while an apply is armed, whatever the
apply changes. The last window of such a period commits its extended fall with
``x = 0``, so at k = N - 1 a fall due later is a clip. We do this because the
rotation, the window length and the timing limits may all change at that
period start, and a tail carried across it could then hold a count, a minimum
off-time or a maximum on-time that the new settings do not allow.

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
     - One cycle when a stretch of limited cycles starts or a phase other
       than E whose fall was not committed for that cycle is cut at the
       maximum on-time, one pulse however many of these meet in a cycle.
       The wait for the first window start after
       ``run_i`` rises counts as one stretch of limited cycles when the
       command asks for k of 1 or more.
   * - ``clip``
     - One cycle for every clipped fall (see Clips), one a cycle. hm_mpm
       keeps a count of clips not yet signalled, from 0 to 63. In cycle t+1
       it adds the clips decided in cycle t, a designated one at the fall or
       at the commit of an extended fall and every run fall. When the sum is
       not 0, ``clip`` is high in cycle t+2 and the count takes the sum less
       one, saturated at 63. Otherwise the count stays 0. A single clip
       decided in cycle t is therefore signalled in cycle t+2.
   * - ``duty``
     - The command in force at the fall decision (level).

Reset
-----

Every register is reset: counters 0, phase states low, on timers 0, off timers
31, held input, residue, carries, base and command 0, the fine port and the
report idle, and the first rise blocked until a window start.

Invariants checked
------------------

hm_mpm asserts in every cycle with ``run_i`` high, no boost in force in that
cycle or the one before, and the first window after ``run_i`` rose behind it:

- the count of high phases is k or k + 1 for the command that hm_lsb held
  in the decision cycle, except where the limits of that cycle leave no legal
  count: more than k + 1 phases are high inside their minimum on-time, or
  fewer than k phases can be high (the timing exceptions, see Run of high
  phases),
- the designated phase is fixed inside a window and moves by one position at
  every window start,
- a rise has an off time of at least ``min_off``, and a fall other than a shed
  or a maximum on-time cut has an on time of at least ``min_on``.

hm_lsb asserts that at most one fall is pending, that a tail falls inside the
window after its own, that the port carries at most one strobe a cycle, that it
decides no fall of D inside its window at k = N - 1 with two or more phases
other than its maximum on-time cut (a fall committed in the cycle before can
still be in force there), that an
extended fall carries no code at the maximum on-time, that a fall and a
commit are never decided together, and that no fall, commit or strobe is
decided for a phase whose fall is already committed. It also asserts that at
k from 2 to N - 2 E falls at ``T`` only while the head is high or
``rem_w <= h`` in t+1, the maximum on-time cut and a fall for the stuck
phases aside. hm_mpm asserts that a
tail stays high while it is pending, that E is D or the head and is D at k of
1 or more unless the head has fallen in the window, that E otherwise follows
the k of the command held by hm_lsb, that E has no second designated fall in
a window in which it had one and rises again there only by a count rise,
unless a boost came in between, that every maximum on-time cut of E outside
boost is a fall that hm_lsb decided in that cycle or committed for it,
that the count of pending clips never saturates, that no mark is set on E,
that marks stand only on active phases at four or more phases, that a
spent low phase rises only in the repaired set where the other phases cannot
make k, and that the position of a passed phase holds at most one phase, an
active one. hm_lsb also asserts that it
decides no designated fall, commit or strobe for a pulse that started with a
count rise while it carries none. The proof of invariant 2 checks that every
strobe names the edge phase of its decision cycle or the tail of the window
before, and that every active phase has at most one designated fall in each
of its rotations. Other phases may rise again after their designated fall, so
a phase can pulse twice in a rotation, with one designated fall.

Phase p's rotation runs from the start of the window two after its own
(window p + 2, or p at two phases and the period start at one phase) to the
next start of that window. A change of the phase count ends every rotation at
that period start, and new ones start there. Every designated fall of p lies in it: at k = 0
with four or more phases in window p - 1 or at the start of window p, at k
from 1 to N - 2 in window p or at the start of window p + 1, and at k = N - 1
as the tail in window p + 1. A phase therefore has one designated fall in each
rotation in steady state, and at most one across any change of k. While the
run builds up after ``run_i`` rises, a phase can rise twice in one rotation,
and its designated falls stay one per rotation. It has none
when its pulse is skipped in runt mode, when it is held by a limit or a boost,
or when its window is judged at the start as a clip. The requirement that
every active phase is designated for the fine edge exactly once per rotation
is met by the designated phase D, which visits every active phase once a
period, together with this bound.

The unit testbench checks the same on ``pwm_o`` and, through its delay-line
model, the minimum off-time after the fine delay.

Verification
------------

The modulator testbench (dv/unit/tb_mod) runs the three units with a pin
register and a delay-line model that implements the contract of the
architecture, and flags a strobe whose phase does not fall within two cycles.
In every test it checks the count of high phases against the command's k in
every cycle, exempt only in the wait for the first window start and in the
timing exceptions, which it finds from its own pin history. Expected on-times come from the fall-time rules above, computed in the
testbench. The requantizer testbench (dv/unit/tb_sdq) compares hm_sdq with a
cycle model of the rules above, driven by a report source that acts as the
edge generator at every phase count. Its directed tests judge two windows 1 to
3 cycles apart at one phase (``sdq_one_phase_double``) and across a change from
one phase to 16 (``sdq_leave_one_phase``), and ``sdq_random_shed`` sheds and
adds at random.

.. list-table::
   :header-rows: 1
   :widths: 22 58

   * - Test
     - Checks
   * - steady, edge, edge_apply
     - Per-phase and total on-time over one period for fixed commands at 16
       phases, within one fine step, also over the first period after a step
       of one LSB that leaves ``h`` unchanged. After a step that moves ``h``
       every pulse is within one fine step of its ``T``, and that period is
       off ``N * d`` as given in Known limitations. No strobe on MSB
       boundaries.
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
     - Steps from ``(N - 1) * 32 * W - 1`` to ``(N - 1) * 32 * W`` and back at
       16, 8, 4 and 2 phases, with ``min_off`` of 0 and 8: every phase's first
       pulse after the step, and the sum over the phases, equal to ``d``
       and ``N * d`` within one fine step.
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
       window while D is high: the head at ``rel = N - 2``, still waiting for
       ``rem_w = h``, rises in the step cycle, the phase behind D stays low
       and rises at the next window start, and D falls in the next window.
   * - top_trim
     - 16 and 8 phases at k = N - 1, d from ``(N - 1) * 32 * W`` up by 8 and
       16, trims from -8 to +8, ``min_off`` of 0 and 31: per-phase on-time
       over 16 periods equal to ``d + t``, or to ``(N - 1) * 32 * W`` where
       ``L + t < 0``.
   * - tail_drop
     - 16 and 2 phases, a step from ``(N - 1) * 32 * W + 32 * W - 64`` to
       ``(N - 1) * 32 * W - 1`` at cycle 4 of every window, with the tail
       pending: no limited cycle, and the count checked in every cycle.
   * - zero_step
     - Steps from ``32 * W - 1`` to ``32 * W`` and back at 16, 8 and 4
       phases, at every cycle of the window, with ``min_off`` of 0 and 8:
       every phase's first pulse after the step equal to ``d``, the sum over
       the phases equal to ``N * d``, each within one fine step, and no clip,
       except the one run fall of a step down whose first decision is the
       last cycle of a window.
   * - zero_dither
     - 16 and 8 phases, a new command at cycle 8 of every slot drawn within
       8 fine steps of ``32 * W - 3``, trims from -20 to +20: every pulse
       rises at the start of its head window and has the ``T`` of the
       command in force at its fall decision within one fine step, or is
       a clip, the clip events equal the clipped pulses, and every phase has
       one designated fall in each rotation.
   * - zero_commit
     - 16 phases, ``min_off = 4``, a head committed at k = 0 with ``x = 0``
       and code 5, and a command at k = 1 in the next cycle: the committed
       phase is E again, gets no second decision, and falls at the window
       start with the one strobe of code 5. Then the same commit with a boost
       from the cycle after it: the fall happens and spends the code, and the
       delay-line model checks ``min_off`` from the retarded fall.
   * - zero_refall
     - 16 phases, 300 and then 1100 after the head fell, with ``min_off`` of
       0 and 8: the head does not rise again in its window, the phase after
       it rises on the first decision on 1100 with no limited cycle, the
       next window is judged at its start with no clip, and every phase has
       at most one designated fall in the rotation.
   * - head_top
     - 16, 8 and 4 phases, a head pulse of 128 and then k = N - 1 from
       decision 10, and at 4 and 2 phases k = N - 1 with the tail fallen,
       then 0 and k = N - 1 again in one window, all at the reset
       ``TIMING``: k or k + 1 phases high from the first decision on the
       new command, with no limited cycle.
   * - head_carry
     - 16, 8 and 4 phases at k = 2, then k = 0 from the last decision of a
       window, so the head of the next window falls in its first cycle, and
       k = 1 from decision 10: the head stays low through that window and
       its own, the phase after it is the one phase high from cycle 11, no
       cycle is limited, and no phase has two designated falls in its
       rotation.
   * - zero_runt
     - 16 phases, ``min_on = 12``, 1040 after 1020 and then 300 or 100 after D
       fell at its window start: the head falls after ``P`` with one clip
       event.
   * - clip_count
     - 5000 to 1100 at cycle 10 with D high, a boost that ends at k = 0, and
       full scale to zero: the clip events equal the falls off their command.
   * - zero_carry
     - Runt commands that leave carries, then 1019 at 16 phases: every
       window judged within one period, every carry 0 after it, and one clip
       for each window judged at its start with D low and a carry.
   * - lazy_head
     - 16 phases, 1500 and then 2148 (``h = 4``) from cycle 9 of window 4
       while D is high: the new head stays low until it rises at cycle 28.
   * - cross
     - 16, 8 and 4 phases, every boundary between k and k + 1 for k from 1
       to N - 3: a constant duty half an LSB below the boundary and a walk
       across it with trims, as in the verification notes.
   * - head_trim
     - 16, 8 and 4 phases, a head with ``L + t < 0`` at k = 1 while D's fall
       is committed to the next window start: the head still pulses once.
   * - run_start
     - Constant commands at k = 3 to 13 at 16 phases, k = 3 at 8 and k = 2 at
       4, from ``run_i`` rising in every cycle of a window: every phase
       delivers d within one fine step in each of two periods after four.
   * - head_hold
     - 7200 to 2100 at 16 phases: the edge phases held for their heads are
       counted clips, and every phase delivers d exactly from the second
       period on.
   * - zero_requant
     - 1023.5 at 16 phases and 2047.5 at 8 with the duty in every cycle of
       the slot, the step cycle included: no clip event and no pulse off the
       ``T`` of its fall decision.
   * - requant_noise
     - Duties that alternate or wander by a few sixteenths of an LSB from slot
       to slot, at the k = 0/1 boundary and elsewhere, at 16 and 8 phases:
       the delivered on-time drifts from the input by at most one fine step a
       period over 128 periods.
   * - shed_last, max_on_together, off_recent, boost_max_on, look_ahead,
       on_recent, commit_count
     - The count where the run set is refused: an increase in the last window
       before a shed to 8, 4 or 2 phases (also with 2769), phases that rose
       together cut at a lowered ``max_on``, a phase needed again inside
       ``min_off``, the phases of a boost cut at ``max_on``, the look-ahead to
       the next window start, phases inside ``min_on`` after a drop of k, at 16
       and 8 phases, and a committed fall at the formal size. Each checks that
       its stimulus reached the case.
   * - maxon_spent
     - 4 phases, ``min_on = 3``, ``min_off = 0`` and ``max_on = 256``, a step
       from 134 to 8192 after the head of window 0 fell: phases 8 and 12 rise
       together on the first decision on 8192, every later pulse is 256
       cycles, each phase rises once in each of its rotations, two or three
       phases are high in every cycle, and every period from the second whole
       one after the step delivers 32768 fine steps.
   * - maxon_passed
     - 4 phases, ``min_on = 4``, ``min_off = 0`` and ``max_on = 384``, a step
       from 134 to 12288 after the head of window 12 fell: phases 4, 8 and 12
       rise together, phase 12 is passed and gives way to phase 0 at the start
       of slot 0, no pulse of ``max_on`` ends before its phase's own window,
       and from the second whole period after the step every pulse is 384
       cycles, three or four phases are high, each phase falls once in each of
       its rotations and every period delivers 49152 fine steps.
   * - boost_top_min_on
     - 8 phases at k = N - 1, ``min_on = 31`` and ``min_off = 20``, a boost of
       one slot from 7 cycles after the tail's fall: the tail rises again in
       the boost and is still inside its minimum on-time at the window end.
       The run set holds it as a stuck phase, so no cycle is limited and the
       count stays k or k + 1.
   * - count_rise_16, _8, _4, _4_to_2, _8_to_4, _held, _crowd, _max_on,
       _boost, _k0, _zero, _2_steady
     - The count rise of E: a step to k of 1 or more after the head of the
       last window fell before a shed to one, two or four phases, a fallen
       head raised again at the same phase count, its drop for stuck phases,
       at ``max_on`` and at k = 0, a boost in its window, a step of k to 0 and
       back, and two phases in steady state, where every rise is a start
       rise. Each checks the count, the strobes, the judgements and the
       clips of the raised pulse.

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
     - ``k`` or ``k + 1`` phases high for the command's MSB field in every
       cycle decided while running, outside boost, the start wait and the
       timing exceptions.
     - Passes, bounded at 52 cycles (271 s).
   * - inv2_designation
     - Every active phase designated in exactly one window of each period, one
       judgement per window, every strobe naming the edge phase of its
       decision cycle or, for the tail at k = N - 1, the designated phase of
       the window before, and at most one strobe for a phase between two of
       its rises. At most one designated fall of a phase in each of its
       rotations.
     - Proved, unbounded (532 s). Rotations bounded at 52 cycles (90 s).
   * - inv3_timing
     - ``min_off`` with the extra cycle after a fine fall, ``min_on`` except
       for a maximum on-time cut, and ``max_on`` including a fine code.
     - Proved, unbounded (53 s).
   * - inv4_requant
     - Residue under one LSB and equal to the sum of ``u - 16 * base`` over
       the steps of the run, the base of the held input, every carry within
       ``P``, the carry slot of every command and report, no slot judged twice
       within four cycles, and conservation (the command and served-carry
       equations and the runt adjustment against the on-time measured on
       ``pwm_o``).
     - Passes, bounded at 52 cycles (851 s).

The times are wall-clock on an eight-core machine loaded by coverage and
mutant runs, with ``inv1_count`` and ``inv4_requant`` side by side. ``inv1_count``, ``inv2_designation`` and
``inv4_requant`` use ABC's register merge (``scorr``) ahead of their engine.
``inv2_designation`` and ``inv3_timing`` assert all their parts as one
property, and ``inv3_timing`` adds helper lemmas that tie its observer to the
timers of hm_mpm and the commit and tail registers of hm_lsb, which took it
from about 36 minutes to under two. ``inv1_count``, ``inv4_requant`` and the rotations of
``inv2_designation`` are bounded because PDR does not converge on them in CI
time. The verification notes (Formal proofs, Bounded depth) give the reason
for the depth.

Maximum on-time below the minimum on-time
------------------------------------------

When ``max_on`` is set below ``min_on``, the maximum on-time wins. The minimum
pulse ``P`` is then ``max_on * 32``, so the duty limit stays at or above it and
the runt carry stays bounded, and a pulse is cut at ``max_on`` before its
minimum on-time. E's fall at the cut is its designated fall, decided by
hm_lsb, unless E's pulse started with a count rise and has no designated
fall in the window, when the cut is a run fall. A runt pulse therefore ends at exactly ``P``, and its window is judged
at that fall with ``adjust = P - d``. A normal pulse with ``T = 32 * max_on``
is not a clip, and E's cut raises no ``limit`` event.

For example, at 4 phases with ``min_on = 13`` and ``max_on = 8`` (``P = 256``,
threshold 128), a steady command of 189 pulses 256 and leaves -67 in its
slot. The next window of the slot (122) skips and leaves 122. The one after
is clamped to the duty limit of 256, pulses 256 exactly and leaves 55. Each
runt window counts one ``runt`` event, no window is a clip, and the slot
delivers 189 a window on average.

A fall carries a code only when it happens at ``on1 < max_on`` (or, for an
extended fall, ``on2 + x < max_on``), so a pulse never exceeds ``max_on * 32``
fine steps after the delay line, whatever the code. A ``max_on`` lowered at a
period start is applied from that cycle's decision. A phase already high whose
on time in t+1 would reach the new limit is cut then, with no code, even
though its ``T`` was prepared with the old limit. When that phase is E, the
cut is its designated fall and a clip, unless E's pulse started with a count
rise and has no designated fall in the window (a run fall).

Known limitations
-----------------

- Commands below one cycle (d from 1 to 31 at 16 phases) cannot be met in one
  period. They are delivered through the runt carry and hold on average only.
- After a runt command, the periods until every carry is 0 do not deliver
  ``16 * d``. Each carry is paid in its slot's next window, and at d from
  ``P + 1`` to ``2P - 2`` (33 to 62 at 16 phases with ``P = 32``) a negative
  carry keeps its windows in runt mode, each delivering ``P``, for up to
  ``ceil(P / (2 * (d - P))) + 1`` periods (see Runt carry). The edge accuracy
  is measured from the first period in which no carry remains.
- In the runt regime all phases that start with equal carries skip in the same
  periods, so the total on-time ripples at a fraction of the switching
  frequency.
- The run set's look-ahead checks the next window start at the phase count in
  force. Across a shed or add boundary the first window is not looked ahead.
- Trims do not act on runt windows.
- A head that rose at ``rem_w = h`` reaches ``T`` in its window only while
  the command at its fall is at most 32 fine steps above the one it rose
  under. A larger increase before its fall is clipped there (at k up to
  N - 2 the extended fall with ``x = 0`` and code 31). A trim that changes
  between its rise and its fall can clip the fall in the same way, or hold
  it past ``T`` for the next head (see Trims).
- Rises that come before ``rem_w = h`` (after a run start, a repaired set, an increase, a
  boost, an add, a shed or a lower command) cost one clip each at k from 2 to
  N - 2: the first E of each early chain is held past its ``T`` until the
  next head rises at ``rem_w = h``, up to ``W - 1`` cycles longer (see Run of
  high phases). At k = 1 the heads rise at the window start again from the
  next window on. At the duty limit that ``max_on`` sets (``T = 32 * max_on``)
  E cannot be held, so a chain moves back only ``(L + t) >> 5`` cycles every k
  windows, and not at all while ``L + t < 32``. At k of 3 or more the periods
  of the phases then swing until the chains are back or, while
  ``L + t < 32``, until the command changes. Every pulse keeps its ``T``, and
  a period that holds a move of a chain delivers ``N * d`` less the cycles
  moved, which later periods do not make up. At k = N - 1 at that limit
  the run keeps the rises it starts with, so a phase need not rise two
  windows after its own, and where ``L > 0`` a rise that moves later costs
  its period the cycles moved in the same way (see Run of high phases).
- The requantizer settles each window with the command in force at its step.
  A pulse decided on an earlier command of its window (a fall before the
  window's last duty: k = 0 with a short ``T``, D at the window start at
  k = 1 and small L, a runt pulse, or at 8 phases and fewer a fall in an
  earlier slot) delivers a base whose fraction is not fed back. A constant
  input is delivered exactly. An input that changes from slot to slot leaves
  an error below one LSB in such a window, which the voltage loop removes,
  and at 8 phases and fewer a duty that alternates from slot to slot is
  sampled once a window.
- A step that moves ``L + t`` across a multiple of 32 at k from 2 to N - 2
  moves ``h`` by one, and every head that has not yet risen rises a cycle
  earlier when ``h`` rises and a cycle later when it falls. Every pulse keeps
  its ``T``, so no on-time is added or lost, but the period that holds the
  move is up to k + 1 whole cycles above ``N * d`` for a step up and below it
  for a step down. The periods after it are exact. At 16 phases and zero
  trim, 11999 (k = 11, L = 735) held and then 12000 gives 192192 fine steps
  in the first whole period at 12000 and 192000 after it. The two commands
  alternated every two periods give +352 in each period with a step up, -352
  in each with a step down and the asked sum over 16 periods. A constant duty
  that the requantizer dithers across such an L (2079.5 or 7487.5) is
  delivered exactly in every period. The rises follow ``L + t`` by a cycle
  every 32 fine steps so that the two sides of every boundary of k share
  them, so a step across a multiple of 32 has to move them.
- A step from k = 0 to 1 or more after the head of the window has fallen is
  delivered by a run raised in the middle of the window. The on-time that it
  adds in that window is not judged, and every raised phase is clipped at its
  own window: short of ``T`` at ``rel`` 1 to ``k - 1``, past it for the new
  head (see Clips).
- At k = N - 1 after the head's fall, the D of that window rises at
  ``rel = N - 1`` and falls as a passed phase at the next window start, where
  the new D rises by a count rise. Both phases have pulsed in their rotation
  already, the passed phase as the head at k = 0 of the window before the
  step and the new D as the head of the step window, so each pulses twice in
  its rotation, and both falls of the exchange are clips. At 4 phases and
  12288 (see Run of high phases) phase 12 pulses from cycle 0 of slot 8 and
  again from the step in slot 13, and phase 0 from cycle 0 of slot 12 and
  again from the start of slot 0.
- At k = N - 1 the new D cannot rise at its window start when its fall as
  the head came less than ``min_off`` cycles before it (one more after a fall
  with a code), or when it leaves at an armed shed. The passed phase then
  stays high until the end of its own next window, about N windows, or until
  ``max_on`` cuts it. At the duty limit that ``max_on`` sets it rose with the
  phases of the step and, at L = 0, reaches ``max_on`` in the cycle of E's
  cut, one window before its own. It is cut there at exactly ``T`` and is
  spent, so the cut is a run fall and its window is judged at its start with
  no pulse, two clips. The phases cut in that cycle and the tail that fell
  shortly before are held by ``min_off``, so the count stays below k for up
  to ``min_off`` cycles (a timing exception), and periods after the step are
  short of ``N * d``. At 16 phases with ``min_on = 4``, ``min_off =
  31`` and ``max_on = 480``, for example, a step from 134 to 15360 accepted
  by hm_sdq in cycle 10 of slot 1 comes after phase 2, the head, fell in
  cycle 4 with a code, so its off time at the start of slot 2 is 27 cycles.
  Phase 1 stays high and is cut with phase 0, which is E, in cycle 13 of slot
  0 of the next period, 12 cycles after the tail fall of phase 15. The count
  is 13 for 19 cycles and 14 for the next 12, and 14 again for 19 cycles a
  period later. The first two whole periods after the step deliver 1568 and
  608 fine steps less than ``N * d``, and the periods after them ``N * d``.
  From 134 at 16 phases this needs ``min_off`` of 28 or more, and from larger
  commands, whose head falls later, less. At 8 and 4 phases only step points
  between the head's fall and the window start are affected, for example
  from 1900 at 8 phases and from 3900 at 4 phases with ``min_off`` of 8. No
  period from the second whole one after the step is over ``N * d``, and the
  cut phase does not pulse again in its rotation.
- A count rise raises E out of turn, and its on-time is not judged. At four
  or more phases the pulse ends as a run fall (a clip), usually at the next
  window start. A fallen head raised by a count rise can stay high through its
  own window as well, for about two windows, when k is 1 or more there. At one and two phases its
  designated fall in its own window is timed from the count rise, so that its
  on-time is delivered early.
- A phase that the run needs rises only when its off time allows. After a
  fall less than ``min_off`` cycles earlier (a tail that fell at ``x``, or a
  run fall of the same step) the repaired set keeps the count with other
  phases until then. Those phases rise out of turn, and each costs a run fall
  when the run set is taken again.
- At four or more phases a D that is low at its own window start at k of 1 or
  more stays low for that pulse unless a count rise raises it, and its window
  is judged there. The window's
  command is delivered by no pulse, and only a missing pulse or a settled
  carry is counted as a clip. This follows a step up from k = 0 in the last
  cycle of a window, an add or a missed rise.
- A step from ``32 * W`` to ``32 * W - 1`` whose first decision is the last
  cycle of a window delivers one pulse of ``32 * W`` as a run fall (a clip).
- At four or more phases a window whose input is not a runt, and which a
  carry left by earlier runt commands lifts to k = 1 after a window at k = 0,
  delivers nothing. D has pulsed with the command of the window before, so
  the window is judged at its start and its carry is settled as a clip. When
  the next window is back at k = 0, the head of the lifted window falls there
  after ``W`` cycles as a run fall, so the slot loses ``b + c - 32 * W`` once.
- A fall of the head in a window already judged (k from 1 to 0 after D's
  fall, or after a window judged at its start with a carried count-risen D)
  is not judged. Its command still contains the window carry that the
  judgement settled, so a carry other than 0 is delivered a second time by
  that pulse.
- At k = 0 in normal mode, a window whose E cannot rise at its start (inside
  ``min_off``, or held by phases other than E still inside their minimum
  on-time, such as a carried count-risen pulse) is judged there with no
  adjustment and delivers no pulse, and no clip is counted for it.
- More than 63 clips not yet signalled are lost from the count. The
  modulator asserts that this never happens.
- At k of 1 or more a negative trim with ``L + t < 0`` is clipped: at the
  last cycle of D's window at k from 2 to N - 2 when the head k positions on
  has ``L + t < 32`` (the head hold), at D's window start at k = 1, and at the
  window end at k = N - 1. At 16 phases and d from 1024 to 1031 a trim
  below ``-L`` therefore has no effect in steady state, and the balance
  integrator of that phase runs towards its clamp. No schedule can deliver
  such trims period after period while invariant 1 is counted on ``pwm_o``
  (see Trims).
- The first period after a shed or add at a high k is not delivered. At a
  shed from 16 to 8 phases at d = 14336 (k = 7 = N - 1 at 8 phases) the seven
  staying phases that rose on the 16-phase schedule are high 64 cycles before
  the 8-phase schedule would raise them, so each delivers 512 cycles instead
  of 448, 14336 fine steps over the period. At an add from 8 to 16 phases at
  d = 15400 (T = 481 cycles and 8 steps) the staying phases rose 64 cycles
  late, their extended falls are placed at ``x = 31`` with code 31, and each
  delivers 447 cycles and 31 steps, 1065 fine steps short.
- A positive trim acts up to 31 fine steps past the window end at k up to
  N - 2 (``L + t <= 32 * W + 31``).
- No fall is deferred past a period start while an apply is armed, so at
  k = N - 1 the last window of such a period can be clipped.
- A boost that starts before the first window start after ``run_i`` rises is
  ignored as a whole.
- After a boost or a step, phases that rose together reach ``max_on``
  together. The repaired set keeps the count with the phases that the limits
  leave free, but those rise out of turn as well, so at a command near the
  duty limit they can be cut at ``max_on`` before their own window in turn.
  Each such phase is spent for the rest of its rotation, so every pulse keeps
  at most ``32 * max_on``, but each cut costs two clips (the cut and the
  judgement of the window of the spent D), and the cycles in which the run
  set wants the spent phase are limited cycles. The mark does not keep every
  such phase to one pulse in its rotation:

  - After a boost near the duty limit every free phase can be spent, so
    step 4 or a count rise raises a spent phase before its own window. The
    run can then settle into a schedule in which every pulse ends at a cut
    and no window has a designated fall, for as long as the command is held.
    Every pulse keeps at most ``32 * max_on`` and every period delivers
    ``N * d``, but every window is judged at its start as a clip.
  - After a boost at k = N - 1 and k = N - 2 a phase cut before its own
    window can still pulse a second time in its rotation. At 4 phases with
    ``min_on = 3``, ``min_off = 0``, ``max_on = 384`` and 12288 (k = 3), for
    example, a boost of 400 cycles from cycle 16 of slot 3 leads to a cut of
    phase 4 in the last cycle of slot 3 two periods later. At the start of
    slot 4 a count rise raises it again as a spent E, and it falls 128
    cycles later as a run fall. Every period from the second whole one after
    the boost delivers ``N * d``. We leave this because in the cycle of the
    cut every count that the rules allow raises a phase that has pulsed in
    its rotation (at k = N - 1 only one phase is low), and avoiding it would
    need a pulse shortened before its cut, which no run rule does.
  - At k = N - 1 a new D that is still spent at its window start lets no
    phase pass there, so the phase at ``rel = N - 1`` stays high and is cut
    at ``max_on`` before its own window in turn. When a later cut leaves the
    count short, step 4 raises it again, and it stays high through its own
    window and falls by the extended fall at ``x = W - need``, a second
    pulse in its rotation. The period that holds that fall can then be over
    ``N * d``. At 4 phases with ``min_on = 3``, ``min_off = 0`` and
    ``max_on = 384``, for example, 12288 held, a boost of 400 cycles from cycle 16 of slot 15, and
    two periods later 134 from cycle 5 of slot 9 and 12288 again from cycle
    9 of slot 11 leave phase 0 spent at the next period start. Phase 12
    stays high there, is cut at the start of slot 8, rises again in the last
    cycle of slot 11 and falls with code 31 in cycle 127 of the window after
    its own. That period delivers 3487 fine steps more than ``N * d``, and
    the periods after it ``N * d``.
  - A spent phase still rises as the E of k = 0 (see Run of high phases).
- A step into k = N - 1 from k = N - 3 or below cannot reach ``T`` in its
  first window, because the phases it needs have not been high long enough,
  and is clipped there.
- Invariant 1 holds for the MSB field of the command in every cycle outside
  boost apart from its timing exceptions and the wait for the first window
  start after ``run_i`` rises, when every phase stays low whatever the command
  (at 2 phases, command 44 from cycle 1 of slot 1 leaves every phase low until
  the next window start). Two kinds of phase are left out of the timing
  exceptions although the limits alone would let them be high: a leaving
  phase in the last window before an armed shed, and a phase whose fall was
  committed in the cycle before (see Run of high phases). The count then
  stays below k where only such a phase could make it. At 4 phases with
  ``min_off = 3`` and ``max_on = 12``, for example, after a boost that raised
  all phases, k = 3 returns while D reaches ``max_on`` and the tail's fall is
  committed with ``x = 0``, and two phases are high at the period start.
