Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and saw only the requirements and the plan. A second reading of the plan and the requirements found five more cases. Each row gives the failing case, its severity, the fix that the design carries or the reason for none, and the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - An OVP kill while ``hs_on`` was high dropped it and raised ``ls_on`` on the same edge, and releasing a kill mid-cycle could cut DT_LH.
     - high
     - A kill drops ``hs_on`` at once. Under OVP ``ls_on`` rises only through the DT_HL timer and never on an inactive phase. A kill is released only at a phase's next start.
     - PWM unit tests ``kill_random``, top-level test ``ovp_random`` under the dead-time checker, and the formal proof of the PWM (``make formal``), whose properties include the kill input.
   * - DR-2
     - The curvature test compared a fit with the same on-time's first fit, so it could never pass at the fourth sample, and saturated slopes fed the baseline.
     - high
     - Curvature is the quadratic coefficient of the same window. Baseline learning uses only cycles whose early window shows no bend and no sample near the knee.
     - Detector tests ``knee_sweep``, ``knee_sweep_b3`` and ``four_samples``.
   * - DR-3
     - At short on-times or long ADC latency a request landed after the pulse, so neither mode could act.
     - high
     - The mode is chosen from the count of samples whose request still lands inside the pulse. A late request is counted.
     - Detector tests ``mode_lat1`` and ``mode_lat31``, top-level test ``adc_lat_4mhz``.
   * - DR-4
     - Two phases of a two-phase rail shed in one frame, or a shed met a drop, and the active set became empty.
     - high
     - Adds, drops and sheds are resolved together once per frame. A drop below MIN_PHASES is cancelled and sheds that would empty the set raise the saturation fault.
     - Phase tests ``shed_sat_two`` and ``shed_drop``, top-level tests ``sat_fault_2ph`` and ``shed_drop_same_frame``, and the phase checker's assertion that the active count is never zero while running.
   * - DR-5
     - A commit from 300 kHz to 4 MHz kept the on-time in clocks, giving about 85% duty and OVP.
     - high
     - The loop works in duty, each phase multiplies by its latched period, and the shortfall is converted back with the period reciprocal.
     - Top-level tests ``freq_change`` and ``freq_change_pending``.
   * - DR-6
     - With four fractional bits of history a small constant error never moved the integrator.
     - high
     - 24-bit coefficients, history and accumulator 16 bits finer than the command, only the command rounded.
     - Loop tests ``comp_const`` and ``comp_random`` against the floating-point filter.
   * - DR-7
     - The expected slope subtracted the Vref code from the Vin code on different scales, so every sample passed the ratio test at 5 V in and 0.9 V out.
     - high
     - Vref is scaled into Vin units by VREF_SCALE with a stated latency.
     - Detector test ``vref_ramp``, top-level test ``dvfs_ramp`` at 5 V and 12 V.
   * - DR-8
     - The on-time bound left out DT_HL, so maximum duty deferred every start and walked out of its slot.
     - medium
     - The bound is PERIOD - DT_LH - DT_HL - MIN_OFF. Deferral only follows a period or offset change, and a second start while one is deferred is dropped and counted.
     - PWM test ``max_duty``, top-level test ``max_duty_4mhz``.
   * - DR-9
     - A period commit in the last clocks before the wrap left old offsets in place after the cut.
     - medium
     - Two-step commit: pending copy, 32 clocks of preparation, activation at the next wrap.
     - Register test ``commit_timing``, top-level test ``commit_every_pos``.
   * - DR-10
     - With PERSIST 1 every later sample also confirmed, and the learned knee crept upward.
     - medium
     - Only the first confirmation of a cycle raises a request and teaches the knee.
     - Detector test ``long_adc``.
   * - DR-11
     - Edge 3 held a multiply, a rounding add and saturation, and edge 4 needed a fractional multiply.
     - medium
     - Offset term and rounding folded into the partial products, saturation moved to the next stage, integer weights at edge 4.
     - ``make synth`` at 450 MHz at the slow corner.
   * - DR-12
     - The targets at every build needed about 12.7 million simulated clocks, more than CI allows.
     - medium
     - Each test states its clock budget, detection runs near one million clocks per build, and builds run in parallel.
     - The CI run, whose wall time is recorded in the README.

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-13
     - The mean shortfall stayed in the history for every error sample until the phase's next report, so one truncation at 300 kHz drove the command to zero within 15 samples.
     - high
     - Each report's shortfall is added once to a pending sum that the next accepted sample uses and clears.
     - Loop test ``shortfall``.
   * - DR-14
     - At 4 MHz and 12 V to 0.55 V the on-time is about five clocks, shorter than the truncation latency, so every peak hit was late and the peak limit never acted.
     - high
     - In peak mode the phase predicts the peak from its newest off-time sample and the expected rise, and cancels the pulse before it starts.
     - Detector tests ``mode_lat1`` and ``mode_lat31``, top-level test ``adc_lat_4mhz``.
   * - DR-15
     - Enabling with a charged output made the error negative during the ramp, so OVP tripped and the kill discharged the rail through the low sides.
     - high
     - A pre-bias state keeps the gates off and OVP masked while the reference ramps, until the error is no longer negative or the ramp ends.
     - Sequencer test ``prebias``.
   * - DR-16
     - With an inductor 20% below its nominal value every healthy cycle passed the ratio test, so baseline learning, which excluded such cycles, never learned the 25%.
     - high
     - Learning excludes cycles whose early window bends or reaches the knee current instead of cycles that pass the ratio test.
     - Detector test ``learn``.
   * - DR-17
     - At WINDOW 4 and PERSIST 4 a bend stays in the window for at most three samples, so requiring curvature on every sample never confirmed.
     - high
     - The ratio test must pass on PERSIST samples and the curvature test on at least one of the last PERSIST + WINDOW - 1.
     - Detector test ``persist4``.

