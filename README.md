# Harmattan-MPM and Harmattan-DPC

This repository holds two SystemVerilog blocks for the 12 V to 0.75 V, 600 A
core rail of an AI accelerator card. Harmattan-MPM regulates the rail on the
controller die. Harmattan-DPC sits on the accelerator die at the load end of
the same rail and shapes the load that the rail sees. The two blocks share
only the synchronizer and reset wrappers (`hm_sync`, `hm_reset_sync`), the
assertion macros and the target-port format. Each has its own file list,
testbenches, documents and constraints.

| Block | Top | File list | Clock | Revision |
|---|---|---|---|---|
| Harmattan-MPM | `hm_top` | `rtl/hm.f` | 480 MHz | release 1.1 (`ID` reads 0x484D0101) |
| Harmattan-DPC | `hm_dpc_top` | `rtl/hm_dpc.f` | 500 MHz | revision 0.1, not released (`ID` reads 0x44500001) |

## Harmattan-MPM

Harmattan-MPM is a 16-phase digital multiphase modulator and voltage-loop
controller. It places every falling phase edge to one 65 ps fine step (14-bit
duty resolution) through an external 32-tap delay line, takes a new command
every slot (1/16 of the 937.5 kHz period), sheds to 8, 4, 2 or 1 phases, and
closes the loop with a PID compensator and a load line.

```
 vadc --> hm_sense --> hm_comp --> hm_sdq --> hm_mpm --> hm_lsb --> hm_prot --> phase_pwm_o / phase_en_o
 iadc -->    |  I_total  ^  | boost          ^ k, L       | trims   ^   |
             +--> hm_ref +  +----------------+------------+---------+   +--> fine_strobe_o / phase / code
 target port --> hm_ref                 runt report (hm_lsb to hm_sdq)
 APB4 --> hm_regs (configuration, shadows, telemetry, interrupt) --> every unit --> irq_o
```

Release 1.1 changes the run rules at the boundary between k = 0 and k = 1,
where the loop works at 600 A. At k = 0 with four or more phases the pulse of
a window belongs to the head of that window, which rises where it would at
k = 1, so the two sides of the boundary share their rises and differ only in
the falls. Every clipped fall, run falls included, is counted in `CNT_CLIP`.

This tree is release 1.1 with repairs of eight modulator defects and a timing
restructure of the modulator, the requantizer, the sensing unit and the
balance integrator. The restructure was proved to change no output of its
units at the full size. Its `ID` still reads 1.1:

- Above k = 1 the head of the run rises only when its fall is due by the end
  of its window, so the commands on the two sides of every other MSB boundary
  share their rises within a cycle and a dither across them pulses no phase
  twice. At k = 1 the head rises at the window start, as at k = 0.
- At k from 2 to N - 2 the edge phase waits at its fall time for the head
  when that is not yet due (the head hold), so a chain of heads that a run
  start or a transient left early comes back to its place within a rotation,
  and every phase is delivered once a period, except at the duty limit that
  `MAX_ON` sets.
- The requantizer steps its residue once a window, when the carry slot of the
  judged window changes, so every decision of a window sees that window's
  base. A constant duty between two commands is delivered within one fine
  step a period at every phase count and from any run start.
- After the head of a window has fallen, the head stays the edge phase for
  the rest of that window and any other phase may rise again, so a step to a
  higher k reaches k or k + 1 high phases on its first decision.
- Every command of a window carries the runt carry that its slot held when
  the window's first command was built, so a judged window is never reopened
  by its own settlement, and a runt input is kept below k = 1.
- Where a timing limit, a maximum on-time cut or an armed shed holds a phase
  that the run of the command's k needs, hm_mpm keeps or raises other active
  phases in rotation order instead (the repaired set), and the edge phase
  gives way to phases stuck inside their minimum on-time, waits for the
  others, or rises again where it is the phase that can make the count (the
  count rise, whose pulse has no designated fall in its window), so k or
  k + 1 phases are high wherever the limits leave a legal count.
