// Truncation latency and saturation detection tests, included in fg_tb_pkg

  // Truncation latency on every phase at 300 kHz, 1 MHz and 4 MHz. The loop is
  // pinned at DUTY_MAX so MAX_ON sets every on-time, and a shorter pulse is a
  // truncation.
  class fg_test_latency extends fg_test_base;
    real vin = 5.0;
    int min_measured = 5;

    function new(string name = "latency");
      super.new(name);
      budget_clocks = 1200000;
    endfunction

    // A steep knee, so the slope legs cut at every sample width and window
    // with the reset thresholds; this test times the cut, not the detection
    function void place_knee(int p, bit peak_mode, real amps);
      if (peak_mode) cfg.knee_init[p] = current_code(amps, sample_width);
      else begin
        env.plant.isat_nominal[p] = amps;
        env.plant.sat_ratio[p] = 3.0;
      end
    endfunction

    // Peak-test bands of each phase's own knee
    function void set_knee_bands();
      real lsb = isense_lsb(sample_width);
      for (int p = 0; p < num_phases; p++) begin
        env.mon.peak_hi[p] = (real'(cfg.knee_init[p]) - 0.5 + 0.01) * lsb;
        env.mon.peak_lo[p] = (real'(cfg.knee_init[p]) - 0.5 - 0.01) * lsb;
      end
    endfunction

    // Each phase gets its own knee inside its own current ramp, so every phase
    // cuts part of its pulses whatever the current sharing is
    task run_leg(string label, int period, int max_on, int blank, int adc_lat, bit peak_mode,
                 int settle_clocks, int measure_clocks);
      bit [31:0] raw;
      int counted[8];
      real mean, vmin, vmax;
      real valley[8], span[8], fraction[8];

      cfg.period  = period;
      cfg.max_on  = max_on;
      cfg.blank   = blank;
      cfg.adc_lat = adc_lat;
      for (int p = 0; p < num_phases; p++) begin
        env.mon.expected_width[p] = 0;
        env.plant.isat_nominal[p] = 100.0;
        cfg.knee_init[p] = cur_max(sample_width);
      end
      if (peak_mode) begin
        // A zero baseline keeps the pre-check quiet, so the on-time samples do the cutting
        cfg.base_bound = 0;
        for (int p = 0; p < num_phases; p++) cfg.inv_l[p] = 0;
      end
      apply_settings();
      wait_clocks(settle_clocks / 2);
      measure_vout(settle_clocks / 2, mean, vmin, vmax);
      for (int p = 0; p < num_phases; p++) begin
        valley[p] = env.il_min[p];
        span[p] = env.il_max[p] - env.il_min[p];
        fraction[p] = peak_mode ? 0.55 : 0.7;
        place_knee(p, peak_mode, valley[p] + fraction[p] * span[p]);
        note($sformatf(
             "%s phase %0d: %.2f to %.2f A, knee %.2f A",
             label,
             p,
             valley[p],
             env.il_max[p],
             valley[p] + fraction[p] * span[p]
             ));
      end
      if (peak_mode) begin
        apply_settings();
        set_knee_bands();
      end
      wait_clocks(settle_clocks / 4);

      // Nudge each knee until the phase cuts a fair share of its pulses
      for (int round = 0; round < 10; round++) begin
        bit settled = 1;
        // The phase currents drift with the L/R time constant, so a phase that
        // stopped cutting gets a knee placed in its present, uncut ramp
        for (int p = 0; p < num_phases; p++) env.mon.expected_width[p] = max_on;
        env.mon.clear_counts();
        measure_vout(12 * period, mean, vmin, vmax);
        for (int p = 0; p < num_phases; p++) begin
          real share = real'(env.mon.n_truncated[p]) / real'(env.mon.n_pulses[p] + 1);
          if (share < 0.2) begin
            settled = 0;
            valley[p] = env.il_min[p];
            span[p] = env.il_max[p] - env.il_min[p];
            fraction[p] = (fraction[p] > 0.3) ? fraction[p] - 0.1 : 0.3;
            place_knee(p, peak_mode, valley[p] + fraction[p] * span[p]);
          end else if (share > 0.95 && fraction[p] < 0.9) begin
            settled = 0;
            fraction[p] += 0.08;
            place_knee(p, peak_mode, valley[p] + fraction[p] * span[p]);
          end
        end
        if (settled) break;
        if (peak_mode) begin
          apply_settings();
          set_knee_bands();
        end
      end
      note($sformatf("%s: Vout %.3f V, load %.1f A", label, env.plant.vout, env.plant.load_current()
           ));

      for (int p = 0; p < num_phases; p++) begin
        regs.write_phase(p, PH_COUNT, 0);
        env.mon.expected_width[p] = max_on;
      end
      env.mon.clear_counts();

      // A write clears COUNT; an event in the clearing clock may leave one
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        check(raw[15:0] <= 2, $sformatf(
              "%s phase %0d: COUNT %0d after the clearing write", label, p, raw[15:0]));
      end
      env.clear_window();
      wait_clocks(measure_clocks);

      // A phase whose current drifted away from its knee gets a lower one and
      // more time
      for (int round = 0; round < 3; round++) begin
        bit short = 0;
        for (int p = 0; p < num_phases; p++) begin
          if (env.mon.n_measured[p] >= min_measured) continue;
          short = 1;
          place_knee(p, peak_mode, env.il_min[p] + 0.3 * (env.il_max[p] - env.il_min[p]));
          note($sformatf("%s phase %0d: %0d cuts so far, knee lowered", label, p,
                         env.mon.n_measured[p]));
        end
        if (!short) break;
        if (peak_mode) begin
          apply_settings();
          set_knee_bands();
        end
        env.clear_window();
        wait_clocks(measure_clocks / 2);
      end
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        counted[p] = int'(raw[15:0]);
      end

      for (int p = 0; p < num_phases; p++) begin
        int seen = env.mon.n_truncated[p] + env.mon.n_cancelled[p];
        note($sformatf(
             "%s phase %0d: %0d pulses, %0d truncated (%0d measured, worst %0d clocks, %0d other), %0d cancelled, %0d ties, COUNT %0d",
             label,
             p,
             env.mon.n_pulses[p],
             env.mon.n_truncated[p],
             env.mon.n_measured[p],
             env.mon.worst_latency[p],
             env.mon.n_other_cut[p],
             env.mon.n_cancelled[p],
             env.mon.n_tie[p],
             counted[p]
             ));
        check(env.mon.n_measured[p] >= min_measured, $sformatf(
              "%s phase %0d: only %0d truncations measured", label, p, env.mon.n_measured[p]));
        // Without a detection model the slope mode ties cannot be told apart, so
        // there COUNT may only exceed the pulses seen cut
        if (peak_mode)
          check(counted[p] >= seen - 1 && counted[p] <= seen + env.mon.n_tie[p] + 1, $sformatf(
                "%s phase %0d: COUNT %0d, %0d truncated pulses seen (%0d ties)",
                label,
                p,
                counted[p],
                seen,
                env.mon.n_tie[p]
                ));
        else
          check(counted[p] >= seen - 1, $sformatf(
                "%s phase %0d: COUNT %0d, %0d truncated pulses seen", label, p, counted[p], seen));
      end
      check(env.mon.latency_violations == 0, $sformatf(
            "%s: %0d truncations slower than %0d clocks, first: %s",
            label,
            env.mon.latency_violations,
            LATENCY_LIMIT,
            env.mon.first_violation
            ));
      env.mon.latency_violations = 0;
    endtask

    task body();
      bit ok;
      max_hold_rail(vin, 1.0, 1500, 270, 220e-9);
      env.plant.gload = real'(num_phases) * 6.7;

      // The pinned loop starts open-loop, so a slow ramp keeps the inrush of a
      // single phase inside the sense range
      cfg.ss_interval = 48;
      reset_dut();
      apply_settings();
      start_up(1.0, 0.0, 150000, ok);
      if (!ok) return;

      run_leg("300 kHz", 1500, 270, 12, 4, 0, 60000, 90000);
      run_leg("1 MHz", 450, 81, 12, 4, 0, 40000, 40000);
      run_leg("4 MHz", 112, 20, 4, 1, 1, 20000, 30000);
      check_no_faults("end of run");
    endtask
  endclass

  // Knee inside the blanking window: the peak backstop cuts at the first
  // post-blanking sample. The ratio is set out of reach so only the peak test acts.
  class fg_test_blank_knee extends fg_test_base;
    function new(string name = "blank_knee");
      super.new(name);
      budget_clocks = 160000;
    endfunction

    task body();
      bit ok;
      int must_cut, cut;
      int  knee_code;
      int  in_blank = 0;
      int  bad = 0;
      real isat = 8.0;
      // A knee inside blanking cuts the pulse near BLANK + 9 clocks, which
      // holds Vout near 0.6 V. The resistive load is sized so that this
      // operating point puts the valley current inside the blanking ramp.
      max_hold_rail(5.0, 0.95, 450, 81, 220e-9);
      cfg.blank = 43;
      cfg.ratio = 'hFF;
      cfg.peak_backstop = 1;
      knee_code = current_code(isat, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = isat;
      end
      env.plant.gload = real'(num_phases) * (isat + 0.3) / 0.6;
      set_peak_bands(knee_code);
      reset_dut();
      apply_settings();
      start_up(0.95, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(10000);

      for (int p = 0; p < num_phases; p++) env.mon.expected_width[p] = 81;
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();

      // Sweep the load so the valley current passes through the knee
      for (int k = 0; k < 40; k++) begin
        env.plant.iload = real'(num_phases) * isat * 0.1 * urand();
        wait_clocks(1500);
      end
      check_peak_rule(cfg.adc_lat, "blank knee", must_cut, cut);
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        if (pulse.knee_index != 0 || pulse.rise_current >= isat) continue;
        in_blank++;
        if (!pulse.truncated || pulse.confirm_index != 0) begin
          bad++;
          if (bad <= 3)
            fail($sformatf(
                 "phase %0d knee in blanking, pulse %0d to %0d not cut at sample 0",
                 pulse.phase,
                 pulse.rise,
                 pulse.fall
                 ));
        end
      end
      note($sformatf("%0d pulses had the knee inside blanking", in_blank));
      check(in_blank >= 20, $sformatf("only %0d pulses had the knee inside blanking", in_blank));
      check(env.mon.latency_violations == 0, env.mon.first_violation);
    endtask
  endclass

  // Saturation with the on-time at MIN_ON: truncation overrides MIN_ON
  class fg_test_sat_min_on extends fg_test_base;
    function new(string name = "sat_min_on");
      super.new(name);
      budget_clocks = 150000;
    endfunction

    task body();
      bit ok;
      int must_cut, cut;
      int  knee_code;
      int  short_pulses = 0;
      real isat = 6.0;
      max_hold_rail(12.0, 0.9, 450, 24, 150e-9);
      cfg.min_on = 24;
      cfg.blank = 4;
      cfg.adc_lat = 1;
      cfg.base_bound = 0;
      knee_code = current_code(isat, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        cfg.inv_l[p] = 0;
        env.plant.isat_nominal[p] = isat;
      end
      env.plant.gload = real'(num_phases) * isat / 0.6;
      set_peak_bands(knee_code);
      reset_dut();
      apply_settings();
      start_up(0.9, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(10000);

      for (int p = 0; p < num_phases; p++) env.mon.expected_width[p] = 24;
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      wait_clocks(40000);
      check_peak_rule(cfg.adc_lat, "min on-time", must_cut, cut);
      foreach (env.mon.pulses[k]) if (env.mon.pulses[k].width < 24) short_pulses++;
      note($sformatf(
           "%0d pulses shorter than MIN_ON, %0d cancelled",
           short_pulses,
           env.mon.total(
               env.mon.n_cancelled
           )
           ));
      check(short_pulses + env.mon.total(env.mon.n_cancelled) >= 20,
            "saturation never cut a MIN_ON pulse");
    endtask
  endclass

  // 4 MHz at 12 V with ADC latency 1 and 31: peak mode and CNT_LATE
  class fg_test_adc_lat_4mhz extends fg_test_base;
    function new(string name = "adc_lat_4mhz");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task leg(int adc_lat);
      int late, expected = 0, ambiguous = 0, must_cut, cut;
      cfg.adc_lat = adc_lat;
      apply_settings();
      wait_clocks(5000);
      clear_counter("CNT_LATE");
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      wait_clocks(20000);
      read_counter("CNT_LATE", late);
      env.mon.keep_pulses = 0;
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        if (pulse.ambiguous) ambiguous++;
        else if (pulse.first_hit >= 0 && !pulse.truncated) expected++;
      end
      check_peak_rule(adc_lat, $sformatf("ADC_LAT %0d", adc_lat), must_cut, cut);
      note($sformatf(
           "ADC_LAT %0d: CNT_LATE %0d, %0d late hits expected, %0d ambiguous",
           adc_lat,
           late,
           expected,
           ambiguous
           ));
      check(late >= expected - 2 && late <= expected + ambiguous + 2, $sformatf(
            "ADC_LAT %0d: CNT_LATE %0d, expected %0d (+%0d ambiguous)",
            adc_lat,
            late,
            expected,
            ambiguous
            ));
      check(expected > 20, $sformatf("ADC_LAT %0d: only %0d late hits", adc_lat, expected));
    endtask

    task body();
      bit  ok;
      int  knee_code;
      real isat = 5.0;
      max_hold_rail(12.0, 0.75, 112, 7, 150e-9);
      cfg.blank = 0;
      cfg.base_bound = 0;
      knee_code = current_code(isat, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        cfg.inv_l[p] = 0;
        env.plant.isat_nominal[p] = isat;
        env.mon.expected_width[p] = 7;
      end
      env.plant.gload = real'(num_phases) * isat / 0.65;
      set_peak_bands(knee_code);
      reset_dut();
      apply_settings();
      start_up(0.75, 0.0, 60000, ok);
      if (!ok) return;
      leg(1);
      leg(31);
    endtask
  endclass

  // Detection rate and false truncations with +-2 LSB sense noise. In
  // saturating segments half of the cycles get a knee, and clean segments have
  // none. A saturating cycle counts when its knee sample has at least two
  // post-blanking samples before it and two useful samples after it, and it is
  // detected when the confirming sample is the knee sample or one of the two
  // after it. Every cycle without a knee, or cut before its knee, is a clean one.
  class fg_test_detection extends fg_test_base;
    int segment_clocks = 50000;
    int max_segments = 40;
    int segments;
    int clean_segments;
    int least_saturating = 300;
    int least_clean = 2000;
    int eligible;
    int detected;
    int clean;
    int false_cuts;
    int false_prechecks;
    int late_or_missed;
    bit knees_on;

    function new(string name = "detection");
      super.new(name);
      budget_clocks = 120000 + longint'(max_segments) * segment_clocks;
    endfunction

    function void score();
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        bit before_knee = pulse.truncated &&
            (pulse.knee_index < 0 || (pulse.confirm_in_pulse && pulse.confirm_index < pulse.knee_index));
        if (pulse.knee_index < 0 || before_knee) begin
          clean++;
          if (pulse.truncated) begin
            false_cuts++;
            if (pulse.cut == CUT_PRECHECK) false_prechecks++;
            if (false_cuts <= 5)
              note($sformatf(
                   "cut without a knee: %s request, phase %0d rise %0d fall %0d width %0d, knee sample %0d, confirm %0d, %0d post-blanking samples, peak %.2f A",
                   pulse.cut.name(),
                   pulse.phase,
                   pulse.rise,
                   pulse.fall,
                   pulse.width,
                   pulse.knee_index,
                   pulse.confirm_index,
                   pulse.post_blank,
                   pulse.peak
                   ));
          end
          continue;
        end
        if (pulse.knee_index < 2 || pulse.knee_index + 2 >= pulse.useful) continue;
        eligible++;
        if (pulse.truncated && pulse.confirm_in_pulse && pulse.confirm_index <= pulse.knee_index + 2)
          detected++;
        else late_or_missed++;
      end
      env.mon.pulses.delete();
    endfunction

    // In a saturating segment every other cycle, at random, gets a knee of its
    // own, placed on the ramp seen at the rise so that the knee sample has two
    // post-blanking samples before it and two useful samples after it. The
    // knee is set before any post-blanking strobe of the pulse.
    task place_knees();
      bit was_high[8];
      forever begin
        @(negedge vif.clk);
        #2;
        for (int p = 0; p < num_phases; p++) begin
          bit high = (vif.hs_on[p] === 1'b1);
          if (high && !was_high[p]) begin
            if (knees_on && urand() < 0.5) begin
              real slope = (env.plant.vin - env.plant.vout) * TCLK / env.plant.l0[p];
              real first = real'(cfg.blank + 8);
              real last = real'(cfg.max_on - cfg.adc_lat - 17);
              if (last < first) last = first;
              env.plant.isat_nominal[p] = env.plant.il[p] +
                  slope * (first + (last - first) * urand());
              env.plant.sat_ratio[p] = 1.6 + 0.9 * urand();
            end else env.plant.isat_nominal[p] = 100.0;
          end
          was_high[p] = high;
        end
      end
    endtask

    task run_segment(bit saturating);
      // New load, settled with no knee
      knees_on = 0;
      for (int p = 0; p < num_phases; p++) begin
        env.plant.isat_nominal[p] = 100.0;
        env.mon.expected_width[p] = 0;
      end
      env.mon.keep_pulses = 0;
      // The valley current stays positive, because the plant's inductor also
      // saturates below minus its knee current
      env.plant.gload = real'(num_phases) * (4.0 + 4.0 * urand()) / 0.9;
      wait_clocks(8000);

      for (int p = 0; p < num_phases; p++) env.mon.expected_width[p] = cfg.max_on;
      knees_on = saturating;
      env.mon.pulses.delete();
      env.mon.keep_pulses = 1;
      wait_clocks(segment_clocks - 8000);
      score();
    endtask

    task body();
      bit  ok;
      real vin;
      real healthy;
      real rate, false_rate;

      vin = 7.0 + 5.0 * urand();
      max_hold_rail(vin, 1.1, 450, round_real(450.0 / vin), 150e-9);
      cfg.blank = 8;

      // RATIO by the window rule, PERSIST 1, the reset values elsewhere, and
      // the knee seeded at the inductor's rating
      cfg.ratio = 16 + (48 * (3 * window - 5)) / (10 * window * (window * window - 1) / 6);
      cfg.persist = 1;

      // SAT_MARGIN by the rule for a coarse sense scale: where RATIO lifts the threshold
      // less than a third of an LSB per sample above the healthy slope at the lowest Vin
      // of the board (7 V), the margin term alone has to hold the noise back
      healthy = (7.0 - 1.1) * real'(SAMPLE_SPACING) * TCLK / (150e-9 * isense_lsb(sample_width));
      if (real'(cfg.ratio - 16) * healthy < 16.0 / 3.0) cfg.slope_margin = 'h24;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = current_code(10.0, sample_width);
      env.adc.noise_lsb = 2;
      env.plant.gload = real'(num_phases) * 5.0 / 0.9;
      env.plant.vin_drift_amp = 0.2;
      note($sformatf(
           "Vin %.2f V, MAX_ON %0d, RATIO 0x%02h, SAT_MARGIN 0x%02h, CURV_MIN 0x%02h, PERSIST %0d, BASE_SHIFT %0d, BASE_BOUND 0x%04h",
           vin,
           cfg.max_on,
           cfg.ratio,
           cfg.slope_margin,
           cfg.curv_min,
           cfg.persist,
           cfg.base_shift,
           cfg.base_bound
           ));
      reset_dut();
      apply_settings();
      start_up(1.1, 0.0, 80000, ok);
      if (!ok) return;
      env.mon.clear_counts();
      fork
        place_knees();
      join_none

      // Clean and saturating segments interleaved, so both see the same Vin
      // drift. The kind that is further from its least count runs next, until
      // both counts and at least 6 saturating and 8 clean segments are reached.
      segments = 0;
      clean_segments = 0;
      while ((eligible < least_saturating || clean < least_clean || segments < 6 ||
              clean_segments < 8) && segments + clean_segments < max_segments) begin
        bit saturating;
        if (segments >= 6 && clean_segments < 8) saturating = 0;
        else if (clean_segments >= 8 && segments < 6) saturating = 1;
        else
          saturating = real'(eligible) / real'(least_saturating) <
              real'(clean) / real'(least_clean);
        run_segment(saturating);
        if (saturating) segments++;
        else clean_segments++;
      end
      note($sformatf("%0d saturating and %0d clean segments, %0d clocks", segments, clean_segments,
                     env.clock));

      rate = (eligible > 0) ? real'(detected) / real'(eligible) : 0.0;
      false_rate = (clean > 0) ? real'(false_cuts) / real'(clean) : 1.0;
      note($sformatf(
           "%0d saturating cycles, %0d detected within 2 samples (%.2f%%), %0d late or missed",
           eligible,
           detected,
           100.0 * rate,
           late_or_missed
           ));
      note($sformatf(
           "%0d unsaturated cycles, %0d cut (%.3f%%), %0d of them by a pre-check",
           clean,
           false_cuts,
           100.0 * false_rate,
           false_prechecks
           ));
      note($sformatf(
           "requests: %0d slope and %0d peak cuts (worst latency %0d and %0d clocks), %0d pre-check cuts, %0d pre-check and %0d other cancellations, %0d pulses shortened by the loop alone",
           env.mon.total(
               env.mon.n_slope
           ),
           env.mon.total(
               env.mon.n_peak
           ),
           env.mon.worst_slope_latency,
           env.mon.worst_peak_latency,
           env.mon.total(
               env.mon.n_precheck_cut
           ),
           env.mon.total(
               env.mon.n_precheck_cancel
           ),
           env.mon.total(
               env.mon.n_request_cancel
           ),
           env.mon.total(
               env.mon.n_other_cut
           )
           ));
      check(env.mon.total_latency_measured() > 0, "no truncation latency measured");
      check(env.mon.latency_violations == 0, $sformatf(
            "%0d truncations slower than %0d clocks, first: %s",
            env.mon.latency_violations,
            LATENCY_LIMIT,
            env.mon.first_violation
            ));
      check(env.mon.total(env.mon.n_unmatched) == 0, $sformatf(
            "%0d truncation records matched no pulse", env.mon.total(env.mon.n_unmatched)));
      check(eligible >= least_saturating, $sformatf("only %0d saturating cycles", eligible));
      check(rate >= 0.98, $sformatf("detection within 2 samples %.2f%%, target 98%%", 100.0 * rate
            ));
      check(clean >= least_clean, $sformatf("only %0d unsaturated cycles", clean));
      check(false_rate <= 0.001, $sformatf(
            "false truncations %.3f%%, limit 0.1%%", 100.0 * false_rate));
    endtask
  endclass

  // Peak-limit fallback at 4 MHz, 12 V in and 0.55 V out. The on-time is too
  // short for any post-blanking sample, so only the pre-check can cut. The load
  // is swept so that each phase's valley current moves through the knee, and
  // every cycle in which the plant's inductor saturated must have been cut.
  class fg_test_peak_fallback extends fg_test_base;
    function new(string name = "peak_fallback");
      super.new(name);
      budget_clocks = 700000;
    endfunction

    task body();
      bit  ok;
      int  knee_code;
      int  ton;
      int  cycles = 0;
      int  saturated = 0;
      int  cut = 0;
      int  missed = 0;
      int  cancelled;
      int  near = 0;
      real highest = -100.0;
      real isat = 6.0;

      ton = round_real(112.0 * 0.55 / 12.0);
      max_hold_rail(12.0, 0.55, 112, ton, 150e-9);
      knee_code = current_code(isat, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = isat;
      end
      env.adc.noise_lsb = 2;
      env.plant.iload = real'(num_phases) * (isat - 3.0);
      env.plant.gload = 0.0;
      reset_dut();
      apply_settings();
      start_up(0.55, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(10000);

      for (int p = 0; p < num_phases; p++) env.mon.expected_width[p] = ton;
      env.mon.clear_counts();
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();

      // Mean phase current from 3 A below the knee to 2 A above it
      for (int step = 0; step < 200; step++) begin
        env.plant.iload = real'(num_phases) * (isat - 3.0 + 5.0 * urand());
        wait_clocks(3000);
        foreach (env.mon.pulses[k]) begin
          fg_pulse_t pulse = env.mon.pulses[k];
          cycles++;
          if (pulse.truncated) cut++;
          else begin
            if (pulse.peak > highest) highest = pulse.peak;
            if (pulse.peak >= isat - 0.2) near++;
          end
          if (pulse.saturated) begin
            saturated++;
            if (!pulse.truncated) begin
              missed++;
              if (missed <= 5)
                fail($sformatf(
                     "phase %0d pulse %0d to %0d saturated uncut, from %.2f A to %.2f A",
                     pulse.phase,
                     pulse.rise,
                     pulse.fall,
                     pulse.rise_current,
                     pulse.peak
                     ));
            end
          end
        end
        env.mon.pulses.delete();
      end

      cancelled = env.mon.total(env.mon.n_precheck_cancel) + env.mon.total(
          env.mon.n_request_cancel);
      note($sformatf(
           "TON %0d, knee %.1f A (code %0d): %0d pulses and %0d cancelled cycles, %0d pulses saturated (%0d of them cut), %0d cut in all, %0d saturated uncut",
           ton,
           isat,
           knee_code,
           cycles,
           cancelled,
           saturated,
           saturated - missed,
           cut + cancelled,
           missed
           ));
      note($sformatf(
           "uncut pulses: highest peak %.3f A, %0d within 0.2 A of the knee", highest, near));
      note($sformatf(
           "requests: %0d pre-check cancellations, %0d pre-check cuts, %0d peak cuts, %0d slope cuts",
           env.mon.total(
               env.mon.n_precheck_cancel
           ),
           env.mon.total(
               env.mon.n_precheck_cut
           ),
           env.mon.total(
               env.mon.n_peak
           ),
           env.mon.total(
               env.mon.n_slope
           )
           ));
      check(missed == 0, $sformatf("%0d of %0d saturating cycles not cut", missed,
                                   saturated + cancelled));
      check(cut + cancelled >= 200 * num_phases, $sformatf("only %0d cycles cut", cut + cancelled));
      check(cycles - cut >= 200 * num_phases, $sformatf("only %0d cycles uncut", cycles - cut));
      check(near >= 20 * num_phases, $sformatf(
            "only %0d uncut pulses came within 0.2 A of the knee", near));
      check(env.mon.total(env.mon.n_slope) == 0, "a slope cut in peak mode");
    endtask
  endclass

  // Pre-check placement at 4 MHz with forced off-time samples. The last
  // off-time samples before a start are forced to chosen values, and the pulse
  // of that cycle must be cancelled, cut or left whole as the rule places the
  // request. With DT_LH 8 the rise comes after start + PRECHECK_LAT, and with
  // DT_LH 4 before it. The baseline is computed here from the Vin code, the
  // reference and INV_L, with BASE_BOUND zero so the correction stays at zero.
  // The commanded on-time of the cycle is taken from the PWM part of the model.
  class fg_test_precheck_crossing extends fg_test_base;
    int ton = 5;
    int limit;
    longint baseline;

    function new(string name = "precheck_crossing");
      super.new(name);
      budget_clocks = 150000;
    endfunction

    task read_count(int p, output int count);
      bit [31:0] raw;
      regs.read_phase(p, PH_COUNT, raw);
      count = int'(raw[15:0]);
    endtask

    function void compute_baseline();
      longint vin, vref, diff;
      vin  = clamp_int(round_real(env.plant.vin / VIN_LSB), 0, 4095);
      vref = longint'(vif.vref_code);
      diff = vin - ((vref * cfg.vref_scale) >>> 10);
      if (diff < 0) diff = 0;
      baseline = (diff * cfg.inv_l[0]) >>> 12;
      if (baseline > 32767) baseline = 32767;
    endfunction

    // Clocks the pulse may run, -1 when it is unbounded
    function int allowed_run(int x);
      longint gap = 64 * longint'(limit - x);
      if (gap <= 0) return 0;
      if (baseline <= 0) return -1;
      return int'((gap - 1) / baseline);
    endfunction

    // Largest sample that allows exactly this run, -1 when none does
    function int sample_for(int run);
      for (int x = limit; x >= 0; x--) if (allowed_run(x) == run) return x;
      return -1;
    endfunction

    function int expected_width(int x, int commanded);
      int rise, request, run;
      if (commanded <= 0) return 0;
      run = allowed_run(x);
      if (run < 0) return commanded;
      rise = 1 + cfg.dt_lh;
      request = rise - 1 + run;
      if (request < PRECHECK_LAT) request = PRECHECK_LAT;
      if (request > rise + commanded - 2) return commanded;
      return (request + 1 - rise > 0) ? request + 1 - rise : 0;
    endfunction

    task trial(int p, int x);
      longint start;
      int first, last, width = 0, pulses = 0, expected, commanded = -1;

      read_count(p, first);
      start = env.mon.track[p].starts[$];
      while (start < env.clock + 40) start += cfg.period;
      env.adc.force_value = isense_zero_code(sample_width) + x;
      env.adc.force_from  = start - 12;
      env.adc.force_until = start + 4;
      env.adc.force_phase = p;
      env.mon.pulses.delete();
      wait_until_clock(start + 5);
      env.adc.force_phase = -1;
      wait_until_clock(start + cfg.period - 20);
      read_count(p, last);
      if (sb.model.cur[p] != null && sb.model.cur[p].start > start - 4 &&
          sb.model.cur[p].start < start + 4)
        commanded = sb.model.cur[p].ton;
      check(commanded >= 0, $sformatf(
            "phase %0d: no modelled cycle starts near %0d (newest at %0d)",
            p,
            start,
            sb.model.cur[p] == null ? -1 : sb.model.cur[p].start
            ));

      foreach (env.mon.pulses[k])
        if (env.mon.pulses[k].phase == p && env.mon.pulses[k].rise > start &&
            env.mon.pulses[k].rise < start + cfg.period) begin
          pulses++;
          width = env.mon.pulses[k].width;
        end

      expected = expected_width(x, commanded);
      note($sformatf(
           "DT_LH %0d phase %0d x %0d run %0d: start %0d, TON %0d, width %0d (expected %0d), count %0d to %0d",
           cfg.dt_lh,
           p,
           x,
           allowed_run(x),
           start,
           commanded,
           width,
           expected,
           first,
           last
           ));
      if (expected == 0)
        check(pulses == 0, $sformatf(
              "DT_LH %0d x %0d: pulse of width %0d, expected a cancel", cfg.dt_lh, x, width));
      else
        check(pulses == 1 && width == expected, $sformatf(
              "DT_LH %0d x %0d: %0d pulses, width %0d, expected one of %0d",
              cfg.dt_lh,
              x,
              pulses,
              width,
              expected
              ));
      check(last - first == (expected < commanded ? 1 : 0), $sformatf(
            "DT_LH %0d x %0d: COUNT moved by %0d", cfg.dt_lh, x, last - first));
    endtask

    task leg(int dt_lh);
      int samples[$];
      cfg.dt_lh = dt_lh;
      apply_settings();
      wait_clocks(20 * cfg.period);
      compute_baseline();
      note($sformatf("DT_LH %0d: baseline %0d, limit %0d", dt_lh, baseline, limit));
      check(baseline > 0, "baseline zero, so no run is bounded");
      samples = '{0, limit, limit - 1};
      for (int run = 1; run <= ton; run++) if (sample_for(run) >= 0) samples.push_back(sample_for(run));
      check(samples.size() >= 6, $sformatf("only %0d distinct runs reachable", samples.size() - 3));
      for (int round = 0; round < 2; round++)
        foreach (samples[k]) begin
          trial(0, samples[k]);
          trial(num_phases - 1, samples[k]);
        end
    endtask

    task body();
      bit ok;
      max_hold_rail(12.0, 0.55, 112, ton, 150e-9);
      cfg.base_bound = 0;
      limit = current_code(6.0, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = limit;
        env.plant.isat_nominal[p] = 8.0;
      end
      reset_dut();
      apply_settings();
      start_up(0.55, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(5000);

      env.mon.keep_starts = 1;
      env.mon.keep_pulses = 1;
      leg(8);
      leg(4);
      env.mon.keep_pulses = 0;
      env.mon.keep_starts = 0;
    endtask
  endclass

  function automatic fg_test_base create_detect_test(string name);
    case (name)
      "latency": begin
        fg_test_latency t = new();
        return t;
      end
      "blank_knee": begin
        fg_test_blank_knee t = new();
        return t;
      end
      "sat_min_on": begin
        fg_test_sat_min_on t = new();
        return t;
      end
      "adc_lat_4mhz": begin
        fg_test_adc_lat_4mhz t = new();
        return t;
      end
      "detection": begin
        fg_test_detection t = new();
        return t;
      end
      "peak_fallback": begin
        fg_test_peak_fallback t = new();
        return t;
      end
      "precheck_crossing": begin
        fg_test_precheck_crossing t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