Findings from testing
---------------------

The top-level tests and the detection analysis found four weaknesses in the reviewed plan. Each changed the architecture, so each went through the review below as well.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-18
     - With inductors spread by 20% the phase currents stayed 9% apart. The per-sample average had a time constant shorter than the period, so at the wrap each phase's average depended on where it sat on its ripple, and the floored trim step drifted every trim down together.
     - high
     - Each phase averages whole cycles, scaled by the period reciprocal, and the trim step is rounded to nearest.
     - Phase tests ``ripple``, ``ripple_five`` and ``ripple_eight``, top-level test ``balance``.
   * - DR-19
     - Subtracting the shortfall from v[n] alone let the compensator's fast poles multiply it. One cancelled pulse at 4 MHz dropped the command from about 0.053 to 0.013 within five samples.
     - high
     - The whole history moves by the shortfall, so the command drops by it once.
     - Loop test ``sf_type3``.
   * - DR-20
     - Soft start from a zero command skipped the first pulses and held the low sides on, which discharged a precharged output by 80 to 125 mV and led to UVP from 0.72 V. Holding the low sides off during soft start was tried and withdrawn, because the step from discontinuous to continuous conduction at RUN overshot into OVP.
     - high
     - The loop history is preloaded with the duty that holds the reference, 20 clocks into soft start.
     - Loop test ``preload``, top-level test ``precharge_start``.
   * - DR-21
     - The floored correction step left the baseline low by half of 2^BASE_SHIFT in Q.4, a few percent at a coarse sense LSB, which cost false truncations.
     - medium
     - The correction step is rounded to nearest.
     - Detector tests ``learn_round`` and ``learn_round_s5``.

