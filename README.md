# Harmattan-MPM

Harmattan-MPM is a 16-phase digital multiphase modulator and voltage-loop
controller in SystemVerilog, for a 12 V to 0.75 V, 600 A accelerator core rail.
It places every falling phase edge to one 65 ps fine step (14-bit duty
resolution) through an external 32-tap delay line, takes a new command every
slot (1/16 of the 937.5 kHz period), sheds to 8, 4, 2 or 1 phases, and closes
the loop with a PID compensator and a load line. It runs on one 480 MHz clock.
This is release 1.0 (`ID` reads 0x484D0100).

```
 vadc --> hm_sense --> hm_comp --> hm_sdq --> hm_mpm --> hm_lsb --> hm_prot --> phase_pwm_o / phase_en_o
 iadc -->    |  I_total  ^  | boost          ^ k, L       | trims   ^   |
             +--> hm_ref +  +----------------+------------+---------+   +--> fine_strobe_o / phase / code
 target port --> hm_ref                 runt report (hm_lsb to hm_sdq)
 APB4 --> hm_regs (configuration, shadows, telemetry, interrupt) --> every unit --> irq_o
```

## Features

- 16 phases, shedding to 8, 4, 2 or 1 at a period boundary, with shed phases
  tri-stated.
- Thermometer decoder and rotating selector over the active set, with one
  time-shared edge generator and a fine-delay strobe per designated fall.
  At k = N-1 the run keeps the rises of k = N-2 and the designated fall
  extends into the next window, so k can dither across that boundary.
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

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, `hm.f` file list, lint configuration in `rtl/lint/` |
| `doc/` | Specification (reStructuredText): `interface.rst` for ports and registers, `microarchitecture.rst` and the unit notes, `verification.rst`, `design_review.rst` |
| `dv/` | Unit testbenches (`dv/unit/`), top-level testbenches (`dv/top/`), models, reference model |
| `formal/` | Proofs of the invariants at the small size |
| `mutants/` | Mutant table, waivers and the equivalence proofs of surviving mutants |
| `syn/` | Timing constraints and the layout flow configuration |
| `sw/` | Register header |
| `tools/` | Make include and scripts for the team's simulator, synthesis, router and equivalence tools; `tools/README.rst` names them, their versions and which step each runs |
| `scripts/` | Test runner, coverage summary, mutant draw and run |

## Running

`make ci` runs lint, the tests, the elaboration check, coverage, the mutants
and the proofs. CI calls `make -k -j2 ci`, so the proofs run beside the other
checks, and a clean clone took 29 minutes on 8 cores, most of it the invariant
3 proof. The targets are:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, full size and small size |
| `make test` | Every unit and top-level test on the simulator |
| `make elab` | The synthesis tool's design check: no latch, loop, undriven or multiply driven net |
| `make coverage` | The same testbenches under Verilator: line and branch coverage and every cover point |
| `make mutants` | Planted one-line RTL faults, each against its test, and the equivalence proofs of survivors |
| `make formal` | The invariant proofs, side by side |
| `make synth` | Synthesis for ASAP7 at 480 MHz, slow corner; fails on negative setup slack (outside CI) |
| `make netlist` | The synthesized netlist through two top-level tests, from random and from unknown flop values (outside CI) |
| `make pnr` | Place and route at the slow and fast corners (outside CI) |
| `make equiv`, `make equiv-routed` | Equivalence of the synthesized and of the routed netlist with the RTL (outside CI) |
| `make sweep` | The full edge-accuracy sweep over all 16384 commands (outside CI) |

## Measured results

Figures are from the release tree. The targets are those of the requirements.

| Target | Measured | Requirement | Make target (test) |
|---|---|---|---|
| Regulation at 600 A, one-LSB ADC noise | 0.11 mV from the load-line reference | within 0.5 mV | `make test` (`regulation`) |
| Latency, voltage sample to PWM edge | 9 cycles | at most 10 | `make test` (`latency_up`, `latency_down`) |
| Change of the on-phase count | in the slot of the sample | current slot | `make test` (`latency_up`, `latency_down`) |
| Current balance, 16 phases, regulation tuning, ±10 % L and DCR mismatch | 0.39 %, trims wander 4.2 fine steps peak to peak over 1 ms (20.1 in release 1.0) | within 3 % | `make test` (`balance16`) |
| Current balance, 8 phases, the same | 0.17 %, trims wander 3.7 fine steps (4.3 in release 1.0) | within 3 % | `make test` (`balance8`) |
| Current balance after a shed to 8 and an add back to 16 at 600 A | 0.12 % at 8, 0.36 % at 16, trims settled in 328 periods, wander 4.0 and 5.7 fine steps (4.4 and 21.4 in release 1.0) | within 3 % | `make test` (`shed_balance`) |
| Every pulse against the command at its fall decision, a command moved every slot about 1019 at 16 phases and 2048 at 8 | every pulse within one fine step of d + t or a counted clip, one pulse per phase per rotation | the same | `make test` (`walk16_1019`, `walk8_2048`, `strobe_meet16`) |
| Edge accuracy, all 16384 commands at 16 phases, zero trim | every command within one fine step of 16 d per period (d = 1 to 31 on the average over 512 periods, commands after a runt command from the first period without runt carry) | within 1 | `make sweep` |
| Per-phase on-time over 16 periods | worst 0 fine steps on 271 commands (15 MSB boundaries, 256 random) | within 1 | `make sweep` |
| Step from k = N-2 to N-1 and back, 16, 8, 4, 2 phases | first period within one fine step | within 1 | `make test` (`mod_top_boundary_*`, `edge_k15`) |
| Synthesis, ASAP7 slow corner, 2083 ps | 28,872 cells, worst setup slack -11.6 ps (total -70.2 ps) | no negative slack | `make synth`, missed |
| Place and route, slow and fast corners | setup +148.3 ps, hold +18.4 ps, no DRC or antenna violation, 33,347 cells | no negative slack | `make pnr` |
| Routed and synthesized netlists against the RTL | equivalent | equivalent | `make equiv`, `make equiv-routed` |
| Netlist from unknown flop values | every control output known in the first cycle after reset | known | `make netlist` |
| Line and branch coverage, cover points | 99.5 % of lines, 98.6 % of branches, all 52 cover points hit | 90 %, every point | `make coverage` |