- With `MAX_ON` below `MIN_ON` the cut at the maximum on-time is the edge
  phase's designated fall, so the runt carry moves as it should.
- A fall committed for the maximum on-time raises no limit event.
- A phase cut at the maximum on-time before its own window is spent for the
  rest of its rotation: the run raises it again there only where the other
  phases cannot make k. At the duty limit that `MAX_ON` sets and k from 1 to
  N - 2, a step therefore delivers `N d` in every period from the second
  whole period on where the chains cannot move (4 phases at 8192 delivered
  46654 fine steps a period before, 32768 now). At k = N - 1 the D of a
  window in which a step from k = 0 came after the head's fall is a passed
  phase at the next window start: the fallen head rises there by a count
  rise in its place, and no phase is cut before its own window. Where that
  D cannot rise at its window start (inside `MIN_OFF`, or spent after a
  boost), and after a boost near the duty limit, the periods or pulses after
  such a cut are not yet right (see the known issues).

`doc/modulator.rst` gives the rules and `doc/design_review.rst` the reviews.

### Features

- 16 phases, shedding to 8, 4, 2 or 1 at a period boundary, with shed phases
  tri-stated.
- Thermometer decoder and rotating selector over the active set, with one
  time-shared edge generator and a fine-delay strobe per designated fall.
  At k = N-1 the run keeps the rises of k = N-2 and the designated fall
  extends into the next window. At k = 0 the pulse of a window belongs to its
  head, which rises where it would at k = 1. In between, the head of the run
  rises only as early as its fall needs, counting its own trim. So k can
  dither across every MSB boundary without an extra pulse.
- First-order error-feedback requantizer from the 18-bit compensator output to
  the 14-bit command, with a separate runt carry in carry slots (one per
  phase, and two that alternate by period at one phase).
- Minimum on-time, minimum off-time and maximum on-time enforced on every
  phase, including the off time seen after the delay line.
- PID compensator with two coefficient banks, a first-order low-pass filter on
  the derivative term, anti-windup, a bounded large-undershoot boost and a
  manual duty mode.
- Slew-limited reference ramp with a pre-biased start and a load line.
- Per-phase current calibration, total current, averaging and sample validity.
- Cycle-by-cycle overcurrent truncation, OV, UV, stage and sense faults, a
  fault latch with per-source enable and action, and a current-balance
  integrator with dithered per-phase trims.
- APB4 register file with shadow registers, telemetry, saturating event
  counters and an interrupt. The C header is `sw/hm_regs.h`.

### Measured results

Figures are from this tree. The targets are those of the requirements.

