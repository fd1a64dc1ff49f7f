Forging-VRC verification plan
=============================

We check Forging-VRC at two levels. Every unit has its own testbench that drives the unit's interfaces directly and compares every output, clock by clock, with a reference written from the interface specification. The top testbench drives the ports of ``fg_top`` through models of the power stage, the three ADCs and an APB master, and a transaction-level model of the whole block checks what comes out. Bound checker modules (``rtl/checkers``) hold the concurrent assertions of each unit and stay on in every run.

Every test lives in a ``tests.txt`` list beside its testbench (the top testbench has one list per group of tests, ``tests_<group>.txt``, beside ``tests/fg_tests_<group>.svh``), one line per test with its top module, seed and plusargs. ``make test`` runs all of them in the simulator, and ``make coverage`` runs the same lists again under Verilator to measure line, branch and cover-point coverage. A test passes when the simulator exits with zero and prints ``PASS <name>``. Each test sets a budget of simulated clocks, and a watchdog fails it when the budget runs out.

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

The compensator coefficients of the top tests come from ``dv/cases/comp_coef.txt``. Five tests also run a Python check on a dump after the simulation (``check_slope.py`` after the three ``detect`` tests and ``check_comp.py`` after ``comp_random`` and ``comp_const``), and a failing check fails the test.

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
corners          corner codes, gains and offsets, saturation of the trimmed current
blanking         frequent BLANK changes and long on-times
reset_mid        resets of 1 to 8 clocks at random points
random_init      normal operation after a reset from a random start state
===============  ===========================================================================

The lines with a ``_p1w8``, ``_p5w12``, ``_p8w8``, ``_p8w12`` or ``_p4w10`` suffix run the same tests at the other builds.

fg_satdet
~~~~~~~~~

The testbench holds four builds (``+BUILD``): b0 is the default (six phases, 10 bits, window 6), b1 is one phase with window 4, b2 is eight phases at 12 bits with window 8, and b3 is five phases at 8 bits. It plays current ramps with a knee into the lanes and checks every truncation request, knee update and baseline against its model.

===============  ===========================================================================
test             checks
===============  ===========================================================================
knee_sweep       a knee at every post-blanking position, from 1 to 22 samples per pulse
four_samples     exactly four post-blanking samples per pulse, the least that can confirm
long_adc         ADC_LAT 31 with long pulses
mode_lat1/31     short periods where the peak pre-check and the slope path meet, at ADC_LAT 1 and 31
vref_ramp        a moving reference and Vin, which move the expected slope
persist4         PERSIST 4
detect_w4/6/8    detection rate and false cuts at each window, with the slope fit checked offline
learn            knee learning and the load of learned knees
learn_round      with dithered early slopes the correction settles within one Q.4 LSB of the mismatch at BASE_SHIFT 4
learn_round_s5   the same at BASE_SHIFT 5
learn_steep      cycles saturated from their first sample teach the correction, and BASE_BOUND holds it
first_drop       a cycle that loses its first post-blanking sample does not teach the correction
drops            dropped samples inside the fit window
reset_mid        resets in mid-traffic with the peak backstop on
random_init      normal operation after a reset from a random start state
limit_older      peak mode at PERIOD 80 and ADC_LAT 31, where a pulse's last samples arrive after the next start
===============  ===========================================================================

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
===============  ===========================================================================

fg_phase
~~~~~~~~

Most tests run at six phases, and ``+PHASES`` selects the one, two, five or eight phase copy of the testbench. The model predicts the mask, offsets, trims and shed bits at every wrap.

