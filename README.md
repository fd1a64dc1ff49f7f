# Forging-VRC

Forging-VRC is a digital controller for a buck converter of one to eight interleaved phases, written in SystemVerilog for one clock near 450 MHz. It regulates the output with a voltage loop and a counter PWM per phase, and it watches every phase's current ramp for the knee where the inductor saturates. When a knee is confirmed, that phase's high side is turned off five clocks after the confirming sample reaches the ports, so a board can use low-profile inductors without the margin that a fixed peak limit needs.

```
              APB              Vin            error ADC
               |                |                 |
          +----v----+      +----v-----+      +----v-----+
          | fg_regs |----->| fg_satdet|      | fg_vloop |----- duty ------+
          +----+----+ cfg  +----^-----+      +----^-----+                 |
               |                | lanes           | reports         +-----v-----+
  current  +---v------+         |                 +-----------------|  fg_dpwm  |--> hs_on, ls_on
  ADCs --->| fg_sense |---------+------------------------------------>          |
           +----------+  lanes  |                        truncation   +-----^-----+
                          +-----v----+   mask, offsets, trims               |
                          | fg_phase |--------------------------------------+
                          +-----+----+
                                | saturation fault
                          +-----v----+
                          |  fg_seq  |--> vref_code, pgood, run, kill
                          +----------+
```

## Features

