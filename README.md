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
- Pre-bias start, soft start, DVFS slew, OVP, UVP, OCP and the saturation fault with hiccup or latch, and power good.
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
| knee within 2 samples / false truncations, default build, seeds 1 to 3 | 98% / 0.1% | 99.76% to 100% / 0 false in about 6,150 clean cycles per run, both simulators | `make test`, `make coverage` (`top.detection`, `_seed2`, `_seed3`) |
| the same at every other build but the 8-bit ones | 98% / 0.1% | 98.71% to 100% / at most 1 false cut (0.05%) | `make test` (`top.detection_*`) |
| the same at 8-bit samples (s8, p2s8w4) | 98% / 0.1% | s8 85.43% / 1.229%, p2s8w4 93.58% / 0%, not met | `make test` (`top.detection_s8`, `_p2s8w4`) |
| peak-limit fallback, 4 MHz, 12 V to 0.55 V | every saturating cycle cut | 0 uncut pulses at the knee, 6 and 8 phases | `make test` (`top.peak_fallback*`) |
| current balance, 30% load or more, 200 cycles after a step, inductors spread 20%, 2 to 8 phases, 300 kHz to 4 MHz | within 5% of the mean | worst 3.38% (8 phases, 300 kHz), both simulators; 1 MHz at most 0.31%, 4 MHz at most 0.23% | `make test`, `make coverage` (`top.balance_step*`) |
| duty averaged over 16 cycles, 1 to 8 phases, PERIOD 112 to 1500 | within 1/16 count | worst 0.0620 of a clock, both simulators | `make test`, `make coverage` (`top.duty_res*`) |
| fixed-point slope against a NumPy least-squares fit | within 1 LSB | within 1 LSB on every readout | `make test` (`satdet.detect_w*`) |
| compensator against SciPy `lfilter` | stated bound of 1 command LSB | within the bound | `make test` (`vloop.comp_random`, `vloop.comp_const`) |
| load steps 3 A to 21 A and back with the nonlinear path | specification's bounds | step up 65.2 / 62.7 / 48.9 mV under at 300 kHz / 1 MHz / 4 MHz, inside the bounds; 300 kHz recovery misses under Verilator | `make test` (`top.nl_step_*`) |
| DVFS ramps 0.55 V to 0.9 V with feed-forward | within 32 mV, `pgood` held | 28.6 mV (29.9 mV under Verilator) | `make test` (`top.dvfs_track`) |
| precharged starts, 0 V to 0.82 V, 5 V and 12 V | 40 mV above the target, no discharge | highest 0.7459 V before RUN, no dip, no fault | `make test` (`top.precharge_levels`) |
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

- Detection at 8-bit samples misses both figures at the sense scale of the test plan (100 mA per LSB with ±2 LSB of noise): 85.43% within 2 samples with 1.229% false at s8, and 93.58% with no false cut at p2s8w4 (96.83% under Verilator). Two design attempts (a noise margin on the ratio test, then the settings rule by window) did not close it. By an estimate the design review gives, even an ideal four-sample ratio test reaches about 93% there (`top.detection_s8`, `top.detection_p2s8w4`).
- Regulation through pre-check cuts falls short. With every knee at 7 A, an 18 A load step makes the peak-mode pre-check cut pulses at the predicted crossing of the limit, and the rail settles at 0.713 V against 0.75 V ± 10 mV, where it holds 0.743 V with the pre-check off. Each cut still lowers the loop's history by its shortfall, and the prediction from the newest off-time sample cuts earlier than the real knee (`top.regulate_trunc`, design review DR-49). Before the timed cut, the pre-check cancelled whole pulses and the same step ended in UVP. So the gate-level run has no passing regulation test with truncation.
- A commit from 300 kHz to 4 MHz under 22.7 A, with the 5 A knee committed together with the period, collapses into UVP: the pre-check cancels the first 4 MHz pulses, and the integrator of the test's coefficient set cannot win their loss back (`top.freq_change_pending`, kept as written; `top.freq_change_commit` is the corrected test and passes). `top.freq_change` is kept as written and fails because its 64 A step is more than six knee-limited phases can carry.
- The 300 kHz load step with the nonlinear path recovers in 14,007 clocks under Verilator against the specification's 12,000 (`top.nl_step_300k`). At 5 V in the nonlinear path leaves the rail about 40 mV low for more than 200,000 clocks after a 3 A to 21 A step (design review DR-37); the specified bounds are for 12 V only.
- A start from 0 V at 4 MHz with the preload's dead-time lead set stays inside its start bounds, but after RUN the unloaded rail rises to 0.81 V and under 3 A sits up to 68 mV low (`top.precharge_4mhz`). The specification bounds starts at PERIOD 450 only.
- `top.balance` was written for the first balance law and is kept as written; under the present law its settings leave 42.8% against 5%. `top.balance_step` measures the target with the specified setting.
- Weaknesses of the checks: the balance part of the reference model was last brought to the reviewed law by the balance designer rather than by an independent verifier; the gate-level runs are zero-delay; the cover task of the shadow-register proof keeps the bus quiet after its first 16 clocks and the other units idle, so it shows the proof's own assumptions reachable but not every sequence of commits.
- Not fixed from the design review: a truncated pulse's shortfall also counts the balance trim's part of the cut (DR-48). A 56 A load release at eight phases and 300 kHz trips OVP; no bound is stated for it.

## Release 1.0

Release 1.0 is not stated yet. What stands between the block and it: detection at 8-bit samples, regulation through pre-check cuts during a load step (`top.regulate_trunc`), the layout, equivalence and gate-level runs of the final RTL, the frequency-change and start cases above, and a gate-level regulation test with truncation that passes. None of the known issues is a data corruption or a hang.
