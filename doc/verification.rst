Forging-VRC verification plan
=============================

We check Forging-VRC at two levels. Every unit has its own testbench that drives the unit's interfaces directly and compares every output, clock by clock, with a reference written from the interface specification. The top testbench drives the ports of ``fg_top`` through models of the power stage, the three ADCs and an APB master, and a transaction-level model of the whole block checks what comes out. Bound checker modules (``rtl/checkers``) hold the concurrent assertions of each unit and stay on in every run.

Every test lives in a ``tests.txt`` list beside its testbench (the top testbench has one list per group of tests, ``tests_<group>.txt``, beside ``tests/fg_tests_<group>.svh``), one line per test with its top module, seed and plusargs. ``make test`` runs all of them in the simulator, and ``make coverage`` runs the same lists again under Verilator to measure line, branch and cover-point coverage. A test passes when the simulator exits with zero and prints ``PASS <name>``. Each test sets a budget of simulated clocks, and a watchdog fails it when the budget runs out.

A test that misses a target stays in its list and is also named in ``dv/known_issues.txt``, one line per test key with a regular expression between slashes and the reason. Such a test still runs, and its failure counts as known only when the run printed its ``FAIL`` line and every error of the run matches the expression in full. The errors are the test's ``ERROR`` lines, the ``FAIL`` line (the watchdog's budget line among them), every assertion the simulator reports and, after a ``PASS`` line, a failed post-run check (``post-check exit N``). Any other error, a time-out, a crash or a run that ends without a ``FAIL`` line is a plain failure. For example, the expression of ``precheck_position_300k`` takes only the 5 V leg's cut two clocks early, so a late cut or an uncut pulse at the limit fails the check. A listed test that passes is reported on a line of its own (``listed known issue passed: top.nl_step_1m``) and counts as a pass, because some entries fail in one simulator only.

Reference models
----------------

The references are written from the interface specification, and no expected value is taken from the design. Where the specification and the RTL disagree, the specification decides.

===============================  ==========================================================================
reference                        role
===============================  ==========================================================================
``dpwm_ref_pkg``                 clock-level PWM: starts, dead times, on-time bounds, dither, truncation, kill
sense bench model                strobes, due clocks, tags and trimmed currents, in 64-bit arithmetic
satdet bench model               slope fit, baseline and knee decisions, with a post-run check of the slopes
``vloop_ref_pkg``                compensator, nonlinear path, shortfall and clamps, in wide integers
phase bench model                averages, add and drop, shedding, balance trims and interleave offsets
seq bench model                  state machine, ramps, debounce, hiccup and power good
``regs_model_pkg``               register map, access types, commit timing, clamps, counters and fault log
``fg_model_pkg``                 whole block at the ports, with the scoreboard of the top testbench
===============================  ==========================================================================

The compensator coefficients of the top tests come from ``dv/cases/comp_coef.txt``. Fifteen tests also run a Python check on a dump after the simulation (``check_slope.py`` after the four ``detect`` tests, ``check_comp.py`` after ``comp_random`` and ``comp_const``, and ``check_balance.py`` after the six ``balance_step`` tests, ``balance_mask`` and the two ``shed_hold`` tests), and a failing check fails the test. The top test ``trace_repeat`` runs ``compare_runs.py`` afterwards, which runs the same command again with every trace and dump option of the testbench and compares the per-clock digest of the ports (``+PORT_DIGEST``) of the two runs. These checks run in both simulators, and an empty or missing dump fails them. ``balance`` carries the balance check too, but it is a listed known issue that fails before the check runs.

Unit tests
----------

fg_dpwm
~~~~~~~

The testbench runs six phases against ``dpwm_ref_pkg`` and compares the gate enables, starts, on-times and reports in every clock.

===============  ===========================================================================
test             checks
===============  ===========================================================================
ton_arith        on-time arithmetic over random duty, trims and periods, including skipped, low-clamped and high-clamped cycles
duty_res         16 consecutive on-times add up exactly to the command times PERIOD, from PERIOD 112 to 1500
max_duty         full duty at PERIOD 112 with the widest dead times, with no deferred or dropped start
period_change    alternating short and long periods with random masks, so starts are deferred and dropped
trunc_sweep      a truncation request at every clock of the on-time, plus late and stale requests
kill_random      both kill kinds at random points, with the low side kept off or timed out
inactive         a phase leaving the mask in mid-pulse parks, and a stop of the sequencer parks every phase
reset_mid        40 resets at random points of full traffic
random_init      normal operation after a reset from a random start state
early_end        a truncation or either kill one or two clocks after the start gives one report in s + 3 with no delivered on-time
ready_gate       no start while the loop is not ready, first starts at their offsets once it is, deferred starts held
first_pulse      shaped first and second pulses of phases that start from idle in soft start, with soft start toggled at random
held             held cycles: low commands and trims, early truncation requests, kills of both kinds and a phase leaving the mask during a held cycle
===============  ===========================================================================

fg_sense
~~~~~~~~

The testbench holds six builds (``+BUILD``), from one phase at 8 bits to eight phases at 12 bits, and compares every lane output, ``sample_drop`` and ``sample_err`` in every clock. Each test fails when it has not reached what it is for, for example a latency of the sweep that delivered no sample.

===============  ===========================================================================
test             checks
===============  ===========================================================================
smoke            ADC_LAT 4, unity gain, no gaps or spurious valids
traffic          random ADC_LAT, missing conversions, spurious valids, random gain, offset and BLANK
lat_sweep        ADC_LAT 1 to 31 and back, changed in mid-traffic
lat_reset        the same sweep with a reset before each change
corners          corner codes, gains and offsets, saturation of the trimmed current, and on-time samples at code zero, which must be tagged as blanked
blanking         frequent BLANK changes and long on-times
reset_mid        resets of 1 to 8 clocks at random points
random_init      normal operation after a reset from a random start state
===============  ===========================================================================

The lines with a ``_p1w8``, ``_p5w12``, ``_p8w8``, ``_p8w12`` or ``_p4w10`` suffix run the same tests at the other builds.

fg_satdet
~~~~~~~~~

The testbench holds five builds (``+BUILD``): b0 is the default (six phases, 10 bits, window 6), b1 is one phase with window 4, b2 is eight phases at 12 bits with window 8, b3 is five phases at 8 bits, and b4 is two phases at 8 bits with window 4. It plays current ramps with a knee into the lanes and checks every truncation request, knee update and baseline against its model. A reset leaves every knee at 0x1FFF, so the testbench loads the scenario's KNEE_INIT in the first clock after each reset, as a commit would.

===================  ===========================================================================
test                 checks
===================  ===========================================================================
knee_sweep           a knee at every post-blanking position, from 1 to 22 samples per pulse
four_samples         exactly four post-blanking samples per pulse, the least that can confirm
long_adc             ADC_LAT 31 with long pulses
mode_lat1/31         short periods where the peak pre-check and the slope path meet, at ADC_LAT 1 and 31
vref_ramp            a moving reference and Vin, which move the expected slope
persist4             PERSIST 4
detect_w4/6/8        detection rate and false cuts at each window with RATIO by the window rule, the slope fit checked offline
detect_s8w4          the same at 8 bits and window 4, with a healthy slope of 6 LSB per sample
detect_s8w6          the same at 8 bits and window 6 with the coarse-scale settings (FIT 4, SLOPE_MARGIN 0x1E)
fit_w6               FIT 4 at window 6, every request and slope readout against the model, at least 1,000 decisions on the capped fit
fit_random           FIT moved at random from 0 to 15 every 1,500 clocks at window 8, so cycles in flight keep the value of their start
learn                knee learning and the load of learned knees
learn_ceiling        the same with the rail sagging under the error rule, half the time to the error code's ceiling, whose cycles must not teach the correction (at least 20 held)
learn_round          with dithered early slopes the correction, averaged over the taught cycles, lies within 2 Q.4 LSB of the mean mismatch at BASE_SHIFT 4
learn_round_s5       the same at BASE_SHIFT 5
learn_round_s8       the same with 8-bit samples at BASE_SHIFT 6, where a correction kept in whole Q.4 units stays at zero
learn_steep          cycles saturated from their first sample stay out of teaching, and the correction stays within one LSB per sample of the healthy slope
steep_run            the same with sense noise, through a run of about 3,200 such cycles after the correction has settled
lock_in              knees confirmed at low currents against a KNEE_INIT inside the ramps: the knee stays above its floor, teaching goes on and false cuts stay within 0.1%
knee_cap             knees on both sides of a KNEE_INIT inside the ramps: at least 20 confirmations above it, and the knee never rises above the loaded value
knee_cap_top         the same at 12-bit samples with KNEE_INIT 5000, where the loaded value and the samples use the top bit of the current fields
first_drop           a cycle that loses its first post-blanking sample does not teach the correction
drops                dropped samples inside the fit window
reset_mid            resets in mid-traffic with the peak backstop on
random_init          normal operation after a reset from a random start state
knee_reset           one-clock resets after loaded knees, each of which must leave the knee at 0x1FFF, and no load after the last, so the floor of 0x1800 keeps every later confirmation from teaching (also ``_b3`` at 8 bits and ``_init`` from a random start state)
limit_older          peak mode at PERIOD 80 and ADC_LAT 31, where a pulse's last samples arrive after the next start
id_reuse             fifteen pulses inside blanking, so the sixteenth cycle reuses a cycle id
reuse_drop           at BLANK 0, a cycle with a drop marker among its first four samples, fifteen cancelled pulses, then its id again with four clean samples, which must start a new window and teach (at least 20 such cycles)
precheck_cut         pre-check cancels, cuts and untouched pulses at 4 MHz, DT_LH 8 and ADC_LAT 31
precheck_lead        the same at DT_LH 2, where the earliest request leaves more on-time than allowed
precheck_dt0/6       the same at DT_LH 0 and 6
precheck_lat1        the pre-check at ADC_LAT 1
precheck_lat9        ADC_LAT 9 at PERIOD 450, with ``pgood`` low half the time
precheck_fall        a large off-time slope (reference 1500) with DIODE 140, ``pgood`` low 30 % of the time
precheck_dt40        DT_LH 40 at PERIOD 450
precheck_s8          8-bit build at window 4, reference 900 and DIODE 60
precheck_stale       a commit activation every 1,000 clocks that moves KNEE_MARGIN and DIODE; cycles after it must make no pre-check
precheck_sample      long pulses at ADC_LAT 31 and 70-clock gaps in the samples before some starts, so the newest sample is on-time or too old
precheck_negative    off-time samples of -260 to -1 LSB against a limit of -20, so the pre-check cancels and cuts from a negative current
precheck_light       MIN_ON pulses from off-time samples of -200 to -1 LSB at 12 V in, with the reference ramping from 0.9 V to 0.55 V and the knee at 2047: no pre-check request and no peak request
precheck_slope       the pre-check in slope mode at PERIOD 112, ADC_LAT 1 and DT_LH 4 with pulses of 20 to 60 clocks: at least 100 slope-mode cycles whose request leaves fewer than ``3 + PERSIST`` useful strobes are cut, at least 100 whose predicted crossing comes later are left to the slope tests, and no slope-mode request leaves enough useful strobes
precheck_err         the error rule at ERR_SCALE 0x40 with half the error samples more than PG_WIN low, every rise, fall and fall flag against the model
precheck_err_fall    the same at VREF 1500 with DIODE 140
precheck_err_stale   the error rule with commit activations that move KNEE_MARGIN and DIODE
precheck_err_max     ERR_SCALE 0xFF, so Vout clamps at zero
precheck_err_ramp    the error rule while the reference ramps from 1500 to 1000 codes
precheck_err_ceil    half of the low error samples at the code ceiling 255, which must give Vout zero
===================  ===========================================================================

fg_vloop
~~~~~~~~

The testbench compares every duty command with ``vloop_ref_pkg`` and fails a test whose scenario was not reached (for example a clamp seen only one way).

===============  ===========================================================================
test             checks
===============  ===========================================================================
smoke            steady error samples with one coefficient set
random           everything at once: full-range errors, mixed sets, stops and restarts, DUTY_MAX changes
nl_path          the nonlinear path engaged and released, with both coefficient sets
shortfall        pulse reports whose shortfall feeds the anti-windup, limited and unlimited
early_valid      error samples sooner than 16 clocks after the last, counted and dropped
state_gate       stops at each of the 17 steps of the compensator schedule
clamp            commands clamped at zero and at DUTY_MAX
comp_random      step and noise response of a filter set, checked offline
comp_const       integrator response to a constant error, checked offline
sf_type3         one truncation shortfall with a type-3 set lowers the settled command by the shortfall
nl_shortfall     a sample with the nonlinear path engaged discards the pending shortfall, and the next sample starts from zero
preload          soft-start preload with Vin, DUTY_MAX and VREF_SCALE changing, stops, restarts and resets
ramp_lift        the ramp lift against the reference, up and down, with targets moved in mid-ramp
lift_hold        short ramps with frequent setting changes, so samples that hold the history come right after a lift and must keep it pending
===============  ===========================================================================

fg_phase
~~~~~~~~

Most tests run at six phases, and ``+PHASES`` selects the one, two, five or eight phase copy of the testbench. The model predicts the mask, offsets, trims and shed bits at every wrap.

===================  ===========================================================================
test                 checks
===================  ===========================================================================
ema,                 mean           average currents for every AVG_SHIFT, a constant current at PERIOD 115 against its true mean, and the balance law with random gains, Vin codes (zero among them) and periods
balance              balance trims bring every phase within 5 % of the mean
balance_add_drop     adds and drops with the balance on, where an added phase keeps trim zero until its first cycle average and a dropped one loses trim and integrator (six, eight and two phases)
balance_drift        20,000 frames at PERIOD 112 and a 5 V code with noisy, equal currents, where the sum of the trims stays within four per phase
trunc_hold           a phase truncating every cycle below the mean keeps its integrator at or below zero
restart              stops of one to four clocks shortly after a wrap leave every trim zero after the restart (six and eight phases)
add_drop             phases dropped at low load down to MIN_PHASES and added back, with DWELL
fast_add             the voltage loop's add-all request brings every phase back at once
shed                 a phase truncated SHED_COUNT cycles in a row is shed and returns after its clear
shed_sat             a shed that would empty the set gives a saturation fault and keeps the mask
shed_drop            a shed and a drop in one frame
shed_clear           a new shed beats a clear on the same edge
shed_mark            a truncated pulse followed by a clean one in the same frame still sheds its phase, a stop before the wrap clears the mark, and a run counted at SHED_COUNT zero marks once a count is committed (six and two phases)
sat_restart          after the saturation fault of an empty set, a restart that enables every phase again resolves the mask in force and raises no second fault (six and two phases)
commit               mask changes that wait for a commit activation
offsets              interleave offsets for every mask size at PERIOD 112, 1500 and random
reset                resets in mid-traffic return the reset mask
random               random settings, loads and truncations
rand_init            known outputs after a reset from a random start state
ripple               balance trims stay within the sampling bias when the phase currents carry ripple
ripple_five          the same on a five-phase build
ripple_eight         the same on an eight-phase build
avg_drops            1% dropped samples at PERIOD 1500 still give an average for nearly every cycle, with the marker counted as a repeat
avg_drops_eight      the same on an eight-phase build
avg_parked           a phase dropped in mid-cycle gives no average from its parked samples and averages again once it returns
avg_parked_two       the same on a two-phase build
offset_move          bounded offset moves after drops and sheds, every wrap edge against the step bound, the even spread after the moves, and a join that loads the targets
offset_move_eight    the same on an eight-phase build
offset_commit        activations that keep PERIOD during a move, which must not load the targets, and ones that change it
offset_commit_eight  the same on an eight-phase build
avg_move             cycle averages of moving phases, which count floor((PERIOD - STEP) / 4) samples
avg_move_eight       the same on an eight-phase build
avg_move_two         the same on a two-phase build
rejoin               reseed marks after a load step: every average within 2 codes of the new load and no drop in 12 frames
rejoin_five          the same on a five-phase build
===================  ===========================================================================

fg_seq
~~~~~~

The model follows the sequencer clock by clock and checks state, kill, reference, power good and the status outputs.

===============  ===========================================================================
test             checks
===============  ===========================================================================
transitions      every state and edge, both kill kinds, EN cleared in each state
prebias          start into a precharged output without a false OVP
faults           OVP, UVP, OCP and saturation faults, also in one clock, in soft start and run
debounce         random VDEB and OCP_DEB, including zero, against noisy samples
hiccup           FAULT_WAIT length and the retry count up to RETRY_MAX, then the latch
hiccup_change    HICCUP_TIME changed in mid-wait: lowered below the clocks already waited, which ends the wait in the first clock of the new value, lowered and raised ahead of them, and cleared (six and eight phases)
dvfs             reference ramps up and down, intervals zero and one, a target moved in mid-ramp
pgood            PG_WIN and PG_DEB, including zero and one, and the fall outside the window
pgood_hold       pgood holds over 300 samples in the window, past the 8-bit run count, and falls outside it
reset            resets in mid-traffic
random           random settings and stimuli
rand_init        known outputs after a reset from a random start state
brake            engagement from the ``pgood`` window, release two codes past the peak and after the time limits, hand-over to OVP and EN, and a release inside the window that leaves the brake disarmed
discharge        the end of the OVP discharge at NEG_LIMIT, at 512 clocks and when the stop ends (HICCUP_TIME 0 and 1, EN cleared), with error samples that must not end it
discharge_eight  the same on an eight-phase build
discharge_one    the same on a one-phase build
===============  ===========================================================================

fg_regs
~~~~~~~

The testbench drives APB transfers and the unit's status inputs and compares ``prdata``, ``pslverr`` and every output to the active set with ``regs_model_pkg`` in every clock.