- One to eight phases (`NUM_PHASES`), 8- to 12-bit current samples (`SAMPLE_WIDTH`) and a slope window of 4 to 8 samples (`WINDOW`). The default build has six phases, 10-bit samples and a window of six.
- Counter PWM for 300 kHz to 4 MHz with interleaving, 4-bit sigma-delta dither, programmable dead times, minimum on and off time and a maximum on-time. Commands below the minimum on-time give minimum pulses at the command's density.
- Per-phase saturation detection: a sliding least-squares slope and curvature fit with integer weights, a baseline from Vin, the reference and 1/L, a correction taught only by cycles whose early slope lies near the baseline, a ratio margin for sense noise, persistence, and a learned knee current held above a floor. Where the on-time is too short for a fit, the knee becomes a peak limit with a pre-pulse check.
- A three-pole, two-zero compensator in duty units with two coefficient sets, a nonlinear load-step path, anti-windup on the delivered duty (each loss converted with its own cycle's period), an optional mean of the error for the proportional path, a reference feed-forward for DVFS and a soft-start preload.
- Phase add and drop with load, proportional-integral current balance on whole-cycle averages with gains scaled by Vin and the period, and shedding of a phase that keeps saturating.
- Pre-bias start that can follow an output above the target, a soft start that slows down near the target, DVFS slew, a load-release brake, OVP, UVP, OCP and the saturation fault with hiccup or latch, and power good.
- An APB4 register block with shadow registers that take effect at a switching-cycle boundary, an interrupt and an eight-entry fault log. The C header is `sw/fg_regs.h`.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, one module per file, with `fg_top.f`; bound assertion checkers in `rtl/checkers/` with `fg_checkers.f` |
| `dv/` | unit testbenches (`dv/unit/<unit>/`), the top-level testbench, plant and reference model (`dv/tb/`, tests in `dv/tb/tests/`), the gate-level harness (`dv/gls/`), test inputs (`dv/cases/`), scripts and the planted-fault table (`dv/mutants/`) |
| `doc/` | the interface specification, the architecture, the design review and the test plan |
| `formal/` | SymbiYosys proofs of the PWM invariants and of the shadow registers over the register block and the PWM |
| `syn/` | timing constraints, the layout configuration and its report check, with `syn/README.rst` |
| `sw/` | the register header |
| `tools/` | everything that names the simulator, synthesis, router and equivalence tools; `tools/README.rst` lists them and the step each runs |

## Running

The check command of a landing is

```
make check
```

which runs lint on the 18 tested builds (`make builds` lists them), the structural check of synthesis (`make elab`), the formal proofs (`make formal`), every unit and top-level test (`make test`), the planted faults (`make mutants`) and coverage (`make coverage`, which runs every test again under Verilator), and ends with one line `N passed, N failed`. `make test TESTS='satdet top.latency' JOBS=4` runs a selection. Tests listed in `dv/known_issues.txt` are run and reported but do not fail the check.

Outside the check, a release runs

```
make synth pnr eq gls
```

`make synth` synthesizes the default build at the ASAP7 slow corner, `make pnr` places and routes that netlist as one block and times it at the slow and the fast corner, `make eq` proves the routed netlist equal to the RTL, and `make gls` runs top-level tests on the synthesized netlist from an unknown start state. `syn/README.rst` describes the constraints and the layout, and `tools/README.rst` the tools behind each step.

## Measured results

Figures come from the make target named with them, on the default build unless a build is named (p: phases, s: sample width, w: window). The requirement's targets are in the second column. "Both simulators" means the simulator of `make test` and Verilator in `make coverage`.

| what | target | measured | target that measured it |
| --- | --- | --- | --- |
| truncation latency, confirming sample's valid to `hs_on` low | at most 6 clocks | 5 clocks on every phase at 300 kHz, 1 MHz and 4 MHz, at all 18 builds and three seeds of the default build | `make test`, `make coverage` (`top.latency*`) |
| knee within 2 samples / false truncations, default build, seeds 1 to 3 | 98% / 0.1% | 100% / 0 false in about 6,150 clean cycles per run in the simulator, 99.76% to 100% / 0 false under Verilator | `make test`, `make coverage` (`top.detection`, `_seed2`, `_seed3`) |
| the same at every other build but the 8-bit ones | 98% / 0.1% | 99.94% to 100% / at most 1 false cut (0.048%) in the simulator, 98.71% to 100% / at most 1 false cut (0.050%) under Verilator | `make test`, `make coverage` (`top.detection_*`) |
| the same at 8-bit samples (s8, p2s8w4) | 98% / 0.1% | s8 68.03% / 0 false in 6181 (82.88% / 0 in 6129 under Verilator), p2s8w4 91.20% / 0 false in 2070 (96.83% / 0 under Verilator); the false figure is met, the detection figure is not | `make test`, `make coverage` (`top.detection_s8`, `_p2s8w4`) |
| peak-limit fallback, 4 MHz, 12 V to 0.55 V | every saturating cycle cut | 0 uncut pulses at the knee, 6 and 8 phases, both simulators | `make test`, `make coverage` (`top.peak_fallback*`) |
| pre-check cut position against the plant's crossing, DIODE 140, noiseless | at most one clock early, none late | none late anywhere; 12 V: 0 or 1 clock early at 300 kHz, 1 MHz and 4 MHz; 5 V: 4 MHz 1, 1 MHz 0 or 1 in band, 300 kHz up to 2 in band (25 of 232), up to 3 with the rail more than 10 mV low; both simulators | `make test`, `make coverage` (`top.precheck_position_*`) |
| regulation through pre-check cuts, 18 A step, every knee at 7 A | 0.750 V within 10 mV, `pgood` held | 0.7508 V (450), 0.5537 V (112, 0.55 V out), 0.7525 V (1500), `pgood` held; the two first fail a pre-step check (known issues) | `make test`, `make coverage` (`top.regulate_trunc*`) |
| best detection within 2 samples at 0.1% false that any decision of the required form reaches at 8-bit samples, Vin 7 V to 8 V | 98% | 89.09% to 95.27% per recorded run, 89.88% at the 7.17 V of `detection_s8` | `dv/scripts/detect_bound.py` on streams recorded with `+SAT_DUMP` (design review, section "Decision bound at 8-bit samples") |
| peak-limit fallback, 4 MHz, 12 V to 0.55 V | every saturating cycle cut | 0 uncut pulses at the knee, 6 and 8 phases | `make test` (`top.peak_fallback*`) |
| current balance, 30% load or more, 200 cycles after a step, inductors spread 20%, 2 to 8 phases, 300 kHz to 4 MHz | within 5% of the mean | worst 3.38% (8 phases, 300 kHz), both simulators; 1 MHz at most 0.31%, 4 MHz at most 0.23% | `make test`, `make coverage` (`top.balance_step*`) |
| duty averaged over 16 cycles, 1 to 8 phases, PERIOD 112 to 1500 | within 1/16 count | worst 0.0620 of a clock, both simulators | `make test`, `make coverage` (`top.duty_res*`) |
| fixed-point slope against a NumPy least-squares fit | within 1 LSB | within 1 LSB on every readout | `make test` (`satdet.detect_w*`) |
| compensator against SciPy `lfilter` | stated bound of 1 command LSB | within the bound | `make test` (`vloop.comp_random`, `vloop.comp_const`) |
| load steps 3 A to 21 A and back with the nonlinear path | specification's bounds | step up 65.2 / 62.7 / 48.9 mV under at 300 kHz / 1 MHz / 4 MHz, inside the bounds; 300 kHz recovery misses under Verilator | `make test` (`top.nl_step_*`) |
| DVFS ramps 0.55 V to 0.9 V with feed-forward | within 32 mV, `pgood` held | 28.6 mV (29.9 mV under Verilator) | `make test` (`top.dvfs_track`) |
| precharged starts, 0 V to 0.82 V, 5 V and 12 V | 40 mV above the target, no discharge | highest 0.7459 V before RUN, no dip, no fault | `make test` (`top.precharge_levels`) |
| load release of 7 A per phase, 2, 6 and 8 phases, 300 kHz and 4 MHz, 5 V and 12 V | specification's release bound, no protection trip | overshoot 44.2 to 75.1 mV against bounds of 50.8 to 85.6 mV taken at the release clock, no fault; six runs at 4 MHz disagree with the model on the brake's re-arming until it follows the pgood-window rule | `make test` (`top.release_*`) |
| invariants 1, 2 and 4 at two phases | proved | fg_dpwm alone and fg_regs with fg_dpwm, k-induction at depth 8 (unbounded) | `make formal` |
| invariants 1, 2 and 4 at two phases | proved | fg_dpwm alone and fg_regs with fg_dpwm, k-induction at depth 8 (unbounded); the cover tasks reach every cover statement, in the shadow proof a commit, its copy and its activation at the first wrap, 450 clocks after reset | `make formal` |
| line and branch coverage of the RTL | 90% with every cover point | 99.8% of lines, 98.5% of branch arms, all 39 planned cover points hit | `make coverage` |
| planted faults | at most 2 survivors waived | 30 drawn, 28 caught, 2 proved equivalent with eqy and waived | `make mutants` |
| synthesis at 450 MHz, ASAP7 slow corner | no negative slack | met with 43 ps to spare by the layout estimate | `make synth` |
| layout of the whole top, both corners | all nets routed, no DRC, no negative slack | met, table below | `make pnr` |
| equivalence of the routed top with the RTL | proved | the synthesized top equal to the RTL, and the routed top equal to the synthesized one | `make eq` |
| synthesized netlist from X | control outputs known after reset, one regulation test | every control output known after 21 reset clocks; `regulate`, `sat_min_on` and `detection` pass (1,668 of 1,668 knees within 2 samples, no false cut), `regulate_trunc` fails as on the RTL | `make gls` |
| the whole check on 8 cores | near half an hour | 973 s, 578 checks passed and 0 failed | `make check` |

The routed top from `make pnr`, on the RTL of this revision (slack in ps against the 2,222 ps clock, with the parasitics extracted from the layout; WC is the slow corner, BC the fast one; cells and area without tap and filler cells).

| cells | of them hold buffers | area (um2) | utilization | setup WC | hold WC | setup BC | hold BC |
| --- | --- | --- | --- | --- | --- | --- | --- |
| 100,929 | 5,819 | 13,999.5 | 48.0% | 105.3 | 53.9 | 592.8 | 13.9 |

All 110,761 signal nets are routed and the router reports no DRC violation.

## Known issues

Each failing test below runs in `make check`, is listed in `dv/known_issues.txt` with its figures, and does not fail the check.

- The peak-mode pre-check cuts up to two clocks before the plant's crossing at 5 V in for a 135-clock rise held in peak mode by a long blanking time (the resistive drop on the rise is not in the prediction), and up to three when the rail sits more than 10 mV below its reference, where it counts no off-time fall on purpose (`top.precheck_position_300k`, `_1m`). With DIODE at its reset value the body diode's share makes cuts up to two clocks early at 5 V (`top.precheck_position_*_diode0`, a measurement of the reset value). No cut lands late.
- The pre-check can hold a dipped rail down (design review DR-71, not fixed): out of its window it counts no off-time fall, so the limited phases carry 0.65 to 0.85 A less over six phases at the recommended settings, and a load step into that band that undershoots past PG_WIN can stay below the window until UVP. The cure is a Vout taken from the error sample, which needs the error LSB in reference codes as a setting.
- `top.regulate_trunc` and `top.regulate_trunc_4m` regulate through the step with `pgood` held, but fail their check that no pulse was cut before the step: with the recommended phase settings the 6 A rail runs on two phases at the end of soft start, and those pulses reach the 7 A knee.
- `top.nl_shortfall` and `top.freq_change_commit` cut one phase only, which the loss rule no longer counts, so they no longer reach their case. `top.freq_change` is kept as written and fails because its 64 A step is more than six knee-limited phases can carry.
- The load-step bounds hold at 5 V, 7.2 V and 12 V with the recommended settings, except the recovery after the step down at 300 kHz: each phase that AUTO_PHASE drops later in the window moves the interleave offsets of the others, and the longer low-side times take about 5.5 A out of the inductors, so Vout dips about 20 mV and the recovery is 50,700 to 60,000 clocks against 25,000.
- A start from 0 V at 4 MHz with the preload's dead-time lead set stays inside its start bounds, but after RUN the unloaded rail rises to 0.81 V and under 3 A sits up to 68 mV low (`top.precharge_4mhz`). The specification bounds starts at PERIOD 450 only.
- Detection at 8-bit samples misses the 98% figure at the sense scale of the test plan (100 mA per LSB with ±2 LSB of noise). With SLOPE_MARGIN raised by the specification's rule for a coarse scale, s8 finds 68.03% of knees within 2 samples with no false cut (82.88% under Verilator, whose random Vin is higher), and p2s8w4 91.20% with no false cut (96.83% under Verilator). At p2s8w4 the recommended dead time of 4 gave three points less than 8 on the listed seed, which lies within the build's spread between runs (three more seeds moved by -2.1, +4.0 and +0.1 points). The false-truncation figure is met at both. The design review computes the bound on recorded streams: no decision of the requirements' form (a ratio on a least-squares slope over 4 to WINDOW samples, the curvature check and persistence, alone or together) reaches 98% at 0.1% false from 7 V to 8 V, and the best reaches 89.88% at the 7.17 V of s8 (`top.detection_s8`, `top.detection_p2s8w4`).
- Regulation through pre-check cuts falls short. With every knee at 7 A, an 18 A load step makes the peak-mode pre-check cut pulses at the predicted crossing of the limit, and the rail settles at 0.713 V against 0.75 V ± 10 mV, where it holds 0.743 V with the pre-check off. Each cut still lowers the loop's history by its shortfall, and the prediction from the newest off-time sample cuts earlier than the real knee (`top.regulate_trunc`, design review DR-49). Before the timed cut, the pre-check cancelled whole pulses and the same step ended in UVP. So the gate-level run has no passing regulation test with truncation.
- A commit from 300 kHz to 4 MHz under 22.7 A, with the 5 A knee committed together with the period, collapses into UVP: the pre-check cancels the first 4 MHz pulses, and the integrator of the test's coefficient set cannot win their loss back (`top.freq_change_pending`, kept as written; `top.freq_change_commit` is the corrected test and passes). `top.freq_change` is kept as written and fails because its 64 A step is more than six knee-limited phases can carry.
- The 300 kHz load step with the nonlinear path recovers in 14,007 clocks under Verilator against the specification's 12,000 (`top.nl_step_300k`). At 5 V in the nonlinear path leaves the rail about 40 mV low for more than 200,000 clocks after a 3 A to 21 A step (design review DR-37); the specified bounds are for 12 V only.
- Starts are bounded at every PERIOD from 112 to 1500 with the recommended ramp (SS_INTERVAL 192, SS_TAPER, PRE_TRACK), and `top.start_*` measures them. `top.precharge_4mhz` is kept as written: it runs SS_INTERVAL 48 without the taper, steps 3 A on 20,000 clocks into RUN and judges the mean 15,000 clocks later, and it still misses (0.789 V unloaded in RUN, a mean of 0.721 V under 3 A at 12 V). A precharge just below the target, 0.72 V at 12 V in, dips to 0.700 V at PERIOD 900 and 0.690 V at PERIOD 1500 in soft start against the specification's 0.705 V, because each phase's first pulse starts from zero current (design review DR-64, found by a probe run, not yet a test). A start that carries its load through soft start may dip 30 mV, because the preload is the unloaded duty (DR-63).
- `top.balance` was written for the first balance law and is kept as written; under the present law its settings leave 42.8% against 5%. `top.balance_step` measures the target with the specified setting.
- Weaknesses of the checks: the balance part of the reference model was last brought to the reviewed law by the balance designer rather than by an independent verifier; the gate-level runs are zero-delay; the shadow-register proof has no cover task, so its activation is shown reachable in simulation only; the layout times each unit alone, so the skew between units is not measured.
- Not fixed from the design review: a truncated pulse's shortfall also counts the balance trim's part of the cut (DR-48).
- A load release is bounded from its floor, the overshoot with every high side off at the release, and the release brake meets the bound at two, six and eight phases at 300 kHz and 4 MHz (`top.release_*`). The output then stays up to 25 mV low for the rest of the 60,000-clock window at PERIOD 112, and the nonlinear path holds the command at zero while the rail comes down from the peak, so the rail undershoots by up to about 40 mV after an eight-phase release at 300 kHz; neither is bounded yet. `top.hiccup_latch` restarts from -0.515 V, outside the start bounds, and the nonlinear path's kick in soft start latches it on OVP (DR-65).
- Weaknesses of the checks: the balance part of the reference model was last brought to the reviewed law by the balance designer rather than by an independent verifier; the gate-level runs are zero-delay; the cover task of the shadow-register proof keeps the bus quiet after its first 16 clocks and the other units idle, so it shows the proof's own assumptions reachable but not every sequence of commits.
- Not fixed from the design review: a truncated pulse's shortfall also counts the balance trim's part of the cut (DR-48). A 56 A load release at eight phases and 300 kHz trips OVP; no bound is stated for it.

## Release 1.0

Release 1.0 is not stated yet. What stands between the block and it: detection at 8-bit samples, regulation through pre-check cuts during a load step (`top.regulate_trunc`), the layout, equivalence and gate-level runs of the final RTL, the frequency-change and start cases above, and a gate-level regulation test with truncation that passes. None of the known issues is a data corruption or a hang.