| Target | Measured | Requirement | Make target (test) |
|---|---|---|---|
| Regulation at 600 A, one-LSB ADC noise | 0.110 mV from the load-line reference | within 0.5 mV | `make test` (`regulation`) |
| Latency, voltage sample to PWM edge | 9 cycles at worst, over every sample cycle of the window at 16 and 8 phases, steps from k = 0 after the head has fallen included | at most 10 | `make test` (`latency_up`, `latency_down`, `latency_sweep16`, `latency_sweep8`) |
| Change of the on-phase count | in the slot that the sample reaches at the pins, 9 cycles after it, for every sample cycle | current slot | `make test` (`latency_up`, `latency_down`, `latency_sweep16`, `latency_sweep8`) |
| Current balance, 16 phases, regulation tuning, ±10 % L and DCR mismatch | 0.40 %, trims wander 4.5 fine steps peak to peak over 1 ms (20.1 in release 1.0) | within 3 % | `make test` (`balance16`) |
| Current balance, 8 phases, the same | 0.17 %, trims wander 3.7 fine steps (4.3 in release 1.0) | within 3 % | `make test` (`balance8`) |
| Current balance after a shed to 8 and an add back to 16 at 600 A | 0.13 % at 8, 0.36 % at 16, trims settled in 328 periods, wander 4.6 and 5.4 fine steps (4.4 and 21.4 in release 1.0) | within 3 % | `make test` (`shed_balance`) |
| Every pulse against the command at its fall decision, a command moved every slot about 1019 at 16 phases and 2048 at 8 | every pulse within one fine step of d + t or a counted clip, one pulse per phase per rotation | the same | `make test` (`walk16_1019`, `walk8_2048`, `strobe_meet16`) |
| Edge accuracy, all 16384 commands at 16 phases, zero trim | every command within one fine step of 16 d per period (d = 1 to 31 on the average over 512 periods, commands after a runt command from the first period without runt carry) | within 1 | `make sweep` |
| Per-phase on-time over 16 periods | worst 0 fine steps on 271 commands (15 MSB boundaries, 256 random) | within 1 | `make sweep` |
| Step from k = N-2 to N-1 and back, 16, 8, 4, 2 phases | first period within one fine step | within 1 | `make test` (`mod_top_boundary_*`, `edge_k15`) |
| Dither across every MSB boundary from k = 1/2 to N-3/N-2, 16, 8 and 4 phases, `min_off` 0 and 8, a constant duty of b - 1/2 and a walk of b ± 6 with trims | one pulse per phase per rotation, every clip counted, b - 1/2 delivered within one fine step a period | the same | `make test` (`mod_cross_16`, `mod_cross_8`, `mod_cross_4`) |
| A constant duty of b - 1/2 from `CTRL.EN` raised in every cycle of a window, 16, 8 and 4 phases | within one fine step of N (b - 1/2) in every period | the same | `make test` (`top_starts*`, `mod_cross16_*`, `mod_cross8_4096`) |
| A constant command at k = 2 to 14 from `CTRL.EN` or `run_i` raised in every cycle of a window, 16, 8 and 4 phases | every phase within one fine step of d in every period | within 1 | `make test` (`top_phase*`, `mod_run_start*`) |
| Synthesis, ASAP7 slow corner, 2083 ps | 28,995 cells, worst setup slack +150.7 ps | no negative slack | `make synth` |
| Place and route, slow and fast corners | setup +356.2 ps, hold +17.9 ps, no DRC or antenna violation, no wiring fault, 33,591 cells | no negative slack | `make pnr` |
| Routed and synthesized netlists against the RTL | equivalent | equivalent | `make pnr`, `make equiv` |
| Netlist from unknown flop values | every control output known in the first cycle after reset | known | `make netlist` |
| Line and branch coverage, cover points | 99.6 % of lines, 99.0 % of branches, all 71 cover points hit | 90 %, every point | `make coverage` |

| Proof | Result | Make target |
|---|---|---|
| Invariant 1, count of high phases (`inv1_count`): the command's k in every cycle outside boost, the wait for the first window start and the timing exceptions | passes, bounded at 52 cycles (429 s) | `make formal` |
| Invariant 2, designation once per rotation (`inv2_designation`) | proved, unbounded, as one property; one designated fall per rotation passes to depth 52 (290 s for both) | `make formal` |
| Invariant 3, minimum on, minimum off, maximum on (`inv3_timing`) | proved, unbounded, with helper lemmas (160 s) | `make formal` |
| Invariant 4, requantizer residue, carry bound, conservation (`inv4_requant`) | passes, bounded at 52 cycles (1832 s) | `make formal` |
| Invariant 5, fault response (`prot_inv5`) | proved, unbounded (1 s) | `make formal` |

The proofs run at 4 phases, 4-cycle slots and 4 fine steps a cycle. The times
are wall-clock, from `.ci/run` on a clean clone of this tree on an
eight-core machine loaded by other runs.
`inv1_count` is bounded because PDR had
not converged on it after 13 minutes. `inv4_requant` is bounded because PDR
does not converge on it. Its depth of 52 cycles reaches every way in which two
judgements of one carry slot can meet at that size: every pair of phase counts
meets at the period start of cycle 32, a window lasts at most 16 cycles, so
both windows around that start are judged by cycle 47 and reported in
cycle 48. Carries built up over more periods than the depth rest on the
one-step argument of `doc/verification.rst` (Formal proofs, Bounded depth),
which also states every proof's assumptions.

