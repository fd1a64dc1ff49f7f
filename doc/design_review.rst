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

Starts and releases over the range
----------------------------------

The start and release cases at the edges of the input and switching range found these. The fixes change fg_seq and one clause of the loop's shortfall, and the bounds are in the interface specification under Sequencing and protection.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-60
     - A start from 0 V at PERIOD 112 rose to 0.81 V unloaded after RUN. The ramp's charging current kept the valley current near zero, so the loop ended soft start at the loaded duty (0.052 at 12 V in), and once the ramp stopped the body diode's share of DT_LH brought the unloaded duty down to about 0.030, which the integrator follows only over tens of thousands of clocks.
     - high
     - SS_TAPER doubles the ramp interval at 128, 64, 32 and 16 codes from the target, and the recommended SS_INTERVAL is 192. The same start now stays within 0.7482 V to 0.7536 V in run.
     - Top-level ``start_*`` tests at every period, sequencer unit test ``taper``.
   * - DR-61
     - A 56 A release at eight phases and 300 kHz peaked 127 mV above the target, next to OVP at 128 mV. The type III set answers a steady error only through its integrator, so the command stayed near 0.05 and every phase kept firing.
     - high
     - The release brake (RELEASE_TH) holds every high side off from the crossing until the error turns, and samples taken under it drop the pending losses. The release bound and the rule for OVP_TH are specified from the floor.
     - Top-level ``release_*`` tests at two, six and eight phases, sequencer unit test ``brake``, loop unit test ``brake_shortfall``.
   * - DR-62
     - From 0.82 V unloaded at 5 V in and PERIOD 1500 the rail entered run 70 mV high, the nonlinear path held the command at zero, the output fell to 0.721 V and was still 18 mV high at the end of the window.
     - medium
     - With PRE_TRACK the pre-bias ramp climbs to the output, up to the OVP level, and soft start ramps it down to the target. The rise before run that was left (0.9006 V against 0.8600 V) came from the first pulses of the phases and is fixed with DR-64, after which the highest Vout before run is 0.8439 V in both simulators.
     - Top-level ``start_1500_high``, sequencer unit test ``pretrack``.
   * - DR-63
     - A start that carries 3 A through soft start from 0.82 V at 5 V in and PERIOD 112 fell 27 mV below its level at the handover. The preload is the unloaded duty, and a loaded rail there needs about twice that.
     - low
     - None in the design, because the load is unknown when the preload is taken. The bound of that case is 30 mV. LEAD_EN clear keeps it within 15 mV but lifts an unloaded start from 0.77 V at 12 V in to 0.811 V, past its 40 mV.
     - Top-level ``start_112_high``.
   * - DR-64
     - From 0.72 V unloaded at 12 V in the soft start dips to 0.7003 V at PERIOD 900 and 0.6902 V at PERIOD 1500, against 0.705 V. Each phase starts its first pulse from zero current, and at 300 kHz half of its 15 A ripple is left as a surplus that the loop then overcorrects.
     - medium
     - The first pulse of a phase that starts from idle in soft start uses ``floor(PERIOD / 2) - floor(PERIOD / 32)`` in its on-time product and the second pulse ``PERIOD + floor(PERIOD / 8)``, so the phase starts without the surplus and the short negative offset between the two takes back the charge of its first half ripple. A half first pulse alone left 0.699 V at PERIOD 1500. With the pair the lowest Vout in soft start is 0.7118 V to 0.7130 V at PERIOD 900 and 0.7075 V to 0.7085 V at PERIOD 1500 over seeds 1 to 3 in the simulator, and 0.7126 V and 0.7083 V under Verilator (seed 1).
     - PWM unit test ``first_pulse`` and the random PWM tests, which toggle soft start, and top-level tests ``start_900_072`` and ``start_1500_072`` (0.72 V at 12 V in, unloaded, lowest Vout in soft start against 0.705 V), with ``start_1500_high`` and the other ``start_*`` tests (``make test``, ``make coverage``).
   * - DR-65
     - After the latched OVP of ``hiccup_latch`` the output rings to -0.515 V, and with the recommended NL_EN the restart under 6 A kicks the command from e = +255 in soft start and latches on OVP.
     - low
     - The OVP discharge ends on the first current sample of an active phase at or below NEG_LIMIT, after 512 clocks, or when the state leaves the stop (interface specification, OVP discharge, and DR-89 to DR-91). With the recommended NEG_LIMIT of -100 the phases let go about 300 clocks after the fault at -2.4 A, and with the reset value 0 sooner. In both cases the output stays near 0.75 V and every restart of the test reaches RUN. The release brake keeps its own ends.
     - Top-level tests ``hiccup_latch``, ``ovp_discharge_5v`` and ``ovp_discharge_12v`` (Vout never below 0 V, every gate low before FAULT_WAIT ends, the restart reaches RUN), sequencer unit tests ``discharge``, ``discharge_eight``, ``discharge_one`` and ``random``.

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
     - The symptom does not appear with the recommended settings (balance on, ERR_AVG 4, FF_EN), which every top-level test now uses. Two changes close the step-up bounds at 5 V, 7.2 V and 12 V. The low range takes the vin5 set through COEF_SEL, and MIN_PHASES is half the built phases. From two of six phases the loop is slow, and every phase that the nonlinear path brings back starts at a command raised for two, which overshot 26 mV at 5 V and PERIOD 112 (14 mV from three). Limiting the compensator's error to NL_THRESH on engaged samples was tried and made the overshoot worse (95 mV at PERIOD 1500), so it was dropped.
     - Top-level load-step tests at 5 V, 7.2 V and 12 V and PERIOD 1500, 450 and 112. The step down at PERIOD 1500 still misses its recovery bound and is listed as a known issue (phase drops move the interleave offsets).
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
     - The pre-check now lets the pulse run for the largest number of clocks whose predicted current stays below the limit and requests in the clock that ends it there, so the pulse here keeps 26 of its 28 clocks. It cancels only when the off-time sample is at the limit or a single clock would reach it. A first version stopped at the first clock that reached the limit, and then peak_fallback saw 1464 of 4145 pulses reach the 6 A knee uncut. UVP no longer trips on regulate_trunc, but the rail settled at 0.7132 V after the step (0.7302 V with the first version) against 0.750 ± 0.010 V, because each cut still lowered the command by its shortfall. The loop now counts a loss only as far as every active phase's newest pulse was cut too, so the cuts of a few phases at their knee leave the command alone. The rail then holds 0.7428 V after the step, with ``pgood`` high.
     - Detector tests ``precheck_cut``, ``precheck_lead``, ``precheck_dt0`` and ``precheck_dt6``, top-level tests ``precheck_crossing``, ``peak_fallback`` and ``peak_fallback_p8``, loop tests ``shortfall`` and ``sf_type3``, and top-level tests ``regulate_trunc``, ``regulate_trunc_4m`` and ``regulate_trunc_300k``.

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
     - A frame takes no positive integral step for a phase that reported a truncated pulse since the previous frame. The loop latches each phase's trim at its start and takes the positive trim's part off the pulse's loss before the loss counts.
     - Phase test ``trunc_hold`` (a phase truncating every cycle 10 % below the others keeps its integrator at or below zero and its proportional trim). Loop tests ``random`` and ``period_report`` with random trims against the reference model.

Review of the pre-check prediction
----------------------------------