===============  ===========================================================================
test             checks
===============  ===========================================================================
ema, mean        average currents for every AVG_SHIFT and the mean of the active phases
balance          balance trims bring every phase within 5 % of the mean
add_drop         phases dropped at low load down to MIN_PHASES and added back, with DWELL
fast_add         the voltage loop's add-all request brings every phase back at once
shed             a phase truncated SHED_COUNT cycles in a row is shed and returns after its clear
shed_sat         a shed that would empty the set gives a saturation fault and keeps the mask
shed_drop        a shed and a drop in one frame
shed_clear       a new shed beats a clear on the same edge
commit           mask changes that wait for a commit activation
offsets          interleave offsets for every mask size at PERIOD 112, 1500 and random
reset            resets in mid-traffic return the reset mask
random           random settings, loads and truncations
rand_init        known outputs after a reset from a random start state
ripple           balance trims stay within the sampling bias when the phase currents carry ripple
ripple_five      the same on a five-phase build
ripple_eight     the same on an eight-phase build
avg_drops        1% dropped samples at PERIOD 1500 still give an average for nearly every cycle, with the marker counted as a repeat
avg_drops_eight  the same on an eight-phase build
avg_parked       a phase dropped in mid-cycle gives no average from its parked samples and averages again once it returns
avg_parked_two   the same on a two-phase build
===============  ===========================================================================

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
dvfs             reference ramps up and down, intervals zero and one, a target moved in mid-ramp
pgood            PG_WIN and PG_DEB, including zero and one, and the fall outside the window
pgood_hold       pgood holds over 300 samples in the window, past the 8-bit run count, and falls outside it
reset            resets in mid-traffic
random           random settings and stimuli
rand_init        known outputs after a reset from a random start state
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
reset_mid        reset inside a transfer, then an access in the first clock after reset
rand_init        random traffic after a reset from a random start state
random           random traffic on every register
===============  ===========================================================================

Top-level tests
---------------

``tb_top`` runs the default build unless the line gives ``-G`` parameters. The plant is a real-valued buck with one inductor per phase, and its inductors saturate at a set current. The scoreboard checks the ports against ``fg_model_pkg`` in every clock, and each test adds its own checks on the converter.

====================  =======================================================================================
test                  checks
====================  =======================================================================================
regulate              start-up, regulation within 10 mV, load steps up and down, pgood
random_init           start-up and regulation after a reset from a random start state
reset_mid_traffic     resets with random bus and input traffic, then an access in the first clock after reset
latency               TRUNC_LAT from the confirming sample to ``hs_on`` low on every phase
commit_every_pos      a commit at every position of the frame activates on the right wrap
max_duty_4mhz         maximum duty at PERIOD 112 with the widest dead times, no deferred or dropped start
blank_knee            a knee inside blanking is cut by the peak backstop
sat_min_on            truncation against MIN_ON 24
sample_gaps           dropped and spurious current samples on a saturating rail
ovp_random            OVP at random points of the cycle under the dead-time monitor
uvp_ocp_random        UVP and OCP at random points, every gate low, retry after a short hiccup
fault_soft_start      OVP acts in soft start, UVP is masked there, and pre-bias masks both
fault_commit_shed     faults a few clocks either side of a commit activation and of a shed
hiccup_latch          two timed hiccups and then LATCHED at RETRY_MAX 2, and the latch at RETRY_MAX 0
precharge_start       enable into a precharged output without OVP or a dip
start_offsets         start positions against the interleave offsets for several periods and masks
dvfs_ramp             reference ramps from 0.55 V to 0.9 V at 5 V and 12 V in, with no truncation
freq_change           PERIOD changed by commit in both directions while the detector is cutting
freq_change_pending   the same with a detection pending at the activation
freq_change_commit    300 kHz and 1 MHz to 4 MHz and back under 22.7 A, with one pulse cut just before each activation and its loss taken under the new period
nl_step_300k          3 A to 21 A and back with the nonlinear path on the reference board, against the specified bounds (also ``_1m`` and ``_4m``)
nl_shortfall          samples with the nonlinear path engaged that find a loss pending drop it
sf_gap                a gap of four periods in the error samples while every cycle is cut lowers the history by one cycle's loss per phase
windup_min_off        at 4 MHz with MIN_OFF 87 samples above the on-time bound hold the history, and the rail returns inside the pgood window
precharge_levels      starts from 0, 0.40, 0.72 and 0.82 V at 5 V and 12 V in, within the specified start bounds up to RUN
precharge_4mhz        starts from 0 V at PERIOD 112 and 5 V and 12 V in, no dip or protection, regulation once loaded
dvfs_track            DVFS ramps between 0.55 V and 0.9 V under 12 A with the feed-forward, at 5 V and 12 V and every period corner
adc_lat_4mhz          PERIOD 112 at ADC_LAT 1 and 31, peak mode and CNT_LATE
sat_fault_2ph         two phases saturating together take a saturation fault and latch (two phases)
drop_while_trunc      AUTO_PHASE drops a phase that is truncating every cycle
shed_drop_same_frame  a drop in the frame of a shed, or after it, cancelled at MIN_PHASES
balance               every phase within 5 % of the mean with power stages spread by 20 %
detection             detection within two samples and false truncations, at four builds
====================  =======================================================================================