| Mutants | Result | Make target |
|---|---|---|
| 81 rows in `mutants/mutants.tsv`, on every unit, all in CI (a row whose line changes comes back on the line that takes its job unless its test had killed it, and later draws add rows on the changed lines; `doc/verification.rst`, Mutants, lists the rows that left) | 63 killed, 17 proved equivalent by a miter at the full size (M13, M23, M32, M35, M38, M39, M41, M50, M52, M58, M63, M74, M78, M79, M81, M89, M91), 1 waived as equivalent (M28, whose line stands only in the simulation checks), 11 min 18 s with two jobs for this table alone | `make mutants` |

## Harmattan-DPC

Harmattan-DPC is the droop-response and power-capping controller on the
accelerator die. It grants the issue slots of 32 engines from a budget whose
rise is limited in every cycle, asks for a stretch of the engines' core clock
in the cycle after a droop sensor reads below its emergency threshold and
caps the grants within three cycles of a warning, and keeps the die's power
under three limits over three time windows with an energy estimate, one PI
loop per window and, for sustained limiting, steps of the voltage and
frequency operating point (P-state) through a voltage target in
Harmattan-MPM's target-port format.

```
 sensor_code_i --> hm_dpc_sense --> hm_dpc_droop --> clk_stretch_o
                                         | droop cap
 ready_i ----------------------------> hm_dpc_grant --> grant_o
                                         ^ power budget  | demand
 issue_class_i, grant_o --> hm_dpc_energy --> hm_dpc_limit
                              ^ scale           | policy
                              +-- hm_dpc_pstate <+ --> tgt_valid_o / tgt_code_o, ratio_o (pll_lock_i)
 APB4 --> hm_dpc_regs (configuration, shadows, telemetry, interrupt) --> every unit --> irq_o
```

### Features

- 16 droop sensors with a signed offset each, a valid range (codes below it
  read as the deepest droop), faulty marking after 16 cycles above it, a mask,
  a three-cycle minimum tree, minimum-hold telemetry cleared on read and a
  fail-safe cap when no sensor is valid.
- Emergency and warning compares on the raw codes of the sample cycle, so
  `clk_stretch_o` rises in the next cycle. Stretch and droop cap each have a
  minimum hold and a release count.
- One grant decision every cycle for all 32 engines: grants in flight
  subtracted from the ready counts, a fraction accumulator from the budget in
  1/16 operation to a whole allowance, round-robin selection of the first n
  eligible engines by prefix counts over two stages, and a ramp cap updated in
  every cycle (rise at most step/64, fall toward the granted rate plus a
  headroom, never above the droop cap).
- Energy of every 256-cycle block from the class weights of the operations
  issued and a static term, scaled by the P-state energy scale, with three
  exponentially weighted averages (shifts up to 24 blocks) on one shared
  adder.
- One PI loop per window once a block on one shared multiplier, anti-windup
  while clamped and while a quiet window is a margin above the selected one,
  the power budget as the least of the three and the software maximum, and a
  throttle level.
- An 8-entry P-state table, a dwell-based policy, one transition at a time in
  a fixed voltage and frequency order, timeouts that stop at the safe side,
  an entry sequence after reset and enable, and an energy scale that follows
  the rail voltage.
- APB4 register file with shadows applied at a block start, W1C interrupt
  status, saturating event counters and telemetry. The C header is
  `sw/hm_dpc_regs.h`.

### Measured results

Figures are from the tree of this revision, on the simulator unless the row
says otherwise. The targets are those of the architecture.