The prediction from the current at the rise, its window rule and its stale-sample rule were tested at the top level by a verifier who wrote the reference model from the specification alone. The rows below are the faults that testing found, with the fix that the design carries.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-50
     - The pre-check predicted from the newest off-time sample, taken ADC_LAT + DT_LH + 1 clocks or more before the rise, while the current kept falling. On the regulation board the peak came out about 6 LSB high, so pulses that never reached the 7 A knee were cut by a clock (DR-49).
     - high
     - The sample is moved down by the off-time slope, the reference times 1/L, over the clocks from its strobe to the rise, and an optional DIODE setting adds the body diode's share in DT_LH. The gap and the run length are exact integers.
     - Detector tests ``precheck_cut``, ``precheck_lead``, ``precheck_dt0``, ``precheck_dt6``, ``precheck_lat1``, ``precheck_lat9``, ``precheck_fall``, ``precheck_dt40`` and ``precheck_s8`` against the model, top-level tests ``precheck_crossing`` and ``precheck_position_*``.
   * - DR-51
     - In the peak-fallback test the rail sags to 0.15 V to 0.49 V against a 0.55 V reference, because the load is more than the limited phases carry. A fall and a rise worked out from the reference then put the prediction several LSB low, and 398 of 824 saturating pulses went uncut.
     - high
     - A cycle whose newest error sample puts Vout more than PG_WIN below the reference takes the sample itself as the current at the rise. A variant that let the current rise as if Vout were zero held a dipped rail at 0.677 V with ``pgood`` low, and a window taken from ``pgood`` stays cautious for PG_DEB samples after the rail is back, so neither was kept.
     - Top-level test ``peak_fallback`` (no saturating pulse uncut), detector tests ``precheck_lat9`` and ``precheck_fall`` with error samples outside the window.
   * - DR-52
     - At 300 kHz and 5 V with a 135-clock on-time in peak mode, the floor of E_p over the run and the rounding of the sample made the prediction up to about 2.5 LSB low, and some cuts came one clock after the crossing.
     - medium
     - The pre-check works in 1/256 LSB, rounds its rise up and its falls down, and counts the sample half an LSB high, so every rounding of the rule is towards an early cut.
     - Top-level tests ``precheck_position_300k``, ``_1m`` and ``_4m``, detector tests against the model.
   * - DR-53
     - A sample taken under an old period, ADC_LAT, knee or KNEE_MARGIN, or before the phase's last pulse, could cancel a pulse of the new setting. After a commit from 300 kHz to 4 MHz with the knee lowered to 5 A, samples of 5.4 A to 9 A from the 300 kHz ripple cancelled the first 4 MHz pulses.
     - high
     - No pre-check when the newest sample is an on-time sample, belongs to an older cycle or is more than about 60 clocks old. The first cycle after reset or after a commit activation first made no pre-check either, and now predicts without the fall (DR-70).
     - Detector tests ``precheck_stale`` and ``precheck_sample``, top-level tests ``precheck_stale``, ``freq_change_pending`` and ``freq_pending_down``.

Review of the pre-check, loss and start changes
-----------------------------------------------