Review of the later changes
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-22
     - Between the first soft-start clock and the first command after the preload (26 to 41 clocks) the command is zero, so a phase that started then skipped its pulse and held its low side on for a whole period against a precharged output.
     - high
     - A phase starts only once the loop has produced its first command since it last stopped.
     - PWM test ``ready_gate``.
   * - DR-23
     - A proposed rule that kept cycles passing the ratio test at n = 3 from teaching let learning see only early slopes below RATIO times the baseline. With noise at one LSB per sample the correction collapsed the baseline to zero and 80% of cycles were cut.
     - high
     - The proposal was withdrawn. The ratio test takes no part in teaching, and BASE_BOUND limits the pull of a cycle that is steep from its first sample.
     - Detector test ``learn_steep``.
   * - DR-24
     - The shortfall counted the nonlinear term, which lies outside the history. With the nonlinear path engaged and the phases truncated back to the linear command, each sample lowered the integrator by the nonlinear share.
     - high
     - A sample on which the nonlinear path is engaged discards the pending shortfall.
     - Loop test ``nl_shortfall``.
   * - DR-25
     - A drop marker voided a whole cycle average, so at PERIOD 1500 with 1% drops only 2% of cycles gave an average and the balance stepped on stale values.
     - medium
     - A drop marker counts as a repeat of the phase's previous sample.
     - Phase test ``avg_drops``.
   * - DR-26
     - A dropped phase kept its cycle id, so samples taken after it parked completed the cycle's sum with near-zero current.
     - medium
     - The average is updated only for a phase in the active mask, and leaving the mask voids the running sum.
     - Phase test ``avg_parked``.
   * - DR-27
     - A Vin code of zero made the preload DUTY_MAX and drove an output at 0 V hard until OVP.
     - medium
     - The preload is zero when no Vin code is known, when the reference is zero, or when Vin is not above the reference.
     - Loop test ``preload``.
   * - DR-28
     - After a period commit, the lost clocks of cycles started with the old period are converted with the new period's reciprocal, so a commit from 1500 to 112 clocks with a truncation pending lowers the integrator by about 0.04 duty instead of 0.003.
     - medium
     - Each phase keeps the reciprocal of the period it started its cycle with, and its report is converted with it.
     - Loop test ``period_report``.
   * - DR-29
     - The pending shortfall sums every report since the last error sample, so a ten-period gap in the error samples can lower the history by a full duty.
     - low
     - Each phase keeps one pending loss, and a newer report replaces it, so a gap lowers the history by at most the newest cycle of each phase.
     - Loop test ``sample_gap``.
   * - DR-30
     - The reported on-time is the one after the UB and MAX_ON clamp, so the history can wind above the delivered duty when UB is below DUTY_MAX.
     - low
     - A sample with u above DH, the lower of DUTY_MAX and the on-time bound in duty, holds the whole history. Clamping v[n] alone let the fast poles drop the command from 0.160 to 0.080 when a commit brought DH to 0.143, and clamping all three values rectified the lead network's kicks into a drift to zero.
     - Loop tests ``on_bound`` and ``clamp``.
   * - DR-31
     - The cycle average divides by PERIOD/4 rather than by N, so at PERIOD 115 the average reads 2.6% low for ADD_TH, DROP_TH and AVG_TRIM. Balance is not affected.
     - low
     - Fixed. The sum is scaled by ``floor(2^30 / N)`` from a reciprocal table, so the average is the mean of its N samples.
     - Phase test ``ema``, whose last round holds a constant current at PERIOD 115 and compares the average with the true mean.
   * - DR-32
     - A commit from 300 kHz to 4 MHz under 22.7 A collapsed into UVP. No report of an old-period cycle arrived after the activation, so DR-28 was not the cause. Phases that still carried the 300 kHz ripple above the new knee were cut in the first cycles, and each cut lowered the history by its whole mean loss. With an integrator of 0.05 command LSB per sample and error LSB, three cuts took 0.018 duty that the loop could not restore before UVP.
     - high
     - AW_SHIFT divides every pending loss by 2^AW_SHIFT, so the history follows the delivered duty over about 2^AW_SHIFT samples. Zero keeps the old behaviour.
     - Loop test ``aw_shift``.
   * - DR-33
     - A start from 0.72 V to 0.75 V at 12 V in overshot to 0.805 V before RUN. The preload R / VIN is right for a loaded rail, but on an unloaded one the negative valley current runs through the high side's body diode during DT_LH, which adds DT_LH / PERIOD of duty (0.018 at PERIOD 450). The integrator of the test set took thousands of clocks to remove it.
     - high
     - With LEAD_EN set, the preload takes floor(DT_LH * RECIP / 65536) off the quotient, but at most half of it, because at short periods the diode conducts for about one on-time only. The same start now peaks at 0.7435 V and does not dip below 0.72 V. The lead is a setting because a start that carries a 6 A load through soft start overshot into OVP with it.
     - Loop test ``preload``, top-level test ``precharge_start``.
   * - DR-34
     - A start into 0.78 V with a 0.75 V target handed over at an error of -14 against a zero error history. The type III zeros turned that step into a kick, the clamp at zero cut off its negative half, and the command rose to 0.1 and tripped OVP.
     - high
     - The first sample after a preload takes its own error as the two older ones.
     - Loop tests ``preload``, ``comp_random`` and ``comp_const`` (offline filter started from the same history).
   * - DR-35
     - DVFS ramps of 0.55 V to 0.9 V at DVFS_INTERVAL 48 under 12 A lagged the reference by up to 44 mV, so ``pgood`` fell for 14,000 to 19,000 clocks per ramp. The integral gain of a type III set with its zeros near the output filter is too small to follow a ramp.
     - medium
     - FF_EN feeds each reference step forward into the history, with the duty per code from a serial divider of VREF_SCALE by the Vin code. The worst tracking error is now 30.8 mV at PERIOD 450 and 12 V, and ``pgood`` holds.
     - Loop test ``feed_forward``, top-level test ``dvfs_track``.
   * - DR-36
     - At PERIOD 112 every positive command below MIN_ON gave a MIN_ON pulse, 3.6 % of duty at MIN_ON 4, so a soft start from 0 V at 12 V in was pushed above the early reference and tripped OVP.
     - high
     - Below MIN_ON each phase gives MIN_ON pulses at the density of its command from a per-phase accumulator. The same start now peaks at 0.7266 V before RUN with no fault.
     - PWM test ``low_duty``, top-level test ``precharge_4mhz`` (listed as a known issue after RUN).
   * - DR-37
     - At 5 V in and PERIOD 1500, with NL_THRESH 20 and NL_GAIN 300, a step from 3 A to 21 A leaves the rail about 40 mV low for more than 200,000 clocks. The path engages and releases around its threshold while the vin5 integrator does not restore the level, and each engagement kicks the phases apart (phase currents from -16 A to +22 A).
     - medium
     - Not fixed. The specified load-step bounds are for 12 V in, where the same steps recover. Listed as a known issue.
     - none yet
   * - DR-38
     - The output ripple toggles the error by an LSB within a switching period, and b0 of the vin12 set turns each LSB into 266 command LSB, so each phase latched a systematically different command at its own start. Balance off, the phase on-times at 1 MHz differed by 1.2 clocks where the resistance spread needs 0.2.
     - high
     - ERR_AVG makes the b terms use the mean of the last 2^ERR_AVG errors. At ERR_AVG 4 the command's standard deviation under 24 A falls from 119 to 16 LSB at 1 MHz.
     - Loop test ``err_avg``.
   * - DR-39
     - False slope confirmations fed on themselves. Each one pulled the learned knee down into the ripple, cycles whose first samples reached the lowered knee stopped teaching, and the correction was taught only by cycles whose noise pulled their samples low. Under the coverage simulator's random stream this gave 0.214% false truncations at the default build and 14.6% on the single phase at WINDOW 5.
     - high
     - A confirmation moves the knee only when its sample is at or above a floor of three quarters of the loaded KNEE_INIT, so one update and the whole fall are bounded. Teaching ignores the knee and the cycle's request, and a cycle teaches only when its early slope lies within a quarter of its baseline, a window symmetric about it.
     - Detector tests ``lock_in`` and ``learn``, top-level tests ``detection`` and ``detection_p1s10w5`` in both simulators.
   * - DR-40
     - A cycle that is saturated from its first post-blanking sample shows no bend in its early window and, with the knee out of reach, taught the correction. A run of such cycles pulled the correction up as far as BASE_BOUND.
     - medium
     - The early-slope window of DR-39 leaves such a cycle out, because its slope is at least 1.6 times the baseline.
     - Detector test ``steep_run``, in which the correction stays within one LSB per sample of the healthy slope through a run of such cycles.
   * - DR-41
     - A phase whose pulses were all cancelled by the pre-check for 15 cycles reused its cycle id on the 16th. A window that continued across the off-time would have taken the new samples as n = 14 and confirmed at once, and the teaching rule took the reused id for a cycle already seen, so that cycle did not teach.
     - medium
     - A blanked or off-time sample ends the window, as the specification now states, and an off-time sample clears the seen cycle.
     - Detector test ``id_reuse``.
   * - DR-42
     - With the lock-in broken, the coverage simulator still cut 6 of 5605 clean cycles at the default build (0.107%) and 9 of 1492 on one phase at WINDOW 5 (0.603%), most at n = 3. There the four-sample fit has a noise of 0.63 LSB per sample against a ratio margin of about 1.7 LSB per sample at RATIO 0x13, and the first decisions of every on-time draw on it.
     - high
     - The ratio threshold carries SLOPE_MARGIN times a window-size weight that follows the noise of the fit, 1.5 LSB per sample at m = 4 by default. The specification gives software a rule for RATIO by WINDOW, because a full eight-sample fit reaches only 1.14 times the baseline two samples after a knee of 1.6, below the RATIO of 0x13 that suits a four-sample window.
     - Top-level tests ``detection``, ``detection_p1s10w5`` and ``detection_p8s12w8`` in both simulators, detector tests ``detect_w4``, ``detect_w6``, ``detect_w8`` and ``detect_s8w4``.
   * - DR-43
     - At 8-bit samples with the sense scale of the test plan (100 mA per LSB) and Vin near 7 V, the healthy slope is about 3.6 LSB per sample against 0.63 LSB of noise on a four-sample slope. A knee of 1.6 cannot be told from noise within two samples at both figures. With the margin and the RATIO rule, ``detection_s8`` reaches 86.4% with 2.17% false and ``detection_p2s8w4`` 93.6% with no false cut.
     - medium
     - None in the detector. Two attempts (the noise margin, then the settings rules) did not close it. The decision bound computed on recorded streams (section "Decision bound at 8-bit samples") shows that no decision of the requirements' form reaches 98% at 0.1% false from 7 V to 8 V at this scale, so the figure needs a finer sense scale or less noise on the board. SLOPE_MARGIN is raised to 0x24 at s8, which brings its false cuts under the limit. Listed as a known issue.
     - Top-level tests ``detection_s8`` and ``detection_p2s8w4``, detector test ``detect_s8w4`` at a healthy slope of 6 LSB per sample, which passes.
   * - DR-49
     - In peak mode the pre-check cancels a whole pulse whose predicted peak reaches the limit by any amount. On the regulate rail with every knee at 7 A, the 18 A step (24 A in all) gives an off-time sample of 101 codes, and a 28-clock pulse at 6.7 codes per clock predicts 288 against a limit of 280, so a pulse that would overshoot by 3% delivers nothing. The shortfall then counts the whole pulse and lowers the command by 680 LSB (0.0104 duty), which the integrator restores only over hundreds of samples. Three such cancellations bring the command from 0x10f0 to 0x0d35 while the error climbs from 45 to 64, and UVP trips. The command is zero only after the fault stops the loop. Knees of 6 A with a 12 A step fail the same way (59 + 187 = 246 against 240). Bounding the shortfall by the rise of v[n] keeps the command up, but then the longer pulses are cancelled on all six phases in turn and UVP comes sooner. With the pre-check disabled nothing is cut and the rail holds 0.7432 V, so the load is within what the knee-limited phases carry (about 28 A).
     - high
     - The pre-check now lets the pulse run for the largest number of clocks whose predicted current stays below the limit and requests in the clock that ends it there, so the pulse here keeps 26 of its 28 clocks. It cancels only when the off-time sample is at the limit or a single clock would reach it. A first version stopped at the first clock that reached the limit, and then peak_fallback saw 1464 of 4145 pulses reach the 6 A knee uncut. UVP no longer trips on regulate_trunc, but the rail settles at 0.7132 V after the step (0.7302 V with the first version) against 0.750 ± 0.010 V, because each cut still lowers the command by its shortfall. The shortfall rule stays as it is, so the finding is open for the voltage loop.
     - Detector tests ``precheck_cut``, ``precheck_lead``, ``precheck_dt0`` and ``precheck_dt6``, top-level tests ``precheck_crossing``, ``peak_fallback`` and ``peak_fallback_p8``. ``regulate_trunc`` still fails and stays a known issue.