| Target | Measured | Requirement | Make target (test) |
|---|---|---|---|
| Droop latency, emergency sample to `clk_stretch_o` | high in the next cycle, on every sensor | cycle t+1 | `make test` (`dpc_emergency_latency`) |
| Droop latency, warning sample to the grant cap | grants capped from cycle t+3, on every sensor | t+3 at the latest | `make test` (`dpc_warning_latency`) |
| Allowance against the budget | 73,665 grants allowed for a budget sum of 1,178,649/16 = 73,665.6 | within one operation | `make test` (`grant_fraction`) |
| Fairness, one engine among 31 busy ones at an allowance of 1 | longest wait 33 cycles (unit), 29 (top level) | 32 plus the latency of 3 | `make test` (`grant_fair`, `dpc_fairness`) |
| Throughput | every engine granted in every cycle at full budget | one decision a cycle | `make test` (`dpc_throughput`, `grant_full`) |
| Power cap, slow window, workload at 130 % of its limit | within 2 % of the limit after 2.1 time constants and after, peak 2.8 % over, final -0.02 % | within 2 % within 10 time constants | `make test` (`dpc_power_slow_loop`) |
| Power cap, fast window, step above its limit | more than 5 % over for 1.0 time constant (4 blocks), peak 7.4 % | at most 4 time constants | `make test` (`dpc_power_fast_step`) |
| Step down under a fast-window limit | estimate at most 0.17 % below the die energy, die-measured fast average more than 5 % over for 1.0 time constant | review row 5 | `make test` (`dpc_pstate_scale_down`) |
| Synthesis, ASAP7 slow corner, 2000 ps | 21,020 cells; worst setup slack +188.1 ps, `grant_o` +333.2 ps, `ready_i` +443.2 ps | no negative slack | `make synth` |
| Place and route, slow and fast corners | setup +123.2 ps, hold +19.1 ps, no DRC or antenna violation, no wiring fault, 28,676 cells | no negative slack | `make pnr` |
| Routed and synthesized netlists against the RTL | equivalent | equivalent | `make pnr`, `make equiv` |
| Netlist from unknown flop values | every output known in every cycle from the first fall of reset | known | `make netlist` |
| Line and branch coverage, cover points | 99.6 % of lines, 98.6 % of branches, every cover point hit but one excluded with its reason | 90 %, every point | `make coverage` |

The slow window of the power-cap test runs with a shift of 5 instead of 10,
so its time constant is scaled down by 32 (16.4 us instead of 0.52 ms). The
fast window keeps its reset shift of 2 (4 blocks, unscaled).

| Proof | Result | Make target |
|---|---|---|
| Rule 1, droop latency on sense and droop (`dpc_rule1_droop`) | proved, unbounded (49 s) | `make formal` |
| Rule 2, budget on the grant unit (`dpc_rule2_budget`) | proved, unbounded (8 s) | `make formal` |
| Rule 3, di/dt on the grant unit (`dpc_rule3_ramp`) | proved by k-induction at depth 4 (2 s) | `make formal` |
| Rule 4, fairness on the grant unit (`dpc_rule4_fairness`) | proved, unbounded (6 s) | `make formal` |
| Rule 5, V/F order on the P-state unit from any state after reset (`dpc_rule5_vf`) | proved, unbounded (22 s) | `make formal` |

The proofs run with 4 engines in 2 groups and 2 sensors (`HM_DPC_SMALL`), and
the times are wall-clock on a loaded eight-core machine. `doc/dpc_grant.rst`,
`doc/dpc_droop.rst` and `doc/dpc_power.rst` state each proof's properties and
assumptions.