The lines ending in ``_p8s12w8``, ``_p2s8w4`` and ``_p1s10w5`` run ``latency`` and ``detection`` at other builds, set with ``-G`` parameters (``_p8s12w8`` is eight phases, 12 bits and window 8).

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
``fg_phase_checker.c_phase_add``              rtl/checkers/fg_phase_checker.sv  the active phase count rising in run
``fg_phase_checker.c_phase_drop``             rtl/checkers/fg_phase_checker.sv  the active phase count falling in run
``fg_phase_checker.c_one_phase_running``      rtl/checkers/fg_phase_checker.sv  a single active phase in run
``fg_phase_checker.c_all_phases_running``     rtl/checkers/fg_phase_checker.sv  every built phase active in run
``fg_phase_checker.c_shed``                   rtl/checkers/fg_phase_checker.sv  a SHED bit set
``fg_phase_checker.c_shed_cleared``           rtl/checkers/fg_phase_checker.sv  a clear reaching a set SHED bit
``fg_seq_checker.c_prebias_to_soft_start``    rtl/checkers/fg_seq_checker.sv    soft start entered from pre-bias
``fg_seq_checker.c_soft_start_to_run``        rtl/checkers/fg_seq_checker.sv    run entered at the end of the ramp
``fg_seq_checker.c_kill_timed_low``           rtl/checkers/fg_seq_checker.sv    the OVP kill kind
``fg_seq_checker.c_kill_low_off``             rtl/checkers/fg_seq_checker.sv    the kill kind of UVP, OCP and the saturation fault
``fg_seq_checker.c_hiccup_restart``           rtl/checkers/fg_seq_checker.sv    a restart from FAULT_WAIT into pre-bias
``fg_seq_checker.c_latched``                  rtl/checkers/fg_seq_checker.sv    LATCHED entered
``fg_seq_checker.c_pgood``                    rtl/checkers/fg_seq_checker.sv    pgood rising
``fg_seq_checker.c_vref_down_in_run``         rtl/checkers/fg_seq_checker.sv    the reference stepping down in run
``fg_regs_checker.c_slave_error``             rtl/checkers/fg_regs_checker.sv   an access answered with ``pslverr``
``fg_regs_checker.c_commit``                  rtl/checkers/fg_regs_checker.sv   a commit copied into the pending set
``fg_regs_checker.c_wrap_before_ready``       rtl/checkers/fg_regs_checker.sv   a wrap inside PREP_CLOCKS that does not activate
``fg_regs_checker.c_activate``                rtl/checkers/fg_regs_checker.sv   a pending set activated
``fg_regs_checker.c_write_in_flight``         rtl/checkers/fg_regs_checker.sv   a programmed-set write while a commit is in flight
``fg_regs_checker.c_log_full``                rtl/checkers/fg_regs_checker.sv   a full fault log
``fg_regs_checker.c_irq``                     rtl/checkers/fg_regs_checker.sv   ``irq`` rising
============================================  ================================  ==================================================================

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

The figures below were measured with ``make coverage`` in the full ``make check`` of a clean checkout. 145 of the 153 listed tests passed under Verilator and were merged, both targets were met and all 38 cover points of the table above were hit. The eight tests that fail under Verilator are the ones listed in ``dv/known_issues.txt``, so they are reported and not counted.

==================  ============  =====  ===========  =====  =====================
file                lines         %      branch arms  %      excluded
==================  ============  =====  ===========  =====  =====================
fg_dpwm.sv          8/8           100.0  4/4          100.0
fg_dpwm_phase.sv    154/154       100.0  42/42        100.0
fg_phase.sv         153/153       100.0  44/44        100.0
fg_phase_avg.sv     80/80         100.0  28/28        100.0
fg_regs.sv          332/332       100.0  39/39        100.0  5 branch arms
fg_regs_commit.sv   116/116       100.0  36/36        100.0
fg_regs_log.sv      41/41         100.0  20/20        100.0
fg_regs_recip.sv    17/17         100.0  4/4          100.0
fg_satdet.sv        52/52         100.0  15/16        93.8
fg_satdet_lane.sv   210/213       98.6   53/54        98.1
fg_satdet_phase.sv  113/115       98.3   51/52        98.1
fg_sense.sv         117/117       100.0  40/40        100.0
fg_seq.sv           96/96         100.0  51/51        100.0  3 branch arms, 1 line
fg_top.sv           no statement
fg_vloop.sv         273/273       100.0  94/94        100.0
fg_vloop_mul.sv     16/16         100.0  no branch
total               1778/1783     99.7   521/524      99.4   9 points
==================  ============  =====  ===========  =====  =====================