Review of the balance redesign
------------------------------

The proportional-integral balance law, its gain scaling, pipeline and settings were reviewed once by one reviewer who had no part in them and had only the requirements and the plan. The reviewer worked the cases by hand and on a small integer model of the frame law.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-44
     - ``E = floor((MY - Y_p) / 16)`` rounds every error down, so the errors of a frame sum to about -0.47 per phase and the integrators drift together. At 4 MHz and 5 V one of them reaches -TRIM_MAX within about 1.2 ms, and a pinned phase loses its downward action, which cut the loop gain of that mode by the phase count.
     - medium
     - The highest-index phase of the balancing set takes minus the sum of the other errors, so the errors of a frame add up to exactly zero.
     - Phase test ``balance_drift`` (20,000 frames at PERIOD 112 and a 5 V code, the sum of the trims stays within four per phase), and every phase test with the balance on against the model.
   * - DR-45
     - KP and KI clamp at 2^17 - 1 at the plan's own settings, for example the 8-bit build with BAL_SHIFT 2 at 4 MHz and 12 V keeps 52 % and 66 % of the designed gains.
     - medium
     - KP and KI divide by 256 instead of 64, and BAL_SHIFT scales the products after the multiply. The clamp now acts only for a Vin code below about 300 at PERIOD 112.
     - Phase tests ``mean`` and ``random`` with random gains, BAL_SHIFT, Vin codes (zero among them) and periods against the model.
   * - DR-46
     - BAL_LAT 12 did not follow from the plan's one-add-per-stage rule, because the plan laid out neither the stages of the mean nor the four-operand add of the integral step.
     - medium
     - The architecture lays out the five stages of the mean, the six of the gains and the step pipeline. The four-operand add is one carry-save layer and one adder, and synthesis meets 450 MHz with it. The zero-sum step of DR-44 adds a stage, so BAL_LAT is 13.
     - ``make synth`` (46 ps to spare), and the phase unit tests, which compare the trims in every clock.
   * - DR-47
     - A fault and a hiccup restart inside one frame let that frame's writes land in the new soft start, so every phase started again from its trims of before the fault.
     - low
     - Once the sequencer has stopped or BAL_EN is clear in any clock after the wrap, the rest of the frame's writes are dropped.
     - Phase tests ``restart`` and ``restart_eight`` (stops of one to four clocks at several points after the wrap).
   * - DR-48
     - A phase that truncates every cycle sits below the mean and winds its integrator up to +TRIM_MAX, which pushes it back into its knee once the truncation ends. A truncated pulse also reports its on-time with the trim, so the loop's shortfall counts the trim's part.
     - low
     - A frame takes no positive integral step for a phase that reported a truncated pulse since the previous frame. The shortfall part is not fixed, because the report and the loop's shortfall rule belong to the PWM and the voltage loop, and it is listed with them.
     - Phase test ``trunc_hold`` (a phase truncating every cycle 10 % below the others keeps its integrator at or below zero and its proportional trim).