| Mutants | Result | Make target |
|---|---|---|
| 29 rows in `mutants/dpc_mutants.tsv` on every unit, all in CI (30 drawn, D19 does not build) | 21 killed, 8 proved equivalent by a miter at the full size (D04, D14, D17, D22, D24, D28, D29, D30), none waived | `make mutants` (`make mutants-dpc` for this table alone) |

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL of both blocks, the file lists `hm.f` and `hm_dpc.f`, lint configuration in `rtl/lint/` |
| `doc/` | Specification (reStructuredText). Harmattan-MPM: `interface.rst` for ports and registers, `microarchitecture.rst` and the unit notes, `verification.rst`, `design_review.rst`. Harmattan-DPC: `dpc_interface.rst`, `dpc_microarchitecture.rst`, `dpc_droop.rst`, `dpc_grant.rst`, `dpc_power.rst`, `dpc_verification.rst`, `dpc_design_review.rst` |
| `dv/` | Harmattan-MPM unit testbenches (`dv/unit/`), top-level testbenches (`dv/top/`), models and reference model; Harmattan-DPC testbenches, models and reference model under `dv/dpc/` |
| `formal/` | Proofs at the small sizes: the modulator invariants and `prot_inv5`, and the DPC rules (`dpc_rule*`) |
| `mutants/` | Mutant tables (`mutants.tsv`, `dpc_mutants.tsv`), waivers and the equivalence proofs of surviving mutants |
| `syn/` | Timing constraints and layout configurations (`hm_top.sdc` and `config.mk`, `hm_dpc_top.sdc` and `dpc_config.mk`) |
| `sw/` | Register headers `hm_regs.h` and `hm_dpc_regs.h` |
| `tools/` | Make include and scripts for the team's simulator, synthesis, router and equivalence tools; `tools/README.rst` names them, their versions and which step each runs |
| `scripts/` | Test runner, coverage summary, mutant draw and run |

## Running

`make ci` runs lint, the tests, the elaboration check, coverage, the mutants
and the proofs of both blocks. CI calls `make -k -j2 ci`, and every proof is
a job of its own beside the other checks. `.ci/run` on a clean clone of this
tree passed in 49 minutes (2951 s) on the eight-core development machine,
not pinned, with `inv4_requant` the longest step.
Pinned to two cores, an earlier tree took 90 minutes (5408 s), over the 60
minutes that CI allows, and the CI machine passed the last landed tree in 39
minutes (2324 s). The targets are:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds, full size and small size (`HM_SMALL` is the size of the formal proofs, and only the modulator rules are specified for it) |
| `make test` | Every unit and top-level test of both blocks on the simulator |
| `make elab` | The synthesis tool's design check on both tops: no latch, loop, undriven or multiply driven net |
| `make coverage` | The same testbenches under Verilator: line and branch coverage and every cover point, each block on its own tests and RTL |
| `make mutants` | Planted one-line RTL faults of both blocks, every row of both tables against its test, and the equivalence proofs of survivors; prints the counts of each table and fails on a survivor that is neither proved nor waived, or on more than two waivers in a table. `make mutants-dpc` runs the DPC table alone, and `MUTANT_UNITS` or `DPC_MUTANT_UNITS` limit a run outside CI to some units |
| `make formal` | Every proof, side by side |
| `make synth` | Synthesis of both blocks for ASAP7 at the slow corner, Harmattan-MPM at 480 MHz and Harmattan-DPC at 500 MHz; checks each and fails if either has a negative worst or total setup slack (outside CI). `make synth-mpm` and `make synth-dpc` take one block |
| `make netlist` | The synthesized netlist of each block through top-level tests from random and from unknown flop values, `loop_shed_fault` and `reset` of Harmattan-MPM, and `dpc_reset_first_cycle`, `dpc_random_resets` and `dpc_power_random_resets` of Harmattan-DPC (outside CI) |
| `make pnr` | Place and route of both blocks, each whole, at the slow and fast corners, then the equivalence of each routed netlist with its RTL; fails if either layout has a negative setup or hold slack, a router DRC or antenna violation or a wiring fault, or if a routed netlist is not proved equal (outside CI). `make pnr-mpm` and `make pnr-dpc` lay out and check one block |
| `make equiv`, `make equiv-routed` | Equivalence of the synthesized and of the routed netlists of both blocks with their RTL (outside CI) |
| `make sweep` | The full edge-accuracy sweep over all 16384 commands (outside CI) |