===============  ===========================================================================
test             checks
===============  ===========================================================================
reset_values     the reset value of every register, and an error at every unmapped address
access           every access type, byte strobes, and each error case
commit_timing    a commit at every clock position of the frame, and the second commit refused
clamps           every clamp of the copy and CFG_ERR, with the programmed set unchanged
status           W1C against a hardware set in the same clock, and the interrupt
counters         a clear against an event in the same clock, and saturation
log              priority of several sources in one clock, pop with push, overflow
shed             a SHED clear against a new shed
knee_load        KNEE_INIT loaded at activation, writes while armed kept for the next commit
current_strobes  writes that strobe only byte 2 or 3 keep every current field at its reset value and still mark KNEE_INIT, then random strobes on every current field against values worked out from the register map
reset_mid        reset inside a transfer, then an access in the first clock after reset
rand_init        random traffic after a reset from a random start state
random           random traffic on every register
===============  ===========================================================================

Top-level tests
---------------

``tb_top`` runs the default build unless the line gives ``-G`` parameters. The plant is a real-valued buck with one inductor per phase, and its inductors saturate at a set current. The scoreboard checks the ports against ``fg_model_pkg`` in every clock, and each test adds its own checks on the converter.

======================  =======================================================================================
test                    checks
======================  =======================================================================================
regulate                start-up, regulation within 10 mV, load steps up and down, pgood
regulate_trunc          regulation through pre-check and peak cuts after an 18 A step with every knee at 7 A, 0.750 V within 10 mV and pgood held
regulate_trunc_4m       the same at 4 MHz, 12 V in and 0.55 V out with a 5.1 A knee
regulate_trunc_300k     the same at 300 kHz with a 12.5 A knee
random_init             start-up and regulation after a reset from a random start state
reset_mid_traffic       resets with random bus and input traffic, then an access in the first clock after reset
reset_one_clock         a reset of one clock edge while switching with a loaded knee, a KNEE read in the first clock after it, every register at its reset value, and KNEE still 0x1FFF after knee confirmations with no KNEE_INIT written
strobe_current_fields   writes with pstrb 0x4 or 0x8 alone to every register with a current field leave the field as it was, and the rail then starts on those values with no OCP trip and no cut
latency                 truncation latency on every phase at 300 kHz, 1 MHz and 4 MHz (see below)
commit_every_pos        a commit at every position of the frame activates on the right wrap
max_duty_4mhz           maximum duty at PERIOD 112 with the widest dead times, no deferred or dropped start
blank_knee              a knee inside the blanking of a slope-mode cycle is cut at the limit by the pre-check (see Detector settings)
sat_min_on              truncation against MIN_ON 24, every sure peak hit of a peak-mode pulse cutting it (see Detector settings)
sample_gaps             dropped and spurious current samples on a saturating rail
ovp_random              OVP at random points of the cycle under the dead-time monitor
uvp_ocp_random          UVP and OCP at random points, every gate low, retry after a short hiccup
fault_soft_start        OVP acts in soft start, UVP is masked there, and pre-bias masks both
fault_commit_shed       faults a few clocks either side of a commit activation and of a shed
hiccup_latch            two timed hiccups and then LATCHED at RETRY_MAX 2, and the latch at RETRY_MAX 0
hiccup_lowered          HICCUP_TIME lowered by a commit 600 clocks into a 1,024-clock wait ends the wait in the first clock of the new value, and the rail restarts and regulates
ovp_discharge_5v        OVP at 0.75 V under 6 A at 5 V in, after which Vout never goes below 0 V up to the end of FAULT_WAIT, every gate is low before it ends, and the restart after the hiccup reaches RUN and regulates (also ``_12v``)
precharge_start         enable into a precharged output without OVP or a dip
start_offsets           start positions for several periods and masks: through a move every start comes PERIOD +- STEP after the one before, and after it every offset is at its target
dvfs_ramp               reference ramps from 0.55 V to 0.9 V at 5 V and 12 V in, with no truncation
freq_change             PERIOD changed by commit in both directions while the detector is cutting, the step before the return from 4 MHz being the load that six phases cut at the 10 A limit carry at the UVP threshold
freq_change_pending     the same with a detection pending at the activation
freq_pending_down       4 MHz to 300 kHz under 22.7 A, with COMMIT written at the first pre-check cut after a step, then regulation and pgood at 300 kHz
freq_change_commit      300 kHz and 1 MHz to 4 MHz and back under 22.7 A, with one pulse cut just before each activation and its loss taken under the new period
nl_step_300k            3 A to 21 A and back with the nonlinear path on the reference board, against the specified bounds (also ``_1m`` and ``_4m``)
nl_shortfall            samples with the nonlinear path engaged that find a loss pending drop it
sf_gap                  a gap of four periods in the error samples while every cycle is cut lowers the history by one cycle's loss per phase
nl_shortfall_all        nl_shortfall with the mask fixed, so load steps cut every phase, and every sample's loss checked against the Shortfall rule
freq_change_commit_all  freq_change_commit with the newest old-period pulse of every phase cut, and the first sample under the new period checked against the rule
sf_gap_all              sf_gap with every phase saturating at 8 A for the gap only, and the first sample after it checked against the rule, under the load that the earliest slope cuts of the gap carry at the UVP threshold (16.8 A)
windup_min_off          at 4 MHz with MIN_OFF 87 samples above the on-time bound hold the history, and the rail returns inside the pgood window
precharge_levels        starts from 0, 0.40, 0.72 and 0.82 V at 5 V and 12 V in, within the specified start bounds up to RUN
precharge_4mhz          starts from 0 V at PERIOD 112 and 5 V and 12 V in, no dip or protection, regulation once loaded
dvfs_track              DVFS ramps between 0.55 V and 0.9 V under 12 A with the feed-forward, at 5 V and 12 V and every period corner
dvfs_light              the same ramps at PERIOD 112 with a 1 S load only, at 5 V and 12 V
step_*                  3 A to 21 A and back at 5 V, 7.2 V and 12 V in and PERIOD 1500, 450 and 112, against the load-step bounds (see Loop over the input and switching range)
start_*                 starts at PERIOD 112 to 1500 from 0 V and from precharges below and above the target, unloaded or loaded, against the start bounds (``start_900_072`` and ``start_1500_072`` start unloaded from 0.72 V at 12 V in, where soft start must stay above 0.705 V)
release_*               releases of 7 A per phase at two, six and eight phases, 5 V and 12 V, PERIOD 1500 and 112, against the release bound
adc_lat_4mhz            PERIOD 112 at ADC_LAT 1 and 31, peak mode and CNT_LATE
sat_fault_2ph           two phases saturating together in RUN take a saturation fault and latch (two phases, with the 8 A knees loaded at RUN)
empty_set_restart       a commit that leaves no enabled phase unshed faults and keeps the mask, and with PHASE_EN fixed during FAULT_WAIT the frame of its activation in RUN keeps phase 0 running with no second fault
empty_set_latch         PHASE_EN holding only a shed phase 1 leaves the mask at phase 0 across every stop, so each restart switches at most phase 0 and faults at its first frame until RETRY_MAX latches, with the mask, the SHED bits and SAT_FAULT kept
drop_while_trunc        AUTO_PHASE drops a phase that is truncating every cycle
shed_drop_same_frame    a drop in the frame of a shed, or after it, cancelled at MIN_PHASES
shed_drop_highest       the highest built phase sheds with MIN_PHASES two below the build. A drop in the frame of the shed takes the next phase down on the same wrap edge, and one in an earlier or later frame takes the highest phase of the mask it finds (also ``_p4``)
balance                 every phase within 5 % of the mean with power stages spread by 20 %
balance_step            the balance target after load steps at 300 kHz, 1 MHz and 4 MHz (see Current balance)
balance_mask            drops, adds and a shed under the balance law, with the trims of leaving and joining phases
shed_hold               a shed phase stays off through adds, drops and load steps until its SHED bit is cleared
shed_mark_held          a cut just after a wrap followed by a clean pulse of the same phase in that frame still sheds the phase on the wrap edge after the next frame
duty_res                every 16-cycle mean on-time within 1/16 clock of the command, PERIOD 112 to 1500
plant_step              the plant's differential-mode step against the hand figure
detection               detection within two samples and false truncations (see below)
peak_fallback           the pre-check cuts every saturating cycle at 4 MHz, 12 V in and 0.55 V out
precheck_crossing       placement of pre-check requests from forced off-time samples at DT_LH 8 and 4, with Vout in the window and 100 mV below the reference
precheck_crossing_err   the same with ERR_SCALE 0x40, so a cycle whose error sample shows Vout more than PG_WIN low takes its rise and fall from that Vout
precheck_stale          a full-scale sample still cuts a phase's first pulse after an activation, and one older than 60 clocks cuts nothing
precheck_commit         300 kHz to 4 MHz with the knee lowered to 5 A under 22.7 A: every phase's first 4 MHz pulse that reaches the knee is cut, then regulation at 4 MHz
precheck_position       where pre-check cuts land against the plant's own crossing of the limit (see Pre-check cut position)
precheck_before_pulse   starts deferred behind a 4-clock pulse at PERIOD 112, DT_LH 4 and ADC_LAT 12 whose newest sample was strobed in that pulse's DT_LH get no pre-check and run all 8 clocks of MAX_ON, and the test fails when no trial meets the case. The mask change that moves the start comes with a second commit that changes PERIOD, so the offset is loaded at once
precheck_band           a step from 3 A to 36.5 A at 4 MHz and 12 V in on 7 A knees, inside the band that the limited phases carry only when cycles out of the window count the fall. The rail leaves PG_WIN within 200 clocks, is back within it with pgood high within 20,000 clocks and stays so to 100,000 clocks, and no protection trips
overload_4m             constant loads of 15 to 40 A at 4 MHz, 12 V in and 0.55 V on 6 A knees, between stretches at 3 A. Every pulse ends at its limit, or within two samples of its knee where its slope tests have room, the learned knee stays within that rise of the real one, and only a UVP that the capacity at the limit predicts may trip (``overload_4m_backstop`` repeats it with PEAK_BACKSTOP set)
capacity_limit          a constant load raised in small steps on six 7 A knees at 12 V in. At PERIOD 1500 (``_300k``) the rail must leave PG_WIN and trip UVP within 10 % and 7 % of the capacity at the limit that the mean cut current gives, with every pulse cut in between, and at PERIOD 112 (``_4m``) it must leave PG_WIN between the capacities of a cut one clock early and a cut at the limit, with no trip
learn_after_park        a phase whose correction is still climbing parks by leaving the mask, by EN cleared and by a UVP that cuts its pulse after its teaching sample. BASE must hold while it is parked and move at its first start after the return, and the scoreboard holds every read to the model
floor_ramp              six phases at 12 V in and PERIOD 1500 with no constant load, so every ramp starts under the sense floor, and phase 0's INV_L 12 % low with its correction held at zero until the rail runs. After learning no pulse may be cut and the phase means must lie within 2 A
clean_cut               false truncations of a regulating rail whose plant has no knee, at the recommended settings (see Clean cycles of a regulating rail)
trace_repeat            a short run over every random source of the bench, run again with every trace and dump option, must give the same ports in every clock
======================  =======================================================================================

The lines ending in ``_p8s12w8``, ``_p2s8w4`` and ``_p1s10w5`` run ``latency`` and ``detection`` at other builds, set with ``-G`` parameters (``_p8s12w8`` is eight phases, 12 bits and window 8). ``balance_step`` and ``duty_res`` run at other phase counts in the same way (``_p4`` is four phases), and ``balance_step_s2`` and ``_s3`` repeat the default build with seeds 2 and 3, and ``shed_hold_s4`` runs ``shed_hold`` with seed 4.

Phase current characterization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The characterization tests are in ``tests_char.txt``. They measure rather than judge, so each one passes when its figures were produced and are finite, and prints them. ``char_spread`` starts six phases at 12 V to 0.75 V with L and the power-stage resistance spread by ±20 %, balance off. It measures the plant's phase means at 30 % and 40 % load after five L/R time constants, and then records every phase's whole-cycle current and delivered on-time over 100 cycles while it reads DUTY back to back (one read every three clocks). It repeats the last two steps with the balance law of the first two designs (BAL_GAIN 32, AVG_SHIFT 2). Rails at 4 MHz trip OVP in soft start, so every run starts at PERIOD 450 and commits its own period in run. ``char_spread`` holds the phase mask fixed (AUTO_PHASE 0), because it characterizes every phase.

We first checked the plant against a hand calculation. For two identical phases the difference of their currents obeys ``L d(i0 - i1)/dt = Vin (d0 - d1) - R (i0 - i1)``, so a one-clock step of one phase's on-time moves the difference by ``Vin / (PERIOD R)`` with time constant L/R. With Vin 12 V, L 150 nH and R = 0.6 mΩ + 3 mΩ, that is 41.7 µs and 7.41 A at PERIOD 450. ``char_plant`` drives the plant alone, open loop, and finds the time constant from the area above the step response.

======  ===============  ===============  ==============  ==============
PERIOD  step, hand       step, plant      L/R, hand       L/R, plant
======  ===============  ===============  ==============  ==============
1500    2.222 A          2.221 A          41.7 µs         40.0 µs
450     7.407 A          7.407 A          41.7 µs         41.2 µs
112     29.76 A          29.76 A          41.7 µs         41.5 µs
======  ===============  ===============  ==============  ==============

The plant is right. The check does show how stiff the differential mode is. One duty LSB (2^-16) held by one phase moves its mean by ``Vin / (65536 R)`` = 0.051 A at any period, and one clock of on-time moves it by 2.2 A at 300 kHz and by 30 A at 4 MHz.

The spread and the wander with balance off, six phases, seed 1:

========================================  ===============  ===============  ===============
figure                                    300 kHz (1500)   1 MHz (450)      4 MHz (112)
========================================  ===============  ===============  ===============
spread of the phase means, 30 % load      181 %            122 %            58 %
spread of the phase means, 40 % load      174 %            122 %            23 %
DUTY range over 100 cycles                1539 LSB         601 LSB          382 LSB
DUTY standard deviation                   287 LSB          127 LSB          31 LSB
whole-cycle current, sigma per phase      0.35 to 0.53 A   0.11 to 0.46 A   0.04 to 0.07 A
largest cycle-to-cycle current step       0.54 to 1.44 A   0.27 to 0.42 A   0.13 to 0.19 A
delivered on-time, sigma per phase        1.8 to 2.1 clk   0.67 to 0.85     0.24 to 0.27
mean on-time, lowest and highest phase    84.6, 92.2 clk   28.9, 30.1       8.06, 8.08
output ripple, peak to peak, 40 % load    22.0 mV          5.8 mV           1.4 mV
========================================  ===============  ===============  ===============

With the old balance law switched on, the whole-cycle current sigma rose to 1.2 to 4.6 A at 300 kHz, 1.1 to 1.8 A at 1 MHz and 1.2 to 3.1 A at 4 MHz, and the spread 200 cycles later was 10.5 %, 32.4 % and 78.2 %.

There are two sources, and neither is the plant or the truncation path (no pulse was truncated in these runs).

- The voltage loop's command. DUTY moves once per error sample, by about 290 LSB whenever the error code toggles by one LSB, because b0 of the vin12 set is 266 LSB per error LSB. At 300 kHz the output ripple spans eleven error LSBs (2 mV each), which is why the command range is largest there. The error samples are synchronous with the switching ripple, so each phase latches a point of these steps that is offset by its own position in the period. At 1 MHz the mean on-times of the phases differ by 1.2 clocks, where the ±20 % resistance spread needs about 0.2, and that alone spreads the means by 122 %. The dither adds at most one clock per cycle with a zero mean, which is the cycle-to-cycle sigma of the on-time. The case is with the voltage loop, and the figures above stand until the loop changes.
- The balance law itself. It was purely integral, ran once per frame on a 2^AVG_SHIFT cycle average, and its gain did not depend on the period. Against a differential mode with a time constant of 12.5 cycles at 300 kHz and 168 cycles at 4 MHz it was close to oscillating at 1 MHz and oscillated at 4 MHz, which is the wander of more than 1 A that the balance test reported.

The balance test printed a plant mean of 4.8 A against a cycle average of 2.2 A for phase 5. The two are on the same scale. AVG reads within 0.06 A of the plant's own whole-cycle average for every phase (the test checks this), but the plant mean is taken over the last 40 cycles and the cycle average follows the last four, and under the old law the phase current swung by more than 1 A within that time.

With the proportional-integral law (architecture, "Current balance"), TRIM_MAX 1023 and three gain settings, the ``balance_step`` tests give the worst phase's distance from the mean of the phase means, measured over 40 cycles starting 200 cycles after the step. The tests' own balance setting was replaced by each setting of the table in these runs, and the scoreboard reported no mismatch in any of them. L and resistance are spread ±20 %, in the simulator:

========================  =====  ======  ===========  ===========  ===========
test, phases              load   PERIOD  68 and 27    136 and 108  255 and 200
========================  =====  ======  ===========  ===========  ===========
``balance_step``, 6       10-40  1500    10.5 %       6.2 %        3.0 %
``balance_step``, 6       30-80  1500    12.6 %       1.1 %        1.1 %
``balance_step``, 6       10-40  450     2.9 %        1.8 %        1.4 %
``balance_step``, 6       10-40  112     1.3 %        0.6 %        0.3 %
``balance_step_s2``, 6    10-40  1500    15.7 %       4.2 %        4.9 %
``balance_step_s3``, 6    10-40  1500    9.3 %        2.9 %        3.4 %
``balance_step_p2``, 2    30-80  1500    6.7 %        0.1 %        0.3 %
``balance_step_p4``, 4    10-40  1500    9.9 %        2.5 %        2.3 %
``balance_step_p4``, 4    30-80  1500    11.0 %       0.6 %        3.3 %
``balance_step_p8``, 8    10-40  1500    not run      6.9 %        4.3 %
========================  =====  ======  ===========  ===========  ===========