Decision bound at 8-bit samples
-------------------------------

At 8-bit samples both detection runs miss the target (DR-43), and the question was whether any decision of the requirements' form could meet it there. That form is a Q4.4 ratio on a least-squares slope, a curvature check and 1 to 4 samples of persistence. We answered it offline, on sample streams recorded from the top-level plant.

The detection test writes its scored pulses and their post-blanking samples when it is given ``+SAT_DUMP=FILE``. Each sample carries its trimmed current, and each pulse carries the model's baseline for the cycle and the plant's knee sample. With ``+SAT_DUMP_NOCUT`` the test also sets RATIO out of reach, so every on-time runs to its natural end and a decision can be scored on the whole ramp. We recorded ``detection_s8`` (WINDOW 6) and ``detection_p2s8w4`` (WINDOW 4) at their own seeds and at 12 more seeds each, which spread Vin from 7.09 V to 11.78 V over the test's random range. The sense scale, noise and random ranges are the test's own.

The replay (``dv/scripts/detect_bound.py``) scores a decision exactly as the test does. A cycle whose knee sample has two post-blanking samples before it and two useful samples after it counts as saturating, and it is found when the decision fires on the knee sample or one of the two after it. A cycle without a knee, or fired before its knee, is clean, and a fire on a useful sample of a clean cycle is a false truncation. Before any sweep, the replay of the specified rule on a recording of ``detection_s8`` with the design cutting gave the design's own confirming sample on all 7,831 cycles, and the test's figures of 1,444 of 1,654 knees found and 90 false cuts. The denominator was 6,176 clean cycles against the test's 6,185, because nine cycles lack a complete sample record.