| Proof | Result | Make target |
|---|---|---|
| Invariant 1, count of high phases (`inv1_count`) | proved, unbounded (21 s) | `make formal` |
| Invariant 2, designation once per rotation (`inv2_designation`) | proved, unbounded (163 s) | `make formal` |
| Invariant 3, minimum on, minimum off, maximum on (`inv3_timing`) | proved, unbounded (about 36 minutes) | `make formal` |
| Invariant 4, requantizer residue, carry bound, conservation (`inv4_requant`) | passes, bounded at 52 cycles (517 s) | `make formal` |
| Invariant 5, fault response (`prot_inv5`) | proved, unbounded (5 s) | `make formal` |

The proofs run at 4 phases, 4-cycle slots and 4 fine steps a cycle, and the
times were taken on a loaded machine. `inv4_requant` is bounded because PDR
does not converge on it. Its depth of 52 cycles reaches every way in which two
judgements of one carry slot can meet at that size: every pair of phase counts
meets at the period start of cycle 32, a window lasts at most 16 cycles, so
both windows around that start are judged by cycle 47 and reported in
cycle 48. Carries built up over more periods than the depth rest on the
one-step argument of `doc/verification.rst` (Formal proofs, Bounded depth),
which also states every proof's assumptions.

| Mutants | Result | Make target |
|---|---|---|
| 37 rows in `mutants/mutants.tsv`, on every unit (three rows left when their lines changed, ten added on the changed lines) | 29 killed, 6 proved equivalent by a miter (M23, M28, M35, M38, M39, M41), 2 waived as equivalent (M13, M32) | `make mutants` |

## Known issues

- Synthesis misses 480 MHz at the slow corner by 11.6 ps (total -70.2 ps),
  on the path from the designated phase's on timer through the choice of the
  applied k into the phase register of hm_mpm, and by 4.1 ps from the
  register file into the per-phase current average. Results move by about
  ±40 ps from run to run, and the synthesis tool's own layout estimate meets
  the clock. Place and route closes timing at both corners with +148 ps of
  setup slack. A look-ahead of the timing limits from the register file,
  tested in a copy, removes the register-file paths into hm_mpm but leaves the
  choice of k within about ±20 ps of the clock.
- At k of 1 or more a negative trim with `L + t < 0` is clipped at the
  designated phase's window start, so at 16 phases and d from 1024 to 1031 a
  trim below `-L` has no effect (d = 1025 with a trim of -4 delivers 1024,
  not 1021). No schedule can deliver such trims period after period while the
  count of high phases is kept at k or k + 1 in every cycle, because a pulse
  that rises on a clock edge covers only `floor(T / 32)` whole cycles
  (`doc/modulator.rst`, Trims). The balance target is met at the regulation
  tuning regardless.
- Commands below one cycle (d from 1 to 31 at 16 phases) need a pulse shorter
  than one clock period. They are delivered through the runt carry and are
  exact only on average. After a runt command, commands from 33 to 62 pay the
  carries left behind for up to 17 periods before every period is exact.
- A command that crosses a boundary of k above k = 1 (2047/2048, 7167/7168
  and 14335/14336 at 16 phases, 4095/4096 at 8) in consecutive slots raises
  the new head on the step up and takes it down on the step back. That fall
  is counted as a clip, but the phase pulses twice in its rotation
  (`cross16_*` and `cross8_4096` in `dv/known_issues.list`). The boundary
  between k = 0 and k = 1, where the loop runs at 600 A, shares its rises and
  is not affected.
- The first period after a shed or add at a high k is not delivered (a shed
  from 16 to 8 phases at d = 14336 delivers 14336 fine steps over its first
  period). `doc/modulator.rst` lists this and the other limits of the run
  rules.