The 68 and 27 column ran with TRIM_MAX 256, on which several trims sat. Every leg not listed was below 3.7 % in every column. BAL_GAIN 255 with BAL_KI 200 met 5 % in every leg that ran, which is every leg but the 1 MHz 10 % to 40 % leg of ``_p8``. The margin is smallest at 300 kHz (4.9 %), where the remaining spread is the cycle-to-cycle wander that the command jitter drives (whole-cycle sigma about 0.5 A), which a 40-cycle mean does not average out with an L/R of 12.5 cycles.

``balance_step_p8`` also stopped on OVP in every column, in its 1 MHz leg. The trace shows the cause before the period change, in the 300 kHz rail, when the test drops the load from 64.8 A to 8.8 A at once. Vout rises from 0.747 V to 0.883 V within about 1,000 clocks. The phase currents at that point are not what trips it, so this is a load-release case for the voltage loop.

The law was then changed by the review (design review, "Review of the balance redesign"): the errors of a frame sum to zero, BAL_SHIFT acts after the gain clamp, truncating phases take no positive integral step and a stop drops the rest of a frame. With 255 and 200 the six ``balance_step`` tests then gave a worst leg of 2.73 % (seed 1), 2.71 % (``_s2``), 3.67 % (``_s3``), 1.10 % (``_p2``), 1.93 % (``_p4``) and 1.70 % (``_p8``, now at 1 MHz), all at 300 kHz but the last, in the simulator. The scoreboard reported mismatches in these runs because the reference model still followed the law before the review, so they show the figures but do not yet close the target.

With the law after the review in both the design and the reference model, and the sense scale of the testbench board (25 mA per LSB at 10 bits, so BAL_GAIN 128, BAL_KI 100, BAL_SHIFT 0, TRIM_MAX 1023), the ``balance_step`` tests met 5 % in every leg with no scoreboard mismatch. Worst phase from the mean, in the simulator:

=====================  ========  ============  =======  ============  =======  ============
test, phases           300 kHz   300 kHz       1 MHz    1 MHz         4 MHz    4 MHz
                       10-40 %   30-80 %       10-40 %  30-80 %       10-40 %  30-80 %
=====================  ========  ============  =======  ============  =======  ============
``balance_step``, 6    3.25 %    1.01 %        1.07 %   0.79 %        0.31 %   0.14 %
``_s2``, 6             2.87 %    1.95 %        1.12 %   0.23 %        0.31 %   0.17 %
``_s3``, 6             2.55 %    1.30 %        0.88 %   0.40 %        0.15 %   0.17 %
``_p2``, 2             0.83 %    0.76 %        0.77 %   0.16 %        0.10 %   0.05 %
``_p4``, 4             2.62 %    1.06 %        0.92 %   0.55 %        0.16 %   0.07 %
``_p8``, 8             3.90 %    1.15 %        2.51 %   0.80 %        0.18 %   0.22 %
=====================  ========  ============  =======  ============  =======  ============

Under Verilator, whose random stream differs, the same six tests passed except ``balance_step`` itself, whose 300 kHz 10 % to 40 % leg gave 6.34 % against 5 % (every other leg at most 3.73 %, scoreboard clean). What was left at 300 kHz was the wander that the voltage loop's command steps drive. With the loop's error mean on (ERR_AVG 4), which the final setting includes, that leg gives 2.76 % under Verilator and every test meets the target in both simulators (see Current balance below).

``char_step`` runs the same step with its own sequence (300 cycles at the lower load with balance on, then the step). With the final law and setting, seed 1 and six phases, it gives:

======  ==============  ====================================  ====================================
PERIOD  load step       worst phase from the mean, simulator  worst phase from the mean, Verilator
======  ==============  ====================================  ====================================
1500    10 % to 40 %    3.4 %                                 3.1 %
450     10 % to 40 %    0.1 %                                 0.3 %
112     10 % to 40 %    0.2 %                                 0.1 %
450     30 % to 80 %    0.0 %                                 0.1 %
======  ==============  ====================================  ====================================

No phase is cut in every cycle. The scoreboard sees three pulses end short in the simulator (one each on phases 0, 4 and 5) and three under Verilator (one on phase 0 and two on phase 2), out of 287 to 729 cycles per phase, so both 1500 figures measure the balance.

Under Verilator, with the law before the review and 255 and 200 in the tests' setting, the five ``balance_step`` tests other than ``_p8`` passed with a worst leg of 3.8 % (``_s3``, 300 kHz, 10 % to 40 %), and ``_p8`` gave 3.9 % and 1.4 % at 300 kHz before the same OVP. With that law, ``char_spread_300k`` under Verilator left a balance-off spread of 270 % at 300 kHz, and switching the balance on from there moved trims by up to TRIM_MAX in one frame, so a phase truncated and the rail tripped UVP. With the final law and setting it passes under Verilator, where the detector cuts 4 and 1 of the 656 pulses of phases 0 and 2 and no phase is cut in every cycle. The worst phase lies 4.0 % from the mean at 40 % load with the balance off and 3.0 % about 60 cycles after switching it on (3.1 % and 3.5 % in the simulator, with 4 and 1 cuts on phases 1 and 4).

Power-stage plant
~~~~~~~~~~~~~~~~~

The plant steps every phase once per clock as ``L di/dt = vsw - Vout - R i``, where R is the inductor's DCR plus the power stage's on-resistance, and the switch node sits at Vin with the high side on, at zero with the low side on and on a body diode in the dead times. Vout is the output capacitor's voltage plus the drop across its ESR. Because Vout is common to every phase, the difference of two identical phases does not see it, and a one-clock step of one phase's on-time moves that phase against the others by ``Vin / (PERIOD R)`` with the time constant L/R.

``plant_step`` checks this on the plant alone. It drives six phases with interleaved gate patterns of our own at a fixed on-time (8-clock dead times, a resistive load of 12 A per phase at 12 V), lets the rail settle, and then lengthens phase 0's on-time by one clock. It takes the cycle means of phase 0 minus the mean of the other five, reads the step from the settled value, and gets the time constant from how fast the remaining error shrinks between the first cycle and the cycle where 10 % is left, so the partial first cycle does not matter. The step must be within 2 % of the hand figure and the time constant within 3 %. The hand figures use L = 150 nH and R = 0.6 mΩ + 3 mΩ.

======  ==============  ===============  ==========  ===========
PERIOD  step, by hand   step, plant      L/R, hand   L/R, plant
======  ==============  ===============  ==========  ===========
1500    2.222 A         2.222 A          41.67 µs    41.66 µs
450     7.407 A         7.407 A          41.67 µs    41.66 µs
112     29.762 A        29.761 A         41.67 µs    41.66 µs
======  ==============  ===============  ==========  ===========

The same test repeats the step with L and R spread by ±20 % in shuffled order, on a phase chosen by the seed. Each phase then moves by ``(Vin dTon / PERIOD - dVout) / R_p``, with dVout the change of the mean output voltage, and every phase of every period landed on its hand figure to the milliampere (for example 5.700 A for a 4.03 mΩ phase stepped at PERIOD 450, and -0.853 A to -1.279 A for the others). The plant is right, so it was not changed.

Current balance
~~~~~~~~~~~~~~~

The target is every phase's mean current within 5 % of the mean of the phases, at 30 % load or more, 200 switching cycles after a load step, with the inductors spread by ±20 %. ``balance_step`` runs it on a 12 V to 0.75 V rail rated 10 A per phase, with L and R spread by ±20 % in an order drawn from the seed. It starts at 300 kHz (PERIOD 1500) and later commits 1 MHz (450) and 4 MHz (112) in run. At each frequency the load steps from 10 % to 40 % and then from 30 % to 80 %, each after 200 cycles at the lower load. The plant's phase means are taken over the 40 cycles that follow the first 200 after the step, and the worst phase's distance from their mean is the figure. The mean must also be within 10 % of the load per phase, so a rail that has collapsed cannot pass.

Every case uses one register setting, the one the architecture document gives for the testbench board's 25 mA per LSB under Current balance: BAL_EN, BAL_GAIN 128, BAL_KI 100, BAL_SHIFT 0 and TRIM_MAX 1023, with AVG_SHIFT at its reset value of 4, and ERR_AVG 4 in the voltage loop, which that section asks for with the balance. BAL_EN is set before the rail is enabled, as that section asks. The builds are the default (six phases, seeds 1, 2 and 3) and two, four and eight phases (seed 1 each). The inductors are spread against one nominal INV_L, which makes the steepest phase's slope 1.25 times its baseline. A truncation lowers the loop's history and is not what this test measures, so RATIO and CURV_MIN are set to 0xFF and the peak backstop is off. ``+DETECT`` keeps the reset thresholds instead. Run that way at seed 2 in the simulator, the detector cut no pulse in 16,090 cycles and every figure was the same as in the table below, so the learned correction takes up the spread. The scoreboard compares every gate output with the model in every clock, so each trim is checked bit-exactly through the on-times, and each AVG_TRIM read is compared too. Going from one case to the next unloads the rail from 80 % to 10 % at once, which at eight phases overshot into OVP at the reset threshold, so OVP_TH and UVP_TH are raised to 255 with VDEB 8 here too. The test still fails on any fault.

The figures below are the worst phase's distance from the mean, in percent, measured with ``make test TESTS=top.balance_step`` (simulator) and ``make coverage TESTS=top.balance_step`` (Verilator).

===============  ======  ====  =========  ==========  ==========  ========  ========  ========  ========
test             phases  seed  run in     300k 10-40  300k 30-80  1M 10-40  1M 30-80  4M 10-40  4M 30-80
===============  ======  ====  =========  ==========  ==========  ========  ========  ========  ========
balance_step     6       1     simulator  3.10        0.30        0.14      0.07      0.07      0.08
                               Verilator  3.22        0.09        0.18      0.11      0.14      0.07
balance_step_s2  6       2     simulator  3.67        0.13        0.19      0.09      0.14      0.07
                               Verilator  2.78        0.25        0.27      0.07      0.14      0.07
balance_step_s3  6       3     simulator  2.70        0.25        0.22      0.05      0.09      0.04
                               Verilator  3.24        0.13        0.28      0.10      0.15      0.04
balance_step_p2  2       4     simulator  1.86        0.03        0.04      0.09      0.06      0.08
                               Verilator  1.49        0.11        0.10      0.04      0.12      0.03
balance_step_p4  4       5     simulator  2.18        0.62        0.16      0.03      0.16      0.04
                               Verilator  2.74        0.31        0.12      0.08      0.07      0.05
balance_step_p8  8       6     simulator  3.50        0.58        0.28      0.13      0.14      0.05
                               Verilator  2.88        0.32        0.27      0.06      0.14      0.12
===============  ======  ====  =========  ==========  ==========  ========  ========  ========  ========

Every step to 40 % and 80 % at every build meets the target in both simulators, and the scoreboard found no mismatch in any run, so the trims follow the specified law bit-exactly. The margin is smallest at 300 kHz after the step from 10 % to 40 % (3.67 % at seed 2 in the simulator), where the whole-cycle currents still wander a little with the loop's command. Without the loop's error mean (ERR_AVG 0) the same leg gave 3.25 % in the simulator but 6.34 % under Verilator for seed 1, so the error mean is part of the setting. At 1 MHz the worst figure is 0.28 % and at 4 MHz 0.16 %. ``balance_step_light`` steps from 10 % to 30 %, the lowest load of the target, and misses it at 300 kHz with 7.77 % in the simulator and 8.04 % under Verilator, while 1 MHz and 4 MHz stay within 0.32 %. At 12 V in and PERIOD 1500 the ripple of each phase is about 15.7 A, so at 3 A per phase every valley lies near -4.8 A, under the -3.2 A floor of the testbench's sense, and the clipped samples raise the cycle average of a phase with more ripple more (design review, DR-121).

The balance law is also checked apart from the reference model. With ``+BAL_DUMP`` the model writes one line per frame with the inputs that the specification names (the Y_p, R_p and mask of the wrap clock, the truncated flags of the frame, the Vin code, the settings active after the wrap edge and the integrators and trims of clock W + 6 + p) and the integrators and trims that it holds after the edge that ends W + 20. ``check_balance.py`` works the frame update out again from the interface specification ("Current balance"), with its own count reciprocal, and a frame that differs in any integrator or trim fails the test. With ``make test`` each ``balance_step`` test compared 2,691 frames (2,677 to 2,683 of them with a balancing set), ``balance_mask`` 413 and each ``shed_hold`` test 567, and no frame differed. ``make coverage`` runs the same check under Verilator, with the same frame counts and no difference. The check takes a sequencer in soft start as running, as the model does, because the specification does not say which states "the sequencer runs" covers. That reading decides the 35 to 147 frames of each test whose wrap clock falls in soft start. No frame of these tests stops the sequencer or clears BAL_EN between W and W + 20, so the rule that drops the later writes of such a frame is checked by the scoreboard alone. The Y_p, R_p and truncated flags come from the model's own averaging and reports, so this check does not cover them.

Each ``balance_step`` test simulates about 1.9 million clocks and takes 15 to 35 s in the simulator and 35 to 95 s under Verilator on a shared machine, and each ``duty_res`` test 15 to 75 s.

The first setting of the specification (BAL_GAIN 68 and BAL_KI 27, TRIM_MAX 256) missed the target at 300 kHz in every build (up to 15.74 %) and at 1 MHz in three cases (up to 8.01 %), with no mismatch either. Those figures went back to the design, whose setting was then raised, and the test takes whatever setting the specification gives.

Adds, drops and sheds
~~~~~~~~~~~~~~~~~~~~~

``balance_mask`` runs six phases at 1 MHz and 40 % load with the balance on and AUTO_PHASE on. After 60 frames at least one phase must carry a trim. DROP_TH is then raised until the set falls to MIN_PHASES (2), one phase per DWELL, and every phase out of the set must read a zero trim. ADD_TH is then lowered until every phase is back, and each added phase must read a zero trim in its first frame, because it joins the balancing set only after its first whole-cycle average. Last, one phase is cut on every cycle by a low knee with the peak backstop until it is shed, and it too must read a zero trim, before software clears its SHED bit and it returns. The test reads STATE after every change, so it also checks that each add and drop moves exactly one phase. Whether the mean is taken over the balancing set only is shown by the scoreboard, which holds every trim to the model.

``shed_hold`` shows the third invariant at the top level. It sheds a phase chosen by the seed in the same way, restores its knee, and then runs twelve rounds of 30 frames. Each round commits a drop setting, an add setting or neither, moves the load to a random point between 20 % and 80 %, and has the nonlinear path engaged (NL_THRESH 10) so that load steps raise add-all requests. A watcher checks ``hs_on`` and ``ls_on`` of the shed phase in every clock from two periods after the shed until the SHED write, and STATE is read every three periods. The test fails if either gate is ever high, if the SHED bit drops or the phase appears in the mask, if the set did not both grow and shrink at least twice, or if the phase is not switching again three periods after software clears its bit. The log must hold exactly one shed entry and no fault.

Both tests raise OVP_TH and UVP_TH to 255 with VDEB 8, because a phase whose pulses are all cut takes a large shortfall from the loop at once and the rail dips past the reset UVP threshold while it is being shed. The cut uses a knee far below zero, so that the pre-check cancels every pulse. With a knee inside the ripple the balance raised the cut phase's trim to TRIM_MAX and let some pulses through, so the run of truncated cycles never reached SHED_COUNT.

Both pass at seed 1 in the simulator and under Verilator, with no scoreboard mismatch. ``balance_mask`` saw four drops and four adds, and ``shed_hold`` held its phase off for 167,850 clocks with no gate high. We also ran both in the simulator at seeds 2 to 11 by hand, and all passed. ``shed_hold_s4`` stays in the list because seed 4 put an engaged error sample three clocks before a wrap, which showed that the model took the add-all request one frame earlier than the design. The specification now says that the loop raises the request VLOOP_LAT clocks after its sample's valid and that a frame takes the requests raised since the previous wrap, while the sequencer runs throughout, and the model follows it.

Duty resolution
~~~~~~~~~~~~~~~

The target is that the duty averaged over 16 cycles is within 1/16 count of the command. ``duty_res`` measures it at the ports. It programs a compensator that only holds its preload (A1 = 2^22, every other coefficient zero), so the command D stays at the soft-start preload while the rail runs, and it keeps the detector from cutting as above. It then commits PERIOD 112, 127, 200, 333, 450, 700, 1024, 1499, 1500 and two random periods in run, first at 12 V to 0.75 V (D = 0x0AFC) and then at 5 V to 0.9 V (D = 0x1DF3). After three periods it records 40 pulses of every phase and checks every window of 16 consecutive on-times, measured as clocks of ``hs_on`` high, against ``D * PERIOD / 65536``. DUTY must read the same before and after the window. There is one test per build, from one to eight phases (``duty_res`` is six).

The figures were measured with ``make test TESTS=top.duty_res`` (simulator) and ``make coverage TESTS=top.duty_res`` (Verilator). The limit is 0.0625 clocks.

===========  ======  ================  ================  ================
test         phases  16-cycle windows  worst, simulator  worst, Verilator
===========  ======  ================  ================  ================
duty_res_p1  1       550               0.0585            0.0585
duty_res_p2  2       1100              0.0585            0.0585
duty_res_p3  3       1650              0.0585            0.0585
duty_res_p4  4       2200              0.0585            0.0620
duty_res_p5  5       2750              0.0616            0.0585
duty_res     6       3300              0.0585            0.0585
duty_res_p7  7       3850              0.0585            0.0585
duty_res_p8  8       4400              0.0585            0.0585
===========  ======  ================  ================  ================