The sweep tried each family below with its thresholds free. For the ratio families these are the ratio (swept continuously), SLOPE_MARGIN from 0 to 3 LSB per sample at m = 4 scaled by D_m, and PERSIST 1 to 4. The curvature family also swept CURV_MIN (0 to 0.5 LSB in the quadratic coefficient) with the specification's recency rule. The two-fit family asks both the four-sample fit and the full-window fit to pass, with the full-window threshold 0.8 to 1.2 times the other. The single-compare family tests the slope plus 0.5 to 4 times the quadratic coefficient against the ratio and margin. Each cell is the best share of knees found within two samples with at most 0.1% false truncations. A single run has nearly one Vin, so a free threshold there is an upper bound for any fixed setting:

=======================================  ==============  ===================  ================  =====================
statistic                                s8, 7.17 V      s8, lowest of 13     p2s8w4, 10.50 V   p2s8w4, lowest of 13
=======================================  ==============  ===================  ================  =====================
ratio, fit over the whole window         80.84 %         79.85 % (8.00 V)     99.08 %           88.27 % (7.37 V)
ratio, fit over the newest five          85.17 %         85.17 % (7.17 V)     (window of four)  (window of four)
ratio, fit over the newest four          88.13 %         88.13 % (7.17 V)     99.08 %           88.27 % (7.37 V)
ratio and curvature, any fit length      88.19 %         88.19 % (7.17 V)     99.08 %           88.07 % (7.37 V)
four-sample and whole-window fits        89.10 %         89.10 % (7.17 V)     99.08 %           88.27 % (7.37 V)
slope and curvature in one compare       89.88 %         89.88 % (7.17 V)     99.27 %           89.09 % (7.09 V)
target                                   98 %            98 %                 98 %              98 %
=======================================  ==============  ===================  ================  =====================

