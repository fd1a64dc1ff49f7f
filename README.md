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
- Counter PWM for 300 kHz to 4 MHz with interleaving, 4-bit sigma-delta dither, programmable dead times, minimum on and off time and a maximum on-time. Commands below the minimum on-time give minimum pulses at the command's density, and a skipped pulse keeps the low side on.
- Per-phase saturation detection: a sliding least-squares slope and curvature fit with integer weights, a baseline from Vin, the reference and 1/L that takes Vout from the error sample while the rail sags, a fit that starts above the converter's floor, a correction kept finer than the baseline and taught only by cycles whose early slope lies near it, a ratio margin for sense noise, a cap on the fit length for coarse sense scales, persistence, and a learned knee current held between a floor and the loaded value. Where the on-time is too short for a fit, the knee becomes a peak limit, with a check before each pulse that predicts the current from the rise of the high side and ends the pulse before it reaches the limit. The same check guards a longer pulse that starts so near the limit that the slope tests could not cut it, as after every pulse of a phase that is already cut at its limit. The check takes Vout from the error sample, so it stays right while the rail sags.
- A three-pole, two-zero compensator in duty units with two coefficient sets, a nonlinear load-step path, anti-windup on the delivered duty (the loss that every active phase took, without the balance trim's part, each converted with its own cycle's period), an optional mean of the error for the proportional path, a reference feed-forward for DVFS, a lift of the history that carries a light-load DVFS ramp, and a soft-start preload.
- Phase add and drop with load, interleave offsets that move in bounded steps when phases leave, proportional-integral current balance on whole-cycle averages with gains scaled by Vin and the period, and shedding of a phase that keeps saturating.
- Pre-bias start that can follow an output above the target, a soft start that slows down near the target and shapes each phase's first two pulses, DVFS slew, a load-release brake, OVP with a discharge that ends at a negative current limit or a time bound, UVP, OCP and the saturation fault with hiccup or latch, and power good.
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

which runs lint on the 18 tested builds (`make builds` lists them), the structural check of synthesis (`make elab`), the formal proofs (`make formal`), every unit and top-level test (`make test`), the planted faults (`make mutants`) and coverage (`make coverage`, which runs every test again under Verilator), and ends with one line `N passed, N failed`. `make test TESTS='satdet top.latency' JOBS=4` runs a selection. Tests listed in `dv/known_issues.txt` are run and reported, and a listed test does not fail the check when every error it prints matches its entry's pattern (test plan, introduction).

Outside the check, a release runs

```
make synth pnr eq gls
```

`make synth` synthesizes the default build at the ASAP7 slow corner, `make pnr` places and routes that netlist as one block and times it at the slow and the fast corner, `make eq` proves the routed netlist equal to the RTL, and `make gls` runs top-level tests on the synthesized netlist from an unknown start state. `syn/README.rst` describes the constraints and the layout, and `tools/README.rst` the tools behind each step.

## Measured results

Figures come from the make target named with them, on the default build unless a build is named (p: phases, s: sample width, w: window). The requirement's targets are in the second column, and the specification's bounds where the requirement gives none. "Both simulators" means the simulator of `make test` and Verilator in `make coverage`. Every top-level test runs on the recommended settings of the interface specification unless it tests a setting, with one exception that the test plan states (the quick start ramp of rails that do not test starts).