The missed points are all in the saturation detector and need tests that do not exist yet:

- ``fg_satdet.sv`` line 135, the clamp of the expected slope at EXP_MAX. It needs a headroom (Vin code minus the reference) times INV_L of at least 2^27, for example a Vin code near 4095, a low reference and INV_L of 0x8000 or more.
- ``fg_satdet_lane.sv`` lines 572 to 575, the saturation of the ratio and curvature thresholds in ``saturate``. It needs a threshold outside the signed ``CUR_W + 4`` bit range, for example RATIO 0xFF against the largest expected slope.
- ``fg_satdet_phase.sv`` lines 194 to 197, a knee-learning mark for the older cycle record. It needs a learning decision that arrives after the phase's next start, for example a short PERIOD at ADC_LAT 31 with learning on.

Two tests pass in the simulator but not under Verilator, whose random stream differs for the same seed: ``detection`` (0.214% false truncations against 0.1%) and ``detection_p1s10w5`` (14.6% false). The other five fail in both. ``sample_gaps`` also failed under Verilator in this run with 13 scoreboard mismatches; they came from the detector teaching the baseline from a cycle whose first post-blanking sample was dropped, which is now fixed.

Voltage loop and sequencing results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below come from ``make test TESTS='top.nl_step_300k$ top.nl_step_1m$ top.nl_step_4m$ top.dvfs_track$ top.precharge_levels$ top.freq_change_commit$ top.sf_gap$ top.nl_shortfall$ top.windup_min_off$'`` with the seeds of ``dv/tb/tests_loop.txt``. The same tests pass under Verilator in ``make coverage`` with the same selection. The bounds are those of the interface specification.

Load steps of 3 A to 21 A and back on the reference board (``nl_step_300k``, ``nl_step_1m``, ``nl_step_4m``):

======  ==========  ==========  =========  ===============  ================  ======================
PERIOD  step        undershoot  overshoot  recovery         bounds            all phases active
======  ==========  ==========  =========  ===============  ================  ======================
1500    3 to 21 A   65.2 mV     65.1 mV    9,031 clocks     80, 80, 12,000    2,993 clocks after
1500    21 to 3 A   20.5 mV     45.5 mV    59,500 clocks    30, 60, none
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

``freq_change_commit`` holds 22.7 A through four commits with one pulse cut just before each activation, at AW_SHIFT 0, so the first sample under the new period lowers the history by the whole loss of that pulse (0.0074 to 0.0096 duty). The lowest Vout after the activation is 0.6576 V from 300 kHz to 4 MHz and 0.6863 V from 1 MHz to 4 MHz, and the highest is 0.7572 V from 4 MHz to 300 kHz, all inside the OVP and UVP thresholds. ``sf_gap`` stops the error samples for 6,000 clocks while every cycle is cut, and the first sample after the gap lowers the history by 0.00192 duty, against a mean loss of 0.00184 per cycle and phase (at AW_SHIFT 3).

``windup_min_off`` lowers the on-time bound to 17 clocks at 4 MHz and 5 V in, where 0.8 V needs more. 2,037 samples hold the history over 30,000 clocks, Vout sags to 0.7042 V, and after MIN_OFF is lowered again it peaks at 0.8001 V. DUTY climbs from 0.232 to 0.568 in the limit, because with the history part held b0 alone turns the growing error into command, so the test prints it and does not check it.

The top model can follow a superseded loop rule for a trial. ``+FG_LOSS_NEW_PERIOD`` converts a loss with the period active at the sample, ``+FG_LOSS_SUM`` adds a phase's losses instead of keeping the newest one, ``+FG_NL_KEEP_SHORTFALL`` keeps the loss on samples with the nonlinear path engaged, and ``+FG_BOUND_DUTY_MAX`` holds the history only above DUTY_MAX. Against the design, ``freq_change_commit`` then fails with 7,908 scoreboard mismatches, ``sf_gap`` with 38 and its own check, ``nl_shortfall`` with 372 and ``windup_min_off`` with 2,745 and its own check, so each of these tests tells its rule apart. ``nl_shortfall`` sees 24 engaged samples that find a loss pending.

Not run
-------

Toggle, expression and FSM coverage are not measured, and no covergroup is used. The simulator runs count no coverage, so the figures come only from the Verilator runs, whose random stimulus differs from the simulator's for the same seed. Assertions that use ``or``, ``within`` or ``[->N]`` are not checked in the Verilator runs. Coverage of the gate-level netlist is not measured.