Every window of every build is within the limit, in both simulators. A window of 16 on-times sums to ``floor(D * PERIOD / 4096)`` clocks exactly, so its mean falls short of the command by the fraction of ``D * PERIOD / 4096`` divided by 16, which is always below 1/16 clock. The figures are the largest fraction that the periods of each run happened to give, and the random periods differ between the simulators. The test fails on a fault, on a command that moves during a window and on a build that gives fewer than 20 windows per phase and period.

Saturation detection at the top level
-------------------------------------

The latency and detection targets hold only if they hold at every tested build, on every seed and in both simulators. ``latency`` and ``detection`` therefore run once at each of the 18 builds of the Makefile's ``BUILDS`` list, and twice more at the default build with other seeds. Five more ``detection`` runs hold the input at the board's lowest 5.0 V with no drift (``detection_5v`` at the default build, and ``detection_s8_5v``, ``detection_s9_5v``, ``detection_w4_5v`` and ``detection_p2s8w4_5v``), because the random draw rarely lands there and the coarse builds and the sagging rail are hardest at the bottom of the range. A line's suffix names its build the same way (``latency_p1`` is one phase, ``detection_s8`` is 8-bit samples, ``detection_p8s12w8`` is eight phases, 12 bits and window 8, and ``_seed2`` and ``_seed3`` are the default build). ``detection_p1s10w5`` stays as the case in which the false-confirmation lock-in was first seen. ``peak_fallback`` runs at the default build and at eight phases (``peak_fallback_p8``). Every line also runs under Verilator in ``make coverage``, and a miss there is a miss of the target.

Current-sense scale
~~~~~~~~~~~~~~~~~~~

The plant's current ADC spans 25.6 A over its codes at every sample width, from -3.2 A at code zero (OFFSET is one eighth of the codes) to 22.4 A at full scale. One LSB is 25.6 A / 2^SAMPLE_WIDTH, which is 100 mA at 8 bits, 25 mA at 10 bits and 6.25 mA at 12 bits. The ±2 LSB sense noise of the target is taken in these LSBs.

A board sizes its sense range to the knee current of its inductor, which is 10 A in our plant, and we put the positive full scale at a little over twice the knee. Past the knee the current climbs at up to 2.5 times the normal slope until the cut lands. At 12 V in and 0.55 V out that adds about 9 A in the 21 clocks from a knee just after a strobe to ``hs_on`` low (up to 4 clocks to the next strobe, two more samples to confirm, ADC_LAT 4 and TRUNC_LAT 5), and the sense must still read it. The rule is the same at every width and was not chosen per build.

Detector settings
~~~~~~~~~~~~~~~~~

``detection`` runs on the recommended settings of the interface specification, which it takes from the testbench's rail defaults, so that a change there moves this test with every other. It sets no detection field of its own but KNEE_INIT. RATIO follows WINDOW (0x13, 0x12, 0x11, 0x11 and 0x11 for WINDOW 4 to 8), PERSIST is 1, CURV_MIN and KNEE_SHIFT keep their reset values, and KNEE_MARGIN is 2 for the ±2 LSB of sense noise. BASE_BOUND is at least a third of the board's largest baseline, which is 0x100 up to 10-bit samples, 0x200 at 11 bits and 0x400 at 12 bits.

SLOPE_MARGIN and FIT follow the coarse-scale rule of the specification (section "Tests and confirmation"), taken at the board's lowest Vin of 5 V, the rail's 1.1 V and the nominal 150 nH. The healthy slope there is 2.3 LSB per sample at 8 bits and 4.6 at 9 bits, so ``detection_s8`` and ``detection_s9`` (WINDOW 6, RATIO 0x11) get FIT 4 and SLOPE_MARGIN 0x1E. In ``detection_p2s8w4`` RATIO 0x13 lifts the threshold by 0.43 LSB per sample, so it keeps FIT 0 and 0x18, as does every build of 10 bits or more. BASE_SHIFT follows the same slope. It is 6 at 8 and 9 bits, where a quarter of the slope lies under two standard deviations of the early slope (5.1 LSB per sample for ±2 LSB), and keeps its reset value 3 from 10 bits up. Apart from the knees that the test places, the plant's inductors stay linear up to 100 A, so their rating lies above every code and KNEE_INIT is loaded with the largest one. Its floor is then above every sample, so the knee never learns. A lower seed would be taught down by the placed knees, which move from pulse to pulse, and the pre-check, which also acts in slope-mode cycles, would then cut clean pulses at a limit that no inductor has (at a 10 A seed, 78.22% found and 30.6% false on seed 1). INV_L is set for the plant's nominal 150 nH.

``latency``, ``peak_fallback``, ``blank_knee``, ``sat_min_on`` and ``adc_lat_4mhz`` measure when a cut lands rather than how often. They also run at the recommended settings, PERSIST 1 included, and each sets only the fields its case needs:

- ``latency`` loads the largest KNEE_INIT in its slope-mode legs and steep knees (three times the slope), so the slope test cuts at every build. Its 4 MHz leg puts the knee in KNEE_INIT and clears BASE_BOUND and INV_L, so the pre-check predicts no rise and the peak test does the cutting.
- ``peak_fallback`` loads the plant's 6 A knee into KNEE_INIT, and MAX_ON 5 at PERIOD 112 leaves no post-blanking sample, so every cycle is in peak mode and only the pre-check cuts.
- ``blank_knee`` sets RATIO out of reach, so no slope test acts, and sets PEAK_BACKSTOP, with 8 A knees in the plant and in KNEE_INIT and the loop held at MAX_ON 81 at 5 V and PERIOD 450. Every pulse ends at the limit, so the rail settles where the six phases' capacity at the limit (interface specification, section Capacity at the limit) meets the resistive load, 0.499 V, and each pulse rises for the on-time of that ripple, 48.3 clocks. BLANK is that rounded up plus one sample spacing (53), so the crossings of the load sweep, which only come earlier as it adds load, lie inside blanking, while the 81-clock on-time keeps at least four useful strobes and the cycle stays in slope mode. A pulse whose crossing of the limit leaves fewer than 3 + PERSIST useful strobes must be cut with its peak at most half a clock of the rise past the knee (the late terms out of the window at 5 V), and a pulse ended short of the limit must leave an on-time in peak mode and end at most ``ceil(410 / R) + 1`` clocks before the crossing, the rule's own rounding plus about a clock of the plant's own terms. Later crossings must be cut by the peak backstop as ``adc_lat_4mhz`` judges its hits. At least 20 pulses must cross inside blanking. In both simulators all 800 pulses did, every one ended short of the limit, and none broke a rule.
- ``sat_min_on`` clears INV_L and BASE_BOUND, so the pre-check predicts no rise and cancels only pulses that start at the limit, and holds every on-time at MIN_ON and MAX_ON 24 with BLANK 4 and ADC_LAT 1 at 12 V and PERIOD 450. A pulse whose first post-blanking strobe comes 4 or 5 clocks after the rise holds four useful strobes and is in slope mode, where the peak test is off with PEAK_BACKSTOP clear. Every sure peak hit of a peak-mode pulse that can land in the pulse must cut it by its deadline (178 such pulses of 533 in the simulator, 179 under Verilator), and no pulse may be cut without a sample at the knee.
- ``adc_lat_4mhz`` clears BLANK, BASE_BOUND and INV_L at PERIOD 112 with MAX_ON 7, so every cycle is in peak mode and the peak test cuts at ADC_LAT 1 and 31.

Stimulus and scoring
~~~~~~~~~~~~~~~~~~~~

``detection`` runs at 1 MHz (PERIOD 450) from a random Vin of 5.2 V to 11.8 V with a drift of ±0.2 V, so that the input covers the board's 5 V to 12 V, or at the nominal Vin that ``+DETECT_VIN`` gives, with the drift narrowed to stay inside that range, with the loop pinned at DUTY_MAX, MAX_ON set to 450 / Vin clocks, BLANK 12 and ADC_LAT 4. The run is a series of 50,000-clock segments, each with a new resistive load of 4 to 8 A per phase, which keeps the valley current positive (the plant's inductor also saturates below minus its knee current). In a saturating segment, every cycle gets a knee with a probability of one half. The knee is placed at the rise on the ramp that the plant shows then, somewhere between BLANK + 8 and MAX_ON - ADC_LAT - 17 clocks into the pulse, with a knee slope of 1.6 to 2.5 times the baseline. A clean segment has no knee. From about 11.6 V up, MAX_ON is 38 clocks and leaves no knee with two post-blanking samples before it and two useful ones after it, so such a run scores no saturating cycle. The drawn inputs stay below that (11.52 V is the highest in the list), and no run pins the top of the range.

A cycle counts as saturating when its knee sample (the first post-blanking sample at or above the knee current) has at least two post-blanking samples before it and two useful samples after it, and those two samples lie in the plant's unsaturated band, above minus the knee current. It is detected when the confirming sample is the knee sample or one of the two after it. A cycle with no knee sample, or one cut by a request from before its knee sample, counts as clean, and a cut of a clean cycle is a false truncation. A cycle without a knee sample that had a sample below the band is not clean. A cycle whose ramp reaches the top of the sense range by the second sample after its knee sample, or at any sample when it has no knee sample, is neither saturating nor clean, because the sense reads full scale there and the ramp shows no slope. The top is 22.4 A at the test's sense scale. The run goes on until it holds at least 300 saturating and 2,000 clean cycles and at least 6 saturating and 8 clean segments, so one miss is at most 0.33% against the 2% allowance and one false cut at most 0.05% against 0.1%.

The band matters because the plant's inductor saturates below minus its knee current too, and at every current when the knee current is zero or below. The loop is pinned and every on-time is MAX_ON, so nothing balances the phases, and a cut takes up to about 3 A off its phase. In saturating segments the phase currents therefore wander, and the knee, which is placed from the current at the rise, can land at or below zero. Such a pulse ramps at the saturated slope from its start, so there is no bend at its knee sample for a slope detector to find, and it is scored like a pulse saturated from its first sample, neither saturating nor clean. For example, at Vin 7.07 V ``detection_p2`` saw the current at the first post-blanking sample range from -9.7 A to 13 A. The body diode conducts through DT_LH while the current is negative and pulls such a phase back up. With the recommended dead time of 4 it pulls half as long as with the reset value of 8, so the runs with DT_LH 4 have more of these pulses. In recordings of ``detection_p2`` (simulator, ``+SAT_DUMP``), 32 of the 492 cycles scored as saturating under the earlier rule had a knee current at or below zero with both dead times at 4, against 6 of 524 with the pinned rail's dead times set to 8 for the recording. In ``detection_p8s12w8`` the counts were 64 of 2,198 and 17 of 2,271. Every cycle that the earlier rule scored late or missed in these four recordings (18, 4, 41 and 10) was one of them, or came out of the lower saturation within a sample of its knee sample with a knee current below 0.2 A. The same wander takes a phase above the sense range. At 5.70 V under Verilator 10 pulses of ``detection_w7`` read full scale by their knee sample or had no knee and read it at some sample.

With ``+SAT_DUMP=FILE`` the test also writes every scored pulse and its post-blanking samples, with the trimmed current, the model's baseline and the plant's knee sample, and ``+SAT_DUMP_NOCUT`` sets RATIO out of reach so that every on-time runs to its end. The test lists use neither. The decision bound of the design review (section "Decision bound at 8-bit samples") was computed from such recordings with ``dv/scripts/detect_bound.py``, whose ``check`` mode first replays the specified rule against the design's own cuts. Each pulse of a dump carries the count of its samples in the band before the knee sample and whether one lay below the band, and the script scores with the band rule. Recordings made before these two fields were added, among them those of the design review, are scored without it. A run with the dump, or with ``+FG_SB_TRACE``, does not repeat the run without it cycle for cycle. At ``detection_p2`` before the band rule, the list run found 473 of 490 knees and the recording 474 of 492, so a recording shows the same behaviour on other cycles.

``latency`` holds the loop at DUTY_MAX at 5 V in with a load of about 6 A per phase and places a knee in each phase's ramp, nudging it until every phase cuts a fair share of its pulses. Its knees are steep (three times the slope), so that the reset thresholds cut at every build. The 300 kHz and 1 MHz legs cut with the slope test, and the 4 MHz leg (BLANK 4, ADC_LAT 1) with the peak test. The monitor takes the confirming sample's valid from the reference model and fails any cut that lands more than 6 clocks after it, and each leg fails unless every phase had at least five cuts measured. A phase that falls short gets a lower knee and another half of the measuring time, up to three times.

``peak_fallback`` runs 12 V to 0.55 V at PERIOD 112 with MAX_ON 5, a 6 A knee in the plant and in KNEE_INIT, and ±2 LSB noise. No post-blanking sample fits in the pulse, so only the pre-check can cut. The load is stepped 200 times at random so that each phase's mean current moves from 3 A below the knee to 2 A above it. Every pulse in which the plant's inductor current reached the knee must have been cut. So that the check cannot pass idly, the run also needs at least 200 cut and 200 uncut cycles per phase built, counted over all phases, and 20 uncut pulses per phase that came within 0.2 A of the knee.

``overload_4m`` runs the reference board at 12 V in, PERIOD 112 and VREF_TARGET 1100 with every inductor halving above 6 A, KNEE_INIT 240, ±2 LSB of sense noise and the recommended settings (PEAK_BACKSTOP clear). In run the constant load steps from 3 A to 15, 25, 31, 35 and 40 A for 12,000 clocks each, with 12,000 clocks at 3 A after each. Every pulse is judged from the plant's own current. Let J be the clocks of ``hs_on`` before that current first reaches the limit KNEE - KNEE_MARGIN (5.95 A). When an on-time of J + 1 clocks holds fewer than 3 + PERSIST useful strobes, the pulse must be cut at the limit, and its peak may pass the knee by at most 0.024 A, the late terms of the pre-check's error tables (0.14 of a clock of the rise). A pulse that reached the limit before the pre-check could act passes when it was cut at start + PRECHECK_LAT. When J - 1 clocks already hold 3 + PERSIST useful strobes, the slope tests have room, and ``hs_on`` must be low by the request of the second sample after the first post-blanking sample at or above the knee. Between the two either rule passes, and a saturated pulse that was not cut fails under both, as in ``peak_fallback``. The learned KNEE of every phase must stay at or below the knee plus the rise of two samples on the saturated slope (349). At 35 and 40 A the load is above the 33.3 A that six phases at the limit carry at the UVP threshold of 0.422 V (specification, section "Capacity at the limit"), so a UVP there is allowed and the test restarts the rail at 3 A. Any other protection fails the test. For each stretch the log gives the pulses, those past the knee, the largest excess, KNEE per phase and the mean Vout.

Clock budgets
~~~~~~~~~~~~~

=============  ============  ==========================================================
test           budget        used
=============  ============  ==========================================================
latency        1,200,000     437,000 to 460,000, in three legs
detection      2,120,000     718,000 at two phases or more, 1,268,000 at one phase
peak_fallback  700,000       619,000
=============  ============  ==========================================================

The budget of ``detection`` is a ceiling of 40 segments. At two phases or more the least segment counts set the length, and at one phase the 2,000 clean cycles do. Under Verilator two runs took one segment more, ``detection_p4`` (768,000 clocks) and ``detection_p1s10w5`` (1,318,000).

Measured figures
~~~~~~~~~~~~~~~~

The figures below come from the detection list (``dv/tb/tests_detect.txt``) on this revision, run with ``make test TESTS=top.detection`` in the simulator and with ``make coverage TESTS=top.detection`` under Verilator, at the recommended settings of "Detector settings". Each cell gives the cycles that met the condition out of those counted, and Vin is the run's nominal input, which the two simulators draw differently from the same seed. A run fails when either figure misses its target (98% within two samples, at most 0.1% false).