| what | target | measured | target that measured it |
| --- | --- | --- | --- |
| truncation latency, confirming sample's valid to `hs_on` low | at most 6 clocks | 5 clocks on every phase at 300 kHz, 1 MHz and 4 MHz, at all 18 builds and three seeds of the default build | `make test`, `make coverage` (`top.latency*`) |
| knee within 2 samples / false truncations at the recommended settings, 21 runs with Vin drawn from 5.2 V to 11.8 V and a drift of ±0.2 V over the 18 builds, and 5 runs pinned at 5.0 V | 98% / 0.1% | false truncations met by every run in both simulators, at most 0.048%. Detection met by every run of 10 bits or more in both simulators, from 5.0 V to 11.52 V, at worst 99.48% within 2 samples. At 9 bits met at 7.94 V and 9.07 V, not at 5.0 V (93.31% / 94.47%, simulator / Verilator). Not met at 8 bits: `detection_s8` 62.27% at 5.42 V and 90.21% at 8.17 V, `detection_p2s8w4` 92.55% at 9.82 V and 95.20% at 10.44 V, and at 5.0 V `detection_s8_5v` 52.95% / 55.28% and `detection_p2s8w4_5v` 55.81% / 56.93%. Per-run figures are in the test plan | `make test`, `make coverage` (`top.detection*`) |
| false truncations of a regulating rail with no knee, 0.75 V from 5.0 V, 30% load, inductors spread 20% | 0.1% | met at PERIOD 1500 by the default build (2 of 7,980 pulses / none) and `s8` (1 of 7,980 / none), and by `p2s8w4` with two 150 nH inductors (none). Not met by `p2s8w4` with 120 nH and 180 nH, where the 180 nH phase takes every cut: 0.941% / 1.053% at PERIOD 1500 and 0.214% / 0.169% at PERIOD 450 (simulator / Verilator) | `make test`, `make coverage` (`top.clean_cut_*`) |
| best detection at 0.1% false that one setting of the required form reaches at 8-bit samples over the recorded runs (Vin 7.1 V to 11.4 V) | 98% | whole-window fit at WINDOW 6 at worst 70.93%, fit over the newest four (the FIT 4 rule) at worst 80.01%, and 82.82% at the Vin of `detection_s8`; the best decision of any single run at 7.17 V reaches 89.88% | `dv/scripts/detect_bound.py` on streams recorded with `+SAT_DUMP` (design review, "Decision bound at 8-bit samples") |
| best detection at 0.1% false of a decision of the required form with its threshold free, on two recordings at 9-bit samples pinned at 5.0 V | 98% | 95.40% for the ratio test, 97.22% for slope and curvature in one compare (a form the design does not have) | `dv/scripts/detect_bound.py` on streams recorded with `+SAT_DUMP` (design review, DR-117) |
| peak-limit fallback, 4 MHz, 12 V to 0.55 V | every saturating pulse cut | no pulse reached the 6 A knee in 32,142 pulses (6 phases) and 42,857 (8 phases), highest peak 5.993 A, both simulators | `make test`, `make coverage` (`top.peak_fallback*`) |
| overload at 4 MHz, 12 V to 0.55 V, inductors halving above 6 A, loads of 15 A to 40 A, with and without PEAK_BACKSTOP | every pulse ends at its limit | no pulse past the knee in 4,190 judged pulses, KNEE stays 240 (6 A) on every phase; at 35 A and 40 A, above the 33.3 A that the phases carry at the UVP threshold, UVP trips as specified and the rail restarts | `make test`, `make coverage` (`top.overload_4m*`) |
| capacity at the limit, six 7 A knees at 12 V, a constant load raised in small steps | the specification's formula at the mean cut current: UVP within 7% and the PG_WIN exit within 10% at PERIOD 1500, the exit between a cut one clock early and one at the limit at PERIOD 112 | PERIOD 1500: cuts at a mean of 11.308 A, out of PG_WIN at 9.4 A and UVP at 14.4 A of constant load, 0.9 A under the formula's 15.9 A at the trip (11.334 A, 9.2 A and 14.8 A under Verilator, 0.6 A under 16.0 A), every pulse cut in between; PERIOD 112: out of PG_WIN at 38.0 A with the 1 S load, inside 37.3 A to 38.3 A, in both simulators | `make test`, `make coverage` (`top.capacity_limit_*`) |
| pre-check cut against the plant's own crossing of the limit, DIODE at the board's drop, ERR_SCALE 0x40, noiseless samples | at most ceil(410 / R) clocks early (one clock where R is 410 or more), never late | no cut late anywhere; every cut 0 or 1 clock early at 12 V and at 1 MHz and 4 MHz; at 5 V and 300 kHz (135-clock rise, R above 410) 11 of 149 cuts with Vout in its window and 7 of 611 with it sagging come two clocks early; not met there | `make test`, `make coverage` (`top.precheck_position_*`) |
| load step into the band of knee-limited phases, 3 A to 36.5 A on 7 A knees, PERIOD 112 | back in PG_WIN with `pgood` within 20,000 clocks, no protection trip | back in PG_WIN at clock 15,996 and `pgood` at 15,868 after the step, no trip | `make test`, `make coverage` (`top.precheck_band`) |
| regulation through cuts, 18 A step with every knee at 7 A (0.75 V), and the same at 4 MHz (0.55 V) and 300 kHz | 0.750 V within 10 mV, `pgood` held | mean after the step 0.7505 V, 0.5517 V and 0.7528 V, `pgood` held, in both simulators | `make test`, `make coverage` (`top.regulate_trunc*`) |
| frequency change through shadow registers with a detection pending, 300 kHz to 4 MHz and back | no UVP, regulates | regulates both ways (0.7492 V at 4 MHz after the change) | `make test`, `make coverage` (`top.freq_change_pending`, `top.freq_pending_down`) |
| current balance, 30% load or more, 200 cycles after a step, inductors spread 20%, 2 to 8 phases, 300 kHz to 4 MHz | within 5% of the mean | met after the steps to 40% and 80%: worst 3.67% (300 kHz), at most 0.28% at 1 MHz and 4 MHz, in the simulator (worst 3.24% and at most 0.28% under Verilator). Not met at 30% load at 300 kHz, where the valleys lie under the sense floor: 7.77% in the simulator and 8.04% under Verilator (`balance_step_light`); 0.32% and 0.20% at 1 MHz and 4 MHz (0.26% and 0.21% under Verilator) | `make test`, `make coverage` (`top.balance_step*`) |
| balance law against an independent re-derivation from the specification | no difference | 0 differences in every frame of the balance and shed tests | `make test`, `make coverage` (post step of `top.balance_step*`, `balance_mask`, `shed_hold*`) |
| duty averaged over 16 cycles, 1 to 8 phases, PERIOD 112 to 1500 | within 1/16 count | worst 0.0598 of a clock | `make test`, `make coverage` (`top.duty_res*`) |
| fixed-point slope against a NumPy least-squares fit | within 1 LSB | within 1 LSB on every readout, capped fits included | `make test` (`satdet.detect_w*`, `fit_*`, `detect_s8w6`) |
| compensator against SciPy `lfilter` | stated bound of 1 command LSB | within the bound | `make test` (`vloop.comp_random`, `vloop.comp_const`) |
| load steps 3 A to 21 A and back at 5 V, 7.2 V, 8.5 V and 12 V, PERIOD 1500, 450 and 112 | specification's bounds | met at 1 MHz and 4 MHz in both simulators, with every phase kept at 21 A; at 300 kHz the step down recovers in 57,359 to 59,017 clocks against 25,000 on three of five runs in the simulator (48,412 to 58,937 clocks on three of five under Verilator) and undershoots 31.1 mV against 30 at 5 V; the step up meets 12,000 clocks but on seed 2 under Verilator (12,434); `nl_step_300k` recovers in 17,752 clocks and `nl_step_1m` overshoots 20.5 mV under Verilator | `make test`, `make coverage` (`top.step_*`, `top.nl_step_*`) |
| starts at PERIOD 112 to 1500, 5 V and 12 V, from 0 V and precharged, unloaded and loaded | specification's start bounds | all 17 cases inside every bound; from 0.82 V unloaded at 5 V and PERIOD 1500 the rail peaks at 0.8439 V against 0.8600 V, and from 0.72 V at 12 V it stays above 0.7075 V (PERIOD 1500) and 0.7130 V (PERIOD 900) against 0.705 V | `make test`, `make coverage` (`top.start_*`) |
| load release of 7 A per phase, 2, 6 and 8 phases, 300 kHz and 4 MHz, 5 V and 12 V | specification's release bound, no protection trip | every release inside its bound, no fault | `make test`, `make coverage` (`top.release_*`) |
| OVP discharge, 5 V and 12 V | output never below 0 V, restart reaches RUN | lowest Vout 0.000 V, low sides let go at -2.59 A at worst, every gate low 295 and 233 clocks after the fault, restart regulates | `make test`, `make coverage` (`top.ovp_discharge_*`, `top.hiccup_latch`) |
| DVFS ramps 0.55 V to 0.9 V with feed-forward, 12 A | within 32 mV, `pgood` held | worst 15.5 mV (12.8 mV at PERIOD 450) | `make test`, `make coverage` (`top.dvfs_track`) |
| the same ramps at PERIOD 112 with a 1 S load only | within 32 mV, `pgood` held | 22.5, 26.8, 24.0 and 30.0 mV (5 V up and down, 12 V up and down), `pgood` never low | `make test`, `make coverage` (`top.dvfs_light`) |
| invariants 1, 2 and 4 at two phases | proved | fg_dpwm alone (held cycles and the shaped first pulses included) and fg_regs with fg_dpwm, k-induction at depth 8 (unbounded); the cover tasks reach every cover statement | `make formal` |
| line and branch coverage of the RTL | 90% with every cover point | 99.8% of lines (2,563 of 2,568), 99.4% of branch arms (801 of 806), all 46 cover points hit | `make coverage` |
| planted faults (deliberate test bugs, applied to copies) | at most 2 survivors waived | 49 rows (five drawn in the logic of the protection mends, two rows dropped because slang refuses to build them), 47 caught, 2 proved equivalent with eqy and waived; `satdet.knee_cap_top` was added to catch M56, which `knee_cap` at 10-bit samples could not | `make mutants` |
| synthesis at 450 MHz, ASAP7 slow corner | no negative slack | 119,059 cells, 21,852 flops, met with 41 ps to spare by the layout estimate | `make synth` |
| layout of the whole top, both corners | all nets routed, no DRC, no negative slack | met, table below | `make pnr` |
| equivalence of the routed top with the RTL | proved | the synthesized top equal to the RTL and the routed top equal to the synthesized one | `make eq` |
| synthesized netlist from X | control outputs known after reset, regulation with truncation and detection pass | every control output known after 21 reset clocks; `regulate`, `regulate_trunc` (0.7505 V after the step), `sat_min_on` and `detection` at the recommended settings (11.03 V, 1,667 of 1,667 knees within 2 samples, no false cut in 6,173 clean cycles) pass | `make gls` |
| the whole check on 8 cores | near half an hour | not met: 3,601 s for `make check` in one `.ci/run` on a clean clone of the final commit (3,621 s with the installs), and 2,671 s in a run of the same RTL and tests an hour earlier, so the machine's speed varied by a third: lint on 18 builds, elab, formal, `make test` (375 passed, 0 failed, 19 listed known issues, and `nl_step_1m` and `step_12v_300k_s2` reported as listed tests that passed), `make mutants` (49 passed, 0 failed) and `make coverage` (422 passed, 0 failed, 20 listed known issues under Verilator, and `step_12v_300k` reported as passed); `.ci/run` ended with 866 passed, 0 failed both times. Under Verilator the longest single tests are `clean_cut_300k` (301 s and 475 s) and `balance_step` | `make check` |
The routed top from `make pnr`, on the RTL of this revision (slack in ps against the 2,222 ps clock, with the parasitics extracted from the layout; WC is the slow corner, BC the fast one; cells and area without tap and filler cells). Hold is timed with 20 ps of clock uncertainty and setup with 50 ps, for the reason `syn/fg_top.sdc` gives.

