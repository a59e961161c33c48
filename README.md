# Harmattan-MPM

Harmattan-MPM is a 16-phase digital multiphase modulator and voltage-loop
controller in SystemVerilog, for a 12 V to 0.75 V, 600 A accelerator core rail.
It places every falling phase edge to one 65 ps fine step (14-bit duty
resolution) through an external 32-tap delay line, takes a new command every
slot (1/16 of the 937.5 kHz period), sheds to 8, 4, 2 or 1 phases, and closes
the loop with a PID compensator and a load line. It runs on one 480 MHz clock.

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
- First-order error-feedback requantizer from the 18-bit compensator output to
  the 14-bit command, with a separate runt carry.
- Minimum on-time, minimum off-time and maximum on-time enforced on every
  phase, including the off time seen after the delay line.
- PID compensator with two coefficient banks, anti-windup, a bounded
  large-undershoot boost and a manual duty mode.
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
| `dv/` | Unit testbenches (`dv/unit/`), top-level testbenches (`dv/top/`), models, reference model, test inputs (`dv/tests/cases/`) |
| `formal/` | Proofs of the invariants at the small size |
| `syn/` | Timing constraints and the layout flow configuration |
| `sw/` | Register header |
| `tools/` | Make include and scripts for the team's simulator, synthesis, router and equivalence tools; `tools/README.rst` names them and their versions |
| `scripts/` | Test runner, coverage summary, mutant draw and run |

## Running

`make ci` runs lint, the tests, the elaboration check, coverage and the
mutants that are in CI. The targets are:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, full size and small size |
| `make test` | Every unit and top-level test on the simulator |
| `make elab` | The synthesis tool's design check: no latch, loop, undriven or multiply driven net |
| `make coverage` | The same testbenches under Verilator, line and branch coverage |
| `make mutants` | Planted one-line RTL faults, each against its test |
| `make formal` | The invariant proofs (outside CI) |
| `make synth` | Synthesis for ASAP7 at 480 MHz, slow corner (outside CI) |
| `make sweep` | The full edge-accuracy sweep over all 16384 commands (outside CI) |
| `make pnr` | Place and route (outside CI) |

## Measured results

Figures are from the final tree unless the row says otherwise. The targets are
those of the requirements.

| Target | Measured | Requirement | Make target (test) |
|---|---|---|---|
| Regulation at 600 A, one-LSB ADC noise | 0.10 mV from the load-line reference | within 0.5 mV | `make test` (`regulation`) |
| Latency, voltage sample to PWM edge | 9 cycles | at most 10 | `make test` (`latency_up`, `latency_down`) |
| Change of the on-phase count | in the slot of the sample | current slot | `make test` (`latency_up`, `latency_down`) |
| Current balance, 16 phases, regulation-tuned PID | 4.8 % | within 3 % | `make test` (`balance16`), missed |
| Current balance, 16 phases, low-gain PID | 0.50 % | within 3 % | `make test` (`balance16_low_gain`) |
| Current balance, 8 phases, regulation-tuned PID | 0.89 % | within 3 % | `make test` (`balance8`) |
| Current balance, 8 phases, low-gain PID | 0.27 % | within 3 % | `make test` (`balance8_low_gain`) |
| Edge accuracy, fixed subset (random sample, stride, top of range) | 0 fine steps | within 1 | `make test` (`edge_sample`, `edge_stride`, `edge_top`) |
| Edge accuracy, MSB-boundary commands | 15 fine steps at d = 15360, 0 elsewhere | within 1 | `make test` (`edge_sweep`), missed |
| Edge accuracy, all 16384 commands | 16378 within one step, worst 45 (d = 33 to 37 after the runt range, and d = 15360); run on an earlier tree, not rerun | within 1 | `make sweep` |
| Per-phase on-time over 16 periods | within one fine step on the 63 commands checked | within 1 | `make sweep` (earlier tree) |
| Synthesis, ASAP7 slow corner, 2083 ps | 27,186 cells, worst setup slack -6.3 ps on two endpoints (total -10.2 ps) | no negative slack | `make synth`, missed |
| Place and route, slow and fast corners | setup +107 ps, hold +18.9 ps, no DRC; on the netlist of an earlier tree, not rerun | no negative slack | `make pnr` |
| Line and branch coverage | 99.5 % of lines, 98.4 % of branches | 90 % | `make coverage` |

| Proof | Result | Make target |
|---|---|---|
| Invariant 1, count of high phases (`inv1_count`) | proved, unbounded | `make formal` |
| Invariant 2, designation once per rotation (`inv2_designation`) | proved, unbounded | `make formal` |
| Invariant 3, minimum on, minimum off, maximum on (`inv3_timing`) | proved, unbounded | `make formal` |
| Invariant 4, requantizer residue, carry bound, conservation (`inv4_requant`) | bounded to depth 40, fails at cycle 35 | `make formal`, missed |
| Invariant 5, fault response (`prot_inv5`) | proved, unbounded | `make formal` |

The proofs run at 4 phases, 4-cycle slots and 2 fine bits, outside CI.
`doc/verification.rst` states their assumptions.

| Mutants | Result | Make target |
|---|---|---|
| 30 rows in `mutants/mutants.tsv` (three earlier rows left when their lines changed) | 26 killed, 1 proved equivalent (M23), 2 waived as equivalent (M13, M32), 1 survivor (M28, hm_mpm, outside CI) | `make mutants` |

## Known issues

- Current balance at 16 phases with the regulation-tuned PID is 4.8 %, above
  the 3 % target (`balance16`). The unfiltered derivative term puts noise on
  the command, and near the normal operating point (d close to 1024) a
  negative trim at k of 1 or more is clipped at the window start. The low-gain
  PID meets the target.
- Edge accuracy is missed by up to 15 fine steps in the first period after the
  command steps from k = N-2 to k = N-1 (15359 to 15360 at 16 phases), in
  `edge_sweep`, `edge_k15` and the unit test `mod_top_step`. Every later period
  is exact.
- Commands below one cycle (d from 1 to 31 at 16 phases) need a pulse shorter
  than one clock period, which a rise on a clock edge cannot make. They are
  delivered through the runt carry and are exact only on average over the carry
  cycle. The first commands above the runt range (d = 33 to 37) deliver the
  carry left from below it in their first period.
- Synthesis misses 480 MHz at the slow corner by 6.3 ps on two endpoints in
  hm_mpm, on the path from the maximum on-time in force through the feasibility
  check into the phase register, after three rounds of RTL fixes. The synthesis
  tool's own layout estimate meets the clock by 10 ps. A look-ahead of the
  timing limits from the register file, as is done for the phase count, would
  let hm_mpm register those compares.
- The bounded proof of invariant 4 fails at one phase: one rotation position
  can be judged twice before the first report's carry reaches the command, so
  the runt adjustment is counted twice and the carry leaves its bound of one
  minimum pulse. It needs the shed to one phase and a runt command.
- The equivalence check of the routed netlist, the simulation of the
  synthesized netlist from unknown values, and the layout of the final netlist
  were not run for this tree.
- Mutants in hm_mpm and hm_lsb are not yet in CI, because `mod_top_step` is a
  known issue. M28 (the reset value of the applied k) survives; it cannot
  change an output, and its equivalence proof is not yet written.