`make synth` and then `make pnr` take each block whole, because neither
reaches 40,000 cells (28,995 and 21,020 cells after synthesis, 33,591 and
28,676 after layout). Synthesis builds each block for 90 % of its clock period
by its own estimate of the layout, and `make synth` times the netlist against
the full period of the constraints with ideal clocks, so the rest of the
period is left to what that estimate does not see. The figures of both blocks
come from one run of `make synth`, `make pnr`, `make equiv` and `make netlist`
on this tree, which took about 5 minutes on eight cores.

## Known issues

### Harmattan-MPM

- At k = N - 1 at the duty limit that `MAX_ON` sets, a passed phase stays
  high where the new D cannot rise at its window start, and it is then cut
  at `T` before its own window. Where `MIN_OFF` holds the new D (16 phases,
  `MIN_OFF` 31, `MAX_ON` 480, a step from 134 to 15360), 14 phases are high
  for about 19 cycles and a period after the step delivers 244960 fine steps
  against `N d` = 245760, where exactly `N d` is asked
  (`maxon_step16_off31_top`). Where the new D is spent after an earlier
  boost, step 4 raises the cut phase again, and a later period delivers
  52479 against 49152 at 4 phases (`maxon_boost_step4`). After a boost near
  the duty limit at k = N - 1 and k = N - 2, a phase cut before its own
  window can rise again in its rotation, because at the cut every count the
  rules allow raises a phase that has pulsed, and the schedule can keep every
  pulse ending at a cut while the command is held (`maxon_boost4_k3`). The
  three tests are listed in `dv/known_issues.list` (`doc/modulator.rst`,
  Known limitations, and `doc/design_review.rst`, rows 112 to 114). The
  review's cycle model also found short periods at 8 and 4 phases with
  `MIN_OFF` 8 or more after steps from larger commands, which
  `maxon_step4_off8_top` did not reach on this tree.
- At k from 1 to N - 2 at the duty limit that `MAX_ON` sets, every period
  after a step delivers `N d` where the chains cannot move, but a phase cut
  before its own window is still raised again by step 4 after its own window
  and before the end of its rotation, so two of the four pulses of each
  period at 4 phases and 8192 end at such a cut (`doc/modulator.rst`, Run of
  high phases, and `doc/design_review.rst`, row 108). The defect report asks
  for one pulse per phase in each rotation there. `maxon_step4` passes,
  because its audit allows a cut phase to rise again once its own window has
  ended.
- `mod_edge_apply`, which passed on release 1.1, fails on most seeds and is
  listed in `dv/known_issues.list`. A step that moves `L + t` across a
  multiple of 32 at k from 2 to N - 2 moves `h` by one, so every head that
  has not yet risen rises a cycle earlier when `h` rises and a cycle later
  when it falls. Every pulse keeps its `T`, so no on-time is added or lost,
  but the period that holds the move is up to k + 1 whole cycles above `N d`
  for a step up and below it for a step down, and the periods after it are
  exact. The test steps up by one LSB and measures the period from the step
  (12000 gives 192384 fine steps for 192000). The rises follow `L + t` by a
  cycle every 32 fine steps so that the commands on both sides of every MSB
  boundary share them. The check is kept at one fine step.