No decision of the form reaches the target at 8 bits over the test's Vin range. From 7 V to 8 V the healthy slope is 3.5 to 4 LSB per sample, and even the best family stays between 89% and 96%. From about 9.5 V up the best family reaches 98% with a threshold chosen for that Vin. One setting must serve the whole range, though, and the best single setting over the 13 runs reaches at worst 68.98% for the whole-window fit at WINDOW 6 (RATIO 0x0E, SLOPE_MARGIN 0x36), 82.59% for a fit over the newest four at WINDOW 6 and 83.01% at WINDOW 4. The earlier estimate of about 93% for an ideal four-sample test assumed an exact baseline, where the replay uses the baseline that the design learns. Every best point used PERSIST 1, because each further sample of persistence spends one of the two samples that the target allows.

The false-truncation figure, by contrast, can be met. With RATIO 0x11 and SLOPE_MARGIN 0x18, the whole-window fit finds 84.35% of the knees in the uncut replay at 7.17 V but cuts 1.23% of the clean cycles (1.46% in the test itself), because RATIO lifts the threshold only 0.22 LSB per sample above a healthy slope of 3.5 there. The specification now raises SLOPE_MARGIN to 0x24 where RATIO adds less than a third of an LSB per sample (section "Tests and confirmation"). Over the 13 replayed s8 runs this gives at most 2 false cuts in 6,145 clean cycles (0.033%) and finds 66.45% to 96.23% of the knees, within 2.5 points of the best single setting and with more room on the false figure. At WINDOW 4 RATIO 0x13 already adds 0.66 LSB per sample, and the reset margin keeps the false cuts at or below 0.049% in every replayed run, so p2s8w4 is unchanged.

A fit over the newest four samples at any WINDOW would gain about 14 points at s8 over the whole Vin range, but it still falls well short of 98%. It would need a new setting and a change to the reference model, so it was not built.