=====================  ====  =====  ====================  ====================  =====  ====================  ====================
test                   seed  Vin    simulator, within 2   simulator, false      Vin    Verilator, within 2   Verilator, false
=====================  ====  =====  ====================  ====================  =====  ====================  ====================
detection              1     11.03  1667/1667 (100.00 %)  0/6173 (0.000 %)      7.67   1639/1639 (100.00 %)  0/6184 (0.000 %)
detection_seed2        2     10.09  1679/1679 (100.00 %)  0/6161 (0.000 %)      5.92   1497/1497 (100.00 %)  0/6193 (0.000 %)
detection_seed3        3     5.40   1529/1529 (100.00 %)  0/6152 (0.000 %)      7.20   1615/1615 (100.00 %)  0/6163 (0.000 %)
detection_p1           41    10.17  325/325 (100.00 %)    0/2006 (0.000 %)      10.93  313/313 (100.00 %)    0/2020 (0.000 %)
detection_p2           42    5.29   448/448 (100.00 %)    1/2080 (0.048 %)      6.33   558/558 (100.00 %)    0/2015 (0.000 %)
detection_p3           43    11.26  437/437 (100.00 %)    0/3055 (0.000 %)      6.93   817/817 (100.00 %)    0/3065 (0.000 %)
detection_p4           44    9.76   1110/1110 (100.00 %)  0/4110 (0.000 %)      11.45  335/335 (100.00 %)    0/4274 (0.000 %)
detection_p5           45    11.52  413/413 (100.00 %)    0/5146 (0.000 %)      5.69   1274/1274 (100.00 %)  1/5109 (0.020 %)
detection_p7           46    6.70   1901/1901 (100.00 %)  0/7171 (0.000 %)      10.29  1952/1952 (100.00 %)  0/7188 (0.000 %)
detection_p8           47    9.70   2236/2236 (100.00 %)  0/8207 (0.000 %)      5.72   1994/1994 (100.00 %)  1/8224 (0.012 %)
detection_s8           48    5.42   901/1447 (62.27 %)    0/6183 (0.000 %)      8.17   1484/1645 (90.21 %)   0/6183 (0.000 %)
detection_s9           49    7.94   1592/1593 (99.94 %)   0/6196 (0.000 %)      9.07   1650/1650 (100.00 %)  0/6176 (0.000 %)
detection_s11          50    6.77   1637/1637 (100.00 %)  0/6118 (0.000 %)      7.15   1522/1522 (100.00 %)  0/6229 (0.000 %)
detection_s12          51    11.07  1715/1715 (100.00 %)  0/6125 (0.000 %)      11.05  1686/1686 (100.00 %)  0/6154 (0.000 %)
detection_w4           52    8.25   1704/1704 (100.00 %)  0/6129 (0.000 %)      10.54  1658/1658 (100.00 %)  0/6182 (0.000 %)
detection_w5           53    11.01  1727/1727 (100.00 %)  0/6113 (0.000 %)      5.26   1439/1441 (99.86 %)   0/6158 (0.000 %)
detection_w7           54    11.24  857/857 (100.00 %)    0/6142 (0.000 %)      5.70   1492/1492 (100.00 %)  0/6172 (0.000 %)
detection_w8           55    5.30   1533/1541 (99.48 %)   0/6192 (0.000 %)      8.49   1642/1642 (100.00 %)  0/6182 (0.000 %)
detection_p2s8w4       56    9.82   497/537 (92.55 %)     0/2070 (0.000 %)      10.44  536/563 (95.20 %)     0/2050 (0.000 %)
detection_p8s12w8      57    5.25   2055/2055 (100.00 %)  0/8147 (0.000 %)      5.78   2132/2133 (99.95 %)   1/8170 (0.012 %)
detection_p1s10w5      4     10.29  303/303 (100.00 %)    0/2029 (0.000 %)      6.14   303/303 (100.00 %)    0/2058 (0.000 %)
detection_5v           58    5.00   1370/1370 (100.00 %)  1/6144 (0.016 %)      5.00   1386/1386 (100.00 %)  0/6195 (0.000 %)
detection_s8_5v        59    5.00   736/1390 (52.95 %)    1/6168 (0.016 %)      5.00   780/1411 (55.28 %)    1/6173 (0.016 %)
detection_s9_5v        60    5.00   1340/1436 (93.31 %)   1/6126 (0.016 %)      5.00   1263/1337 (94.47 %)   0/6166 (0.000 %)
detection_w4_5v        61    5.00   1249/1252 (99.76 %)   0/6062 (0.000 %)      5.00   1327/1329 (99.85 %)   1/6177 (0.016 %)
detection_p2s8w4_5v    62    5.00   264/473 (55.81 %)     0/2057 (0.000 %)      5.00   263/462 (56.93 %)     0/2050 (0.000 %)
=====================  ====  =====  ====================  ====================  =====  ====================  ====================

Every run meets the false figure in both simulators, with at most 0.048% (``detection_p2`` at 5.29 V in the simulator). Every run of 10 bits or more meets the detection figure too, from 5.0 V to 11.52 V, and the lowest is 99.48% within two samples (``detection_w8`` at 5.30 V in the simulator). At 9 bits ``detection_s9`` meets both at 7.94 V and 9.07 V, but at 5.0 V ``detection_s9_5v`` finds 93.31% and 94.47% of the knees (simulator, then Verilator). At 8 bits every run misses the detection figure. ``detection_s8`` finds 62.27% at 5.42 V and 90.21% at 8.17 V, ``detection_p2s8w4`` 92.55% at 9.82 V and 95.20% at 10.44 V, and at 5.0 V ``detection_s8_5v`` finds 52.95% and 55.28% and ``detection_p2s8w4_5v`` 55.81% and 56.93%. The design review (section "Decision bound at 8-bit samples", and DR-117) shows that no decision of the requirements' form reaches 98% within two samples at these sense scales at the low end of the input range. The 8-bit and 9-bit runs take BASE_SHIFT 6, which keeps their correction from wandering (DR-126). Every miss is listed in the known issues.

Truncation latency is the worst over every phase and cut of the leg, in clocks from the confirming sample's valid to ``hs_on`` low, at 300 kHz, 1 MHz and 4 MHz. The target is 6.

===============  ====  =========  =========
test             seed  simulator  Verilator
===============  ====  =========  =========
latency          1     5, 5, 5    5, 5, 5
latency_seed2    2     5, 5, 5    5, 5, 5
latency_seed3    3     5, 5, 5    5, 5, 5
latency_p1       11    5, 5, 5    5, 5, 5
latency_p2       12    5, 5, 5    5, 5, 5
latency_p3       13    5, 5, 5    5, 5, 5
latency_p4       14    5, 5, 5    5, 5, 5
latency_p5       15    5, 5, 5    5, 5, 5
latency_p7       16    5, 5, 5    5, 5, 5
latency_p8       17    5, 5, 5    5, 5, 5
latency_s8       18    5, 5, 5    5, 5, 5
latency_s9       19    5, 5, 5    5, 5, 5
latency_s11      20    5, 5, 5    5, 5, 5
latency_s12      21    5, 5, 5    5, 5, 5
latency_w4       22    5, 5, 5    5, 5, 5
latency_w5       23    5, 5, 5    5, 5, 5
latency_w7       24    5, 5, 5    5, 5, 5
latency_w8       25    5, 5, 5    5, 5, 5
latency_p2s8w4   26    5, 5, 5    5, 5, 5
latency_p8s12w8  27    5, 5, 5    5, 5, 5
===============  ====  =========  =========

Every cut measured took 5 clocks (TRUNC_LAT). No phase of any run needed a lower knee to reach its five cuts, in either simulator.

For the peak-limit fallback, a cut cycle is a pulse cancelled or cut by the pre-check, and "uncut at the knee" counts pulses in which the plant's inductor current reached the knee with no cut. The highest peak of an uncut pulse is against the 6 A knee.

================  ====  ===========================================================  ===========================================================
test              seed  simulator                                                    Verilator
================  ====  ===========================================================  ===========================================================
peak_fallback     1     20844 of 32142 cut, 0 uncut at the knee, uncut peak 5.977 A  20056 of 32142 cut, 0 uncut at the knee, uncut peak 5.973 A
peak_fallback_p8  2     26986 of 42852 cut, 0 uncut at the knee, uncut peak 5.977 A  28310 of 42851 cut, 0 uncut at the knee, uncut peak 5.981 A
================  ====  ===========================================================  ===========================================================

With the prediction from the current at the rise, the rail of this test sags far below its 0.55 V reference at the top of the sweep (to 0.25 V and lower), so most cycles are out of the window and take the sample itself as the current at the rise. About two thirds of the pulses are then cut, against a fifth with the earlier rule, and none reaches the knee.

In ``overload_4m`` no pulse passes the knee at any load, in either simulator and with or without PEAK_BACKSTOP, and KNEE stays 240 on every phase. The rail regulates at 15, 25 and 31 A (mean 0.547, 0.544 and 0.510 V over the 12,000 clocks). At 35 A it falls to the UVP threshold and trips after 6,724 clocks in the simulator (6,521 under Verilator), and at 40 A after 2,552 (2,773), as the capacity at the limit predicts. The scoreboard finds no mismatch. The test judged 4,190 pulses in the simulator and 4,196 under Verilator.

Clean cycles of a regulating rail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The detection test runs at PERIOD 450 with a pinned loop, and a long pulse offers more decisions to noise, about 50 per pulse at 5 V in and PERIOD 1500 against 12. ``clean_cut`` therefore measures false truncations on a regulating rail whose plant has no knee (KNEE_INIT at the largest code), so every cut is false. The rail makes 0.75 V from 5.0 V (``+CLEAN_VIN``) at PERIOD 1500 (``+PERIOD``) with every built phase in the mask, a load of 30 % of 10 A per phase and the 1 S load, and the testbench's ±2 LSB of sense noise. The inductors and their resistances are spread by 20 % (``+SPREAD``), each INV_L matches its own inductor (``+INV_L_SHARE`` scales them all, for probes that no listed run makes), and the settings that follow the sense scale are taken on the largest inductance. The sense floor lies at -8 A, under every valley, so no ramp starts under it. After the rail has settled for 100,000 clocks the test counts the pulses of 2,000,000 clocks and fails when more than 0.1 % are cut. Every eight periods it also reads each BASE and the phase currents, and it reports the range of each correction and the worst spread of the phase currents over eight cycles, which it does not bound.

=====================  =======  ======  ======  =====================  =====================  ======================
test                   build    PERIOD  spread  simulator, cut         Verilator, cut         worst spread, 8 cycles
=====================  =======  ======  ======  =====================  =====================  ======================
clean_cut_300k         default  1500    20 %    2 of 7,980 (0.025 %)   0 of 7,980 (0.000 %)   125.32 %, 4.82 %
clean_cut_s8_300k      s8       1500    20 %    1 of 7,980 (0.013 %)   0 of 7,980 (0.000 %)   70.13 %, 13.79 %
clean_cut_p2s8w4_300k  p2s8w4   1500    20 %    25 of 2,658 (0.941 %)  28 of 2,658 (1.053 %)  120.70 %, 168.02 %
clean_cut_p2s8w4_1m    p2s8w4   450     20 %    19 of 8,895 (0.214 %)  15 of 8,895 (0.169 %)  29.36 %, 19.11 %
clean_cut_p2s8w4_even  p2s8w4   1500    none    0 of 2,658 (0.000 %)   0 of 2,658 (0.000 %)   5.19 %, 5.25 %
=====================  =======  ======  ======  =====================  =====================  ======================

The two-phase 8-bit rail with 120 nH and 180 nH inductors misses the limit at both periods in both simulators, and every cut falls on the 180 nH phase. Its healthy slope is 2.1 LSB per sample, so RATIO 0x13 and SLOPE_MARGIN 0x18 lift the threshold by 1.9 LSB per sample, and the four-sample slope of ±2 LSB of noise on rounded samples reaches 2.0. Over seeds 1 to 16 in the simulator the rail cut 0.626 % of its pulses at PERIOD 1500 (2.108 % at worst) and 0.154 % at PERIOD 450 (0.292 % at worst). Before the correction kept its finer bits and BASE_SHIFT 6 was recommended at this scale, the same 16 seeds cut 3.411 % at PERIOD 1500 (27.965 % at worst), and two 150 nH inductors cut 0.853 % (4.44 % at worst), where they now cut none (design review, DR-126 and DR-127).

The spread of the phase currents mostly follows the cuts. At 5 V in a false cut can end the pulse after a sixth of its on-time, which leaves its phase several amps under the others for some cycles while the balance and the loop take it back. The two cuts of ``clean_cut_300k`` in the simulator put its phase currents up to 125 % apart over eight cycles, against 4.8 % in the Verilator run, which cut none, and the 8-bit rail with the 180 nH phase reaches 121 % and 168 %, against 5.2 % and 5.3 % on the 150 nH board.

Pre-check cut position
~~~~~~~~~~~~~~~~~~~~~~

The pre-check should end a pulse in the clock in which it would have crossed the limit, or at most one clock before, and never after. ``precheck_position`` measures this at one PERIOD per line, first at 12 V and then at 5 V in, with the recommended settings except where this paragraph says otherwise. The loop is held at DUTY_MAX so MAX_ON sets the on-time (5 and 12 clocks at PERIOD 112, 21 and 50 at 450, 69 and 135 at 1500), BLANK 127 leaves no post-blanking sample in the pulse, so only the pre-check can cut, and AUTO_PHASE is off, so every phase switches. The output is about 0.4 V to 0.55 V. At 300 kHz and 5 V we use 0.45 V, because 0.55 V would leave post-blanking samples after BLANK 127 and put the cycles in slope mode. After start-up the test loads each phase to half an ampere below the limit, moves the reference to the rail's own Vout and takes the ripple from the pulses' own peaks. A resistive load then sweeps the peaks from 1.5 A below the limit to 0.6 A above it and back. The limit is 10 A (13 A at 300 kHz and 12 V, where the ripple is 11.9 A), the plant's inductors saturate at the limit, and the samples carry no noise.

Every cut or cancelled pulse is replayed uncut from the plant's current before its rise, with the plant's own L(i), resistance, Vin and Vout, and over the clocks that were high the replay must equal the plant to 1 nA. The position of a cut is the clock in which the replay first reaches the limit minus the first clock with ``hs_on`` low (the rise for a cancelled pulse). Zero ends the pulse in the clock in which it would have crossed, one is a clock early and a negative position is late. A pulse left whole that reaches the limit counts as uncut at the limit. The top of the sweep asks more than the cut phases deliver, so the rail sags there, as it does in overload. Cuts are therefore counted apart by Vout before the rise: within 10 mV of the reference (or above it) and more than 10 mV below it. Each cell below gives both, in that order.

A line passes when no cut is more than one clock early, none is late, no pulse reaches the limit uncut, every cut is one that the model gives to the pre-check, and the leg has at least 20 cuts per phase. The lines without a suffix set DIODE to the board's 0.7 V (140), and the ``_diode0`` lines set it to 0. Every line keeps the recommended ERR_SCALE 0x40. The figures were measured with ``make test TESTS=top.precheck_position`` (simulator) and ``make coverage TESTS=top.precheck_position`` (Verilator), seed 1.

======  ====  =====  =========  ========  ========  ======  ==================
PERIOD  Vin   DIODE  run in     cuts      earliest  latest  uncut at the limit
======  ====  =====  =========  ========  ========  ======  ==================
1500    12 V  140    simulator  128, 751  1, 1      0, 0    0, 0
                     Verilator  64, 696   1, 1      0, 0    0, 0
1500    5 V   140    simulator  149, 611  2, 2      0, 0    0, 0
                     Verilator  225, 990  2, 2      0, 0    0, 0
450     12 V  140    simulator  44, 476   1, 1      0, 0    0, 0
                     Verilator  26, 498   1, 1      0, 0    0, 0
450     5 V   140    simulator  81, 644   1, 1      0, 0    0, 0
                     Verilator  66, 603   1, 1      0, 0    0, 0
112     12 V  140    simulator  32, 462   1, 1      0, 0    0, 0
                     Verilator  31, 468   1, 1      0, 0    0, 0
112     5 V   140    simulator  81, 793   1, 1      1, 0    0, 0
                     Verilator  77, 816   1, 1      1, 0    0, 0
1500    12 V  0      simulator  78, 738   1, 1      0, 0    0, 0
                     Verilator  184, 973  1, 1      0, 0    0, 0
1500    5 V   0      simulator  253, 945  2, 2      1, 0    0, 0
                     Verilator  187, 720  2, 2      1, 0    0, 0
450     12 V  0      simulator  26, 526   1, 1      1, 0    0, 0
                     Verilator  30, 550   1, 1      1, 0    0, 0
450     5 V   0      simulator  87, 661   2, 2      1, 0    0, 0
                     Verilator  94, 652   2, 2      1, 0    0, 0
112     12 V  0      simulator  35, 522   1, 1      1, 0    0, 0
                     Verilator  30, 530   1, 1      1, 0    0, 0
112     5 V   0      simulator  82, 923   2, 2      1, 1    0, 0
                     Verilator  86, 861   2, 2      1, 1    0, 0
======  ====  =====  =========  ========  ========  ======  ==================

No pulse reached the limit uncut and no cut landed after the crossing in any line, in either simulator. With DIODE 140 every 12 V leg and the 5 V legs at 1 MHz and 4 MHz land each cut in the crossing clock or one clock before it, so ``precheck_position_1m`` and ``precheck_position_4m`` pass. At 300 kHz and 5 V some cuts land two clocks early, with Vout within 10 mV of the reference (11 of 149 in the simulator, 12 of 225 under Verilator) and below it (7 of 611 and 14 of 990). Over the 135-clock rise the plant's resistive drop makes the real rise about half a percent slower than R, and the budget of the specification counts that drop only on the fall. With DIODE 0 every 5 V leg has cuts two clocks early, as the specification says, at 4 MHz as well (25 of 82 within 10 mV and 38 of 923 below it in the simulator, 32 of 86 and 31 of 861 under Verilator). The failing lines are in the known issues.

The sweep spends most of its cuts at its top, where the rail sags, so the lines have 26 to 253 cuts with Vout within 10 mV of the reference and 462 to 990 below it.

Regulation through cuts
~~~~~~~~~~~~~~~~~~~~~~~

``regulate_trunc`` starts the 12 V to 0.75 V rail at 1 MHz under 6 A with every knee at 7 A and the peak backstop on, and then steps the load by 18 A. No pulse may be cut before the step and at least one after it, Vout must stay within 120 mV of the reference, and 20,000 clocks after the step the mean must be within 10 mV of 0.75 V with ``pgood`` high and no fault. ``regulate_trunc_4m`` runs the same case at 4 MHz and 0.55 V out, and ``regulate_trunc_300k`` at 300 kHz. Their knees leave six phases the same headroom over the 24 A after the step as 7 A does at 1 MHz, where six phases held at the knee carry 6 (7 A - 2.34 A), half the nominal ripple taken off, which is 28 A. That gives 5.1 A at 4 MHz and 12.5 A at 300 kHz. A 7 A knee at 300 kHz would cut every pulse at any load, because the ripple alone is 15.6 A.