- The requantizer settles each window with the command in force at its step.
  A pulse decided on an earlier command of its window (a fall before the
  window's last duty) delivers a base whose fraction is not fed back, so an
  input that changes from slot to slot can leave an error below one LSB in
  such a window, which the voltage loop removes, and at 8 phases and fewer a
  duty that alternates from slot to slot is sampled once a window. A constant
  input is delivered exactly.
- A chain of heads that a run start or a transient left early costs one clip
  at k from 2 to N - 2, where the head hold keeps its first edge phase past
  its `T` by up to a window. At k = 1 the heads rise at the window start.
- At the duty limit that `MAX_ON` sets the edge phase is cut at its `T` and
  cannot be held, so an early chain of heads moves back only `(L + t) >> 5`
  cycles every k windows, and not at all while `L + t < 32`. Every pulse
  keeps its `T`, but a period that holds a move delivers `N d` less the
  cycles moved, which later periods do not make up. At 16 phases with
  `MAX_ON` 385, a step to 12320 leaves such periods 32 or 64 fine steps short
  for 13 to 18 periods. At k = N - 1 the run keeps the rises it starts with,
  so a phase need not rise two windows after its own, and where L > 0 a rise
  that moves later costs its period the cycles moved in the same way.
- "At most one designated fall per rotation" is proved only to a depth of 52
  cycles (`inv2_designation`, task `rotations`), because PDR did not converge
  on it. Longer runs rest on the argument of `doc/modulator.rst`.
- At k of 1 or more a negative trim with `L + t < 0` is clipped, at the
  designated phase's window start at k = 1 and at the last cycle of its
  window at k from 2 to N - 2 when the next head has `L + t < 32`, so at 16
  phases and d from 1024 to 1031 a trim below `-L` has no
  effect in steady state (d = 1025 with a trim of -4 delivers 1024, not
  1021). No schedule can deliver such trims period after period while the
  count of high phases is kept at k or k + 1 in every cycle, because a pulse
  that rises on a clock edge covers only `floor(T / 32)` whole cycles
  (`doc/modulator.rst`, Trims). The balance target is met at the regulation
  tuning regardless.
- Commands below one cycle (d from 1 to 31 at 16 phases) need a pulse shorter
  than one clock period. They are delivered through the runt carry and are
  exact only on average. After a runt command, commands from 33 to 62 pay the
  carries left behind for up to 17 periods before every period is exact.
- The first period after a shed or add at a high k is not delivered (a shed
  from 16 to 8 phases at d = 14336 delivers 14336 fine steps over its first
  period). A step from 1024 to 1023 whose first decision is the last cycle of
  a window gives one counted clip. `doc/modulator.rst` lists these and the
  other limits of the run rules.
- Invariant 1 holds for the command's k in every cycle outside boost except
  in the wait for the first window start after `run_i` rises and in its
  timing exceptions (`doc/modulator.rst`, Run of high phases). Two kinds of
  phase count there as unable to be high although the limits alone would
  allow it: a leaving phase in the last window before an armed shed, and a
  phase whose fall was committed in the cycle before. Where only such a phase
  could make the count, it stays below k (`mod_small_commit_count`,
  `inv1_count`).
- At k = 0 in normal mode, a window whose edge phase cannot rise at its start
  (inside `min_off`, or held by other phases inside their minimum on-time) is
  judged there and delivers no pulse, and no clip is counted for it.

### Harmattan-DPC

- Revision 0.1 is not released.
- The rail forms of rules 2 and 3, rule 5 at the engines and a reset of the
  block alone rest on integration requirements that no test of this project
  checks: the engine requirements, the bounded rise of the engines' core
  clock, and `rst_ni` from a flop on `clk_i` (`doc/dpc_interface.rst`,
  Engine issue, Core clock and Reset). The top-level engine model runs on
  `clk_i` with no hand-over and a current window of 0. At the rail, rule 3
  allows two ramp steps plus one operation per cycle in 64 cycles, one step
  for the grants and one for the speed-up of work in flight, so a die whose
  limit is one step needs `RAMP.STEP` at half of it.
- The closed-loop power tests run with the P-state unit off. The slow loop
  with the P-state policy on, disabling the P-state unit in the middle of its
  entry sequence, and a table change while the unit is enabled are not
  tested. The rule 5 proof holds the table and the settle rate constant, and
  the power notes make it a software rule not to rewrite the entries in use
  during a transition.
- The top-level testbench runs at full size only. The small build
  (`HM_DPC_SMALL`) is linted and proved, not simulated.
- Software must program a ramp headroom of at least 16 and a fall rate well
  above the reset value of 64 for the protection of design review row 1 to
  hold after an idle spell or a barrier (`doc/dpc_grant.rst`, Ramp cap).