The pre-check prediction, the loss rule with the recommended settings, and the start and release changes were reviewed once by a reviewer who had no part in them and had only the requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-70
     - A commit from PERIOD 1500 to 112 with a low knee. The first 4 MHz cycle of each phase had no pre-check because a commit had activated since its previous start, and its 7-clock pulse is too short for the peak test, so every phase ran one uncut pulse about 34 LSB past the limit. The same followed every commit, a DVFS step included.
     - high
     - A cycle that follows a commit activation makes its pre-check without the off-time fall (G = 256 (L - x) - 128 with the new cycle's R and L), which can only cut early. Only a stale sample or a wrong cycle id withholds it.
     - Detector test ``precheck_stale`` (pre-checks without the fall after each activation, against the model), top-level tests ``precheck_stale``, ``freq_change_pending`` and ``freq_pending_down``.
   * - DR-71
     - Out of the window the prediction is high by the whole fall, 4.3 to 5.6 LSB per phase at the recommended settings, so the limited phases carry 0.65 to 0.85 A less over six phases. A load step to a load inside that band undershoots past PG_WIN, and from then on every pulse is cut at the lower limit, so the rail cannot return to the window and falls to UVP.
     - medium
     - With ERR_SCALE set (0x40 on the reference board), a cycle counts the fall out of the window too, and its rise and fall take Vout from the error sample, lowered from the reference by ``e * ERR_SCALE``. Three stages in front of the slope multipliers bring V in step with the reference, so E_p, PRECHECK_LAT and TRUNC_LAT keep their latencies. ERR_SCALE zero keeps the old rule, and a checker asserts it. At PERIOD 450 and 5 V in, cuts with the rail sagging now land 0 or 1 clock early instead of up to three. A step from 3 A to 36.5 A on 7 A knees at PERIOD 112 returns to PG_WIN in 17,263 to 17,470 clocks over three seeds in the simulator and in 14,034 under Verilator, against 75,634 to 77,801 with ERR_SCALE zero. Out of the window the cycle no longer has the missing fall as a margin for sense noise, so ERR_SCALE needs a KNEE_MARGIN that covers the noise (``peak_fallback`` with ±2 LSB: 491 pulses saturate uncut at KNEE_MARGIN 0, none at 2). A step to 37 A instead holds the rail at 0.709 to 0.711 V for 160,000 clocks. A trace of that run shows every pulse ending at the pre-check's allowance of 7 or 8 clocks. At 25,000 clocks after the step the command asks for 15 to 17 clocks, and at 130,000 clocks it asks for 8 after balance trims at -1023, so the pulses that count as uncut are those whose command met the allowance. The knees stay at 280, so the rail sits where the capacity of the limit meets the load, and the loop is not the cause. With ERR_SCALE zero the same step returned in about 39,000 clocks, but there one knee had been learned up to 321 (8.0 A) and the mean peak reached 7.09 A, past the inductors' 7 A knee.
     - Detector tests ``precheck_err``, ``precheck_err_fall``, ``precheck_err_stale``, ``precheck_err_max``, ``precheck_err_ramp`` and ``precheck_err_ceil`` against the testbench model, top-level tests ``precheck_band`` (a step from 3 A to 36.5 A on 7 A knees at PERIOD 112, back in PG_WIN with ``pgood`` within the bound of the interface specification, section Mode, and no protection trip) and ``precheck_crossing_err``.
   * - DR-72
     - PERIOD 112, DT_LH 4, ADC_LAT 12. A deferred start 20 clocks after a 4-clock pulse found as its newest sample one strobed in the previous cycle's DT_LH, off-time and with the right id, so the prediction started from the current before that pulse and cut about 4 clocks late.
     - medium
     - A sample is accepted only when its strobe is not before the newest fall of ``hs_on`` up to clock s + 2.
     - Detector tests ``precheck_sample`` and ``precheck_cut`` against the model, and top-level test ``precheck_before_pulse``, whose starts are deferred behind a 4-clock pulse by a commit that changes PERIOD and which fails when no such case happens.
   * - DR-73
     - The budget table counted the inductance tolerance on the fall only (on the rise it is 0.2 J clocks, 5.6 at J = 28), the window at 10 mV instead of PG_WIN, the 5 V rise at 2.7 LSB per clock instead of 2.52, and took DIODE at the nominal drop, so the claim of never late did not hold for a spread inductor.
     - medium
     - The table is corrected, the claim is qualified to an inductor at its INV_L, and a KNEE_MARGIN rule for peak mode is stated (the peak noise plus 0.25 (R / 256) J, at least 12 LSB at 4 MHz and 12 V). DIODE is set from the lowest drop.
     - Top-level tests ``precheck_position_*`` (figures in the known issues).
   * - DR-74
     - The rise clamp let ceil(P / 1024) reach 131072 for P = 2^27 - 1, and the architecture did not say in which clock G and the first compare are ready.
     - low
     - The rise is min(131071, ceil(P / 1024)). The architecture lays out the pipeline stage by stage, with the first compare five clocks after the start and its request in the sixth.
     - Detector test ``precheck_clamp`` against the model, which reaches the clamp but not the exact boundary P = 2^27 - 1.
   * - DR-75
     - The release bound took the surplus current at the release clock, but pulses in flight and starts before the kill keep raising it. An ideal switching model of the board peaked at 87.0 mV at eight phases against a B of 79.7 mV, so the test could fail on a correct design, and B_max of the OVP_TH rule was not an upper bound either.
     - medium
     - The bound starts from the clock in which the kill reaches the gates, B = v_K + ΔI_K^2 / (2 k C), with a time limit of 24 clocks from the threshold crossing to that clock. B_max takes the largest surplus over a switching period, and the rule asks for OVP_TH of at least 63 on the reference board, which the recommended 64 meets.
     - Top-level ``release_*`` tests at two, six and eight phases, 300 kHz and 4 MHz, 5 V and 12 V in.
   * - DR-76
     - The brake had no exit without an error sample. With every low side on, L / 8 and C ring with a quarter period of 2,370 clocks, so a gap in the error valids during a brake would take the output to 0 V and below.
     - medium
     - The brake lets go after 32 clocks without a sample and after 2048 clocks of hold, and stays disarmed until a sample inside the pgood window.
     - Sequencer unit test ``brake`` (a gap of 40 clocks and a brake that never turns), ``random``.
   * - DR-77
     - The recommended NL_THRESH equals RELEASE_TH, so after the brake lets go at P + 2 the nonlinear path still holds the command at zero and the low sides on, and the rail undershot by 41 mV after an eight-phase release. Arming on any sample above -RELEASE_TH also let a rail coming down from above engage the brake on noise.
     - low
     - The brake arms only on a sample inside the pgood window. The undershoot after a release is bounded at 50 mV in the release tests. The hand-over to the nonlinear path is the loop's, and it is kept, because the loop measured that a path acting on positive errors only, or one that stops at the turn, made the 300 kHz step up worse.
     - Top-level ``release_*`` tests, sequencer unit test ``brake``.
   * - DR-78
     - A DVFS ramp in run at PERIOD 112 and light load has the same end-of-ramp fault as soft start, with four times the charging current at DVFS_INTERVAL 48, so the rail can sit 36 to 60 mV above the target after a step, pgood falls and the brake may engage.
     - medium
     - Fixed by two changes. The ramp lift (LIFT_EN, recommended on) moves the history at the first sample of a ramp in run by the gap between the ideal duty of the reference and the history, at most the duty of DT_LH, up for a rising ramp and down for a falling one, and takes the same amount back at the first sample after the ramp. At light load that gap is the body diode's share, and under 12 A it is zero except at PERIOD 1500, where the inductor ripple exceeds each phase's load. With the lift alone the ramp down at 12 V in still lagged by 35.5 mV with ``pgood`` low, because the command sits at zero there and the dead times of the skipped pulses held the switch node at Vin for 8 of 112 clocks. Held cycles (DR-88) keep the low side on through a skipped pulse, and every leg of ``dvfs_light`` then stays inside 32 mV with ``pgood`` held in both simulators (figures in the test plan). Two other loop rules were tried first. Putting the whole history back to its value before the ramp plus FF cured the overshoot after the ramp but also dropped what the integrator had learned about FF under load (24.4 mV in ``dvfs_track`` at 5 V and PERIOD 1500), and an extra integral gain during ramps started to ring before it helped.
     - Top-level tests ``dvfs_light`` and ``dvfs_track`` (``make test`` and ``make coverage``), voltage loop unit tests ``ramp_lift`` and ``lift_hold``, PWM unit test ``held``.
   * - DR-79
     - The specification bounds the recovery after the step from 21 A to 3 A at PERIOD 1500 by 25,000 clocks, yet every such step missed it. Each phase that AUTO_PHASE drops after the step moved the interleave offsets of the others later in one frame, their longer low-side times took about 5.5 A out of the inductors, and Vout dipped by about 20 mV from about 36,000 clocks on.
     - medium
     - Partly fixed. When phases only leave the mask, a phase that stays moves towards its new offset by at most floor(PERIOD / 128) + 1 clocks per frame (12 at PERIOD 1500), so its period stays within that many clocks of PERIOD and the current leaves over about 17 frames. An edge where a phase joins still loads every offset, because there the shorter periods help the step up, and slow moves after an add from three phases to six lengthened the 300 kHz step-up recovery to about 21,000 clocks. The dip at a drop fell from about 21 mV to about 10 mV (12 V, seed 1), which still leaves some runs just outside 10 mV, mostly from the gap of two slots that the dropped phase leaves until the others arrive and from the phase currents, which drift apart by up to 2 A while their periods differ. Two other rules were tried and were no better: keeping the dropped phase switching until the others stood at their targets (47,797 and 56,195 clocks at steps of PERIOD / 32 and / 64, because the kept phase left with 2.8 to 3.4 A), and holding the balance trims during a move. The bound stays, and the misses are listed with their figures. With the averages of DR-83 the step down recovers within 25,000 clocks in three of ten runs (12 V seeds 1 to 3 in the simulator, 5,780, 6,032 and 3,689 clocks), and the others take 46,944 to 59,012 clocks. The 300 kHz step up recovers in 8,707 to 10,467 clocks except 12 V seed 2 in the simulator (12,936). At 5 V the drops after the step down now come two frames later and the rail dips by 32.6 mV in the simulator and 30.1 mV under Verilator, against 30 mV (10.6 and 10.2 mV before).
     - Phase unit tests ``offset_move`` and ``offset_move_eight`` (every edge against the step bound, the even spread after the moves, a join), the checker's ``a_offset_step``, and top-level tests ``step_5v_300k``, ``step_7v_300k`` and ``step_12v_300k`` on three seeds in both simulators.
   * - DR-80
     - The two input ranges leave cases out. Neither set was measured at the 8.5 V boundary. No hysteresis is given for the switch, so a drifting Vin would make software toggle COEF_SEL with a commit each time. ADC_LAT was given as following PERIOD, although it is the converter's latency. The claim that the reset values are safe does not hold for a large load release with the brake off.
     - low
     - Both sets were run at 8.5 V to 11 V. The vin12 set missed there (at 8.5 V the step down at PERIOD 450 recovered in 25,777 clocks, and at 9.8 V the step up at PERIOD 1500 took 16,687), while the vin5 set met every bound up to 10.2 V apart from the phase-management cases of DR-79, and missed by only 197 clocks at 11 V. The boundary moved to 10.6 V with a switch band from 10.4 V to 10.8 V. ADC_LAT is now the converter's own latency and a board setting. The reset-value claim excludes a large load release.
     - Compensator design script (phase margin 52.7 to 60.8 degrees from 5 V to 11.2 V for vin5 and 10 V to 12 V for vin12), top-level test ``step_range`` at 8.5 V, 9.3 V, 9.7 V, 9.8 V, 10.2 V and 11 V with either set (``make test``).

Review of the changes at the edges of the operating range
---------------------------------------------------------

The interleave offset moves, the pre-check's error rule, the ramp lift, the end of the OVP discharge with the shaped first pulses, and the fit cap were reviewed once by a reviewer who had no part in them and had only the requirements and the plan. Its findings are DR-82 to DR-86 and DR-89 to DR-93. DR-81, DR-87 and DR-88 were found while the changes were built and measured.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-81
     - At PERIOD 450 below 12 V one of six phases was dropped eight frames after the step from 3 A to 21 A, so the mask read 0x1f at 21 A. The mean still held the three joining phases' averages from their last time in the mask (0.3, 0.15 and 0.05 A at 7.2 V in), and the drop run had kept counting through the frames of the nonlinear-path requests.
     - medium
     - A phase that joins while the sequencer runs, and every phase after a nonlinear-path request, takes its next cycle average whole. Both runs restart in a frame that takes a request and are held at zero while an active phase waits for that average.
     - Phase unit tests ``rejoin`` and ``rejoin_five`` (every average within 2 codes of the new load after the step, no drop in 12 frames), top-level tests ``step_5v_1m``, ``step_7v_1m`` and ``step_8v5_1m`` (every phase active at 21 A).
   * - DR-82
     - At PERIOD 1500 with six phases in RUN, phase 5 was dropped and the phase of rank 4 began to move from 1000 to 1199. A commit two frames later that changed only VREF_TARGET loaded every target on its activating edge, so rank 4 went from 1036 to 1199 in one frame (a period of 1663 clocks) and ranks 1 to 3 jumped by 13 to 113 clocks. A drop or shed that waited for a commit landed on the activating edge and jumped in the same way. Every DVFS step is such a commit, so the bound of PERIOD + STEP and the slow release of current were lost wherever software was writing settings.
     - medium
     - An activating edge loads the targets only when the commit changes PERIOD. An activation that keeps PERIOD is treated like any other wrap edge, so a move goes on across it, and drops, sheds and PHASE_EN changes that land with it move as well.
     - Phase unit tests ``offset_commit`` and ``offset_commit_eight`` (every edge against the step bound, activating edges included, a reference change two frames into a move, drops that land on activations, a PHASE_EN change, and a change to PERIOD 1000 that loads the even spread), and the checker's ``a_offset_step``, which now also holds on activations that keep PERIOD.
   * - DR-83
     - At PERIOD 1500 a shed of phase 0 out of eight moved every remaining phase earlier by up to 12 clocks a frame. Their cycles of 1488 clocks held 372 samples with their id, while a cycle average needed 375, so no average completed during a move. Phase 1 completed none in 14 frames on its way from 187 to 0. Y_p and A stood still with R_p set, the balance and the add and drop mean worked on stale values, and a reseed mark set during the move stayed set. Every PERIOD of 384 and above was affected.
     - medium
     - A cycle that starts while its phase is moving sums ``floor((PERIOD - STEP) / 4)`` samples, and a phase at its target keeps ``floor(PERIOD / 4)``. Only the cycle that is running when a move begins gives no average. Shortening every cycle was tried first, but leaving out the samples near each phase's current minimum raised its average by a share of its own ripple. The worst ``balance_step`` figure went from 3.16 % to 3.58 % on seed 1, and the 12 V step up at PERIOD 1500 on seed 3 took 13,936 clocks against 12,000 (10,445 before).
     - Phase unit tests ``avg_move``, ``avg_move_eight`` and ``avg_move_two`` (at least 12 cycle averages in 14 frames of moves for every remaining phase, 13 for phase 1, every reseed mark clear, each average within one code of its current). Top-level tests ``balance_step`` and its five variants stay within 3.26 % in the simulator and 3.53 % under Verilator, and ``balance_mask`` and ``shed_hold`` on two seeds keep their figures.
   * - DR-84
     - 5 V in, PERIOD 450, VREF_TARGET 1800, a soft start into a load above the capacity of the limit (UVP is masked in soft start) with the rail near 0.25 V. The 9-bit error code stops at 255, so the error rule took V = 0.39 V although Vout was lower. With J + k about 36 the prediction came out about 3 LSB low and the cut about a clock late, and a deeper sag made it worse without limit. The rule took e as an upper bound on Vout's sag, which a sample at the ceiling is not, and the budget had no term for it.
     - medium
     - A low sample at the code ceiling (e = 255) takes V = 0, so the rise is the steepest and Vout gives no fall. Such a cycle can only cut early at any depth, and D still counts. The flag rides with the sample into stage 2 of the error rule, so no latency changes. The budget of the error rule in the interface specification, section Mode, states that the ceiling adds no late term, and a checker asserts V = 0 for such a sample.
     - Detector test ``precheck_err_ceil`` (half of the low samples at 255, VREF 1800, against the testbench model), which fails on the previous rule at its first low sample (off-time fall 363 against 0). The other error-rule detector tests still pass.
   * - DR-85
     - The recommended settings gave ERR_SCALE 0x40 but left KNEE_MARGIN at its reset value 0 on a board with ±2 LSB of sense noise. Out of the window the error rule gives a cycle its fall back and with it the margin that covered the noise, so the top-level test ``peak_fallback`` with that pair let 491 of 1061 pulses saturate uncut.
     - medium
     - KNEE_MARGIN has a row in the recommended settings, 2 on the reference board, from the peak-mode rule of the interface specification, section Mode, which now reads as an exact bound: the peak sense noise rounded up, plus a term for inductors that may lie below their INV_L. The note under the table gives the same rule and ties ERR_SCALE to it.
     - Top-level test ``peak_fallback`` at the recommended pair, run from a copy of the testbench whose recommended settings carry both fields: no pulse saturates uncut, of 32,142 pulses at six phases and of 42,854 at eight (42,842 under Verilator), in both simulators. At KNEE_MARGIN 0 the six-phase run lets 391 of 1053 saturating pulses through uncut under Verilator. The committed testbench does not carry ERR_SCALE and KNEE_MARGIN in its recommended settings yet, so its ``peak_fallback`` still runs at the reset values of both.
   * - DR-86
     - Two faults of the ramp lift. A sample that held the history right after the ramp-ending sample dropped its lift, and that lift was the take-back, so up to 0.0357 duty (DT_LH 4 at PERIOD 112) stayed in the history for good. A hold right after the starting sample left the history low by the lift instead. The specification also said that the take-back acts on the command of the sample after the ending one, while by its formulas it first moves the command of the second sample after it, as the start lift does.
     - low
     - Fixed. A sample that holds the history leaves P pending for the next sample that does not hold it, and only such a sample clears P, in clock t + 6. The Ramp lift section now states when a value written to P first moves a command. The unit reference had also cancelled a sample's update on a clear in clocks t to t + 5, against the rule that only clocks t + 6 to t + 9 cancel it, and now follows the rule.
     - Voltage loop unit test ``lift_hold`` (``make test`` and ``make coverage``), which keeps 24 lifts over a hold, 9 of them take-backs (23 and 11 under Verilator), and fails on the design before the fix with 7,272 mismatches (7,257 under Verilator). Unit test ``ramp_lift`` passes in both simulators.
   * - DR-87
     - The step from 3 A to 21 A at 12 V in and PERIOD 1500 overshoots by 50.5 mV (seed 1, simulator). The overshoot engages the nonlinear path downwards, and under Verilator phase management then drops a phase about 7,000 clocks after the step, so the rail dips and rings again. The step recovers in 9,706 to 9,947 clocks in the simulator but in 16,208 to 16,691 under Verilator against 12,000. At PERIOD 450 the same step overshoots by 19.2 mV in the simulator and 20.0 mV under Verilator against 20 mV.
     - medium
     - Not fixed. The overshoot was first put down to windup of the compensator while the nonlinear path is engaged, and two rules against it were built. Holding the whole history on every engaged sample, as above DH, gave 45.0 mV and a recovery of 20,941 clocks at PERIOD 1500 and 37.1 mV at PERIOD 450, because the first sample after the hold pairs a new mean with the old error history and the zeros answer that with a kick. Passing the compensator the error stopped at ±NL_THRESH on engaged samples gave 43.4 to 50.3 mV and 9,713 to 16,948 clocks over the three seeds in both simulators, and 22.2 mV (22.6 mV under Verilator) at PERIOD 450. A third rule that held only the duty history and kept the error history moving left the loop without an integrator while engaged and ran into a limit cycle. None was kept. A trace of seed 1 then showed that the compensator had not wound up. When the nonlinear path lets go, u is 3,802 in Q0.16, below the 3,950 or so that holds 21 A, and it stays at or below 3,961 until the overshoot peaks. The charge comes from the engaged pulses themselves. At PERIOD 1500 each of the three active phases takes the command at its own start and keeps it for a whole period, so an engaged command of up to 7,026 gives an on-time of 160 clocks and raises that inductor's current by about 25 A. The three phases then carry 31 to 44 A against the 21.7 A load for about 900 clocks, and the added phases only start after the rise has begun. Lowering NL_GAIN to 120 made it worse (57.8 mV), because the path stays engaged longer. A fix has to take the extra volt-seconds of the engaged pulses back once the path lets go, or size the nonlinear term in on-time clocks rather than duty, and either needs a new rule in the specification and the reference model.
     - Top-level tests ``step_12v_300k``, ``step_12v_300k_s2``, ``step_12v_300k_s3`` and ``nl_step_1m`` (``make test`` and ``make coverage``), listed as known issues.
   * - DR-88
     - A skipped pulse still dropped the low side for both dead times. In a light-load DVFS ramp down at 12 V in and PERIOD 112 the command sits at zero, the inductor current is negative, and the high side's body diode then holds the switch node at Vin for about 8 of 112 clocks, about 0.86 V of average, which is above the rail. With the loop's ramp lift alone the ramp down left Vout 36.8 mV above the reference with ``pgood`` low for 16,513 clocks.
     - medium
     - A skipped cycle that starts from the low-side time is held (interface specification, PWM, Held cycles). With D + T <= 0 at the start ``ls_on`` never falls, and with a TON of zero found in clock s + 3 it is low in s + 1 to s + 3 only. No ``hs_on`` edge occurs in a held cycle, so no dead time applies, and its state, reports, deferral, parking and MIN_OFF are those of the same cycle without the hold. With the ramp lift, the four legs of ``dvfs_light`` stay within 27.9 mV of the reference with ``pgood`` held on seeds 1 to 3 in both simulators, and the 12 V ramp down within 21.5 to 23.6 mV (simulator) and 21.9 to 27.9 mV (Verilator).
     - PWM unit test ``held`` against the unit reference (held starts, late holds, truncations, and kills of both kinds on a phase leaving the mask), the formal proof of the PWM (``make formal``) with the dead-time property restated for held cycles, top-level test ``dvfs_light``.
   * - DR-89
     - With HICCUP_TIME 0 or 1, as after an OVP at 0.75 V and 24 A at PERIOD 1500, FAULT_WAIT ends before the discharge. The kill was then released, and each low side stayed on until its phase parked at its next would-be start, up to 1499 clocks into PREBIAS with no NEG_LIMIT test, and each phase reached about -19 A. Clearing EN during a discharge did the same in OFF. The text also read as if the discharge stopped with the kill.
     - high
     - A discharge still running when the state leaves FAULT_WAIT or LATCHED ends on that edge. The kill is of the cutting kind in the first clock of PREBIAS or OFF, so every low side is off from the second clock, and it is released in the clock after. The sequencer checker asserts the cut and allows that one kill outside the stop.
     - Sequencer unit test ``discharge`` (HICCUP_TIME 0 and 1, and EN cleared during a discharge) and ``random``.
   * - DR-90
     - The first error sample after an OVP may have been converted before the reference settled at zero, because the error converter's latency is the board's. It then reads about -65 and passes the error condition of the discharge, which ends at once about 130 mV above the target.
     - medium
     - Error samples no longer end a discharge. It ends on NEG_LIMIT, on the time bound of DR-91 or with the stop, because a settle time for the reference would depend on the board.
     - Sequencer unit test ``discharge`` (error samples at zero during the whole discharge).
   * - DR-91
     - A sense whose floor reads above zero after trim, for example a unipolar converter with OFFSET -2 that reads 2 or more, never meets NEG_LIMIT at its reset value 0, and the error condition held only below about 0.51 V. Nothing bounded the discharge in time, so the low sides could ring the output below 0 V.
     - medium
     - A discharge ends 512 clocks after the clock in which the OVP acted. On the reference board the quarter period of the tank is about 2,400 clocks at eight phases, so the output is still at about 95 % of its level when the low sides let go, whatever the sense reads. The sequencer checker bounds the discharge at 512 clocks.
     - Sequencer unit test ``discharge`` (currents above NEG_LIMIT throughout, ended in exactly the 512th clock), ``random``.
   * - DR-92
     - The first pulse from idle (15/32 of a full pulse) leaves -1/32 of a full pulse's rise and the second pulse (9/8) adds +1/8, a net +3/32. An ideal unloaded phase at 12 V in and PERIOD 1500 then keeps a standing +1.0 A, about 6 A over six phases, while the text said the second pulse took the offset away.
     - medium
     - The offset is intended, and the interface specification (PWM, Cycle) now gives it with its figures. Second pulses a thirty-second and a sixteenth over the full pulse left the lowest Vout of ``start_1500_072`` in soft start at 0.6985 V and 0.7021 V against 0.705 V, so the eighth stays. With it ``start_1500_072`` reaches 0.7075 V, ``start_900_072`` 0.7130 V and ``start_1500_high`` 0.8439 V before RUN against 0.8600 V (simulator, seed 1), and 0.7083 V, 0.7134 V and 0.8439 V under Verilator.
     - PWM unit test ``first_pulse`` against the unit reference, top-level ``start_*`` tests.
   * - DR-93
     - With PERSIST 2, its reset value and the one the recommended settings keep, a knee of exactly 1.6 times the baseline is confirmed on the second sample after it only when the first sample after it passes the ratio test too. A noiseless fit there reaches 1.18, 1.12, 1.09, 1.06 and 1.05 times the baseline for WINDOW 4 to 8, which is below RATIO at WINDOW 4, 5 and 8 and below RATIO plus the margin at every WINDOW, so at that ratio such a knee is found one sample late.
     - medium
     - Fixed in the recommended settings, which now give PERSIST 1. Two tests had rested on PERSIST 2. In ``sf_gap_all`` every cut of the gap lands a sample earlier, at 12.4 A instead of 13.5 A on the 8 A knees, so six phases carry 21.8 A at the UVP threshold instead of 25.9 A (interface specification, section Capacity at the limit), under its 24.75 A load, and the test now takes its load from that formula (DR-110). In ``sat_min_on`` the MIN_ON pulses with four useful samples run in slope mode at PERSIST 1, so the test's peak rule now judges the peak-mode pulses only, and the knee cap of DR-103 keeps their confirmations from teaching the knee above the programmed 6 A.
     - Top-level ``detection*`` tests at the recommended settings, Vin 5 V to 12 V (``make test``, ``make coverage``). No test runs a knee of exactly 1.6 at PERSIST 2.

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

The false-truncation figure, by contrast, can be met. With RATIO 0x11 and SLOPE_MARGIN 0x18, the whole-window fit finds 84.35% of the knees in the uncut replay at 7.17 V but cuts 1.23% of the clean cycles (1.46% in the test itself), because RATIO lifts the threshold only 0.22 LSB per sample above a healthy slope of 3.5 there. A first rule raised SLOPE_MARGIN to 0x24 where RATIO adds less than a third of an LSB per sample. That held the false cuts to at most 0.033% over the 13 replayed s8 runs, but the whole-window fit at such a margin found only 68.03% of the knees in ``detection_s8`` itself.

The rule now in the specification (section "Tests and confirmation") keeps the same test for a coarse scale, and there caps the fit at the newest four samples with the FIT field and sets SLOPE_MARGIN to about 3 standard deviations of the four-sample slope, 0x1E for ±2 LSB, with RATIO left at its value by WINDOW. We chose it on a fresh set of uncut recordings, ``detection_s8`` and ``detection_p2s8w4`` each at the test's own seed and at seeds 1 to 12 (Vin 7.14 V to 11.41 V), with the replay's ``settings`` mode, which gives the worst run's figures for every RATIO and SLOPE_MARGIN of one rule:

=========================================  =====================  ======================  ===================
rule at WINDOW 6, 8-bit samples            worst of 13 runs       at 7.17 V (seed 48)     worst false cuts
=========================================  =====================  ======================  ===================
whole window, RATIO 0x11, 0x24 (old rule)  61.43 %                66.12 %                 0 %
whole window, best single setting          70.93 % (0x0F, 0x2C)   75.47 %                 0.081 %
FIT 4, RATIO 0x11, SLOPE_MARGIN 0x1E       80.01 % (7.14 V)       82.82 %                 0.081 % (5 of 6,190)
FIT 4, RATIO 0x13, SLOPE_MARGIN 0x18       76.78 %                80.05 %                 0.065 %
FIT 4, RATIO 0x11, SLOPE_MARGIN 0x1D       81.65 %                84.81 %                 0.210 %
=========================================  =====================  ======================  ===================

FIT 4 with RATIO 0x11 and 0x1E is the best single setting of the fit over four on this set. One step less margin crosses the false limit, and RATIO 0x13, the window rule's value for four samples, loses knees at high Vin. CURV_MIN from 0 to 8 and a curvature span of ``PERSIST + 3`` instead of ``PERSIST + WINDOW - 1`` moved no figure by more than 0.2 points, so the curvature test and its span were left as they were. At WINDOW 4 the scale is not coarse by the rule (RATIO 0x13 adds 0.66 LSB per sample), and RATIO 0x13 with 0x18 keeps its false cuts at or below 0.097% over the 14 recorded p2s8w4 runs, where 0x11 with 0x1E would find more knees but put three runs at 0.096% to 0.097% false. That build therefore keeps FIT 0 and 0x18.

With the rule in place, and the top-level reference model and the test's settings following it, the two runs give:

==================  =====================================  =====================================
test                simulator                              Verilator
==================  =====================================  =====================================
detection_s8        1,360 of 1,609 (84.52%), 0 of 6,181    1,542 of 1,642 (93.91%), 1 of 6,183
                    false, 7.17 V                          false (0.016%), 9.25 V
detection_p2s8w4    487 of 534 (91.20%), 0 of 2,070        541 of 563 (96.09%), 0 of 2,050
                    false, 10.50 V                         false, 10.97 V
==================  =====================================  =====================================

The two simulators draw different Vin at the same seed. The p2s8w4 figures are those of the old rule, because that build keeps FIT 0 and 0x18. The replay's ``check`` mode with ``--fit 4`` on a recording of ``detection_s8`` with the design cutting gives the design's own confirming sample on all 7,831 cycles, and without the cap 562 of them differ. Both runs stay short of 98%, as the bound above says they must.

Review of the protection mends
------------------------------

Six faults of the released block were found by tests written against the interface specification (DR-94 to DR-99). Their mends changed five rules, and those rules were reviewed once by a reviewer who had no part in them and had only the requirements and the plan. Its findings are DR-100 to DR-108. DR-109 to DR-111 were found when the mends were run against the existing tests.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-94
     - In RUN with HICCUP_TIME 4 an OVP fault starts FAULT_WAIT in clock f, and a commit lowers HICCUP_TIME to 1 at f + 600. The wait ended only when its count equalled the active value, so it went on until the 24-bit count wrapped, about 16.8 million clocks later, and the rail stayed off.
     - high
     - The wait counts its own clocks and ends in the first clock in which it has lasted at least HICCUP_TIME x 256 clocks of the value active in that clock. Every other timer that compares a count with a setting already compares with ``>=``, counts down from a value latched at a cycle start, or uses a constant.
     - Sequencer unit tests ``hiccup_change`` and ``hiccup_change_eight`` (lowered, raised and cleared in mid-wait), the checker's ``a_hiccup_end`` and ``a_hiccup_hold``, top-level test ``hiccup_lowered``.
   * - DR-95
     - Phases 1 and up are shed and phase 0 runs alone. A commit of PHASE_EN without phase 0 leaves the frame an empty set, so the mask is kept and the sequencer takes a saturation fault. While it waited, the plan was loaded with the empty stopped set although the mask refused it, so the first frame after the restart resolved from the empty plan and faulted again, although software had enabled every phase.
     - medium
     - An empty stopped set is never loaded into the plan, so plan and mask cannot part, and each frame starts from the set that its wrap edge loaded or left waiting for a commit, which a stop inside the frame cannot change.
     - Phase unit tests ``sat_restart`` and ``sat_restart_two``, the checker's ``a_plan_kept``, top-level test ``empty_set_restart``.
   * - DR-96
     - A reset of exactly one clock edge left the learned knee and its floor at their old values, because their reset branch loaded the active KNEE_INIT, a register that took its own reset value on the same edge. From an unknown power-up state with one reset edge the peak limit was arbitrary until software loaded a knee.
     - high
     - The knee, its floor and its ceiling reset to constants (0x1FFF, 0x1800 and 0x1FFF). No other reset branch in the design loads from a register.
     - Saturation detector unit tests ``knee_reset``, ``knee_reset_b3`` and ``knee_reset_init`` (random start state), the checker's reset assertion, top-level test ``reset_one_clock``.
   * - DR-97
     - A write of 0x00020000 to OCP with ``pstrb`` 0x4 sets OCP_DEB alone, but OCP_LIMIT read -1 afterwards and the converter tripped OCP at 0.1 A. Every current field was cut to CUR_W bits and sign-extended on every write, whichever bytes were strobed, and a KNEE_INIT written this way loaded a knee of -1.
     - high
     - A write that strobes neither byte 0 nor byte 1 leaves a current field as it is, for KNEE_MARGIN, ADD_TH, DROP_TH, OCP_LIMIT, NEG_LIMIT and KNEE_INIT alike.
     - Register unit test ``current_strobes``, top-level test ``strobe_current_fields``.
   * - DR-98
     - With SHED_COUNT 1, a phase reported one truncated pulse just after a commit to a shorter period and then a clean pulse in the same frame. A frame took a phase only if its run stood at SHED_COUNT in the wrap clock, so the clean report restarted the run and the phase was never shed.
     - medium
     - A phase is marked in every clock in which its run is at least a non-zero SHED_COUNT, and the mark stays until a frame takes it or the sequencer stops.
     - Phase unit tests ``shed_mark`` and ``shed_mark_two``, the checker's ``a_mark_set`` and ``a_mark_held``, top-level test ``shed_mark_held``.
   * - DR-99
     - Six phases at 12 V in, 0.55 V, PERIOD 112, every inductor halving above 6 A, and a load of 35 A or 40 A. The loop commands 27 clocks of on-time, so the cycles count as slope mode and got no pre-check. A phase cut at its limit starts its next pulse about 0.5 A under the knee and crosses it inside the four clocks of blanking, where no sample can show a bend, so pulses ran their whole on-time to 14.6 A. Their late confirmations taught knees up to 7.2 A.
     - high
     - A slope-mode cycle makes the pre-check too, and its request acts when the pulse it leaves would have fewer than 3 + PERSIST useful strobes, that is before the slope tests could cut it at all. The learned knee is also capped at the loaded KNEE_INIT (DR-103).
     - Saturation detector unit test ``precheck_slope``, the checker's bound on the on-time a slope-mode request leaves, top-level tests ``overload_4m`` and ``overload_4m_backstop`` (no pulse past the knee at any load, KNEE 240 on every phase, UVP only at 35 A and 40 A, where the capacity at the limit lies under the UVP threshold).
   * - DR-100
     - A frame resolves a shed that lands one period later, and a fault stops the sequencer in between. The text loaded the stopped set ``PHASE_EN and not SHED`` on that edge, which still held the phase because its SHED bit is set only on the same edge, so the shed phase would have come back in the mask.
     - high
     - Text only. The stopped set leaves out the sheds that wait for their wrap edge, as the design already did.
     - Phase unit tests ``sat_restart`` and ``shed_mark`` against the unit reference, which follows the text.
   * - DR-101
     - A frame's drop is due on the next wrap edge, and a commit written just before that edge is in flight there. The mask rule as written applied on every wrap edge, against the rule that a mask change waits for the activation.
     - medium
     - Text only. The mask loads only on edges where it may change, as the design did.
     - Phase unit tests ``offset_commit`` and ``offset_commit_eight``.
   * - DR-102
     - With PEAK_BACKSTOP set, a slope-mode cycle whose pre-check request is withheld would, read literally, have lost every peak hit from clock c on.
     - medium
     - Text only. The clock-c rules apply only to a pre-check request that is raised, and in any other cycle peak hits act as without the pre-check, which is what the design does.
     - Top-level test ``overload_4m_backstop`` and the saturation detector unit reference.
   * - DR-103
     - At 5 V and PERIOD 450 a 7 A knee is confirmed on the third sample after it, at about 8.5 A, and learning moved the knee there. After a commit to PERIOD 112 the pre-check then cut at 8.5 A, 2.8 A past the real knee with the saturated slope beyond it.
     - medium
     - The learned knee moves towards the confirming sample or the loaded KNEE_INIT, whichever is lower, so it stays between its floor and the loaded value. KNEE_INIT is the inductor's rating.
     - Saturation detector unit tests ``knee_cap`` (174 confirmations above the loaded knee, none lifts it; the uncapped design fails it) and ``knee_cap_top`` (the same at 12-bit samples and a loaded knee of 5000), the checker's knee bound.
   * - DR-104
     - At PERIOD 112 a slope confirmation and a slope-mode pre-check request can fall in the same clock c, and the text did not say whether the confirmation teaches the knee.
     - low
     - Text only. They are one request, and the confirmation teaches as any other does, which is what the design does.
     - Saturation detector unit test ``precheck_slope``, top-level ``detection`` lines, whose model follows the text.
   * - DR-105
     - A commit changes SHED_COUNT while a phase holds a mark made under the old value, and the frame sentence still spoke of shed runs.
     - low
     - Text only. Frames take marks, and a mark made under an earlier SHED_COUNT is taken like any other.
     - Top-level test ``fault_commit_shed`` (a run built while SHED_COUNT was 0 is marked at the activation).
   * - DR-106
     - With SHED_COUNT 1 a frame takes a mark in clock W while the phase reports a truncated pulse in the same clock. The order of the restart and the report was not given, and a second mark could have shed the phase twice.
     - low
     - The take clears the run and the mark on the edge that ends W and wins over the report. A report before the shed reaches the plan is cleared with it, so the phase counts nothing until its SHED bit is cleared.
     - Phase unit tests ``shed_mark`` and ``shed_mark_two``.
   * - DR-107
     - PHASE_EN holds only phase 1, phase 1 is shed and the mask holds phase 0. Across a stop the empty set leaves the mask at phase 0, so a restart whose loop is ready before its first frame switches a phase that software disabled until that frame, which then faults.
     - low
     - Not changed. No phase is enabled and unshed, so the rail cannot run. The first frame after each restart takes a saturation fault until RETRY_MAX latches, which tells software to enable a phase or clear a SHED bit.
     - Top-level test ``empty_set_latch`` in both simulators.
   * - DR-108
     - A shed and a drop in one frame, where the highest active phase is the shed one. The text allowed the drop to take either that phase or the highest phase left.
     - low
     - Text only. The drop takes the highest phase of the mask left after the sheds, as the design does.
     - Top-level tests ``shed_drop_same_frame`` and ``shed_drop_highest``. Only ``shed_drop_highest`` tells the two readings apart, because its shed phase is the highest active one, so a drop in the frame of the shed removes the phase below it on the same wrap edge.
   * - DR-109
     - Under Verilator ``sat_fault_2ph`` marked its two phases one frame apart. The frame after the one that resolved the first shed took a nonlinear-path request, and the text's "every enabled, unshed phase" read the SHED bits of clock W, which the waiting shed sets only on the next edge, so the model added the phase back while the design left it out.
     - low
     - Text and model. A phase counts as shed from the frame that resolves its shed, so adds, nonlinear-path requests and the set without AUTO_PHASE leave out a shed that waits for its wrap edge, as the design does.
     - Top-level test ``sat_fault_2ph`` in both simulators.
   * - DR-110
     - With the slope-mode pre-check the detection test failed at every build (78.22% found and 30.6% false on seed 1). Its plant places a knee anywhere on the ramp from pulse to pulse and is otherwise linear up to 100 A, but the test seeded KNEE_INIT at 10 A. The placed knees taught the knee down to its 7.5 A floor, and the pre-check then cut clean pulses that crossed 7.5 A before they had enough useful strobes. At PERSIST 2 and BLANK 12 the same happened above about 11 V in peak mode.
     - medium
     - The detection test seeds KNEE_INIT at the largest code, the rating of an inductor that its plant keeps linear, so its figures are those of the slope tests alone. The learned limit in slope-mode cycles is measured where the plant has one knee per inductor (``overload_4m``, ``blank_knee``, ``peak_fallback``).
     - Top-level ``detection*`` tests (``make test``, ``make coverage``).
   * - DR-111
     - Five passing tests failed after the mends, because their stimulus had relied on pulses that ran past the knee. ``sf_gap_all``, ``freq_change`` and ``sat_fault_2ph`` put loads beyond what knee-limited phases carry when every pulse ends at its limit, so UVP tripped, and ``blank_knee`` and ``sat_min_on`` judged cuts by the old mode rule. ``shed_drop_same_frame`` failed in the simulator because its phase with a knee, on a rail held at MAX_ON, settles where it is cut in only some cycles.
     - medium
     - The loads of ``sf_gap_all``, ``freq_change`` and ``sat_fault_2ph`` and the blanking of ``blank_knee`` are now worked out from the capacity at the limit in the interface specification, with the cut positions it allows, and ``blank_knee`` and ``sat_min_on`` judge each pulse by whether the plant's crossing of the limit leaves fewer than 3 + PERSIST useful strobes. ``shed_drop_same_frame`` now holds a longer on-time, so its phase is cut in every cycle, and checks that the reports that mark the phase were cut short. It also keeps the nonlinear path and the adds out, which had restarted its drop run in every frame.
     - The six tests in both simulators (``make test``, ``make coverage``).

Review of the low end of the input
----------------------------------

The detection runs drew their input from 5.2 V up, so the board's lowest input went unmeasured. Runs of the detection test pinned at 5.0 V with ``+DETECT_VIN=5.0``, which also stops the drift, found DR-112, DR-113, DR-117 and DR-118. They ran in the simulator at seeds 1 to 6 and 101 to 140 for the default build and 1 to 6 for the 8-bit and 9-bit builds, before the list got its ``_5v`` runs. The two rules that their mends changed, the expected slope under the error rule and the teaching of a parked phase, were reviewed once by a reviewer who had no part in them and had only the requirements and the plan. Its findings are DR-114 to DR-116. DR-119 came from the capacity section, whose example still gave the figures of PERSIST 2, and DR-120 from the characterization runs at 300 kHz when their figures were read again. The floor rule that mends DR-120 was reviewed in the same way, and its findings are DR-121 to DR-125.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-112
     - A detection run at 5.0 V on the default build whose rail tripped and came back through a hiccup of 262,144 clocks. The first cut of one phase after the restart came one sample later than the model predicted. The phase's last cycle before the fault had taught nothing in the model, which dropped the record of a phase that went idle, while the design kept it and taught from it at the first start after the hiccup. The text did not say which.
     - low
     - Text and model. A phase that parks, or whose cycle a kill ends, keeps the teaching of its last cycle for its next start, however long it stays idle, as the design does.
     - Top-level test ``learn_after_park`` (a phase leaves the mask, EN is cleared, and a UVP cuts a pulse after its teaching sample). Against the old model it fails on the three reads of BASE after the returns.
   * - DR-113
     - At 5.0 V the default build cut more than 0.1% of its clean cycles on 22 of 46 seeds (0.020% to 0.275%). The cuts came within about 10,000 clocks of the start of a saturating segment, where the pinned rail falls 0.1 V to 0.35 V below its 1.1 V reference as the knees start cutting. The expected slope came from the reference and lay 5% to 9% under the real one, and the correction, which moves an eighth of the way per teaching cycle, had not caught up. At 12 V in the same sag moves the slope by at most 3.2%.
     - medium
     - With the error rule on and the error sample more than PG_WIN low, the expected slope takes the Vout of that sample, which the pre-check already used for its rise and fall. The headroom and the product per phase are shared, so the separate reference product goes. With ERR_SCALE zero nothing changes.
     - Top-level tests ``detection_5v`` and ``detection_w4_5v`` and every ``detection*`` run, in both simulators.
   * - DR-114
     - At the error code's ceiling (e = 255, Vout at least 510 mV down) the new rule took V = 0, as the pre-check does. At 5 V in towards 0.9 V that made E_p 189 where a rail at 0.385 V gives 175, 8% high, which delays confirmations, and the correction learned that error (-13 in the reviewer's model) and kept it through the hiccup that follows.
     - low at BASE_SHIFT 3, medium at 5 to 7
     - At the ceiling the expected slope takes the Vout that the formula gives for e = 255, so it can only err low, while the pre-check's rise and fall keep V = 0. The expected slope takes the fall's product, formed at that Vout, off the rise's. A cycle that starts on such a sample does not teach.
     - Detector tests ``learn_ceiling`` (332 cycles held from teaching) and ``precheck_err_ceil`` (756 cycles at the ceiling, the expected slope compared in every clock).
   * - DR-115
     - Under the error rule the expected slope takes the reference and settings of clock c - 6, so a step of ``vref_code`` reaches it six clocks later while the rail is out of its window. The latency table, the Baseline section and the architecture still said four clocks.
     - low
     - Text only.
     - Detector test ``precheck_err_ramp``, which moves the reference under the error rule and compares the expected slope in every clock.
   * - DR-116
     - The correction is an offset learned at one headroom. An inductor with 20% more or less inductance than its INV_L, corrected at 12 V in, leaves B 33% low (stiff) or 36% high (soft) after the input falls to 5 V. Low, no cycle teaches and 182 clean cycles of 218 were cut in the reviewer's model. High, cycles saturated from their first sample fall inside the teaching window, and with half of them saturated B climbed to the saturated slope and stayed there through 3,000 healthy cycles. A long park makes no difference, because the offset is kept in any case.
     - high for such a board
     - Not changed. The interface specification (section Baseline) now states the bound, an inductance about 12% above or 17% under its INV_L for a move from 12 V to 5 V, and asks a board whose input moves that far to program each INV_L within 10% of its inductor. A trim of INV_L learned in proportion to the headroom would remove the bound, at the cost of a reciprocal of the headroom in the teaching step.
     - No test moves the input of a running rail that far. Listed as a known issue.
   * - DR-117
     - At 9-bit samples and 5.0 V ``detection_s9_5v`` finds 92.98% of the knees within two samples in the simulator and 92.63% under Verilator. The healthy slope there is 4.6 LSB per sample, and a knee of 1.6 lifts the fit over the newest four by 1.9 LSB per sample two samples after it, where the coarse-scale threshold lies 2.2 above the baseline.
     - medium
     - None. The replay of ``dv/scripts/detect_bound.py bound`` on uncut recordings of ``detection_s9`` and ``detection_s9_5v`` pinned at 5.0 V (seeds 49 and 60) finds at best 95.40% at 0.1% false for a ratio test of the required form, and 97.22% for slope and curvature in one compare, which the design does not have. Listed as a known issue.
     - Top-level test ``detection_s9_5v`` in both simulators.
   * - DR-118
     - At 8-bit samples and 5.0 V, after DR-113, ``detection_p2s8w4_5v`` cuts 0.145% of its clean cycles in the simulator and 0.147% under Verilator. There B is about 40 Q.4 and the teaching window of B / 4 on either side is about one standard deviation of the early slope (12 Q.4), so the correction wanders by about 3 Q.4 (8%) and runs of it below the healthy slope cut clean cycles. Five seeds at 5.0 V gave 0.048% to 1.041% false for p2s8w4, and four gave at most 0.097% for s8.
     - medium
     - Mended with DR-126. The correction keeps seven bits below the baseline's and the recommended BASE_SHIFT at this scale is 6. With the correction held instead (BASE_SHIFT 5 or more on the whole-unit correction, whose rounded step is then zero at this scale) six seeds each had given no false cut for p2s8w4 and at most 0.033% for s8, but that correction learned no inductor tolerance.
     - Top-level tests ``detection_s8_5v`` and ``detection_p2s8w4_5v`` in both simulators.
   * - DR-119
     - The capacity example at PERIOD 1500 gave cuts at 12.6 A, 12.7 A carried at 0.75 V and 20.0 A at the UVP threshold, and a rail out of PG_WIN at 12 A and UVP at 19 A. Those were the figures of PERSIST 2. At the recommended PERSIST 1 every slope cut comes a sample earlier.
     - low
     - Text only. The cuts land at 11.3 A, six phases carry 8.4 A at 0.75 V and 15.9 A at the UVP threshold, and the test leaves PG_WIN at 9.4 A and trips UVP at 14.4 A of constant load in the simulator (9.2 A and 14.8 A under Verilator).
     - Top-level tests ``capacity_limit_300k`` and ``capacity_limit_4m``.
   * - DR-120
     - In ``char_step_300k`` one phase was cut in every cycle and carried -6.5 A against a mean of 4.1 A after the step (258% from the mean), and in ``char_spread_300k`` two phases were. At 300 kHz and light load every ramp starts several amps under the -3.2 A floor of the testbench's sense, so its first post-blanking samples read code zero and then the ramp rises. The fit took that corner for a knee, and an early slope across it could not teach, so a phase whose slope lay above the ratio threshold before its correction had learned stayed cut and negative.
     - high
     - An on-time conversion at code zero is tagged as blanked, so the window starts on the ramp above the floor and the early slope is taken there. In the same runs no phase is cut in every cycle. ``char_step_300k`` leaves the worst phase 3.4% from the mean in the simulator and 3.1% under Verilator, and ``char_spread_300k`` cuts at most four pulses of any phase.
     - Top-level test ``floor_ramp`` (phase 0 with INV_L 12% low and its correction held at zero until the rail runs; without the rule it is cut in every cycle at -6.1 A) and sense unit test ``corners``.
   * - DR-121
     - The cycle average takes samples at the sense floor at the floor's value. At 12 V in, PERIOD 1500 and 30% load (18 A) every valley lies near -4.8 A, under the -3.2 A floor, and a softer phase, with more ripple, reads its average higher. Equal averages then leave unequal currents: the worst phase settled 7.77% from the mean against the 5% of the balance target. The existing test stepped to 40% and 80% only, where it meets the target.
     - medium
     - Not changed in the design, because the clipped samples carry no value to correct with. The interface specification (section Phase management, cycle average) asks a board to place the floor of its sense below the lowest valley of the loads where the balance must hold. The testbench board keeps its sense, so the miss stands and is listed.
     - Top-level test ``balance_step_light`` (10% to 30% at 300 kHz, 1 MHz and 4 MHz), listed as a known issue at 300 kHz.
   * - DR-122
     - Mode counted "post-blanking strobes", and with the floor rule whether a sample is post-blanking depends on its code, which does not exist when the mode is set four clocks after the start.
     - low
     - Text only. A strobe is useful by its timing alone (``t - r >= BLANK``), as the design counts it.
     - Detector tests ``mode_lat1``, ``mode_lat31`` and ``four_samples``, and every top-level test with the model.
   * - DR-123
     - A conversion at code zero among the first four post-blanking ones (for example 1, 0, 4, 7, 11 at 8 bits) restarts the window, and the text did not say whether the cycle then teaches from its later n = 3.
     - low
     - Text only. The first four post-blanking conversions must be the samples n = 0 to 3 of one window, or the cycle does not teach, as the design and the model do.
     - Detector test ``learn`` and the top-level tests against the model.
   * - DR-124
     - The recommended NEG_LIMIT of -100 is -2.5 A only at 10 bits. At 8 bits it is -10 A, under the sense floor of -32 codes, so the OVP discharge would always run its 512 clocks.
     - low
     - Text only. The table gives -2.5 A in sense codes at each width, as the testbench already sets it.
     - Top-level test ``hiccup_latch`` at the default build.
   * - DR-125
     - A limit above the trimmed full scale of the sense is never reached. An OCP_LIMIT of 25 A on the 10-bit reference board (1000 codes against a full scale of 895) could not trip, and the text gave no such rule for OCP_LIMIT or the peak limit.
     - low
     - Text only. OCP_LIMIT and KNEE_INIT - KNEE_MARGIN stay at or under the trimmed full scale.
     - None. No test programs a limit above full scale.