| cells | of them hold buffers | area (um2) | utilization | setup WC | hold WC | setup BC | hold BC |
| --- | --- | --- | --- | --- | --- | --- | --- |
| 128,378 | 6,193 | 17,790.0 | 47.7% | 191.8 | 58.0 | 619.4 | 17.5 |

All 141,677 signal nets are routed and the router reports no DRC violation and no antenna net.

## Known issues

Each failing test below runs in `make check`, is listed in `dv/known_issues.txt` with the failure it expects and its figures in both simulators, and does not fail the check. Any other failure of a listed test fails the check.

- Detection at 8-bit samples misses 98% within 2 samples at every input: `detection_s8` finds 62.27% at 5.42 V and 90.21% at 8.17 V, `detection_p2s8w4` 92.55% at 9.82 V and 95.20% at 10.44 V, and pinned at 5.0 V `detection_s8_5v` finds 52.95% and 55.28% and `detection_p2s8w4_5v` 55.81% and 56.93% (simulator, then Verilator). No decision of the required form reaches 98% at 0.1% false at this sense scale at the low end of the input range (design review, "Decision bound at 8-bit samples").
- False truncations at 8-bit samples exceed 0.1% on a phase whose inductor is 20% above nominal at 5 V in. In `top.clean_cut_p2s8w4_300k` (120 nH and 180 nH, PERIOD 1500) 0.941% of the pulses are cut in the simulator and 1.053% under Verilator, and at PERIOD 450 (`_1m`) 0.214% and 0.169%, every cut on the 180 nH phase. Over seeds 1 to 16 in the simulator the rail cuts 0.626% at PERIOD 1500, 2.108% at worst, and 0.154% at PERIOD 450, 0.292% at worst. That phase's healthy slope of 2.1 LSB per sample leaves RATIO and SLOPE_MARGIN 0x18 barely above the peak of the sense noise, and a correction held exactly at its right value still cuts. A cut ends the pulse early enough to leave its phase several amps short for some cycles, so the two phase currents lie up to 121% (168% under Verilator) apart over eight cycles, against about 5% on the rail with two 150 nH inductors, which cuts none. SLOPE_MARGIN 0x1C removes the cuts but lowers 8-bit detection by 2 to 14 points (DR-127).
- Detection at 9-bit samples misses 98% at the lowest input: `detection_s9_5v` finds 93.31% and 94.47% at 5.0 V, with at most 0.016% false. A ratio test of the required form with its threshold free reaches at best 95.40% there (DR-117). `detection_s9` meets both figures at 7.94 V and 9.07 V.
- The peak-mode pre-check misses its cut-position target at 5 V in and 300 kHz, where a 135-clock rise held in peak mode by a long blanking time is lower than predicted by the resistive drop, so some cuts come two clocks early. No cut is late anywhere, with Vout inside its window or not. With DIODE at its reset value 0 the body diode makes cuts two clocks early at 5 V at every frequency (`top.precheck_position_*_diode0`, a measurement of the reset value).
- Load steps at 300 kHz (DR-79, DR-87). The step down from 21 A recovers in 57,359 to 59,017 clocks against 25,000 on three of the five runs in the simulator and in 48,412 to 58,937 clocks on three of five under Verilator, and at 5 V it undershoots by 31.1 mV against 30 in the simulator. The step up meets 12,000 clocks on every run but seed 2 under Verilator (12,434), and `top.nl_step_300k` recovers in 17,752 clocks. Under Verilator `top.nl_step_1m` overshoots 20.5 mV against 20 mV. A trace shows the overshoot comes from the pulses of the nonlinear path itself, not from windup, and three loop rules against it made the figures worse (`top.step_*_300k*`, `top.nl_step_*`).
- `top.precharge_4mhz` is kept as written with SS_INTERVAL 48 and no taper and misses the regulation window after the start (0.7119 V at 12 V); the recommended ramp meets every start bound at PERIOD 112.
- `top.sf_gap` puts 24.75 A on six 7 A knees at 12 V in, beyond the capacity at the limit that the specification states (8.4 A at 0.75 V and 15.9 A at the UVP threshold, with the cuts at 11.3 A that the recommended PERSIST 1 gives, and 15.0 A and 15.4 A in all at the trip of `top.capacity_limit_300k` in the simulator and under Verilator), so UVP and hiccup are its specified outcome. `top.freq_change_commit` was written for the earlier loss rule and is kept as written. `sf_gap_all` and `freq_change_commit_all` test the same cases under the present rule and pass.
- The baseline correction is an offset learned at one headroom. After the input moves from 12 V to 5 V, an inductor with more than about 12% more or 17% less inductance than its INV_L leaves the baseline outside the teaching window, so clean cycles are cut or, with half the cycles saturated from their first sample, the baseline climbs towards the saturated slope. The specification asks such a board to keep each INV_L within 10% of its inductor. No test moves the input of a running rail that far (DR-116).
- Current balance at 30% load and 300 kHz misses 5%: `top.balance_step_light` leaves the worst phase 7.77% from the mean in the simulator and 8.04% under Verilator. Each valley lies near -4.8 A, under the -3.2 A floor of the testbench's current sense, and the clipped samples raise the cycle average of a phase with more ripple more, so equal averages leave unequal currents. The specification asks a board to place its sense floor below the lowest valley of the balance range (DR-121).
- The whole check takes 2,671 s to 3,601 s on 8 cores against the aim of half an hour. Coverage reruns every test under Verilator after building each test configuration, and those builds alone take 4,059 s to 6,616 s of the cores. The five `clean_cut` runs add 790 s to 1,090 s of the cores under Verilator and about 150 s in the simulator.
- Weaknesses of the checks. The gate-level runs are zero-delay, and in them the scoreboard's truncation counts differ in two places (one truncation seen where none is predicted on one phase of `regulate`, and more on-time requests than truncations seen in `sat_min_on`) while every port matches in every clock. The cover task of the shadow-register proof keeps the bus quiet after its first 16 clocks and the other units idle. The detection test pins the loop, so its phases wander and its rail sags 0.1 V to 0.35 V when the knees start cutting, and it leaves unscored a pulse whose ramp was saturated before its knee sample or read full scale of the current sense by two samples after it. At PERIOD 450 its on-time leaves no scoreable knee from about 11.6 V up, so the top of the input range is not measured (the highest run is at 11.52 V). Top-level rails that do not test starts use SS_INTERVAL 48 without the taper to fit their clock budgets. No top-level test leaves FAULT_WAIT or clears EN while an OVP discharge still runs (the sequencer unit test `discharge` does).

## Release 1.0

Release 1.0 is not stated. The layout, equivalence and gate-level figures are of the final RTL, the latency and duty-resolution targets are met at every build in both simulators, the balance target is met after every step to 40% and 80% and at 30% load at 1 MHz and 4 MHz, the detection target is met at every build of 10 bits or more at the recommended settings from 5.0 V to 11.52 V in both simulators, every pulse ends at its limit under overload at 4 MHz, and none of the known issues is a data corruption, a hang or a loss of regulation at the recommended settings. These listed misses may stand at the release, each with its bound or its cause stated: detection at 8-bit samples and at 9-bit samples at 5 V, the false truncations of an 8-bit board's stiffest phase at 5 V in, and the pre-check's cut position at 5 V in, where no cut is late. What stands between the block and the release is the balance at 30% load and 300 kHz on a sense whose floor clips the valleys, the recovery after load steps at 300 kHz (the step down at every input, the 5 V undershoot, the step up on one Verilator seed and `nl_step_300k`), the 0.5 mV overshoot of `nl_step_1m` under Verilator, all bounds of the specification, and the bound on INV_L that a board whose input moves far must keep.