``freq_change_pending`` commits 300 kHz to 4 MHz with a 5 A knee under 22 A while the slope test is cutting a load step, and later 4 MHz back to 300 kHz while the pre-check cuts a step to 36 A. ``freq_pending_down`` starts at 4 MHz under 12 A with a 5 A knee, programs the 300 kHz set with a 13.5 A knee, steps the load to 22.7 A and writes COMMIT in the clock after the first cut. A pulse must be cut between the write and the activation, and at 300 kHz the rail must regulate within 10 mV with ``pgood`` high and no fault.

The figures were measured with ``make test`` and ``make coverage`` on these test names, seed 1. Vout mean is the mean over the window that the test checks, and the range is that of the 20,000 clocks after the step, of the whole run (``freq_change_pending``) or of the 30,000 clocks after the activation (``freq_pending_down``).

===================  =========  =====================================  ============================  =====================================================
test                 run in     result                                 Vout mean                     Vout range, and highest phase current or cuts pending
===================  =========  =====================================  ============================  =====================================================
regulate_trunc       simulator  pass                                   0.7505                        0.6718 to 0.7558 V, 10.383 A
                     Verilator  pass                                   0.7507                        0.6705 to 0.7564 V, 10.384 A
regulate_trunc_4m    simulator  pass                                   0.5517                        0.4972 to 0.5617 V, 5.086 A
                     Verilator  pass                                   0.5520                        0.4976 to 0.5632 V, 5.088 A
regulate_trunc_300k  simulator  pass                                   0.7528                        0.6450 to 0.7862 V, 16.271 A
                     Verilator  pass                                   0.7530                        0.6465 to 0.7862 V, 16.222 A
freq_change_pending  simulator  pass                                   4 MHz 0.7493, 300 kHz 0.7508  0.6874 to 0.7804 V
                     Verilator  pass                                   4 MHz 0.7492, 300 kHz 0.7511  0.6850 to 0.7863 V
freq_pending_down    simulator  pass                                   300 kHz 0.7516                1 cut pending, 0.6919 to 0.7858 V
                     Verilator  pass                                   300 kHz 0.7526                1 cut pending, 0.6914 to 0.7867 V
===================  =========  =====================================  ============================  =====================================================

After the step every rail holds its reference within 10 mV with ``pgood`` high and no fault, in both simulators, and both commits with a detection pending regulate. All three pass in both simulators on the recommended settings, MIN_PHASES half the built phases included. The highest phase current after the step is 10.4 A at 1 MHz, because a phase past the 7 A knee saturates and the peak backstop's cut comes ADC_LAT + TRUNC_LAT clocks after its sample.

``precheck_commit`` looks at the first 4 MHz pulse of every phase after a commit from 300 kHz to 4 MHz that lowers the knee to 5 A under 22.7 A. At the activation the phase currents lie anywhere on the 15.6 A ripple of the 300 kHz cycle. In the simulator (``make test TESTS=top.precheck_commit``) two of the six first pulses reached the knee, and the pre-check, which makes its request without the off-time fall in the first cycle after an activation, cut both. The rail then held 0.7491 V at 4 MHz. With the earlier rule, which made no pre-check in that cycle, the same two pulses ran uncut from 6.22 A to 7.38 A and from 8.87 A to 10.03 A.

Cover points
------------

Each cover point below is a ``cover property`` in the bound checker of its unit. The reported name is the checker module and the label. A cover point counts as hit when any instance of its checker hit it in any test.

============================================  ================================  ==================================================================
cover point                                   written in                        shows
============================================  ================================  ==================================================================
``fg_dpwm_checker.c_trunc_cut``               rtl/checkers/fg_dpwm_checker.sv   a truncation request for the running cycle while ``hs_on`` is high
``fg_dpwm_checker.c_trunc_stale``             rtl/checkers/fg_dpwm_checker.sv   a truncation request for an older cycle
``fg_dpwm_checker.c_report_trunc``            rtl/checkers/fg_dpwm_checker.sv   a pulse report marked truncated
``fg_dpwm_checker.c_deferred_start``          rtl/checkers/fg_dpwm_checker.sv   a deferred start taken after its wrap
``fg_dpwm_checker.c_skip_cycle``              rtl/checkers/fg_dpwm_checker.sv   a cycle with zero on-time
``fg_dpwm_checker.c_held_late``               rtl/checkers/fg_dpwm_checker.sv   a cycle held from s + 4 after a TON of zero
``fg_dpwm_checker.c_on_bound``                rtl/checkers/fg_dpwm_checker.sv   an on-time at its upper bound
``fg_dpwm_checker.c_kill_high``               rtl/checkers/fg_dpwm_checker.sv   a kill while ``hs_on`` is high
``fg_dpwm_checker.c_kill_low_timed``          rtl/checkers/fg_dpwm_checker.sv   the OVP kill letting the low side finish its time
``fg_sense_checker.c_sample_drop``            rtl/checkers/fg_sense_checker.sv  a drop marker for a missing conversion
``fg_sense_checker.c_sample_error``           rtl/checkers/fg_sense_checker.sv  a valid with no sample due
``fg_sense_checker.c_lanes_together``         rtl/checkers/fg_sense_checker.sv  every lane delivering in one clock
``fg_vloop_checker.c_duty_at_max``            rtl/checkers/fg_vloop_checker.sv  a duty command clamped at DUTY_MAX
``fg_vloop_checker.c_duty_floor``             rtl/checkers/fg_vloop_checker.sv  a duty command of zero while running
``fg_vloop_checker.c_verr_early``             rtl/checkers/fg_vloop_checker.sv  an error sample counted as early
``fg_vloop_checker.c_sample_before_preload``  rtl/checkers/fg_vloop_checker.sv  an error sample accepted while the preload is still loading
``fg_vloop_checker.c_preload_at_max``         rtl/checkers/fg_vloop_checker.sv  a preload duty clamped at DUTY_MAX
``fg_vloop_checker.c_ready_rise``             rtl/checkers/fg_vloop_checker.sv  the loop becoming ready with its first command after a preload
``fg_vloop_checker.c_history_held``           rtl/checkers/fg_vloop_checker.sv  a sample above the anti-windup bound holding the history
``fg_vloop_checker.c_ff_taken``               rtl/checkers/fg_vloop_checker.sv  a reference feed-forward taken by an accepted sample in run
``fg_phase_checker.c_phase_add``              rtl/checkers/fg_phase_checker.sv  the active phase count rising in run
``fg_phase_checker.c_phase_drop``             rtl/checkers/fg_phase_checker.sv  the active phase count falling in run
``fg_phase_checker.c_one_phase_running``      rtl/checkers/fg_phase_checker.sv  a single active phase in run
``fg_phase_checker.c_all_phases_running``     rtl/checkers/fg_phase_checker.sv  every built phase active in run
``fg_phase_checker.c_shed``                   rtl/checkers/fg_phase_checker.sv  a SHED bit set
``fg_phase_checker.c_shed_cleared``           rtl/checkers/fg_phase_checker.sv  a clear reaching a set SHED bit
``fg_phase_checker.c_mark_held``              rtl/checkers/fg_phase_checker.sv  a shed mark held after its run fell below SHED_COUNT
``fg_phase_checker.c_trim_nonzero``           rtl/checkers/fg_phase_checker.sv  a nonzero balance trim on phase 0 in run
``fg_seq_checker.c_prebias_to_soft_start``    rtl/checkers/fg_seq_checker.sv    soft start entered from pre-bias
``fg_seq_checker.c_soft_start_to_run``        rtl/checkers/fg_seq_checker.sv    run entered at the end of the ramp
``fg_seq_checker.c_kill_timed_low``           rtl/checkers/fg_seq_checker.sv    the OVP kill kind
``fg_seq_checker.c_kill_low_off``             rtl/checkers/fg_seq_checker.sv    the kill kind of UVP, OCP and the saturation fault
``fg_seq_checker.c_hiccup_restart``           rtl/checkers/fg_seq_checker.sv    a restart from FAULT_WAIT into pre-bias
``fg_seq_checker.c_latched``                  rtl/checkers/fg_seq_checker.sv    LATCHED entered
``fg_seq_checker.c_pgood``                    rtl/checkers/fg_seq_checker.sv    pgood rising
``fg_seq_checker.c_vref_down_in_run``         rtl/checkers/fg_seq_checker.sv    the reference stepping down in run
``fg_seq_checker.c_brake_release``            rtl/checkers/fg_seq_checker.sv    the release brake letting go in run
``fg_seq_checker.c_discharge_end``            rtl/checkers/fg_seq_checker.sv    an OVP discharge ended before its stop
``fg_regs_checker.c_slave_error``             rtl/checkers/fg_regs_checker.sv   an access answered with ``pslverr``
``fg_regs_checker.c_commit``                  rtl/checkers/fg_regs_checker.sv   a commit copied into the pending set
``fg_regs_checker.c_wrap_before_ready``       rtl/checkers/fg_regs_checker.sv   a wrap inside PREP_CLOCKS that does not activate
``fg_regs_checker.c_activate``                rtl/checkers/fg_regs_checker.sv   a pending set activated
``fg_regs_checker.c_activate_new_set``        rtl/checkers/fg_regs_checker.sv   an activation that changes the active set
``fg_regs_checker.c_write_in_flight``         rtl/checkers/fg_regs_checker.sv   a programmed-set write while a commit is in flight
``fg_regs_checker.c_log_full``                rtl/checkers/fg_regs_checker.sv   a full fault log
``fg_regs_checker.c_irq``                     rtl/checkers/fg_regs_checker.sv   ``irq`` rising
============================================  ================================  ==================================================================

Invariants
----------

The requirements name four invariants. The first, second and fourth are proved by SymbiYosys at two phases and also run as concurrent assertions in the bound checkers, so every unit and top-level test checks them too. The third is a bound assertion only.

=====================================================  ==================  =========================================================================================
invariant                                              proof               assertions in the checkers
=====================================================  ==================  =========================================================================================
high and low side never on together, dead time kept    fg_dpwm, fg_shadow  ``a_no_overlap``, ``a_dead_before_high``, ``a_dead_before_low``, ``a_dead_min``
no on-time past max duty or the truncation bound       fg_dpwm, fg_shadow  ``a_on_bound``, ``a_trunc_cut``, ``a_kill_high``, ``a_kill_low``
a shed phase stays off until software re-enables it    none                ``a_shed_out`` in ``fg_phase_checker``
shadow values never change mid-cycle                   fg_dpwm, fg_shadow  ``a_shadow_hold``, ``a_shadow_load``, ``a_shadow_timing``, the ``ap_`` assertions of ``fg_regs_checker`` below, ``ap_master_in_frame``, ``ap_wrap_at_frame_end``
=====================================================  ==================  =========================================================================================

For the fourth invariant we read "mid-cycle" at two levels. The register block may change the active set only on the wrap edge that activates a commit, so a frame of the master counter always runs with one set. Each PWM phase latches its settings at its own start and holds them until its next start, so a phase whose cycle straddles the activating wrap finishes that cycle on the old set. The interleave offsets, trims and mask come from fg_phase and are outside these proofs.

Formal proofs
-------------

``make formal`` runs two SymbiYosys jobs from ``formal/``, both at NUM_PHASES = 2. Both prove their properties by k-induction at depth 8, so the proofs are unbounded. The base case checks every trace of 8 clocks from reset, and the induction step shows that 8 clocks in which every assertion holds are followed by a ninth in which they hold too. The only assumption in either job is that reset is asserted in the first clock. Reset may be asserted again at any later clock.

=========  ==========================================  ==================  ============================  ====================================
job        units                                       engine              task and depth                inputs
=========  ==========================================  ==================  ============================  ====================================
fg_dpwm    fg_dpwm (two fg_dpwm_phase)                 smtbmc yices        prove, k-induction depth 8    every input free, settings included
fg_dpwm    fg_dpwm (two fg_dpwm_phase)                 smtbmc yices        cover, bounded depth 30       every input free
fg_shadow  fg_regs (with commit, log and reciprocal)   smtbmc bitwuzla     prove, k-induction depth 8    APB and the other units' outputs free
           and fg_dpwm, joined as in fg_top
=========  ==========================================  ==================  ============================  ====================================

The fg_dpwm job takes its settings as free inputs that may change in any clock, so its properties hold whatever the register block does. The fg_shadow job connects the two units exactly as the top level does (the active set from fg_regs to fg_dpwm, and the PWM wrap back to the commit logic), so nothing is assumed at the active-set interface. The settings then come only from APB writes through the commit clamps.

Yosys reads the RTL through read_slang, which takes immediate assertions and a clocked ``assert property`` of one expression. The formal property files (``fg_dpwm_props.sv``, ``fg_regs_props.sv`` and the harness ``fg_shadow_formal.sv``) are therefore written with immediate assertions in clocked blocks, comparing against our own copy of the previous clock where a property spans two clocks. Each of these properties is also written as concurrent SVA in a bound checker.

=================================================================  =========  ==============================================================================
property                                                           proved in  concurrent assertions
=================================================================  =========  ==============================================================================
hs_on and ls_on never high together                                both       ``a_no_overlap``
DT_LH and DT_HL before each rise, both at least DT_MIN             both       ``a_dead_before_high``, ``a_dead_before_low``, ``a_dead_min``
on-time below the latched bound                                    both       ``a_on_bound``
a matching truncation or any kill ends hs_on on the next edge      both       ``a_trunc_cut``, ``a_kill_high``
a kill other than the timed kind keeps ls_on low                   both       ``a_kill_low``
latched settings held from start to start                          both       ``a_shadow_hold``
latched settings taken from the start clock, dead times clamped    both       ``a_shadow_load``, ``a_shadow_timing``
active set changes only on the edge that ends an activation clock  fg_shadow  ``ap_active_stable``, ``ap_phase_stable``
activation only in a wrap clock with a commit in flight            fg_shadow  ``ap_activation_on_wrap``
activation at least PREP_CLOCKS after the copy edge                fg_shadow  ``ap_activation_after_prep``
the first wrap after that activates                                fg_shadow  ``ap_activation_first``
COMMIT reads one from the clock after the copy to the activation   fg_shadow  ``ap_armed_by_commit``, ``ap_armed_until_activation``, ``ap_activation_clears_armed``
a commit is taken only when none is in flight                      fg_shadow  ``ap_idle_until_commit``, ``ap_commit_only_when_idle``
the activated set is the one copied at the commit                  fg_shadow  ``ap_active_from_commit``, ``ap_phase_from_commit``
the active set always passes the commit clamps                     fg_shadow  ``ap_active_legal``
every frame is exactly PERIOD clocks                               fg_shadow  ``ap_master_in_frame``, ``ap_wrap_at_frame_end``
=================================================================  =========  ==============================================================================

The active set here means the settings, the per-phase settings, the sense offset terms and the period reciprocal. The activated set is compared with the copy for the settings and the per-phase settings. The offset terms and the reciprocal are computed during preparation, and the regs unit tests check their values against the model. Because every frame is exactly PERIOD clocks and the set changes only on a wrap edge, a new set is first used with the master counter at zero. The on-time bound of a start is the smaller of MAX_ON and PERIOD - DT_LH - DT_HL - MIN_OFF, or zero when that room is not positive, with both dead times raised to DT_MIN first.

The ``a_`` assertions sit in ``fg_dpwm_checker`` and the ``ap_`` assertions of the commit in ``fg_regs_checker``. The two frame assertions need both units, so they sit in ``fg_frame_checker``, which is bound to ``fg_top`` and runs only in the top-level tests. The dpwm testbench may change its settings in mid-frame on purpose, where the frame assertions would not hold.

Both jobs also hold helper assertions that make the induction go through. They tie internal state to our own trackers: the PWM state encoding, the timers against the run lengths of the gate enables, the preparation count against the clocks since the copy, and the pending set, which must be legal and equal to the copy while a commit is in flight. They say nothing at the ports, so they have no concurrent counterpart.

The cover task of fg_dpwm reaches all six cover statements of each phase within 30 clocks: a rise of hs_on, a rise of ls_on exactly DT_HL after hs_on fell and one later than that, a cut by a truncation request, ls_on rising under the timed kill, and an on-time that reaches a bound above four clocks. The cover task of fg_shadow reaches a COMMIT write, its copy into the pending set, its activation on a wrap at least PREP_CLOCKS after the copy, and an activation that changes the active set. The first activation cannot come before the first wrap, at master count 449 of the reset PERIOD, so each event sets a flag that stays set and the task looks for the four flags only in steps 465 to 469. To keep so deep a search short, the task lets the bus act only in the first 16 clocks and holds the other units' inputs at zero. Those assumptions belong to the cover task alone. The proof itself assumes only the first reset, and an unreached cover fails ``make formal``. In simulation the same events are the cover points ``c_commit``, ``c_activate`` and ``c_activate_new_set``.

We checked that the proofs and the assertions can fail by planting one fault at a time in a copy of the RTL outside the repository. The table was measured before held cycles and the shaped first pulses were added to the PWM, and it was not run again on this revision. Every fault below made ``make formal`` fail, in the base case where 8 clocks from reset reach it and otherwise in the induction step. The same fault made the named assertion fire in the named test, in the simulator and under Verilator. Where a testbench stops on its own check first, Verilator was run again with a higher error limit to see the assertion.