Review of the correction at coarse sense scales
-----------------------------------------------

The false-cut figures of the 8-bit builds came from the detection test, which runs at PERIOD 450 with a pinned loop. A regulating rail at PERIOD 1500 and 5 V offers about 50 decisions per pulse against 12 and cut several times as often. The top-level test ``clean_cut`` measures such a rail, and its runs at 16 seeds each (seeds 1 to 16 in the simulator, on the two-phase 8-bit build) found DR-126 and DR-127. Its reads of BASE found DR-128. The changed rule was reviewed once by a reviewer who had no part in it and had only the requirements and the plan, and its findings are DR-129 to DR-132.

.. list-table::
   :header-rows: 1
   :widths: 6 28 7 30 29

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-126
     - Two phases with 8-bit samples at 5.0 V, PERIOD 1500 and the recommended settings of the time (BASE_SHIFT 3), 6 A and 1 S, no knee. Inductors at 120 nH and 180 nH cut 1,446 of 42,389 pulses (3.411%) over 16 seeds, 27.965% at worst, and two 150 nH inductors cut 362 of 42,460 (0.853%), 4.44% at worst. The teaching window of a quarter of B spans about one standard deviation of F here, so the taught mean barely follows the slope and the correction wandered as far as 11 Q.4 under it. A step in whole Q.4 units is also zero for every F within 4 of B, so only cycles at the window's edges moved the correction back. The 180 nH phase of the worst run sank to BASE -11 (B 22 against an E_p of 33) and cut 731 of its 1,299 pulses.
     - high
     - The correction keeps seven bits below the baseline's, and its step is taken in those units. The recommended BASE_SHIFT is 6 where a quarter of the lowest healthy slope is under two standard deviations of the early slope, which covers the 8-bit and 9-bit test boards. The two 150 nH inductors then cut none of 42,528 pulses, the 120 nH phase none of 21,264, and ``detection_p2s8w4_5v`` none of its clean cycles. Learning a tolerance takes six to ten times as long (interface specification, section Tests and confirmation).
     - Top-level test ``clean_cut_p2s8w4_even`` (0.853% before the mend) and detector test ``learn_round_s8`` (the whole-unit correction stays at zero against a mismatch of 4.7 Q.4), and the 8-bit and 9-bit ``detection*`` runs, in both simulators.
   * - DR-127
     - After DR-126 the 180 nH phase of the same rail still cuts 266 of 21,251 pulses at PERIOD 1500 (1.25% of its own pulses, 0.626% of the rail's, 2.108% of the rail's at worst) and 218 of 71,160 at PERIOD 450 (0.154% of the rail's with the one cut of the 120 nH phase, 0.292% at worst). Its healthy slope is 2.1 LSB per sample, so RATIO 0x13 and SLOPE_MARGIN 0x18 lift the threshold 1.9 LSB per sample over it, while the four-sample slope of ±2 LSB noise on rounded samples reaches 2.0. The correction is not the cause. Held exactly at zero, which is right for a matched INV_L (the whole-unit correction at BASE_SHIFT 6, which cannot move here), the phase still cut 161 pulses over the 16 seeds. A cut can leave the phase several amps short for some cycles, and the two phase currents lie up to 121% apart over eight cycles in the run of the test list, against 5.2% on the 150 nH board.
     - medium
     - None in the design, and the recommendation stands. SLOPE_MARGIN 0x1C cut no pulse on 16 seeds at PERIOD 1500 and 8 at PERIOD 450, but it lowered detection within two samples in ``detection_p2s8w4``. On three seeds at 9.8 V to 11.0 V the runs fell from 92.55%, 93.71% and 94.18% to 88.56%, 91.01% and 91.74%, on one at 5.4 V from 63.22% to 49.24%, and on four pinned at 5.0 V from between 55.81% and 59.87% to between 42.61% and 46.04%. Both targets of the requirements are missed at this scale (section "Decision bound at 8-bit samples"), and the margin only trades one for the other. Listed as a known issue.
     - Top-level tests ``clean_cut_p2s8w4_300k`` and ``clean_cut_p2s8w4_1m`` in both simulators, listed.
   * - DR-128
     - The reference model changed a phase's correction in the clock of the start that applies it, while the design's register takes it three clocks later, so a read of BASE in the three clocks after such a start mismatched. The tests had read BASE seldom enough to miss it, and ``clean_cut_300k``, which reads it every eight periods, hit it once.
     - low
     - Model only. BASE reads the correction before the update until four clocks after the start.
     - Top-level test ``clean_cut_300k`` and every test that reads BASE.
   * - DR-129
     - The specification gave a time constant of about 64 teaching cycles at BASE_SHIFT 6. At a coarse scale the window also weakens the pull of each taught cycle, and a model of the teaching rule (four-sample fit, ±2 LSB of uniform noise, 200 runs) learns 63% of an INV_L 10% off in 630 cycles at h = 2.1 and 1,070 at h = 2.5, and 90% in 1,260 and 2,360. After a large change of input the correction is taught again as slowly.
     - medium
     - Text only. The specification gives these figures and the slow relearning after a change of input.
     - None beyond ``learn_round_s8``. No test moves the input of a running 8-bit rail.
   * - DR-130
     - The rule for BASE_SHIFT named no output voltage and no inductance tolerance. The 9-bit board gives h = 5.04 at 0.75 V, 0.4% under the bound of 5.06, and 5.27 at 0.55 V.
     - medium
     - Text only. h is taken at the board's lowest Vin and highest Vout on its phase with the largest inductance, tolerance included, for FIT and SLOPE_MARGIN too, and the 9-bit board is named as lying at the bound, where either setting serves.
     - The ``detection_s9*`` runs at BASE_SHIFT 6.
   * - DR-131
     - The text said that the finer correction moves by the mean of what it is taught. At a coarse scale that mean is itself biased, because F steps by 1.6 Q.4 against window edges in whole units, and the correction settles about 1 Q.4 low at a healthy slope of 34 and 0.4 high at 40.
     - medium
     - Text only. The specification states the bias. It adds to the margin shortfall of DR-127.
     - Top-level tests ``clean_cut_p2s8w4_*``, whose BASE of the 180 nH phase stays between -2 and 1.
   * - DR-132
     - Three slips of the changed text: the floor's bias was given per step instead of at the settled correction (``2^(BASE_SHIFT-1) / 128`` Q.4), BASE_SHIFT zero ignored the clamp, and four sentences of the pre-check and the capacity text still wrote C for the correction rounded to Q.4.
     - low
     - Text only.
     - None needed.