=======================================================  =========================  ======================================================  ==================
planted fault                                            make formal                assertion that fired                                    test
=======================================================  =========================  ======================================================  ==================
activation one clock before PREP_CLOCKS                  fg_shadow induction        ``ap_activation_after_prep``                            top commit_every_pos
preparation count stops at 31                            fg_shadow induction        ``ap_activation_first``                                 top commit_every_pos
activation also in the clock after a wrap                fg_shadow induction        ``ap_activation_on_wrap``                               top commit_every_pos
active set also loaded on the copy edge                  fg_shadow base case        ``ap_active_stable``                                    top commit_every_pos
pending set reloaded while a commit is in flight         fg_shadow base case        ``ap_active_from_commit``, ``ap_phase_from_commit``     regs random, random_2
a second commit taken while one is in flight             fg_shadow base case        ``ap_commit_only_when_idle``                            regs commit_timing
a commit that does not arm                               fg_shadow base case        ``ap_armed_by_commit``                                  top commit_every_pos
a KNEE_INIT write that arms                              fg_shadow base case        ``ap_idle_until_commit``                                regs knee_load
disarmed 20 clocks after the copy                        fg_shadow induction        ``ap_armed_until_activation``                           top commit_every_pos
still armed after the activation                         fg_shadow induction        ``ap_activation_clears_armed``                          top commit_every_pos
PERIOD clamp lowered to 12                               fg_shadow base case        none, the regs testbench stops on the pending PERIOD    regs clamps
DT_LH of the active set forced to 2 at activation        fg_shadow induction        ``ap_active_legal``                                     top commit_every_pos
wrap one clock late                                      fg_shadow induction        ``ap_master_in_frame``, ``ap_wrap_at_frame_end``        top regulate
on-time bound latched as MAX_ON                          both, base case            ``a_shadow_timing``, ``a_bound_room``                   top regulate
phase shadow also loaded on an offset hit                both, base case            ``a_shadow_hold``                                       top regulate
hs_on also high in the low-side state                    both, induction            ``a_no_overlap``                                        top regulate
first dead time one clock short                          both, base case            ``a_dead_before_high``                                  top regulate
second dead time one clock short                         both, induction            ``a_dead_before_low``                                   top regulate
DT_HL latched as 3                                       both, base case            ``a_dead_min``, ``a_shadow_timing``                     top regulate
high side one clock past the on-time                     both                       ``a_on_bound``                                          top max_duty_4mhz
truncation ignored in the high state                     both, induction            ``a_trunc_cut``                                         top latency
kills ignored in the high state                          both, induction            ``a_kill_high``                                         top uvp_ocp_random
kills ignored in the low state                           both, induction            ``a_kill_low``                                          top uvp_ocp_random
=======================================================  =========================  ======================================================  ==================

``make formal`` uses about 80 s of processor time. It took 72 s on the 8-core machine under light load (fg_dpwm 41 s with its two tasks in parallel, then fg_shadow 30 s) and 161 s when held to two cores of the same machine under a load of about 30. Each job has a time-out of 600 s, and a job that times out, ends without an answer from its engine or fails its base case or induction step fails the target.

The proofs run at two phases and at the default sample width and window, which change only the width of the current fields in the register block. The interleave offsets, masks and trims from fg_phase are free inputs, so nothing is proved about where a phase starts. The other units have no formal proof. The top-level tests never write the programmed set while a commit is in flight, so ``ap_active_from_commit`` and ``ap_phase_from_commit`` have only been seen to fire in the regs unit tests.

Coverage measurement
--------------------

Line and branch coverage is measured with Verilator 5.052, because the simulator counts neither. ``dv/scripts/coverage.py`` reads the same test lists as ``make test``, builds each distinct file list, top and ``-G`` set once with ``--coverage-line --coverage-user --assert --timing``, and runs every test with its own seed (``+verilator+seed+N``). A random start state is requested with ``+verilator+rand+reset+2``. The data of the passing tests are merged with ``verilator_coverage``, and the script counts lines and branch arms per RTL file. Interfaces, packages and the checkers are not counted.

A line or branch arm counts as covered when any instance of its module took it in any test, at any build. Generate branches that no build elaborates have no coverage point and do not appear in the figures. Continuous assignments have no line point in Verilator, so they are left out too.

The targets are 90 % of the lines and 90 % of the branch arms over all counted files, and every cover point of the table above hit. ``make coverage`` ends with ``N passed, N failed``, where each test that ran is a check, and so is each target and each cover point. A test that fails under Verilator, an RTL file that no test build compiles, a planned cover point that the data does not hold and a waiver that matches no coverage point are failures. A file that compiles but holds no statement (``fg_top.sv`` has only instances and assignments) is listed without figures. The script also lists every missed line and branch arm by file and line, and leaves the merged data in ``build/coverage/merged.dat`` and, for ``genhtml``, ``merged.info``.

Exclusions are listed in ``dv/coverage_waivers.txt``, one per line with the file, the line or range and the reason. A range can end in a branch kind (for example ``107-111:if``) to exclude only that arm. A waiver without a reason fails the run. We exclude only code that cannot be reached from a legal active set, such as the ``default`` of a full case. The one other kind of exclusion is an ``if`` arm whose body is a bare ``return``, which Verilator 5.052 never counts although it is taken. A waiver on a point that ran fails the run too. Waivers name lines, so this check also catches most waivers left behind when their file changes, but they should be read again whenever their file is edited.

Combinational logic also runs once on the zeroed flops before the first reset edge, and Verilator counts that evaluation. The dead-time clamps and the ``room <= 0`` arm of ``fg_dpwm_phase`` are taken only this way, in the top-level tests. After reset they cannot be reached, because the commit clamps DT_LH and DT_HL to at least 4 and keeps PERIOD - DT_LH - DT_HL - MIN_OFF at or above MIN_ON. We leave them in the figures rather than waive them, because a waiver on a point that ran fails the run.

Verilator checks neither ``or``, ``within`` nor ``[->N]`` in SVA, so any assertion that uses them is checked only in the simulator runs.

Results
-------

The figures below were measured with ``make coverage`` in the one run of ``make check`` on a clean checkout of this revision, on 8 cores (2,015 s for the whole check). Every test of the lists ran under Verilator. Those that passed were merged, and those that failed are the ones listed in ``dv/known_issues.txt`` (18 of them under Verilator), so they are reported and not counted. Both targets were met and all 46 planned cover points were hit.

=======================  ============  =====  ===========  =====
file                     lines         %      branch arms  %
=======================  ============  =====  ===========  =====
fg_dpwm.sv               8/8           100.0  4/4          100.0
fg_dpwm_phase.sv         192/192       100.0  46/46        100.0
fg_phase.sv              310/310       100.0  92/92        100.0
fg_phase_avg.sv          86/86         100.0  36/36        100.0
fg_phase_mean.sv         12/12         100.0  2/2          100.0
fg_regs.sv               385/385       100.0  45/45        100.0
fg_regs_commit.sv        116/116       100.0  36/36        100.0
fg_regs_log.sv           41/41         100.0  20/20        100.0
fg_regs_recip.sv         17/17         100.0  4/4          100.0
fg_satdet.sv             152/152       100.0  36/36        100.0
fg_satdet_lane.sv        237/240       98.8   69/70        98.6
fg_satdet_phase.sv       216/218       99.1   96/98        98.0
fg_sense.sv              121/121       100.0  42/42        100.0
fg_seq.sv                152/152       100.0  81/81        100.0
fg_top.sv                no statement
fg_vloop.sv              235/235       100.0  72/74        97.3
fg_vloop_ff.sv           48/48         100.0  18/18        100.0
fg_vloop_lift.sv         50/50         100.0  24/24        100.0
fg_vloop_loss.sv         78/78         100.0  28/28        100.0
fg_vloop_mul.sv          16/16         100.0  no branch
fg_vloop_preload.sv      72/72         100.0  44/44        100.0
fg_vloop_window.sv       19/19         100.0  6/6          100.0
total                    2563/2568     99.8   801/806      99.4
=======================  ============  =====  ===========  =====

The waivers of ``dv/coverage_waivers.txt`` take out the points that their reasons give, for fg_phase.sv, fg_regs.sv and fg_seq.sv. The missed points need tests that do not exist yet:

- ``fg_satdet_lane.sv`` lines 648 to 651, the saturation of the ratio and curvature thresholds. It needs a threshold outside the signed ``CUR_W + 4`` bit range.
- ``fg_satdet_phase.sv`` lines 264 and 265, a teaching mark for the older cycle record, which needs an early slope that arrives after the phase's next start.
- ``fg_vloop.sv`` lines 558 and 559, the bare returns of a function, which Verilator counts as branch arms.

Voltage loop and sequencing results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures of this subsection were measured with the tests' own settings, before every top-level rail moved to the recommended settings of the specification. The results under the recommended settings follow in the next subsection.

The figures below come from ``make test TESTS='top.nl_step_300k$ top.nl_step_1m$ top.nl_step_4m$ top.dvfs_track$ top.precharge_levels$ top.freq_change_commit$ top.sf_gap$ top.nl_shortfall$ top.windup_min_off$'`` with the seeds of ``dv/tb/tests_loop.txt``. The same tests pass under Verilator in ``make coverage`` with the same selection. The bounds are those of the interface specification.

Load steps of 3 A to 21 A and back on the reference board (``nl_step_300k``, ``nl_step_1m``, ``nl_step_4m``). The test sets DROP_TH and ADD_TH to the codes of 2 A and 6 A on the plant's own current scale:

======  ==========  ==========  =========  ===============  ================  ======================
PERIOD  step        undershoot  overshoot  recovery         bounds            all phases active
======  ==========  ==========  =========  ===============  ================  ======================
1500    3 to 21 A   65.2 mV     65.1 mV    9,031 clocks     80, 80, 12,000    2,993 clocks after
1500    21 to 3 A   18.0 mV     45.5 mV    57,869 clocks    30, 60, none
450     3 to 21 A   62.7 mV     2.2 mV     18,225 clocks    80, 20, 25,000    1,193 clocks after
450     21 to 3 A   2.0 mV      45.4 mV    17,597 clocks    30, 60, 25,000
112     3 to 21 A   48.9 mV     13.2 mV    5,563 clocks     65, 20, 10,000    697 clocks after
112     21 to 3 A   23.3 mV     40.9 mV    14,678 clocks    30, 60, 25,000
======  ==========  ==========  =========  ===============  ================  ======================

Under Verilator the same six steps give figures within 2 mV and 1,000 clocks of these, except the recovery of the step up at PERIOD 1500, which is 14,007 clocks against the bound of 12,000. That miss is listed in ``dv/known_issues.txt``. The nonlinear path engaged 41 to 117 times on each step up. On the step down at PERIOD 112 the overshoot stays at 20.4 error LSB, which does not pass NL_THRESH 20, so the path does not engage there. The specification asks for it only on the step up.

DVFS ramps of 0.55 V to 0.9 V and back under 12 A with FF_EN (``dvfs_track``), worst distance of Vout from the reference over the 60,000 clocks after each commit, against 32 mV. ``pgood`` stayed high in every window.

======  ======  ========  ==========
input   PERIOD  ramp up   ramp down
======  ======  ========  ==========
5 V     1500    7.1 mV    12.3 mV
12 V    1500    11.6 mV   12.7 mV
5 V     450     18.0 mV   18.2 mV
12 V    450     28.5 mV   28.6 mV
5 V     112     7.2 mV    6.9 mV
12 V    112     7.6 mV    6.6 mV
======  ======  ========  ==========

Under Verilator the worst distance is 29.9 mV (12 V, PERIOD 450, ramp down).

Precharged starts at PERIOD 450 with no load up to RUN (``precharge_levels``), against the bounds min(precharge, target) - 15 mV and max(precharge, target) + 40 mV. No start tripped a protection, and every start regulated within 10 mV once the 3 A load came on.

=========  ======  ==================  ======================================
precharge  input   Vout up to RUN      Vout in the first 20,000 clocks of RUN
=========  ======  ==================  ======================================
0 V        5 V     0 to 0.7103 V       0.7102 to 0.7472 V
0 V        12 V    0 to 0.7160 V       0.7156 to 0.7468 V
0.40 V     5 V     0.4000 to 0.7105 V  0.7104 to 0.7453 V
0.40 V     12 V    0.4000 to 0.7169 V  0.7165 to 0.7466 V
0.72 V     5 V     0.7200 to 0.7459 V  0.7344 to 0.7473 V
0.72 V     12 V    0.7200 to 0.7436 V  0.7398 to 0.7485 V
0.82 V     5 V     0.8200 V            0.7546 to 0.8327 V
0.82 V     12 V    0.8200 V            0.7540 to 0.8276 V
=========  ======  ==================  ======================================

``precharge_4mhz`` starts from 0 V at PERIOD 112 and stays within 0.7233 V up to RUN, but it fails and is listed in ``dv/known_issues.txt``. Unloaded in RUN the output rises to 0.8098 V at 12 V in, and under 3 A it settles 68 mV low within the test's 15,000 clocks.

A start above the target goes through soft start in one clock, so its output only moves in RUN, where it first rises by up to 12.7 mV before the loop brings it down. The specification bounds a start only up to RUN.

``freq_change_commit`` holds 22.7 A through four commits with one pulse cut just before each activation, at AW_SHIFT 0, so the first sample under the new period lowers the history by the whole loss of that pulse (0.0074 to 0.0096 duty). The lowest Vout after the activation is 0.6576 V from 300 kHz to 4 MHz and 0.6863 V from 1 MHz to 4 MHz, and the highest is 0.7572 V from 4 MHz to 300 kHz, all inside the OVP and UVP thresholds. ``sf_gap`` stops the error samples for 6,000 clocks while every cycle is cut, and the first sample after the gap lowers the history by 0.00158 duty, against a mean loss of 0.00152 per cycle and phase (at AW_SHIFT 3).

``windup_min_off`` lowers the on-time bound to 17 clocks at 4 MHz and 5 V in, where 0.8 V needs more. 2,037 samples hold the history over 30,000 clocks, Vout sags to 0.7042 V, and after MIN_OFF is lowered again it peaks at 0.8001 V. DUTY climbs from 0.232 to 0.568 in the limit, because with the history part held b0 alone turns the growing error into command, so the test prints it and does not check it.

The top model can follow a superseded loop rule for a trial. ``+FG_LOSS_NEW_PERIOD`` converts a loss with the period active at the sample, ``+FG_LOSS_SUM`` adds a phase's losses instead of keeping the newest one, ``+FG_NL_KEEP_SHORTFALL`` keeps the loss on samples with the nonlinear path engaged, and ``+FG_BOUND_DUTY_MAX`` holds the history only above DUTY_MAX. Against the design, ``freq_change_commit`` then fails with 7,908 scoreboard mismatches, ``sf_gap`` with 38 and its own check, ``nl_shortfall`` with 372 and ``windup_min_off`` with 2,745 and its own check, so each of these tests tells its rule apart. ``nl_shortfall`` sees 24 engaged samples that find a loss pending.

Two more switches make the top model follow the rules that the phase management and the sequencer had before their last revision. With ``+FG_OLD_PHASE`` the offsets take their targets at once on every edge where the mask may change, a cycle average sums floor(PERIOD / 4) samples, no average is reseeded and the add and drop runs are held only while the sequencer is stopped or AUTO_PHASE is clear. With ``+FG_OLD_SEQ`` every pulse uses the latched PERIOD, however the phase started, no skipped cycle holds the low side, and an OVP discharge lasts as long as its kill. They let the scoreboard follow a design in which only some units have taken the new rules. The test lists use neither.

Loop over the input and switching range
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of ``dv/tb/tests_range.txt`` run the reference board of the load-step section over the whole input and switching range, with the recommended settings of the specification (section "Recommended settings"), MIN_PHASES half the built phases, RELEASE_TH 18, PRE_TRACK and DIODE 140 included. ``rail_defaults`` in the testbench applies them by input range, so every top-level rail runs on them unless a test sets a field of its own, which it then says in a comment. The one exception is the start ramp. The recommended SS_INTERVAL 192 with SS_TAPER takes 386,000 clocks from 0 V to 0.75 V, so ``rail_defaults`` keeps SS_INTERVAL 48 without the taper, and the range tests add the recommended ramp (``recommended_ramp``). The scoreboard follows every run clock by clock, including the soft-start taper and the release brake.

``step_*`` starts from 0.3 V with the light load on, regulates for 60,000 clocks at 3 A (MIN_PHASES phases left, which the test checks), and then steps the constant load to 21 A and back, each for 60,000 clocks. It measures undershoot, overshoot and recovery as the load-step section defines them and checks them against its table, at 5 V, 7.2 V and 12 V in and at PERIOD 1500, 450 and 112. The step up must also leave every phase active. The 300 kHz case at 12 V runs with seeds 1, 2 and 3.

``start_*`` runs one start each, from enable to clock 60,000 of RUN, at PERIOD 112, 225, 450, 900 and 1500. There are three precharges (0 V, 0.40 V and 0.82 V, which is the target plus 70 mV), three loads (none, 3 A and 1 S from the first clock of RUN, and 3 A and 1 S from before EN) and two inputs (5 V and 12 V). For the leg of period i and precharge j the load is number (i + j) mod 3, and the input is 5 V when i + j is even, so every pair of levels of any two of the four factors meets in at least one of the fifteen runs. The test follows the model's state in every clock and checks the four rows of the start-bound table.

``release_*`` starts unloaded, brings the load to 7 A per phase and 1 S after ``pgood`` and holds it for 40,000 clocks, and then drops the constant part to zero in one clock. The release bound B of the specification (section "Load release") is worked out from the plant at the kill clock K, the first clock after the brake engages with every ``hs_on`` low: the active phases from the model's mask, the surplus of the summed phase currents over the new load, and Vout. Over the following 60,000 clocks Vout must stay below VREF + B and above VREF - 50 mV, K must come within 24 clocks of the first clock with Vout at VREF + 2 mV RELEASE_TH, and no protection may trip. The runs cover two, six and eight phases, 5 V and 12 V, and PERIOD 1500 and 112.

Each run takes at most 800,000 clocks, and 20 to 85 s in the simulator and 2 to 8 minutes under Verilator on a loaded machine. The figures below were measured with ``make test TESTS='top.step_ top.start_[0-9] top.release_'`` (simulator) and ``make coverage`` with the same selection (Verilator). Voltages are in millivolts, recoveries in clocks.

Load steps:

================  ====  ======  ====  ==========  ========  =======  =======  ==========  =========  =========  =======
test              Vin   PERIOD  seed  run in      up under  up over  up rec.  down under  down over  down rec.  result
================  ====  ======  ====  ==========  ========  =======  =======  ==========  =========  =========  =======
step_5v_300k      5     1500    1     simulator   67.6      56.1     8,304    22.1        35.7       54,911     fail
                                      Verilator   67.1      56.9     10,036   30.3        36.6       57,903     fail
step_5v_1m        5     450     1     simulator   64.0      9.8      9,907    2.5         36.1       10,171     fail
                                      Verilator   64.0      9.5      9,996    2.0         35.9       10,439     fail
step_5v_4m        5     112     1     simulator   51.4      15.0     5,525    13.9        35.4       11,200     pass
                                      Verilator   51.1      15.4     5,554    15.0        35.3       11,576     pass
step_7v_300k      7.2   1500    1     simulator   57.0      51.1     9,240    20.1        35.7       54,682     fail
                                      Verilator   58.8      50.5     9,230    19.4        35.7       54,689     fail
step_7v_1m        7.2   450     1     simulator   55.7      2.5      9,092    3.8         35.6       9,611      fail
                                      Verilator   56.1      2.5      9,184    3.1         35.8       9,518      fail
step_7v_4m        7.2   112     1     simulator   47.2      10.2     4,518    14.8        35.1       11,911     pass
                                      Verilator   46.6      10.5     4,705    15.6        35.0       12,208     pass
step_12v_300k     12    1500    1     simulator   56.7      50.5     9,706    23.2        37.6       58,979     fail
                                      Verilator   58.6      45.9     16,691   22.0        36.7       58,223     fail
step_12v_300k_s2  12    1500    2     simulator   57.3      49.8     9,946    22.3        35.8       58,560     fail
                                      Verilator   57.2      46.0     16,214   23.4        37.9       58,978     fail
step_12v_300k_s3  12    1500    3     simulator   56.9      51.0     9,947    22.7        37.2       58,228     fail
                                      Verilator   56.9      45.1     16,208   22.9        35.7       58,578     fail
step_12v_1m       12    450     1     simulator   58.6      1.4      18,988   1.2         35.4       17,988     pass
                                      Verilator   59.2      3.0      19,514   1.4         35.2       15,165     pass
step_12v_4m       12    112     1     simulator   50.1      13.6     5,149    15.4        35.3       12,879     pass
                                      Verilator   49.5      13.5     5,207    16.0        35.6       13,066     pass
step_8v5_1m       8.5   450     1     simulator   52.7      1.2      8,820    3.4         35.6       8,882      fail
                                      Verilator   52.9      1.1      8,640    3.3         35.5       8,883      fail
================  ====  ======  ====  ==========  ========  =======  =======  ==========  =========  =========  =======

``step_8v5_1m`` was measured alone with ``TESTS='top.step_8v5_1m$'`` in both simulators, on the vin5 set that the recommended settings use below 10.6 V.

Both simulators ran the present design and settings. Under the present settings every step up meets its bounds in the simulator, 300 kHz included (12 V seeds 1 to 3 recover in 9,706, 9,946 and 9,947 clocks against 12,000). Under Verilator at the same merge the same three steps recover in 16,691, 16,214 and 16,208 clocks, so the 300 kHz target is not met in both simulators. The step-down recovery at PERIOD 1500 misses 25,000 clocks at every input in both simulators (54,682 to 58,979 clocks in the simulator), because phase management drops the phases one by one late in the window and each drop dips the rail. At 5 V and 7.2 V and PERIOD 450 phase management drops one of the six phases eight frames after the step up, at 21 A, so the check that every phase is active fails. Each of these is listed in ``dv/known_issues.txt``.

Starts (P is the precharge in volts, V_S the output in the first soft-start clock, all others in volts):

===============  ====  ======  ====  =========  ==========  ==========  ====================  =======  =======  ========  =======
test             Vin   PERIOD  P     load       run in      to RUN max  soft start min (V_S)  RUN min  RUN max  end mean  result
===============  ====  ======  ====  =========  ==========  ==========  ====================  =======  =======  ========  =======
start_112_0v     5     112     0.0   none       simulator   0.7506      0.0000 (0.0000)       0.7498   0.7508   0.7504    pass
                                                Verilator   0.7505      0.0000 (0.0000)       0.7499   0.7509   0.7506    pass
start_112_low    12    112     0.40  from RUN   simulator   0.7508      0.3980 (0.4000)       0.7023   0.7501   0.7489    pass
                                                Verilator   0.7512      0.3980 (0.4000)       0.7024   0.7505   0.7488    pass
start_112_high   5     112     0.82  before EN  simulator   0.8180      0.1228 (0.1484)       0.7492   0.7505   0.7498    pass
                                                Verilator   0.8180      0.1230 (0.1484)       0.7495   0.7507   0.7501    pass
start_225_0v     12    225     0.0   from RUN   simulator   0.7497      0.0000 (0.0000)       0.7080   0.7507   0.7499    pass
                                                Verilator   0.7502      0.0000 (0.0000)       0.7081   0.7507   0.7500    pass
start_225_low    5     225     0.40  before EN  simulator   0.7503      0.0848 (0.0950)       0.7493   0.7508   0.7501    pass
                                                Verilator   0.7496      0.0847 (0.0950)       0.7489   0.7512   0.7501    pass
start_225_high   12    225     0.82  none       simulator   0.8255      0.7495 (0.8200)       0.7487   0.7514   0.7495    pass
                                                Verilator   0.8253      0.7499 (0.8200)       0.7484   0.7514   0.7495    pass
start_450_0v     5     450     0.0   before EN  simulator   0.7507      0.0000 (0.0000)       0.7489   0.7511   0.7502    pass
                                                Verilator   0.7503      0.0000 (0.0000)       0.7489   0.7512   0.7502    pass
start_450_low    12    450     0.40  none       simulator   0.7506      0.4000 (0.4000)       0.7480   0.7516   0.7500    pass
                                                Verilator   0.7505      0.4000 (0.4000)       0.7479   0.7519   0.7503    pass
start_450_high   5     450     0.82  from RUN   simulator   0.8457      0.7497 (0.8200)       0.7344   0.7574   0.7503    pass
                                                Verilator   0.8457      0.7497 (0.8200)       0.7343   0.7573   0.7499    pass
start_900_0v     12    900     0.0   none       simulator   0.7513      0.0000 (0.0000)       0.7466   0.7524   0.7499    pass
                                                Verilator   0.7512      0.0000 (0.0000)       0.7462   0.7525   0.7502    pass
start_900_low    5     900     0.40  from RUN   simulator   0.7513      0.3981 (0.4000)       0.7333   0.7598   0.7501    pass
                                                Verilator   0.7510      0.3981 (0.4000)       0.7340   0.7595   0.7499    pass
start_900_high   12    900     0.82  before EN  simulator   0.8180      0.1463 (0.1484)       0.7466   0.7525   0.7502    pass
                                                Verilator   0.8180      0.1463 (0.1484)       0.7466   0.7524   0.7500    pass
start_1500_0v    5     1500    0.0   from RUN   simulator   0.7522      0.0000 (0.0000)       0.7322   0.7602   0.7499    pass
                                                Verilator   0.7534      0.0000 (0.0000)       0.7313   0.7600   0.7503    pass
start_1500_low   12    1500    0.40  before EN  simulator   0.7533      0.0943 (0.0950)       0.7424   0.7544   0.7497    pass
                                                Verilator   0.7540      0.0943 (0.0950)       0.7435   0.7545   0.7495    pass
start_1500_high  5     1500    0.82  none       simulator   0.9006      0.7472 (0.8200)       0.7461   0.7541   0.7501    fail
                                                Verilator   0.9004      0.7462 (0.8200)       0.7461   0.7538   0.7495    fail
===============  ====  ======  ====  =========  ==========  ==========  ====================  =======  =======  ========  =======

Releases:

==================  ======  ====  ======  ==========  =========  =======  ======  =======
test                phases  Vin   PERIOD  run in      overshoot  bound B  brakes  result
==================  ======  ====  ======  ==========  =========  =======  ======  =======
release_p2_300k     2       12    1500    simulator   50.8       60.8     3       pass
                                          Verilator   49.3       58.7     3       pass
release_p2_4m_5v    2       5     112     simulator   41.2       47.1     1       pass
                                          Verilator   41.2       47.1     1       pass
release_p2_4m_12v   2       12    112     simulator   40.9       46.6     1       pass
                                          Verilator   41.3       47.1     1       pass
release_p2_300k_5v  2       5     1500    simulator   48.6       57.9     2       pass
                                          Verilator   48.0       56.9     2       pass
release_300k        6       12    1500    simulator   69.7       93.1     3       pass
                                          Verilator   64.5       86.5     1       pass
release_300k_5v     6       5     1500    simulator   68.5       92.2     3       pass
                                          Verilator   68.5       91.8     3       pass
release_4m          6       12    112     simulator   61.2       83.4     1       pass
                                          Verilator   60.8       82.5     1       pass
release_4m_5v       6       5     112     simulator   61.4       83.5     1       pass
                                          Verilator   61.7       83.7     1       pass
release_p8_300k     8       12    1500    simulator   96.8       135.1    4       pass
                                          Verilator   93.3       130.5    5       pass
release_p8_300k_5v  8       5     1500    simulator   88.3       122.9    3       pass
                                          Verilator   89.9       124.8    3       pass
release_p8_4m       8       12    112     simulator   70.7       101.5    1       pass
                                          Verilator   71.4       101.4    1       pass
release_p8_4m_5v    8       5     112     simulator   69.9       100.3    1       pass
                                          Verilator   69.8       100.3    1       pass
==================  ======  ====  ======  ==========  =========  =======  ======  =======

Every release stays below its bound B in both simulators, the kill clock K comes within 24 clocks of the crossing of RELEASE_TH, Vout stays above VREF - 50 mV, and no protection trips. The brake engaged one to four times per release. At PERIOD 112 the rail can still sit 15 to 25 mV low at the end of the 60,000 clocks after the release, because the duty that holds an unloaded rail at 4 MHz is lower by most of DT_LH and the integrator takes longer than the window to follow. The release bounds say nothing about that, so the test only prints it.

Every start meets the start bounds in both simulators except ``start_1500_high``, where PRE_TRACK lets the reference climb towards the OVP level and Vout reaches 0.9006 V before RUN against 0.86 V.

Existing tests under the recommended settings
"""""""""""""""""""""""""""""""""""""""""""""

Moving every rail to the recommended settings changed the result of these tests in the simulator (``make test`` on the top-level lists, at the present merge unless said otherwise):

- ``hiccup_latch`` restarts from an output that rang to -0.515 V after its latched OVP, and the restart trips OVP in soft start. The precharge is outside the start bounds.
- ``commit_every_pos``, ``start_offsets`` and ``uvp_ocp_random`` check the starts or faults of every enabled phase, and AUTO_PHASE left MIN_PHASES phases. They test a fixed mask, so they keep AUTO_PHASE clear and say so, and they pass again.
- ``drop_while_trunc`` tests one drop of a truncating phase, and ``balance_mask`` and ``shed_hold`` step the mask one phase at a time. The nonlinear path and the recommended ADD_TH brought every phase back at once, so these tests keep the nonlinear path off (``shed_hold`` switches it on itself), and ``drop_while_trunc`` also keeps AUTO_PHASE clear until it arms its drop and ADD_TH at full scale. ``drop_while_trunc`` and ``balance_mask`` pass again.
- The ``duty_res`` tests measure the on-times of a held command, which a trim, the nonlinear term, the brake or a phase drop would move. They keep the balance, the nonlinear path and the brake off and the mask fixed, and ``duty_res`` passes again with 0.0598 clocks.
- ``balance``, listed as a known issue under the first balance law, passed with the recommended balance setting one merge earlier.
- ``nl_step_300k``, ``nl_step_1m`` and ``nl_step_4m`` pass in the simulator. Under Verilator ``nl_step_1m`` overshoots the step up by 20.0 mV against 20 mV and ``nl_step_300k`` has three phases before its step, where it expects two. One merge earlier, with MIN_PHASES 2, ``nl_step_300k`` missed its recovery by 5 clocks in the simulator and had three phases before its step under Verilator, and ``nl_step_1m`` overshot by 20.0 mV against 20 mV under Verilator.

Under the least-loss rule a loss counts only when the newest pulse of every active phase was cut, so the tests ``nl_shortfall_all``, ``freq_change_commit_all`` and ``sf_gap_all`` hold the phase mask fixed and cut every phase. Each one rebuilds the loss that the Shortfall rule gives every sample from the cycle reports (the least newest loss over the active phases at F + 3, less 256 times the positive trim, taken by the first sample from F + 6 on, shifted by AW_SHIFT and scaled by CR) and compares it with the loss the reference model took, while the scoreboard holds the design's commands to the model's. ``freq_change_commit_all`` and ``sf_gap_all`` turn the nonlinear path off, because the sag of their cuts engages it and an engaged sample drops the loss, which ``nl_shortfall_all`` covers. The figures come from ``make test`` and ``make coverage`` with ``TESTS='top.nl_shortfall_all$ top.freq_change_commit_all$ top.sf_gap_all$'`` and the seeds of ``dv/tb/tests_loop.txt``. Every sample matched the rule in both simulators.

=======================  ==========================================  ===============  ===============
test                     case                                        simulator        Verilator
=======================  ==========================================  ===============  ===============
nl_shortfall_all         engaged samples that drop a pending loss    60               51
nl_shortfall_all         largest loss taken                          0.000395 duty    0.000399 duty
sf_gap_all               first sample after the gap                  0.000269 duty    0.000232 duty
freq_change_commit_all   first sample, 300 kHz to 4 MHz              0.000236 duty    0.000250 duty
freq_change_commit_all   first sample, 4 MHz to 300 kHz              0.000860 duty    0.000847 duty
freq_change_commit_all   first sample, 1 MHz to 4 MHz                0.000046 duty    0.000046 duty
freq_change_commit_all   first sample, 4 MHz to 1 MHz                0.000920 duty    0.000930 duty
=======================  ==========================================  ===============  ===============

Every leg of ``freq_change_commit_all`` cuts all six phases before the activation. Converted with the new period, the first loss would be about 13 times larger from 300 kHz and 4 times from 1 MHz, and about 13 and 4 times smaller in the other direction. Taking every loss of the gap would give ``sf_gap_all`` 0.000395 duty instead of 0.000269. With the model following a superseded rule, ``sf_gap_all`` fails its own check under ``+FG_LOSS_SUM`` (264 scoreboard mismatches), ``freq_change_commit_all`` under ``+FG_LOSS_NEW_PERIOD`` (17,052) and ``nl_shortfall_all`` under ``+FG_NL_KEEP_SHORTFALL`` (55 samples off the rule, 9,749 mismatches), all in the simulator. A design that ignored the loss would leave the model's commands by at least one command LSB at the sample that takes it, and each test checks that its rule gives at least that much. In the simulator ``nl_shortfall`` also fails under ``+FG_NL_KEEP_SHORTFALL`` (329 mismatches) and ``windup_min_off`` under ``+FG_BOUND_DUTY_MAX`` (1,938 mismatches and its own check). ``freq_change_commit`` and ``sf_gap`` fail their own checks with or without their switch and with no mismatch, because they cut no pulse before the activation or in the gap, so only the ``_all`` tests tell those two rules apart.

``dvfs_light`` runs the ramps of ``dvfs_track`` at PERIOD 112 with a 1 S load only and fails. Vout lies up to 45.2 mV from the reference DAC voltage in the simulator and 45.7 mV under Verilator, against 32 mV, and ``pgood`` falls in every window. The scoreboard finds no mismatch in either simulator (``make test`` and ``make coverage``). In the ramp down at 12 V in the error sits between -16 and -18 for long stretches, so the test also checks that the sample that releases the brake does not arm it again (specification, section "Release brake"). A brake armed by that sample would engage on the next sample and cut MIN_ON pulses of the three active phases. The figures are in ``dv/known_issues.txt``.

With the recommended dead time of 4, ``detection_p2`` (96.53 % within two samples) and ``detection_p8s12w8`` (97.99 %) first missed 98 % without a scoreboard mismatch, and the design was not the cause. The late and missed knees were pulses whose ramp was saturated before the knee sample, which the test now leaves unscored (see "Stimulus and scoring"), and both runs meet the figure again. At 8-bit samples and WINDOW 4 the recommended dead time also lowered ``detection_p2s8w4`` from 94.31 % (the same seed in the simulator with the pinned rail's dead times set to 8) to 91.20 % (``make test``), with no such pulse in the run. At seeds 101 to 103 the same pair of runs gave 84.71 % and 86.79 %, 93.22 % and 89.27 %, and 90.91 % and 90.85 % (dead time 4 first), so that drop lies within the spread of this build between runs and does not follow the dead time. ``freq_change_commit`` and ``sf_gap`` were written for the loss rule before the least-loss rule and fail their own checks under it.

``precharge_4mhz`` still fails, with the figures in ``dv/known_issues.txt``. Under Verilator ``precharge_levels`` (1.5 million clocks) ran into the runner's wall-clock limit of 480 s on the loaded machine one merge earlier, and was not run again.

Not run
-------

Toggle, expression and FSM coverage are not measured, and no covergroup is used. The simulator runs count no coverage, so the figures come only from the Verilator runs, whose random stimulus differs from the simulator's for the same seed. Assertions that use ``or``, ``within`` or ``[->N]`` are not checked in the Verilator runs. Coverage of the gate-level netlist is not measured.
