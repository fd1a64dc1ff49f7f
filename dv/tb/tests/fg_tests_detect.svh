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

  // Knee inside the blanking window of a slope-mode cycle. The ratio is set out
  // of reach, so no slope test acts. A pulse whose crossing of the limit leaves
  // fewer than 3 + PERSIST useful strobes, every crossing inside blanking among
  // them, is ended at the limit by the pre-check, and the peak backstop cuts
  // the later crossings.
  class fg_test_blank_knee extends fg_test_base;
    real isat = 8.0;
    real limit_amps;
    real rise_per_clock;
    real late_amps;
    int early_bound;
    int pulses;
    int in_blank;
    int at_limit;
    int prechecked;
    int must_cut;
    int errors;

    function new(string name = "blank_knee");
      super.new(name);
      budget_clocks = 160000;
    endfunction

    function void flag(string text);
      errors++;
      if (errors <= 3) fail(text);
    endfunction

    // Judge every pulse that has ended, from the plant's history
    function void judge();
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        int p = pulse.phase;
        int ton = env.mon.expected_width[p];
        int first = first_strobe_offset(p, pulse.rise, cfg.blank);
        int crossing = -1;
        int early;
        real last, slope;
        longint deadline;
        pulses++;

        // Clocks of hs_on until the plant reaches the limit; for a pulse ended
        // before that, extended at the rise of its last clock
        for (int j = 1; j <= pulse.width; j++)
          if (crossing < 0 && env.hist_il[p][(pulse.rise + j - 1) % HISTORY] >= limit_amps)
            crossing = j;
        last = env.hist_il[p][(pulse.rise + pulse.width - 1) % HISTORY];
        slope = last - env.hist_il[p][(pulse.rise + pulse.width - 2) % HISTORY];

        // Ended short of the limit: only the pre-check may do that, when the
        // on-time it leaves is in peak mode, and at most early_bound clocks early
        if (crossing < 0) begin
          if (!pulse.truncated) continue;
          early = (slope > 0.0) ? int'($ceil((limit_amps - last) / slope)) - 1 : 1000;
          if (pulse.width + early + 1 <= cfg.blank && pulse.rise_current < isat) in_blank++;
          prechecked++;
          if (useful_strobes(first, pulse.width, cfg.adc_lat) >= 3 + cfg.persist ||
              early > early_bound)
            flag($sformatf(
                 "phase %0d pulse %0d to %0d cut %0d clocks before the limit at %.3f A",
                 p, pulse.rise, pulse.fall, early, last));
          continue;
        end

        // Crossings that leave the slope tests no room end at the limit
        if (useful_strobes(first, crossing, cfg.adc_lat) < 3 + cfg.persist) begin
          if (crossing <= cfg.blank && pulse.rise_current < isat) in_blank++;
          at_limit++;
          if (!pulse.truncated ||
              (pulse.peak - isat > late_amps &&
               !(crossing <= PRECHECK_LAT - cfg.dt_lh && pulse.width <= PRECHECK_LAT - cfg.dt_lh)))
            flag($sformatf(
                 "phase %0d pulse %0d to %0d %s past the limit, %.3f A, crossed after %0d clocks",
                 p, pulse.rise, pulse.fall, pulse.truncated ? "cut" : "uncut", pulse.peak,
                 crossing));
          continue;
        end

        // Later crossings are the peak backstop's
        if (pulse.first_hit >= 0) begin
          deadline = pulse.first_hit + cfg.adc_lat + TRUNC_LAT;
          if (deadline < pulse.rise + ton) begin
            must_cut++;
            if (!pulse.truncated || pulse.fall > deadline)
              flag($sformatf(
                   "phase %0d: hit strobed at %0d, pulse %0d to %0d, expected low by %0d",
                   p, pulse.first_hit, pulse.rise, pulse.fall, deadline));
          end
        end else if (pulse.truncated && !pulse.ambiguous)
          flag($sformatf("phase %0d: pulse %0d to %0d cut with no sample at the knee", p,
                         pulse.rise, pulse.fall));
      end
      env.mon.pulses.delete();
    endfunction

    task body();
      bit ok;
      int knee_code;
      real lsb = isense_lsb(sample_width);
      real vout, capacity, low, high;
      max_hold_rail(5.0, 0.95, 450, 81, 220e-9);
      cfg.ratio = 'hFF;
      cfg.peak_backstop = 1;
      knee_code = current_code(isat, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = isat;
      end
      env.plant.gload = real'(num_phases) * (isat + 0.3) / 0.6;
      set_peak_bands(knee_code);
      env.keep_history = 1;
      limit_amps = real'(knee_code) * lsb;

      // Every pulse ends at the limit, so the rail settles where the phases'
      // capacity at the limit meets the resistive load, and each pulse rises
      // for the on-time of that ripple. BLANK is that on-time rounded up plus
      // one sample spacing, so the sweep's crossings, which only come earlier
      // as it adds load, lie inside blanking.
      low = 0.0;
      high = 0.95;
      for (int k = 0; k < 40; k++) begin
        vout = (low + high) / 2.0;
        capacity = limit_capacity(vout, limit_amps, limit_amps, num_phases);
        if (capacity > vout * env.plant.gload) low = vout;
        else high = vout;
      end
      cfg.blank = int'($ceil(((vout + capacity / real'(num_phases) * (env.plant.dcr[0] +
          env.plant.rds_on)) * real'(cfg.period) + env.plant.vdiode * real'(cfg.dt_lh + cfg.dt_hl)) /
          env.plant.vin_nominal)) + SAMPLE_SPACING;
      check(useful_strobes(cfg.blank + SAMPLE_SPACING - 1, 81, cfg.adc_lat) >= 3 + cfg.persist,
            $sformatf("BLANK %0d leaves the full on-time in peak mode", cfg.blank));
      reset_dut();
      apply_settings();

      // The late terms out of the window at 5 V come to half a clock of the
      // rise. A noiseless cut comes ceil(410 / R) clocks early from the rule's
      // rounding, and the plant's own terms may add up to about a clock more.
      rise_per_clock = (env.plant.vin_nominal - vout) * TCLK / env.plant.l0[0];
      late_amps = 0.5 * rise_per_clock;
      early_bound = int'($ceil(410.0 / (256.0 * rise_per_clock / lsb))) + 1;
      note($sformatf(
           "the limit carries the load at %.3f V (%.2f A), BLANK %0d, late bound %.3f A, early bound %0d clocks",
           vout, capacity, cfg.blank, late_amps, early_bound));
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
        judge();
      end
      note($sformatf(
           "%0d pulses: %0d crossed where the limit rules (%0d inside blanking), %0d ended short of it, %0d had to be cut by the backstop, %0d rule errors",
           pulses, at_limit, in_blank, prechecked, must_cut, errors));
      check(in_blank >= 20, $sformatf("only %0d pulses had the knee inside blanking", in_blank));
      check(env.mon.latency_violations == 0, env.mon.first_violation);
    endtask
  endclass

  // Saturation with the on-time at MIN_ON: truncation overrides MIN_ON. With
  // INV_L zero the pre-check predicts no rise and cancels only pulses that
  // start at the limit.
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

      // At PERSIST 1 a 24-clock pulse whose first post-blanking strobe comes 4 or
      // 5 clocks after the rise holds four useful strobes and is in slope mode,
      // where the peak test is off without PEAK_BACKSTOP. The hit binds only the
      // others.
      check_peak_rule(cfg.adc_lat, "min on-time", must_cut, cut, 1);
      check(must_cut >= 20, $sformatf("only %0d peak-mode pulses had to be cut", must_cut));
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
    int ramp_saturated;
    int clipped;
    bit knees_on;

    function new(string name = "detection");
      super.new(name);
      budget_clocks = 120000 + longint'(max_segments) * segment_clocks;
    endfunction

    function void score();
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        bit before_knee;

        // A knee is a bend up from the healthy slope. A ramp that was saturated at one
        // of the two samples before its knee sample, or at any sample of a pulse
        // without one, shows no bend to the fit, so the pulse is neither saturating
        // nor clean. This takes every pulse whose knee current is zero or below.
        if (pulse.knee_index >= 0 ? pulse.knee_index >= 2 && pulse.band_run < 2
            : pulse.low_saturated) begin
          ramp_saturated++;
          continue;
        end

        // A ramp that reaches the top of the sense range by two samples after its knee
        // sample, or at any sample of a pulse without one, reads full scale there and
        // shows no slope. The pinned loop lets a phase wander that high.
        if (pulse.clipped) begin
          clipped++;
          continue;
        end

        before_knee = pulse.truncated &&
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
      real vin, drift;
      real rate, false_rate;

      // The drift keeps Vin inside the board's 5 V to 12 V. +DETECT_VIN pins the
      // nominal input, with the drift narrowed to stay in that range.
      vin = 5.2 + 6.6 * urand();
      void'($value$plusargs("DETECT_VIN=%f", vin));
      drift = 0.2;
      if (vin - BOARD_VIN_LOW < drift) drift = vin - BOARD_VIN_LOW;
      if (BOARD_VIN_HIGH - vin < drift) drift = BOARD_VIN_HIGH - vin;
      if (drift < 0.0) drift = 0.0;
      max_hold_rail(vin, 1.1, 450, round_real(450.0 / vin), 150e-9);

      // Detection fields as recommended. Apart from the knees that the test places, the
      // plant's inductors stay linear up to 100 A, so their rating lies above every code
      // and KNEE_INIT is the largest one. A lower seed would be taught down by knees that
      // move from pulse to pulse and then cut clean pulses at a limit no inductor has.
      env.adc.noise_lsb = BOARD_NOISE;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = cur_max(sample_width);
      env.plant.gload = real'(num_phases) * 5.0 / 0.9;
      env.plant.vin_drift_amp = drift;
      note($sformatf(
           "Vin %.2f V, MAX_ON %0d, RATIO 0x%02h, SLOPE_MARGIN 0x%02h, FIT %0d, CURV_MIN 0x%02h, PERSIST %0d, BASE_SHIFT %0d, BASE_BOUND 0x%04h",
           vin,
           cfg.max_on,
           cfg.ratio,
           cfg.slope_margin,
           cfg.fit,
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
      note($sformatf("%0d pulses saturated on the ramp before the knee sample, not scored",
                     ramp_saturated));
      note($sformatf("%0d pulses at the top of the sense range by their knee sample, not scored",
                     clipped));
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
  // request. The rise, the off-time fall and the diode's fall are worked out
  // here in 1/256 LSB from the Vin code, the reference, INV_L and DIODE, with
  // BASE_BOUND zero so the correction stays at zero. The sample's fall counts
  // from the strobe of the newest valid at least one clock before the start,
  // and only when the newest error valid before the start has Vout at most
  // PG_WIN below the reference. The reference is set once to the rail's own
  // Vout, which keeps the cycles in that window, and once to 100 mV above it.
  // With DT_LH 8 the rise comes after start + PRECHECK_LAT,
  // and with DT_LH 4 before it. The commanded on-time of each cycle is taken
  // from the PWM part of the model. With +ERR_SCALE the error rule is on, so
  // every cycle counts the fall, and a cycle whose error sample by start - 7
  // lies more than PG_WIN low takes its rise and fall from that sample's Vout,
  // zero for a sample at the code ceiling.
  class fg_test_precheck_crossing extends fg_test_base;
    int ton = 5;
    int diode = 140;
    int err_scale = 0;
    int error_trials;
    int limit;
    longint rise;
    longint fall_rate;
    longint diode_fall;
    int fall_of[8];
    int windows;
    int outside;

    function new(string name = "precheck_crossing");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task read_count(int p, output int count);
      bit [31:0] raw;
      regs.read_phase(p, PH_COUNT, raw);
      count = int'(raw[15:0]);
    endtask

    function void compute_slopes();
      longint vin, ref_codes, product;
      vin = clamp_int(round_real(env.plant.vin / VIN_LSB), 0, 4095);
      ref_codes = (longint'(vif.vref_code) * cfg.vref_scale) >>> 10;
      product = (vin > ref_codes ? vin - ref_codes : 0) * cfg.inv_l[0];
      rise = (product >= (longint'(1) << 27)) ? 131071 : (product + 1023) / 1024;
      fall_rate = (ref_codes * cfg.inv_l[0]) / 1024;
      if (fall_rate > 131071) fall_rate = 131071;
      diode_fall = (longint'(diode) * cfg.dt_lh * cfg.inv_l[0]) / 1024;
    endfunction

    // Clocks from the strobe of the newest sample by start + 2 to the rise:
    // the valid of that sample came at least one clock before the start
    function int fall_clocks(int p, longint start);
      longint newest = -1;
      foreach (env.mon.track[p].valids[i])
        if (env.mon.track[p].valids[i].clock <= start - 1 &&
            env.mon.track[p].valids[i].clock > newest)
          newest = env.mon.track[p].valids[i].clock;
      if (newest < 0) return -1;
      return int'(start - newest) + cfg.dt_lh + cfg.adc_lat;
    endfunction

    // The newest error valid before the start puts Vout within PG_WIN
    function bit window_at(longint start);
      for (int i = env.verr_clocks.size() - 1; i >= 0; i--)
        if (env.verr_clocks[i] < start) return env.verr_codes[i] <= cfg.pg_win;
      return 0;
    endfunction

    // Error rule at the start: on when ERR_SCALE is set and an error valid came
    // by start - 7. When that valid is more than PG_WIN low, the rise and the
    // fall are worked out again from its Vout in Vin codes, and low is set.
    function bit error_rule(longint start, output bit low);
      longint vin, vout;
      low = 0;
      if (err_scale == 0) return 0;
      for (int i = env.verr_clocks.size() - 1; i >= 0; i--)
        if (env.verr_clocks[i] <= start - 7) begin
          if (env.verr_codes[i] <= cfg.pg_win) return 1;
          low  = 1;
          vout = 16 * longint'(vif.vref_code) - longint'(env.verr_codes[i]) * err_scale;
          if (vout < 0 || env.verr_codes[i] == 255) vout = 0;
          vout = (vout * cfg.vref_scale) / 16384;
          vin  = clamp_int(round_real(env.plant.vin / VIN_LSB), 0, 4095);
          rise = ((vin > vout ? vin - vout : 0) * cfg.inv_l[0] + 1023) / 1024;
          if (rise > 131071) rise = 131071;
          fall_rate = (vout * cfg.inv_l[0]) / 1024;
          if (fall_rate > 131071) fall_rate = 131071;
          return 1;
        end
      return 0;
    endfunction

    // Clocks the pulse may run, -1 when it is unbounded
    function int allowed_run(int x, int clocks, bit window);
      longint gap = 256 * longint'(limit - x) - 128;
      if (window) gap += fall_rate * clocks + diode_fall;
      if (gap <= 0) return 0;
      if (rise <= 0) return -1;
      return int'((gap - 1) / rise);
    endfunction

    // Largest sample that allows exactly this run, -1 when none does
    function int sample_for(int run, int clocks, bit window);
      for (int x = limit + 100; x >= 0; x--) if (allowed_run(x, clocks, window) == run) return x;
      return -1;
    endfunction

    function int expected_width(int x, int clocks, bit window, int commanded);
      int rise_offset, request, run;
      if (commanded <= 0) return 0;
      run = allowed_run(x, clocks, window);
      if (run < 0) return commanded;
      rise_offset = 1 + cfg.dt_lh;
      request = rise_offset - 1 + run;
      if (request < PRECHECK_LAT) request = PRECHECK_LAT;
      if (request > rise_offset + commanded - 2) return commanded;
      return (request + 1 - rise_offset > 0) ? request + 1 - rise_offset : 0;
    endfunction

    task trial(int p, int x);
      longint start;
      int first, last, width = 0, pulses = 0, expected, commanded = -1, clocks;
      bit window, rule, low;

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
      window = window_at(start);
      compute_slopes();
      rule = error_rule(start, low);
      if (low) error_trials++;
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
      clocks = fall_clocks(p, start);
      check(clocks == fall_of[p], $sformatf(
            "phase %0d: sample %0d clocks before the rise, %0d in the first cycle", p, clocks,
            fall_of[p]));
      if (window) windows++;
      else outside++;

      foreach (env.mon.pulses[k])
        if (env.mon.pulses[k].phase == p && env.mon.pulses[k].rise > start &&
            env.mon.pulses[k].rise < start + cfg.period) begin
          pulses++;
          width = env.mon.pulses[k].width;
        end

      expected = expected_width(x, clocks, window || rule, commanded);
      note($sformatf(
           "DT_LH %0d phase %0d x %0d k %0d window %0d error rule %0d low %0d run %0d: start %0d, TON %0d, width %0d (expected %0d), count %0d to %0d",
           cfg.dt_lh, p, x, clocks, window, rule, low, allowed_run(x, clocks, window || rule), start,
           commanded, width, expected, first, last));
      if (expected == 0)
        check(pulses == 0, $sformatf(
              "DT_LH %0d x %0d: pulse of width %0d, expected a cancel", cfg.dt_lh, x, width));
      else
        check(pulses == 1 && width == expected, $sformatf(
              "DT_LH %0d x %0d: %0d pulses, width %0d, expected one of %0d", cfg.dt_lh, x, pulses,
              width, expected));
      check(last - first == (expected < commanded ? 1 : 0), $sformatf(
            "DT_LH %0d x %0d: COUNT moved by %0d", cfg.dt_lh, x, last - first));
    endtask

    task leg(int dt_lh, int vref_target);
      int phases[2] = '{0, num_phases - 1};
      longint stop;
      cfg.dt_lh = dt_lh;
      cfg.vref_target = vref_target;
      program_settings();
      regs.write_addr(ADDR_PRECHECK, 32'((err_scale << 16) | diode));
      regs.commit();
      sync_models();
      stop = env.clock + 40000;
      while (vif.vref_code != 12'(vref_target) && env.clock < stop) wait_clocks(64);
      wait_clocks(40 * cfg.period);
      compute_slopes();
      check(rise > 0, "rise zero, so no run is bounded");
      foreach (phases[i]) begin
        int p = phases[i];
        bit window, low;
        int samples[$];
        fall_of[p] = fall_clocks(p, env.mon.track[p].starts[$]);
        compute_slopes();
        window = window_at(env.mon.track[p].starts[$]) ||
            error_rule(env.mon.track[p].starts[$], low);
        note($sformatf(
             "DT_LH %0d reference %0d phase %0d: rise %0d, fall %0d, diode %0d, %0d clocks of fall, window %0d, limit %0d",
             dt_lh, vref_target, p, rise, fall_rate, diode_fall, fall_of[p], window, limit));
        check(fall_of[p] > 0, $sformatf("phase %0d: no sample before its start", p));
        samples = '{0, limit, limit - 1, limit + 40};
        for (int run = 0; run <= ton; run++)
          if (sample_for(run, fall_of[p], window) >= 0)
            samples.push_back(sample_for(run, fall_of[p], window));
        check(samples.size() >= 9, $sformatf("only %0d distinct runs reachable", samples.size() - 4));
        for (int round = 0; round < 2; round++) foreach (samples[k]) trial(p, samples[k]);
      end
    endtask

    task body();
      bit ok;
      real vout, current, mean, vmin, vmax;
      void'($value$plusargs("ERR_SCALE=%d", err_scale));
      max_hold_rail(12.0, 0.55, 112, ton, 150e-9);
      // Every phase switches, so the tested phases stay in the mask
      cfg.auto_phase = 0;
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
      measure_vout(4000, mean, vmin, vmax);
      note($sformatf("rail at %.4f V with a 0.55 V reference", mean));

      env.mon.keep_starts = 1;
      env.mon.keep_pulses = 1;
      leg(8, dac_code(mean));
      leg(4, dac_code(mean));
      leg(8, dac_code(mean + 0.1));
      leg(4, dac_code(mean + 0.1));
      env.mon.keep_pulses = 0;
      env.mon.keep_starts = 0;
      note($sformatf("%0d trials in the window, %0d out of it, %0d from a low error sample",
                     windows, outside, error_trials));
      check(windows >= 20 && outside >= 20, $sformatf(
            "%0d trials in the window and %0d out of it, 20 of each wanted", windows, outside));
      if (err_scale != 0)
        check(error_trials >= 20, $sformatf(
              "%0d trials from a low error sample, 20 wanted", error_trials));
    endtask
  endclass

  // Where the pre-check cuts land against the plant's own crossing of the
  // limit, in peak mode at one PERIOD and at 5 V and 12 V in. The loop is held
  // at DUTY_MAX so MAX_ON sets every on-time, and BLANK 127 leaves no
  // post-blanking sample in the pulse, so only the pre-check can cut. A
  // resistive load sweeps each phase's peak current from 1.5 A below the limit
  // to 0.6 A above it and back. DIODE comes from the test line and ERR_SCALE
  // keeps its recommended setting. Every cut or cancelled pulse is replayed
  // uncut from the plant's current before its rise, with the plant's own L(i),
  // resistance, Vin and Vout, and its position is the clock in which the
  // replay first reaches the limit minus the first clock with hs_on low (the
  // rise for a cancelled pulse). Zero ends the pulse in the clock in which it
  // would have crossed, one is a clock early and a negative position is late.
  class fg_test_precheck_position extends fg_test_base;
    localparam int SPAN = 64;
    localparam int NO_CROSSING = 1000;
    int period = 450;
    int noise = 0;
    int diode = 0;
    int next_cycle;
    longint lost;
    int replay_errors;
    int slope_cycles;
    int short_commands;
    int other_cuts;
    int cuts;
    int cancels;
    int uncut;
    int uncut_at_limit;
    int sag_uncut_at_limit;
    int near;
    int histogram[int];
    int sag_histogram[int];
    longint fall_at[8][longint];
    string table_rows[$];

    function new(string name = "precheck_position");
      super.new(name);
      void'($value$plusargs("PERIOD=%d", period));
      void'($value$plusargs("SENSE_NOISE=%d", noise));
      void'($value$plusargs("DIODE=%d", diode));
      budget_clocks = 160000 + 2 * (120000 + ((240 * period > 150000) ? 240 * period : 150000));
    endfunction

    // Replay of the uncut pulse of phase p from its rise: the first clock in
    // which it reaches the limit (-1 when it does not within its on-time and
    // SPAN more) and its current at the end of the on-time. Over the clocks in
    // which the real pulse was high the replay must equal the plant.
    function longint crossing(int p, longint rise, int ton, longint fall, real limit,
                              output real at_end);
      real current = env.hist_il[p][(rise-1)%HISTORY];
      real resistance = env.plant.dcr[p] + env.plant.rds_on * env.plant.rds_scale[p];
      longint found = -1;
      at_end = current;
      for (longint k = rise; k < rise + ton + SPAN; k++) begin
        real vin = env.hist_vin[k%HISTORY];
        real vout = env.hist_vout[(k-1)%HISTORY];
        current = current + (vin - vout - current * resistance) * TCLK /
            env.plant.inductance(p, current);
        if (k < fall) begin
          real diff = current - env.hist_il[p][k%HISTORY];
          if (diff > 1.0e-9 || diff < -1.0e-9) begin
            replay_errors++;
            if (replay_errors <= 3)
              fail($sformatf("phase %0d clock %0d: replay %.6f A, plant %.6f A", p, k, current,
                             env.hist_il[p][k%HISTORY]));
          end
        end
        if (k == rise + ton - 1) at_end = current;
        if (found < 0 && current >= limit) found = k;
        if (found >= 0 && k >= rise + ton - 1) break;
      end
      return found;
    endfunction

    // Vout more than 10 mV below the reference before the rise
    function bit sagging(longint rise);
      return real'(cfg.vref_target) * DAC_LSB - env.hist_vout[(rise-1)%HISTORY] > 0.010;
    endfunction

    // One histogram of positions as text, with its extremes and its cuts
    // that would never have crossed
    function string spread_of(ref int counts[int], output int earliest, output int latest,
                              output int total, output int none);
      string text = "";
      earliest = -1000;
      latest = 1000;
      total = 0;
      none = 0;
      foreach (counts[position]) begin
        text = {text, (position == NO_CROSSING) ? "none" : $sformatf("%0d", position),
                $sformatf(":%0d ", counts[position])};
        total += counts[position];
        if (position == NO_CROSSING) none += counts[position];
        else begin
          if (position > earliest) earliest = position;
          if (position < latest) latest = position;
        end
      end
      return text;
    endfunction

    // Cycles whose replay span has passed. The rise and the commanded on-time
    // come from the model, the fall from the ports: a cycle with no pulse at
    // its rise was cancelled, and one shorter than its on-time was cut.
    function void harvest(real limit, real rise_per_clock, bit flush);
      foreach (env.mon.pulses[k]) fall_at[env.mon.pulses[k].phase][env.mon.pulses[k].rise] =
          env.mon.pulses[k].fall;
      env.mon.pulses.delete();
      while (next_cycle < sb.cycles.size()) begin
        fg_cycle c = sb.cycles[next_cycle];
        longint rise = c.rise + MODEL_CLOCK_OFFSET;
        longint fall;
        longint crossed;
        real at_end;
        if (!flush && rise + c.ton + SPAN >= env.clock) break;
        next_cycle++;
        if (c.phase >= num_phases || c.skipped || c.ton <= 0) continue;
        if (rise + c.ton + SPAN >= env.clock) continue;
        if (rise - 1 <= env.clock - HISTORY) begin
          lost++;
          continue;
        end
        if (c.slope_mode) slope_cycles++;
        if (c.ton != cfg.max_on) short_commands++;
        if (c.killed) continue;
        fall = rise;
        if (fall_at[c.phase].exists(rise)) begin
          fall = fall_at[c.phase][rise];
          fall_at[c.phase].delete(rise);
        end
        crossed = crossing(c.phase, rise, c.ton, fall, limit, at_end);
        if (fall < rise + c.ton) begin
          int position = (crossed < 0) ? NO_CROSSING : int'(crossed - fall);
          cuts++;
          if (fall == rise) cancels++;
          if (!(c.truncated && c.trig_kind == "precheck")) other_cuts++;
          if (sagging(rise)) begin
            if (sag_histogram.exists(position)) sag_histogram[position]++;
            else sag_histogram[position] = 1;
          end else if (histogram.exists(position)) histogram[position]++;
          else histogram[position] = 1;
        end else begin
          uncut++;
          if (crossed >= 0 && crossed < rise + c.ton) begin
            uncut_at_limit++;
            if (sagging(rise)) sag_uncut_at_limit++;
            if (uncut_at_limit <= 3)
              fail($sformatf("phase %0d pulse %0d to %0d uncut, reached the limit in clock %0d",
                             c.phase, rise, rise + c.ton, crossed));
          end else if (at_end >= limit - rise_per_clock) near++;
        end
      end
      for (int p = 0; p < num_phases; p++)
        foreach (fall_at[p][r]) if (r < env.clock - HISTORY) fall_at[p].delete(r);
    endfunction

    // Mean Vout, mean phase current and mean pulse peak over a window
    task settle(int clocks, output real vout, output real current, output real peak);
      int count = 0;
      peak = 0.0;
      current = 0.0;
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      env.clear_window();
      wait_clocks(clocks);
      vout = env.win_mean();
      for (int p = 0; p < num_phases; p++) current += env.phase_mean(p) / real'(num_phases);
      foreach (env.mon.pulses[k]) begin
        peak += env.mon.pulses[k].peak;
        count++;
      end
      if (count > 0) peak /= real'(count);
      env.mon.keep_pulses = 0;
      env.mon.pulses.delete();
    endtask

    task leg(real vin, int ton);
      bit ok;
      real vout = vin * real'(ton) / real'(period);
      real ripple = (vin - vout) * real'(ton) * TCLK / 150e-9;
      real rise_per_clock;
      real knee_amps = (ripple + 0.5 > 10.0) ? $ceil(ripple + 0.5) : 10.0;
      real lsb = isense_lsb(sample_width);
      real limit, mean, low, high, current, peak, half_ripple;
      int knee_code = current_code(knee_amps, sample_width);
      int clocks = (240 * period > 150000) ? 240 * period : 150000;
      int earliest, latest, no_crossing, regulated;
      int sag_earliest, sag_latest, sag_none, sagged;
      string label;
      string spread, sag_spread;

      max_hold_rail(vin, vout, period, ton, 150e-9);
      cfg.blank = 127;
      cfg.auto_phase = 0;
      cfg.diode = diode;
      label = $sformatf("PERIOD %0d, %0.0f V in, DIODE %0d, ERR_SCALE 0x%02h", period, vin, diode,
                        cfg.err_scale);
      limit = real'(knee_code) * lsb;
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = limit;
      end
      env.adc.noise_lsb = noise;
      env.plant.iload = 0.0;
      env.plant.gload = real'(num_phases) * (limit - ripple / 2.0 - 2.0) / vout;
      reset_dut();
      apply_settings();
      start_up(vout, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(20000);

      // The dead times and the resistance lower Vout below Vin TON / PERIOD.
      // With the peaks half an ampere below the limit, the reference is moved
      // to the rail's own Vout, which the loop then holds by shortening pulses
      // while it can, and the ripple is taken from the pulses' own peaks.
      half_ripple = ripple / 2.0;
      for (int round = 0; round < 3; round++) begin
        env.plant.gload = real'(num_phases) * (limit - half_ripple - 0.5) / vout;
        settle(8000, vout, current, peak);
        half_ripple = peak - current;
      end
      cfg.vref_target = dac_code(vout);
      program_settings();
      regs.commit();
      wait_clocks(6000);
      settle(8000, vout, current, peak);
      half_ripple = peak - current;
      rise_per_clock = (vin - vout) * TCLK / 150e-9;
      note($sformatf(
           "%s: reference %.4f V, Vout %.4f V, phase current %.3f A, pulse peak %.3f A",
           label, real'(cfg.vref_target) * DAC_LSB, vout, current, peak));

      lost = 0;
      slope_cycles = 0;
      short_commands = 0;
      other_cuts = 0;
      cuts = 0;
      cancels = 0;
      uncut = 0;
      uncut_at_limit = 0;
      sag_uncut_at_limit = 0;
      near = 0;
      histogram.delete();
      sag_histogram.delete();
      env.keep_history = 1;
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      for (int p = 0; p < 8; p++) fall_at[p].delete();
      wait_clocks(2);
      next_cycle = sb.cycles.size();
      env.clear_window();

      // Triangle sweep of the peak current, up and back
      for (int t = 0; t < clocks; t += 64) begin
        real phase = real'(t) / real'(clocks);
        real excess = (phase < 0.5) ? -1.5 + 4.2 * phase : 0.6 - 4.2 * (phase - 0.5);
        env.plant.gload = real'(num_phases) * (limit - half_ripple + excess) / vout;
        wait_clocks(64);
        if (t % 256 == 0) harvest(limit, rise_per_clock, 0);
      end
      mean = env.win_mean();
      low  = env.win_min;
      high = env.win_max;
      env.plant.gload = real'(num_phases) * (limit - half_ripple - 1.5) / vout;
      wait_clocks(ton + SPAN + period + 8);
      harvest(limit, rise_per_clock, 1);
      env.keep_history = 0;
      env.mon.keep_pulses = 0;

      spread = spread_of(histogram, earliest, latest, regulated, no_crossing);
      sag_spread = spread_of(sag_histogram, sag_earliest, sag_latest, sagged, sag_none);
      no_crossing += sag_none;
      note($sformatf(
           "%s: TON %0d, limit %0d (%.3f A), ripple %.2f A, Vout %.4f to %.4f (mean %.4f, reference %.4f)",
           label, ton, knee_code, limit, 2.0 * half_ripple, low, high, mean,
           real'(cfg.vref_target) * DAC_LSB));
      note($sformatf(
           "%s: %0d pre-check cuts (%0d cancelled), %0d uncut pulses (%0d within one clock of the limit), %0d uncut at the limit, %0d other cuts, %0d commands below MAX_ON",
           label, cuts, cancels, uncut, near, uncut_at_limit, other_cuts, short_commands));
      note($sformatf("%s: Vout within 10 mV of the reference: positions %s", label, spread));
      note($sformatf("%s: Vout more than 10 mV below it: positions %s", label, sag_spread));
      table_rows.push_back($sformatf(
                           "position PERIOD %0d Vin %0.0f DIODE %0d: within 10 mV: cuts %0d, earliest %0d, latest %0d, uncut at the limit %0d; sagging: cuts %0d, earliest %0d, latest %0d, uncut at the limit %0d",
                           period, vin, diode, regulated, regulated > 0 ? earliest : 0,
                           regulated > 0 ? latest : 0, uncut_at_limit - sag_uncut_at_limit, sagged,
                           sagged > 0 ? sag_earliest : 0, sagged > 0 ? sag_latest : 0,
                           sag_uncut_at_limit));
      if (sagged > 0 && sag_earliest > earliest) earliest = sag_earliest;
      if (sagged > 0 && sag_latest < latest) latest = sag_latest;

      check(lost == 0, $sformatf("%s: %0d cycles fell out of the plant history", label, lost));
      check(slope_cycles == 0, $sformatf("%s: %0d cycles in slope mode", label, slope_cycles));
      check(other_cuts == 0, $sformatf(
            "%s: %0d cuts that the model does not give to the pre-check", label, other_cuts));
      check(cuts >= 20 * num_phases, $sformatf("%s: only %0d pre-check cuts", label, cuts));
      check(no_crossing == 0, $sformatf(
            "%s: %0d cut pulses would not have reached the limit within %0d clocks after their on-time",
            label, no_crossing, SPAN));
      check(cuts == no_crossing || earliest <= 1, $sformatf(
            "%s: a cut landed %0d clocks before the crossing", label, earliest));
      check(cuts == no_crossing || latest >= 0, $sformatf(
            "%s: a cut landed %0d clocks after the crossing", label, -latest));
      check(uncut_at_limit == 0, $sformatf(
            "%s: %0d uncut pulses reached the limit", label, uncut_at_limit));
      check_no_faults(label);
    endtask

    task body();
      int ton5, ton12;
      // On-times for about 0.55 V out; at 300 kHz and 5 V that would leave
      // post-blanking samples after BLANK 127, so that leg runs at 0.45 V
      case (period)
        1500: begin
          ton12 = 69;
          ton5  = 135;
        end
        450: begin
          ton12 = 21;
          ton5  = 50;
        end
        default: begin
          ton12 = 5;
          ton5  = 12;
        end
      endcase
      leg(12.0, ton12);
      leg(5.0, ton5);
      foreach (table_rows[k]) note(table_rows[k]);
    endtask
  endclass

  // Stale samples at 4 MHz in peak mode. A phase's samples are forced to full
  // scale before a start, which ends the pulse at the earliest request in an
  // ordinary cycle. The phase's first start after a commit activation (a new
  // knee each time) still makes its pre-check, without the off-time fall, so
  // it must end the same way. When every sample from 72 clocks before the
  // start on is dropped, the newest sample is older than 60 clocks, and the
  // pulse must run whole.
  class fg_test_precheck_stale extends fg_test_base;
    int ton = 5;
    int limit;

    function new(string name = "precheck_stale");
      super.new(name);
      budget_clocks = 120000;
    endfunction

    task read_count(int p, output int count);
      bit [31:0] raw;
      regs.read_phase(p, PH_COUNT, raw);
      count = int'(raw[15:0]);
    endtask

    // Activation clock of a commit copied in the clock just modelled
    function longint next_activation();
      longint t = sb.model.now + 1;
      int m = sb.model.master;
      int period = sb.model.act.period;
      while (!(m == period - 1 && t - sb.model.copy_clock >= PREP_CLOCKS)) begin
        t++;
        m = (m == period - 1) ? 0 : m + 1;
      end
      return t;
    endfunction

    // Commanded on-time of the modelled cycle of phase p that starts in this
    // model clock, -1 when there is none
    function int commanded(int p, longint start);
      for (int k = sb.cycles.size() - 1; k >= 0 && k >= sb.cycles.size() - 64; k--)
        if (sb.cycles[k].phase == p && sb.cycles[k].start == start) return sb.cycles[k].ton;
      return -1;
    endfunction

    // Forced start of phase p at model clock start: the pulse whole, or ended
    // by a pre-check request with no clock to run, which lands at start +
    // PRECHECK_LAT and cancels the pulse when the rise comes later
    task forced_cycle(int p, longint start, bit whole, string label);
      longint start_env = start + MODEL_CLOCK_OFFSET;
      int first, last, pulses = 0, width = 0, ton, cut_width;
      read_count(p, first);
      env.adc.force_value = (1 << sample_width) - 1;
      env.adc.force_from  = start_env - 12;
      env.adc.force_until = start_env + 4;
      env.adc.force_phase = p;
      env.mon.pulses.delete();
      wait_until_clock(start_env + 5);
      env.adc.force_phase = -1;
      wait_until_clock(start_env + 30);
      foreach (env.mon.pulses[k])
        if (env.mon.pulses[k].phase == p && env.mon.pulses[k].rise > start_env &&
            env.mon.pulses[k].rise < start_env + 30) begin
          pulses++;
          width = env.mon.pulses[k].width;
        end
      wait_clocks(40);
      read_count(p, last);
      ton = commanded(p, start);
      cut_width = PRECHECK_LAT - cfg.dt_lh;
      if (cut_width < 0) cut_width = 0;
      if (cut_width > ton) cut_width = ton;
      note($sformatf("%s phase %0d start %0d: TON %0d, %0d pulses of width %0d, COUNT %0d to %0d",
                     label, p, start, ton, pulses, width, first, last));
      check(ton > cut_width, $sformatf("%s phase %0d: no modelled cycle with a pulse to cut (TON %0d)",
                                       label, p, ton));
      if (whole)
        check(pulses == 1 && width == ton && last == first, $sformatf(
              "%s phase %0d: %0d pulses of width %0d, COUNT moved by %0d, expected one whole pulse of %0d",
              label, p, pulses, width, last - first, ton));
      else
        check(pulses == (cut_width > 0 ? 1 : 0) && width == cut_width && last == first + 1,
              $sformatf(
              "%s phase %0d: %0d pulses of width %0d, COUNT moved by %0d, expected %0d clocks and a cut",
              label, p, pulses, width, last - first, cut_width));
    endtask

    task after_activation(int p, int knee_code);
      longint activation, start;
      for (int q = 0; q < num_phases; q++) begin
        cfg.knee_init[q] = knee_code;
        regs.write_phase(q, PH_KNEE_INIT, 32'(knee_code));
      end
      regs.write("COMMIT", 1);
      activation = next_activation();
      start = activation + 1 + sb.model.offset[p];
      check(start > sb.model.now + 20, "commit written too late for the forced samples");
      forced_cycle(p, start, 0, "first cycle after an activation");
      forced_cycle(p, start + cfg.period, 0, "second cycle after an activation");
    endtask

    task old_sample(int p);
      longint start_env;
      int first, last, pulses = 0, width = 0, ton;
      start_env = env.mon.track[p].starts[$];
      while (start_env < env.clock + 120) start_env += cfg.period;
      read_count(p, first);
      env.adc.force_value = (1 << sample_width) - 1;
      env.adc.force_from  = start_env - 100;
      env.adc.force_until = start_env - 73;
      env.adc.force_phase = p;
      env.mon.pulses.delete();
      wait_until_clock(start_env - 73);
      env.adc.force_phase = -1;
      env.adc.gap_permille = 1000;
      wait_until_clock(start_env + 4);
      env.adc.gap_permille = 0;
      wait_until_clock(start_env + 30);
      foreach (env.mon.pulses[k])
        if (env.mon.pulses[k].phase == p && env.mon.pulses[k].rise > start_env &&
            env.mon.pulses[k].rise < start_env + 30) begin
          pulses++;
          width = env.mon.pulses[k].width;
        end
      wait_clocks(40);
      read_count(p, last);
      ton = commanded(p, start_env - MODEL_CLOCK_OFFSET);
      note($sformatf("old sample, phase %0d start %0d: TON %0d, %0d pulses of width %0d, COUNT %0d to %0d",
                     p, start_env - MODEL_CLOCK_OFFSET, ton, pulses, width, first, last));
      check(ton > 0, $sformatf("old sample, phase %0d: no modelled pulse (TON %0d)", p, ton));
      check(pulses == 1 && width == ton && last == first, $sformatf(
            "old sample, phase %0d: %0d pulses of width %0d, COUNT moved by %0d, expected one whole pulse of %0d",
            p, pulses, width, last - first, ton));
    endtask

    task body();
      bit ok;
      int phases[2] = '{0, num_phases - 1};
      // The reference sits 100 mV above the rail, so the loop stays at
      // DUTY_MAX and every pulse runs MAX_ON
      max_hold_rail(12.0, 0.65, 112, ton, 150e-9);
      // Every phase switches, so the tested phases stay in the mask
      cfg.auto_phase = 0;
      limit = current_code(6.0, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = limit;
        env.plant.isat_nominal[p] = 8.0;
      end
      reset_dut();
      apply_settings();
      start_up(0.65, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(5000);

      env.mon.keep_starts = 1;
      env.mon.keep_pulses = 1;
      for (int round = 0; round < 2; round++)
        foreach (phases[i]) begin
          after_activation(phases[i], limit + 8 * ((round + i) % 2));
          wait_clocks(3 * cfg.period);
          old_sample(phases[i]);
          wait_clocks(3 * cfg.period);
        end
      env.mon.keep_pulses = 0;
      env.mon.keep_starts = 0;
    endtask
  endclass

  // The first pulse of every phase after a commit from 300 kHz to 4 MHz
  // that lowers the knee to 5 A, under 22.7 A. At the activation the phase
  // currents lie anywhere on the 15.6 A ripple of the 300 kHz cycle, so many
  // first 4 MHz pulses start near or above the new knee. Each phase's first
  // 4 MHz pulse whose plant current reaches the knee must have been cut, and
  // the rail must then regulate at 4 MHz.
  class fg_test_precheck_commit extends fg_test_base;
    real vref = 0.75;
    real knee = 5.0;

    function new(string name = "precheck_commit");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task body();
      bit ok;
      bit [31:0] value;
      int waited = 0, first_pulses = 0, reached = 0, uncut = 0, knee_code;
      longint activation;
      real limit;
      bit seen[8];

      rail_defaults(12.0, vref, 1500, 150e-9, "vin12");
      cfg.peak_backstop = 1;
      for (int p = 0; p < num_phases; p++) env.plant.isat_nominal[p] = 10.0;
      env.plant.iload = 22.7;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      wait_clocks(30000);

      // 4 MHz timing and the 5 A knee, committed together
      knee_code = current_code(knee, sample_width);
      limit = real'(knee_code) * isense_lsb(sample_width);
      cfg.period  = 112;
      cfg.max_on  = 112;
      cfg.blank   = 4;
      cfg.adc_lat = 1;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = knee_code;
      program_settings();
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      regs.write("COMMIT", 1);
      do begin
        regs.read("COMMIT", value);
        waited += 3;
      end while (value[0] && waited < 4000);
      check(!value[0], "commit still in flight at its timeout");
      sync_models();
      activation = sb.model.act_from[$] - 1;
      wait_clocks(3 * 112);

      // First pulse of each phase that starts after the activation
      foreach (sb.cycles[k]) begin
        fg_cycle c = sb.cycles[k];
        longint rise = c.rise + MODEL_CLOCK_OFFSET;
        if (c.phase >= num_phases || c.start <= activation || seen[c.phase]) continue;
        seen[c.phase] = 1;
        if (c.skipped || c.ton <= 0) continue;
        first_pulses++;
        foreach (env.mon.pulses[i]) begin
          fg_pulse_t pulse = env.mon.pulses[i];
          if (pulse.phase != c.phase || pulse.rise != rise) continue;
          if (pulse.peak >= limit) begin
            reached++;
            if (!pulse.truncated) begin
              uncut++;
              fail($sformatf(
                   "phase %0d: first 4 MHz pulse %0d to %0d uncut, from %.2f A to %.2f A against the %.2f A knee",
                   c.phase, pulse.rise, pulse.fall, pulse.rise_current, pulse.peak, limit));
            end
          end
        end
      end
      env.mon.keep_pulses = 0;
      note($sformatf(
           "activation at %0d: %0d first 4 MHz pulses, %0d of them reached the %.2f A knee, %0d uncut",
           activation, first_pulses, reached, limit, uncut));
      check(first_pulses >= num_phases - 1, $sformatf("only %0d first 4 MHz pulses", first_pulses));
      check(uncut == 0, $sformatf("%0d first 4 MHz pulses reached the knee uncut", uncut));

      wait_clocks(30000);
      check_regulation(vref, 0.010, 10000, "4 MHz");
      check(vif.pgood === 1'b1, "pgood low at 4 MHz");
      check_no_faults("end of run");
    endtask
  endclass

  // A deferred start 20 clocks after a 4-clock pulse at PERIOD 112, DT_LH 4
  // and ADC_LAT 12. The command sits at DUTY_MAX with MAX_ON 8, and the
  // pre-check holds every phase at its knee, which ends most pulses after 4
  // clocks. A commit that leaves the highest phase alone would only move its
  // offset by STEP per frame, so a second commit that changes PERIOD is written
  // before the next wrap edge. The mask then changes with that activation,
  // which loads the targets at once and takes the phase from offset 93 of
  // rank 5 of six to 0. The start comes 19 clocks after the one before and,
  // behind a 4-clock pulse, is deferred by one clock. When the newest sample on the lane by s + 2 was strobed in the
  // previous cycle's DT_LH, it is off-time and carries the previous id, but
  // it shows the current before that pulse, and the rule of the strobe
  // against the newest fall of hs_on refuses it. The cycle then makes no
  // pre-check, no post-blanking sample of its pulse can act in time, and the
  // pulse runs all 8 clocks, where a pre-check from that sample would have
  // cut it after about 4. The rest periods of 112 to 114 move the frame
  // against the strobe slots, so the case comes up in some trials only.
  class fg_test_precheck_before_pulse extends fg_test_base;
    int ton = 8;
    int trials = 48;
    real knee_amps = 2.0;
    int phase;
    int limit;

    // The watched phase, clock by clock
    longint starts[$];
    longint rises[$];
    longint falls[$];
    longint valids[$];
    int widths[16];

    int close_starts;
    int cases;
    int deferred;
    int whole;
    int crossed;

    function new(string name = "precheck_before_pulse");
      super.new(name);
      budget_clocks = 300000;
    endfunction

    task watch();
      bit hs_before = 0, ls_before = 0;
      forever begin
        bit hs, ls;
        @(negedge vif.clk);
        #3;
        hs = (vif.hs_on[phase] === 1'b1);
        ls = (vif.ls_on[phase] === 1'b1);
        if (!ls && ls_before) starts.push_back(env.clock - 1);
        if (hs && !hs_before) rises.push_back(env.clock);
        if (!hs && hs_before) begin
          falls.push_back(env.clock);
          if (rises.size() > 0 && env.clock - rises[$] < 16) widths[env.clock - rises[$]]++;
        end
        if (vif.isense_valid[phase] === 1'b1) valids.push_back(env.clock);
        hs_before = hs;
        ls_before = ls;
        if (starts.size() > 64) void'(starts.pop_front());
        if (rises.size() > 64) void'(rises.pop_front());
        if (falls.size() > 64) void'(falls.pop_front());
        if (valids.size() > 256) void'(valids.pop_front());
      end
    endtask

    function bit high_at(longint t);
      foreach (rises[k]) begin
        longint fall = -1;
        foreach (falls[j])
          if (falls[j] > rises[k]) begin
            fall = falls[j];
            break;
          end
        if (t >= rises[k] && (fall < 0 || t < fall)) return 1;
      end
      return 0;
    endfunction

    function longint newest_before(longint clocks[$], longint last);
      longint found = -1;
      foreach (clocks[k]) if (clocks[k] <= last) found = clocks[k];
      return found;
    endfunction

    // The start just seen, against the sample rules of the pre-check
    task judge(longint s, longint previous);
      longint valid, strobe, fall, rise = -1, end_clock = -1, crossing = -1;
      int width, prior_width, commanded = -1;
      bit in_case;
      real amps_limit = (real'(limit) - 0.5) * isense_lsb(sample_width);

      close_starts++;
      valid = newest_before(valids, s - 1);
      strobe = valid - cfg.adc_lat;
      fall = newest_before(falls, s + 2);
      prior_width = int'(fall - (previous + 1 + cfg.dt_lh));
      in_case = valid >= 0 && strobe >= previous + 1 && !high_at(strobe) && valid + 3 >= s - 60 &&
          fall >= 0 && strobe < fall;

      // The pulse of this cycle and where the plant crosses the limit
      wait_until_clock(s + 1 + cfg.dt_lh + ton + 4);
      if (sb.model.cur[phase] != null && sb.model.cur[phase].start > s - 3 &&
          sb.model.cur[phase].start < s + 3)
        commanded = sb.model.cur[phase].ton;
      foreach (rises[k]) if (rises[k] > s && rises[k] <= s + 1 + cfg.dt_lh) rise = rises[k];
      if (rise >= 0) foreach (falls[k]) if (falls[k] > rise && end_clock < 0) end_clock = falls[k];
      width = (rise >= 0 && end_clock >= 0) ? int'(end_clock - rise) : 0;
      if (rise >= 0)
        for (longint t = rise; t <= rise + ton; t++)
          if (crossing < 0 && env.hist_il[phase][int'(t % HISTORY)] >= amps_limit) crossing = t;
      if (!in_case) return;

      cases++;
      if (width == ton) whole++;
      if (crossing >= 0) crossed++;

      // Deferred behind a 4-clock pulse: one clock past the end of its MIN_OFF
      if (prior_width == 4 && s == fall + cfg.dt_hl + cfg.min_off - 1) deferred++;
      note($sformatf(
           "case at start %0d, %0d after the previous start, whose pulse ran %0d clocks: sample strobed at %0d, newest fall %0d, rise %0d, width %0d (model TON %0d), limit crossed at %0d",
           s, s - previous, prior_width, strobe, fall, rise, width, commanded, crossing));
      check(width == ton && commanded == ton, $sformatf(
            "start %0d: the pulse after a refused sample ran %0d of %0d clocks (model TON %0d)",
            s, width, ton, commanded));
    endtask

    task body();
      bit ok;
      real mean, vmin, vmax;
      int defer_count;
      string text = "";

      max_hold_rail(12.0, 0.55, 112, ton, 150e-9);
      cfg.auto_phase = 0;
      cfg.dt_lh = 4;
      cfg.adc_lat = 12;
      phase = num_phases - 1;
      limit = current_code(knee_amps, sample_width);
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = limit;
      env.plant.gload = real'(num_phases) * 3.0;
      env.keep_history = 1;
      reset_dut();
      apply_settings();
      start_up(0.55, 0.0, 60000, ok);
      if (!ok) return;
      fork
        watch();
      join_none

      wait_clocks(6000);
      measure_vout(2000, mean, vmin, vmax);
      for (int k = 0; k < 16; k++) widths[k] = 0;
      wait_clocks(20 * cfg.period);
      for (int k = 0; k <= ton; k++) text = {text, $sformatf(" %0d", widths[k])};
      note($sformatf("rail at %.4f V, limit %0d, pulses of 0 to %0d clocks:%s", mean, limit, ton,
                     text));
      clear_counter("CNT_DEFER");

      for (int trial = 0; trial < trials; trial++) begin
        longint stop;
        cfg.period = 112 + trial % 3;
        cfg.phase_en = (1 << num_phases) - 1;
        apply_settings();
        wait_clocks(cfg.period * (20 + $urandom_range(9, 0)) + $urandom_range(cfg.period, 0));
        cfg.phase_en = 1 << phase;
        program_settings();
        regs.commit();
        cfg.period = 112 + (trial + 1) % 3;
        regs.write("PERIOD", cfg.word("PERIOD"));
        regs.write("COMMIT", 1);
        stop = env.clock + 600;
        while (env.clock < stop) begin
          @(negedge vif.clk);
          #4;
          if (starts.size() > 1 && starts[$] >= env.clock - 2 && starts[$] - starts[$-1] < 32) begin
            judge(starts[$], starts[$-1]);
            break;
          end
        end
      end
      read_counter("CNT_DEFER", defer_count);
      note($sformatf(
           "figure: %0d starts close after the previous one (CNT_DEFER %0d), %0d with the sample strobed before the previous pulse, %0d of those deferred behind a 4-clock pulse, %0d ran whole, %0d crossed the limit",
           close_starts, defer_count, cases, deferred, whole, crossed));
      check(close_starts >= trials / 2, $sformatf(
            "only %0d of %0d trials gave a start close after the one before", close_starts, trials));
      check(deferred > 0 && defer_count >= deferred, $sformatf(
            "%0d cases deferred behind a 4-clock pulse (%0d cases in all), CNT_DEFER %0d",
            deferred, cases, defer_count));
    endtask
  endclass

  // A load step at 4 MHz and 12 V in into the band that six phases limited by
  // the pre-check at a 7 A knee can carry only when their cycles count the
  // off-time fall. After 30,000 clocks of RUN at 3 A the constant part of the
  // load steps to 36.5 A, which takes the rail out of PG_WIN, and from then on
  // the cycles are out of the window. Within 20,000 clocks of the step Vout
  // must be back within PG_WIN and pgood high, both must hold to the end of
  // the 100,000 clocks after the step, and no protection may trip.
  class fg_test_precheck_band extends fg_test_base;
    real vref = 0.75;
    real knee_amps = 7.0;
    real light = 3.0;
    real band_load = 36.5;
    int window_clocks = 100000;
    int leave_bound = 200;
    int return_bound = 20000;

    function new(string name = "precheck_band");
      super.new(name);
      budget_clocks = 300000;
      void'($value$plusargs("BAND_LOAD=%f", band_load));
    endfunction

    task body();
      bit ok, in_band, pgood;
      int knee_code, state;
      real v, vmin = 1.0e9, pg_volts;
      longint below = -1, back = -1, pgood_fell = -1, pgood_back = -1, settled = -1, lapse = -1;
      longint left_run = -1;
      longint cut_start;

      rail_defaults(12.0, vref, 112, 150e-9, recommended_set(12.0));
      knee_code = current_code(knee_amps, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = knee_amps;
      end
      env.plant.iload = light;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      wait_clocks(30000);
      check_regulation(vref, 0.010, 5000, "before the step");
      check(vif.pgood === 1'b1, "no pgood before the step");

      // The step, then the rail clock by clock. Settled is the first clock
      // from which Vout stays within PG_WIN and pgood high.
      pg_volts = real'(cfg.pg_win) * VERR_LSB;
      cut_start = env.mon.total(env.mon.n_truncated);
      env.plant.iload = band_load;
      for (int k = 0; k < window_clocks; k++) begin
        @(negedge vif.clk);
        #3;
        v = env.plant.vout;
        in_band = (v >= vref - pg_volts && v <= vref + pg_volts);
        pgood = (vif.pgood === 1'b1);
        if (v < vmin) vmin = v;
        if (below < 0 && !in_band) below = k;
        if (below >= 0 && back < 0 && in_band) back = k;
        if (pgood_fell < 0 && !pgood) pgood_fell = k;
        if (pgood_fell >= 0 && pgood_back < 0 && pgood) pgood_back = k;
        if (below >= 0 && in_band && pgood && settled < 0) settled = k;
        if (settled >= 0 && !(in_band && pgood)) begin
          if (lapse < 0) lapse = k;
          settled = -1;
        end
        state = sb.model.seq;
        if (left_run < 0 && state != SEQ_RUN) left_run = k;
      end
      note($sformatf(
           "figure %.2f A after %.2f A on %.1f A knees: out of PG_WIN at clock %0d (bound %0d), lowest Vout %.4f V, back within PG_WIN at %0d, pgood low from %0d to %0d (bound %0d), within PG_WIN with pgood from %0d to the end of %0d clocks, %0d pulses cut",
           band_load, light, knee_amps, below, leave_bound, vmin, back, pgood_fell, pgood_back,
           return_bound,
           settled, window_clocks, env.mon.total(env.mon.n_truncated) - cut_start));
      check(below >= 0 && below <= leave_bound, $sformatf(
            "the step to %.2f A left PG_WIN at clock %0d, expected by %0d (lowest %.4f V)",
            band_load, below, leave_bound, vmin));
      check(env.mon.total(env.mon.n_truncated) > cut_start, "no pulse was cut after the step");
      check(left_run < 0, $sformatf("the sequencer left RUN %0d clocks after the step", left_run));
      check(back >= 0 && back <= return_bound, $sformatf(
            "Vout back within PG_WIN %0d clocks after the step, bound %0d", back, return_bound));
      check(pgood_back >= 0 && pgood_back <= return_bound, $sformatf(
            "pgood back %0d clocks after the step, bound %0d", pgood_back, return_bound));
      check(settled >= 0 && settled <= return_bound, $sformatf(
            "Vout within PG_WIN with pgood from clock %0d to the end, bound %0d (first lapse %0d)",
            settled, return_bound, lapse));
      check_no_faults("after the step");
    endtask
  endclass

  // Overload at 4 MHz, 12 V in and 0.55 V out on the reference board, every
  // inductor halving above 6 A and KNEE_INIT at 6 A. In RUN the constant load
  // steps from 3 A to each figure of the list for 12,000 clocks, with 12,000
  // clocks at 3 A in between. Every pulse is judged from the plant. The
  // number of clocks J before the plant's current first reaches the limit
  // KNEE - KNEE_MARGIN decides which rule ends the pulse: with fewer than
  // 3 + PERSIST useful strobes in J + 1 clocks it must end at the limit, and
  // with at least that many in J - 1 clocks its slope tests must end it within
  // two samples of the knee sample. Between the two either rule passes.
  class fg_test_overload_4m extends fg_test_base;
    localparam int STEP_CLOCKS = 12000;
    localparam int HARVEST_CLOCKS = 2000;
    real knee_amps = 6.0;
    real light = 3.0;
    real loads[$] = '{15.0, 25.0, 31.0, 35.0, 40.0};
    real vref = 0.55;
    int knee_code;
    real limit_amps;
    real late_amps;
    int knee_bound;

    // Figures of the running interval
    int pulses;
    int past;
    int must_past;
    int uncut_saturated;
    int slope_left;
    int slope_late;
    real excess;
    int errors;

    function new(string name = "overload_4m");
      super.new(name);
      budget_clocks = 400000;
    endfunction

    // Useful strobes of an on-time of ton clocks whose first post-blanking
    // strobe comes first_strobe clocks after the rise
    function int useful(int first_strobe, int ton);
      int count = 0;
      for (int t = first_strobe; t + cfg.adc_lat + TRUNC_LAT < ton; t += SAMPLE_SPACING) count++;
      return count;
    endfunction

    function void clear_figures();
      pulses = 0;
      past = 0;
      must_past = 0;
      uncut_saturated = 0;
      slope_left = 0;
      slope_late = 0;
      excess = 0.0;
    endfunction

    function void flag(string label);
      if (errors < 6) begin
        errors++;
        fail(label);
      end else errors++;
    endfunction

    // Judge every pulse that has ended, from the plant's history
    function void harvest();
      real isat = env.plant.isat(0);
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        int p = pulse.phase;
        int width = pulse.width;
        int first_strobe, crossing, knee_clock, ahead, earliest;
        longint knee_strobe, deadline;
        bit limit_rule, slope_rule, limit_ok, slope_ok;
        real over;
        pulses++;
        if (pulse.rise - 1 <= env.clock - HISTORY) begin
          flag($sformatf("phase %0d pulse at %0d left the plant history", p, pulse.rise));
          continue;
        end

        // Post-blanking strobes of the pulse and the plant's crossings of the
        // limit and of the knee, as clocks of hs_on
        ahead = int'(((pulse.rise + cfg.blank - env.mon.track[p].last_strobe) % SAMPLE_SPACING +
                      SAMPLE_SPACING) % SAMPLE_SPACING);
        first_strobe = cfg.blank + ((SAMPLE_SPACING - ahead) % SAMPLE_SPACING);
        crossing = -1;
        knee_clock = -1;
        for (int j = 1; j <= width; j++) begin
          real current = env.hist_il[p][(pulse.rise + j - 1) % HISTORY];
          if (crossing < 0 && current >= limit_amps) crossing = j;
          if (knee_clock < 0 && current >= isat) knee_clock = j;
        end

        over = pulse.peak - isat;
        if (pulse.saturated) past++;
        if (over > excess) excess = over;
        if (!pulse.saturated) continue;

        // Which rule the crossing leaves the pulse to
        limit_rule = useful(first_strobe, crossing) < 3 + cfg.persist;
        slope_rule = useful(first_strobe, crossing - 2) >= 3 + cfg.persist;

        // At the limit: never saturated uncut, and cut no later than the
        // late terms of the pre-check allow. A pulse that reaches the limit
        // before the pre-check can act is cut at start + PRECHECK_LAT.
        earliest = PRECHECK_LAT - cfg.dt_lh;
        limit_ok = pulse.truncated &&
            (over <= late_amps || (crossing <= earliest && width <= earliest));

        // By the slope tests: low by the request of the second sample after
        // the first post-blanking sample at or above the knee
        knee_strobe = pulse.rise + first_strobe;
        while (knee_strobe - pulse.rise + 1 < knee_clock) knee_strobe += SAMPLE_SPACING;
        deadline = knee_strobe + 2 * SAMPLE_SPACING + cfg.adc_lat + TRUNC_LAT;
        slope_ok = pulse.fall <= deadline;

        if (!pulse.truncated) uncut_saturated++;
        if (slope_rule) begin
          slope_left++;
          if (!slope_ok) begin
            slope_late++;
            flag($sformatf(
                   "phase %0d pulse %0d to %0d crossed the knee after %0d clocks, low at %0d, expected by %0d",
                   p, pulse.rise, pulse.fall, knee_clock, pulse.fall, deadline));
          end
        end else if (!limit_ok && (limit_rule || !slope_ok)) begin
          must_past++;
          flag($sformatf(
                 "phase %0d pulse %0d to %0d %s past the limit, from %.2f A to %.2f A, limit crossed after %0d clocks",
                 p, pulse.rise, pulse.fall, pulse.truncated ? "cut" : "uncut", pulse.rise_current,
                 pulse.peak, crossing));
        end
      end
      env.mon.pulses.delete();
    endfunction

    // Clocks of a stretch, and the first clock in which the sequencer left RUN
    task run_clocks(int clocks, output int left_run, output real left_vout);
      left_run = -1;
      left_vout = 0.0;
      for (int k = 1; k <= clocks; k++) begin
        @(negedge vif.clk);
        if (left_run < 0 && sb.model.seq != SEQ_RUN) begin
          left_run = k;
          left_vout = env.plant.vout;
        end
        if (k % HARVEST_CLOCKS == 0 || k == clocks) harvest();
      end
    endtask

    // Capacity of the phases at the limit at Vout, from the specification's
    // continuous-conduction figure in peak mode
    function real capacity(real vout);
      real resistance = env.plant.dcr[0] + env.plant.rds_on;
      real period = real'(cfg.period) * TCLK;
      real diode = env.plant.vdiode * real'(cfg.dt_lh + cfg.dt_hl) * TCLK;
      real current = limit_amps;
      for (int k = 0; k < 40; k++) begin
        real a = vout + current * resistance;
        real b = env.plant.vin_nominal - a;
        current = limit_amps - (a * period + diode) * b / (env.plant.l0[0] * env.plant.vin_nominal) / 2.0;
      end
      return real'(num_phases) * current;
    endfunction

    // Faults since the last call; a fault other than a UVP that the capacity
    // predicts fails, and a tripped rail is started again at the light load
    task close_interval(string label, real load);
      bit [31:0] status, raw, log_status;
      real uvp_volts = vref - real'(cfg.uvp_th) * VERR_LSB;
      bit uvp_expected = capacity(uvp_volts) < load + uvp_volts * env.plant.gload;
      bit tripped;
      bit ok;
      read_status(status);
      tripped = status[ST_OVP] || status[ST_UVP] || status[ST_OCP] || status[ST_SAT_FAULT];
      if (tripped) begin
        note($sformatf(
             "%s: STATUS 0x%04h, capacity %.2f A at the UVP threshold %.3f V against %.2f A, UVP %s",
             label, status[15:0], capacity(uvp_volts), uvp_volts,
             load + uvp_volts * env.plant.gload, uvp_expected ? "expected" : "not expected"));
        check(!(status[ST_OVP] || status[ST_OCP] || status[ST_SAT_FAULT]),
              $sformatf("%s: protection other than UVP, STATUS 0x%04h", label, status[15:0]));
        check(!status[ST_UVP] || uvp_expected,
              $sformatf("%s: UVP with the rail's capacity above the load", label));
        regs.read("LOG_STATUS", log_status);
        for (int k = 0; k < int'(log_status[3:0]); k++) regs.read("FAULT_LOG", raw);
        regs.write("CTRL", 0);
        regs.write("STATUS", 32'hFFFF_FFFF);
        env.plant.iload = light;
        wait_clocks(2000);
        start_up(vref, env.plant.vout, 120000, ok);
        if (ok) wait_clocks(10000);
        env.mon.pulses.delete();
      end else regs.write("STATUS", 32'hFFFF_FFFF);
    endtask

    function string knee_text(ref int knees[8]);
      string text = "";
      for (int p = 0; p < num_phases; p++) text = {text, $sformatf(" %0d", knees[p])};
      return text;
    endfunction

    task read_knees(string label, output int knees[8]);
      for (int p = 0; p < num_phases; p++) begin
        bit [31:0] raw;
        regs.read_phase(p, PH_KNEE, raw);
        knees[p] = int'(raw[13:0]);
        check(knees[p] <= knee_bound, $sformatf(
              "%s: phase %0d learned KNEE %0d, above %0d", label, p, knees[p], knee_bound));
      end
    endtask

    task body();
      bit ok;
      int knees[8];
      int total_past = 0, total_pulses = 0, left_run;
      real left_vout;
      real lsb = isense_lsb(sample_width);
      real rise_per_clock, mean, vmin, vmax;
      string label;

      rail_defaults(12.0, vref, 112, 150e-9, recommended_set(12.0));
      cfg.peak_backstop = $test$plusargs("PEAK_BACKSTOP");
      knee_code = current_code(knee_amps, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = knee_amps;
      end
      env.adc.noise_lsb = 2;
      env.plant.iload = light;
      env.keep_history = 1;
      reset_dut();
      apply_settings();

      // The limit, the pre-check's late terms at J 28 (0.12 clocks for Vout
      // PG_WIN low in the window or just out of it, 0.02 for a falling rail)
      // on the unsaturated rise, and the learned knee after a confirmation two
      // samples past the knee on the saturated rise
      limit_amps = real'(knee_code - cfg.knee_margin) * lsb;
      rise_per_clock = (env.plant.vin_nominal - vref) * TCLK / env.plant.l0[0];
      late_amps = 0.14 * rise_per_clock;
      knee_bound = knee_code + int'($ceil(2.0 * SAMPLE_SPACING * env.plant.sat_ratio[0] *
                                          rise_per_clock / lsb));
      note($sformatf(
           "knee %0d (%.2f A), limit %.3f A, late bound %.3f A past the knee, KNEE bound %0d, PEAK_BACKSTOP %0d",
           knee_code, knee_amps, limit_amps, late_amps, knee_bound, cfg.peak_backstop));

      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      wait_clocks(10000);
      check_no_faults("before the steps");
      regs.write("STATUS", 32'hFFFF_FFFF);
      env.mon.clear_counts();
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();

      foreach (loads[k]) begin
        for (int half = 0; half < 2; half++) begin
          real load = half == 0 ? loads[k] : light;
          label = half == 0 ? $sformatf("%.0f A", loads[k]) : $sformatf("3 A after %.0f A", loads[k]);
          clear_figures();
          env.plant.iload = load;
          env.clear_window();
          run_clocks(STEP_CLOCKS, left_run, left_vout);
          mean = env.win_mean();
          vmin = env.win_min;
          read_knees(label, knees);
          note($sformatf(
               "%s: %0d pulses, %0d past the knee (%0d left to the slope tests, %0d of them late; %0d past the limit; %0d uncut), largest excess %.3f A, KNEE%s, Vout mean %.4f V, lowest %.4f V",
               label, pulses, past, slope_left, slope_late, must_past, uncut_saturated, excess,
               knee_text(knees), mean, vmin));
          if (left_run >= 0)
            note($sformatf("%s: the sequencer left RUN after %0d clocks, at %.4f V",
                           label, left_run, left_vout));
          total_past += must_past + slope_late;
          total_pulses += pulses;
          close_interval(label, load);
        end
      end
      note($sformatf("%0d pulses judged, %0d past their bound", total_pulses, total_past));
      check(errors == 0, $sformatf("%0d pulses past their bound", errors));
      check(total_pulses >= 5 * 2 * (STEP_CLOCKS / cfg.period) * (num_phases / 2),
            $sformatf("only %0d pulses judged", total_pulses));
    endtask
  endclass

  // Capacity at the limit at 12 V in, six phases and every knee at 7 A. The
  // constant load climbs in small steps until every pulse is cut and the rail
  // sags out of PG_WIN, and at PERIOD 1500 on until UVP trips. The total loads
  // at the exit and at the trip are held against the capacity formula with
  // the mean cut current seen. At PERIOD 112 the cut is the bare peak limit,
  // so no noise and KNEE_MARGIN 0, and a pre-check cut may come a clock early.
  class fg_test_capacity_limit extends fg_test_base;
    real vref = 0.75;
    real knee_amps = 7.0;
    real light = 3.0;
    int period = 1500;
    bit peak_mode;
    real first_load;
    real increment;
    int step_clocks;
    int step_limit;
    int steps_past_exit = 4;
    int settle_clocks = 30000;

    // Figures of the running step
    int pulses;
    int cut;
    real cut_sum;
    bit all_cut;

    function new(string name = "capacity_limit");
      super.new(name);
      void'($value$plusargs("PERIOD=%d", period));
      peak_mode = period == PERIOD_MIN;
      first_load = peak_mode ? 34.0 : 5.0;
      increment = peak_mode ? 0.025 : 0.1;
      step_clocks = peak_mode ? 2000 : 6000;
      step_limit = peak_mode ? 240 : 200;
      budget_clocks = 300000 + longint'(step_limit) * step_clocks;
    endfunction

    // Pulses that ended in the step, those cut and their current at the cut
    function void tally();
      int phase_pulses[8];
      int phase_cut[8];
      pulses = 0;
      cut = 0;
      cut_sum = 0.0;
      for (int p = 0; p < 8; p++) begin
        phase_pulses[p] = 0;
        phase_cut[p] = 0;
      end
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        pulses++;
        phase_pulses[pulse.phase]++;
        if (pulse.truncated) begin
          cut++;
          phase_cut[pulse.phase]++;
          cut_sum += pulse.peak;
        end
      end
      all_cut = 1;
      for (int p = 0; p < num_phases; p++)
        if (phase_pulses[p] == 0 || phase_cut[p] < phase_pulses[p]) all_cut = 0;
    endfunction

    // One step at the present load. Left is the clock of the step in which
    // the sequencer left RUN, or -1.
    task run_step(output int left);
      left = -1;
      env.clear_window();
      env.mon.pulses.delete();
      for (int k = 0; k < step_clocks && left < 0; k++) begin
        @(negedge vif.clk);
        if (sb.model.seq != SEQ_RUN) left = k;
      end
      tally();
    endtask

    task body();
      bit ok, tripped = 0;
      bit [31:0] status = 0;
      int knee_code, left;
      int saturated_step = -1, exit_step = -1;
      int window_cut = 0, after_pulses = 0, after_cut = 0;
      real pg_volts, uvp_volts, load, vout, rise;
      real window_sum = 0.0, mean_cut = 0.0;
      real exit_load = 0.0, exit_total = 0.0, trip_load = 0.0, trip_total = 0.0;
      real at_ref, at_exit, at_uvp, exit_low, exit_high;

      rail_defaults(12.0, vref, period, 150e-9, recommended_set(12.0));
      cfg.auto_phase = 0;
      knee_code = current_code(knee_amps, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = knee_amps;
      end
      if (peak_mode) begin
        cfg.knee_margin = 0;
        env.adc.noise_lsb = 0;
      end else env.adc.noise_lsb = BOARD_NOISE;
      env.plant.iload = light;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      wait_clocks(settle_clocks);
      check_regulation(vref, 0.010, 5000, "at the light load");
      check_no_faults("before the ramp");

      pg_volts = real'(cfg.pg_win) * VERR_LSB;
      uvp_volts = vref - real'(cfg.uvp_th) * VERR_LSB;

      // The step to the first load dips the rail, so it settles there before the ramp
      env.plant.iload = first_load;
      wait_clocks(settle_clocks);
      check_regulation(vref, pg_volts, 5000, $sformatf("at %.3f A", first_load));
      env.mon.keep_pulses = 1;

      // Load ramp. The mean cut current runs from the first step with every
      // pulse cut to the trip, or in peak mode to the PG_WIN exit. In peak mode
      // some on-times end a clock short of the limit until past the exit, so
      // the first step with every pulse cut may come after it, and then that
      // step alone gives the mean.
      for (int step = 0; step < step_limit; step++) begin
        load = first_load + real'(step) * increment;
        env.plant.iload = load;
        run_step(left);
        vout = env.win_mean();
        note($sformatf("%.3f A: Vout %.4f V, %0d pulses, %0d cut at %.3f A", load, vout, pulses,
                       cut, cut > 0 ? cut_sum / real'(cut) : 0.0));
        if (saturated_step < 0 && all_cut) saturated_step = step;
        if (saturated_step >= 0 &&
            !(peak_mode && exit_step >= 0 && step > exit_step && step > saturated_step)) begin
          window_sum += cut_sum;
          window_cut += cut;
        end

        // Trip and its cause
        if (left >= 0) begin
          tripped = 1;
          trip_load = load;
          trip_total = load + uvp_volts * env.plant.gload;
          read_status(status);
          note($sformatf("left RUN %0d clocks into the %.3f A step, Vout %.4f V, STATUS 0x%04h",
                         left, load, env.plant.vout, status[15:0]));
          break;
        end

        // The trip step is left out of the cut share, because its kill ends pulses uncut
        if (exit_step >= 0) begin
          after_pulses += pulses;
          after_cut += cut;
        end
        if (exit_step < 0 && vout < vref - pg_volts) begin
          exit_step = step;
          exit_load = load;
          exit_total = load + vout * env.plant.gload;
        end
        if (peak_mode && exit_step >= 0 && saturated_step >= 0 &&
            step >= exit_step + steps_past_exit)
          break;
      end
      if (window_cut > 0) mean_cut = window_sum / real'(window_cut);
      check(window_cut > 0, "no step with every pulse cut");
      check(exit_step >= 0, $sformatf("the mean Vout stayed within PG_WIN up to %.3f A", load));
      at_ref = limit_capacity(vref, mean_cut, knee_amps, num_phases);
      at_exit = limit_capacity(vref - pg_volts, mean_cut, knee_amps, num_phases);
      at_uvp = limit_capacity(uvp_volts, mean_cut, knee_amps, num_phases);

      // In peak mode the exit lies between the capacities of a cut one clock
      // early and a cut at the limit, and nothing trips
      if (peak_mode) begin
        rise = (env.plant.vin_nominal - vref) * TCLK / env.plant.l0[0];
        exit_low = limit_capacity(vref - pg_volts, knee_amps - rise, knee_amps, num_phases);
        exit_high = limit_capacity(vref - pg_volts, knee_amps, knee_amps, num_phases);
        note($sformatf(
             "mean cut %.3f A over %0d pulses, capacity %.2f A at %.2f V, PG_WIN exit at %.3f A (%.2f A in all, bounds %.2f to %.2f A), no UVP",
             mean_cut, window_cut, at_ref, vref, exit_load, exit_total, exit_low, exit_high));
        check(exit_step >= 0 && exit_total >= 0.98 * exit_low && exit_total <= 1.02 * exit_high,
              $sformatf("PG_WIN exit at %.2f A in all, expected %.2f to %.2f A", exit_total,
                        0.98 * exit_low, 1.02 * exit_high));
        check(!tripped, $sformatf("the sequencer left RUN at %.3f A, STATUS 0x%04h", trip_load,
                                  status[15:0]));
        check_no_faults("after the ramp");
        return;
      end

      // In slope mode the exit and the trip follow the formula at the mean cut
      note($sformatf(
           "mean cut %.3f A over %0d pulses, capacity %.2f A at %.2f V and %.2f A at %.3f V, PG_WIN exit at %.3f A (%.2f A in all, formula %.2f A), UVP at %.3f A (%.2f A in all), %0d of %0d pulses cut in between",
           mean_cut, window_cut, at_ref, vref, at_uvp, uvp_volts, exit_load, exit_total, at_exit,
           trip_load, trip_total, after_cut, after_pulses));
      check(tripped, $sformatf("no UVP up to %.3f A", load));
      check(!(status[ST_OVP] || status[ST_OCP] || status[ST_SAT_FAULT]),
            $sformatf("protection other than UVP, STATUS 0x%04h", status[15:0]));
      check(!tripped || status[ST_UVP],
            $sformatf("left RUN without UVP, STATUS 0x%04h", status[15:0]));
      check(tripped && trip_total >= 0.93 * at_uvp && trip_total <= 1.07 * at_uvp, $sformatf(
            "UVP at %.2f A in all, expected %.2f A +- 7%%", trip_total, at_uvp));
      check(exit_step >= 0 && exit_total >= 0.9 * at_exit && exit_total <= 1.1 * at_exit,
            $sformatf("PG_WIN exit at %.2f A in all, expected %.2f A +- 10%%", exit_total, at_exit));
      check(tripped && trip_total >= 0.9 * at_uvp, $sformatf(
            "UVP at %.2f A in all, under 90%% of the %.2f A capacity", trip_total, at_uvp));
      check(after_pulses > 0 && real'(after_cut) >= 0.95 * real'(after_pulses), $sformatf(
            "%0d of %0d pulses cut between the PG_WIN exit and the trip", after_cut, after_pulses));
    endtask
  endclass

  // The baseline correction across a park, at 12 V in and PERIOD 450 with
  // every INV_L 13 % low and BASE_SHIFT 5, so a phase's C climbs by one or
  // two a cycle for about forty cycles. The rail starts on the lower phases,
  // and the top three join one at a time so that each still learns when it
  // parks. The first leaves the mask and returns, the second parks when EN
  // is cleared and the rail restarts, and a UVP cuts the pulse of the third,
  // which returns after the hiccup. BASE must hold while the phase is parked
  // and move at its first start after the return, where the parked cycle
  // teaches.
  class fg_test_learn_after_park extends fg_test_base;
    real vref = 0.75;
    real load = 18.0;
    real step_load = 320.0;
    real inv_l_share = 0.87;
    int trace_starts = 12;
    int parked_periods = 6;
    int restart_clocks = 160000;

    function new(string name = "learn_after_park");
      super.new(name);
      budget_clocks = 800000;
    endfunction

    task read_base(int p, output int value);
      bit [31:0] raw;
      regs.read_phase(p, PH_BASE, raw);
      value = int'($signed(raw[15:0]));
    endtask

    // First rise of hs_on after the one at clock seen, or -1 at the timeout
    task next_rise(int p, longint seen, int timeout, output longint rise);
      longint stop = env.clock + timeout;
      rise = -1;
      while (env.clock < stop) begin
        if (env.mon.track[p].rise > seen) begin
          rise = env.mon.track[p].rise;
          return;
        end
        wait_clocks(1);
      end
    endtask

    // BASE once the start behind a rise has made its update
    task base_after(int p, longint rise, output int value);
      wait_until_clock(rise + 4);
      read_base(p, value);
    endtask

    task set_phase(int p, bit enabled);
      if (enabled) cfg.phase_en |= 1 << p;
      else cfg.phase_en &= ~(1 << p);
      regs.write("PHASE_CFG", cfg.word("PHASE_CFG"));
      regs.commit();
    endtask

    // BASE after each of the next starts. C must still move at the last
    // one, or the park that follows shows nothing.
    task trace(int p, int starts, inout longint rise, output int value);
      string text = "";
      int previous = 0;
      longint seen;
      for (int k = 0; k < starts; k++) begin
        next_rise(p, rise, 3 * cfg.period, seen);
        if (seen < 0) begin
          fail($sformatf("phase %0d did not start within %0d clocks", p, 3 * cfg.period));
          return;
        end
        rise = seen;
        previous = value;
        base_after(p, rise, value);
        text = {text, $sformatf(" %0d", value)};
      end
      note($sformatf("phase %0d BASE after each start:%s", p, text));
      check(starts > 1 && value != previous, $sformatf(
            "phase %0d: BASE settled at %0d before the park", p, value));
    endtask

    // BASE every period while parked, all equal to the value before the park.
    // The last cycle teaches only if its pulse reached the sample at n = 3.
    task hold_parked(int p, int learned, int periods, output int value);
      check(env.mon.track[p].post_blank >= 4, $sformatf(
            "phase %0d: the last pulse before the park had %0d post-blanking samples", p,
            env.mon.track[p].post_blank));
      for (int k = 0; k < periods; k++) begin
        wait_clocks(cfg.period);
        read_base(p, value);
        check(value == learned, $sformatf(
              "phase %0d: BASE %0d while parked, %0d before the park", p, value, learned));
        check(vif.hs_on[p] === 1'b0 && vif.ls_on[p] === 1'b0, $sformatf(
              "phase %0d: gates hs %b ls %b while parked", p, vif.hs_on[p], vif.ls_on[p]));
      end
    endtask

    // Back to RUN after a restart, then pgood and regulation
    task back_to_run(string when);
      int seen[$];
      bit reached;
      wait_state(SEQ_RUN, restart_clocks, seen, reached);
      check(reached, $sformatf("%s: no RUN, states %s", when, state_list(seen)));
      if (!reached) return;
      wait_clocks(20000);
      check(vif.pgood === 1'b1, {when, ": no pgood"});
      check_regulation(vref, 0.010, 5000, when);
    endtask

    task report_leg(string leg, int p, int learned, int held, int resumed);
      note($sformatf("%s, phase %0d: BASE %0d before the park, %0d parked, %0d after the return",
                     leg, p, learned, held, resumed));
      check(held == learned, $sformatf("%s, phase %0d: BASE went from %0d to %0d while parked",
                                        leg, p, learned, held));
      check(resumed != held, $sformatf(
            "%s, phase %0d: BASE stayed %0d at the first start after the return", leg, p, resumed));
    endtask

    // Leg 1: out of the mask for several periods and back
    task leave_mask(int p);
      longint rise, seen;
      int learned, held, resumed;
      set_phase(p, 1);
      rise = env.mon.track[p].rise;
      trace(p, trace_starts, rise, learned);

      // The mask drops the phase one frame after the activation, and the
      // starts until then still update BASE
      set_phase(p, 0);
      forever begin
        next_rise(p, rise, 2 * cfg.period, seen);
        if (seen < 0) break;
        rise = seen;
        base_after(p, rise, learned);
      end
      hold_parked(p, learned, parked_periods, held);

      set_phase(p, 1);
      next_rise(p, rise, 4 * cfg.period, seen);
      check(seen >= 0, $sformatf("phase %0d did not return to the mask", p));
      if (seen < 0) return;
      base_after(p, seen, resumed);
      report_leg("mask", p, learned, held, resumed);
      wait_clocks(10000);
      check_regulation(vref, 0.010, 5000, $sformatf("after phase %0d returned", p));
    endtask

    // Leg 2: EN cleared right after a start of the phase, then a restart
    task stop_rail(int p);
      longint rise, seen;
      int learned, held, resumed;
      set_phase(p, 1);
      rise = env.mon.track[p].rise;
      trace(p, trace_starts, rise, learned);
      regs.write("CTRL", 0);
      wait_clocks(2 * cfg.period);
      hold_parked(p, learned, parked_periods, held);

      enable_rail();
      next_rise(p, rise, restart_clocks, seen);
      check(seen >= 0, $sformatf("phase %0d did not start after EN was set again", p));
      if (seen < 0) return;
      base_after(p, seen, resumed);
      report_leg("EN", p, learned, held, resumed);
      back_to_run("after the restart");
      check_no_faults("after the restart");
    endtask

    // Leg 3: a load step far beyond the rail trips UVP while the phase is in
    // a pulse raised by the nonlinear path
    task cut_by_uvp(int p);
      longint rise, seen, start, fall;
      int learned, held, resumed;
      bit [31:0] raw;
      set_phase(p, 1);
      rise = env.mon.track[p].rise;
      trace(p, trace_starts, rise, learned);

      // The first error sample after the step comes eight clocks before the
      // phase's next start, so the start takes the nonlinear command, and the
      // fourth comes after the sample at n = 3 of that pulse. The sample is
      // placed by hand, because the board's gap of 16 to 20 clocks leaves
      // that window empty in most periods.
      start = rise - 1 - cfg.dt_lh + cfg.period;
      wait_until_clock(start - 30);
      env.eadc.next_valid = start - 8;
      wait_until_clock(start - 11);
      env.plant.iload = step_load;
      next_rise(p, rise, 2 * cfg.period, seen);
      check(seen == start + 1 + cfg.dt_lh, $sformatf(
            "phase %0d rose at clock %0d, expected %0d", p, seen, start + 1 + cfg.dt_lh));
      if (seen < 0) return;
      rise = seen;
      base_after(p, rise, learned);

      // The kill ends the pulse with every low side off
      while (vif.hs_on[p] === 1'b1 && env.clock < rise + cfg.period) wait_clocks(1);
      fall = env.clock;
      wait_clocks(2);
      env.plant.iload = load;
      note($sformatf("phase %0d: pulse from clock %0d cut at %0d, gates hs %b ls %b", p, rise,
                     fall, vif.hs_on, vif.ls_on));
      check(vif.hs_on === '0 && vif.ls_on === '0, $sformatf(
            "phase %0d: the pulse ended at clock %0d without a cutting kill", p, fall));
      check(fall - rise > 36, $sformatf(
            "phase %0d: the kill came %0d clocks into the pulse, before the sample at n = 3", p,
            fall - rise));
      read_status(raw);
      check(raw[ST_UVP] && !raw[ST_OVP] && !raw[ST_OCP] && !raw[ST_SAT_FAULT], $sformatf(
            "STATUS 0x%04h after the step, expected UVP alone", raw[15:0]));
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_FAULT_WAIT, $sformatf("STATE %0d after the UVP", raw[2:0]));

      // Parked through the whole wait and the pre-bias ramp. No start comes
      // within PRELOAD_LAT of soft start, so the read before the state shows
      // SOFT_START is still a parked one.
      hold_parked(p, learned, parked_periods, held);
      do begin
        hold_parked(p, learned, 1, held);
        regs.read("STATE", raw);
      end while (raw[2:0] == SEQ_FAULT_WAIT || raw[2:0] == SEQ_PREBIAS);

      next_rise(p, rise, restart_clocks, seen);
      check(seen >= 0, $sformatf("phase %0d did not start after the hiccup", p));
      if (seen < 0) return;
      base_after(p, seen, resumed);
      report_leg("UVP", p, learned, held, resumed);
      back_to_run("after the hiccup");

      regs.read("FAULT_LOG", raw);
      check(raw[31:28] == CAUSE_UVP, $sformatf("first log entry 0x%08h, expected a UVP", raw));
      regs.read("FAULT_LOG", raw);
      check(raw == 0, $sformatf("second log entry 0x%08h after the hiccup", raw));
    endtask

    task body();
      bit ok;
      int first;
      // The rail starts below the top three phases, and one phase alone does
      // not hold the load within the regulation band
      if (num_phases < 5) begin
        fail("the test needs five phases or more, and this build has fewer");
        return;
      end
      rail_defaults(12.0, vref, 450, 150e-9, recommended_set(12.0));
      cfg.auto_phase = 0;
      cfg.base_shift = 5;

      // The rounding of a linear ramp leaves Q at -1, 0 or 1, and Q = 1 passes
      // the curvature test at the reset CURV_MIN, so about one cycle in four
      // would not teach. CURV_MIN 0x08 needs Q = 2, and every cycle teaches.
      cfg.curv_min = 'h08;
      env.adc.noise_lsb = 0;
      for (int p = 0; p < num_phases; p++) begin
        cfg.inv_l[p] = round_real(inv_l_share * real'(inv_l_code(150e-9, sample_width)));
        env.plant.isat_nominal[p] = 100.0;
      end

      // The top three phases join later, one for each leg
      first = num_phases - 3;
      cfg.phase_en = (1 << first) - 1;
      env.plant.iload = load;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      wait_clocks(20000);
      check_regulation(vref, 0.010, 5000, "before the legs");
      check_no_faults("before the legs");

      leave_mask(first);
      stop_rail(first + 1);
      cut_by_uvp(first + 2);
    endtask
  endclass

  // A lightly loaded rail at 12 V in and PERIOD 1500, where every phase's ramp
  // starts several amps under the -3.2 A floor of the sense range. Phase 0's
  // INV_L is 12 % low, so its real slope lies 14 % above its expected one,
  // more than RATIO and the margin allow, and BASE_BOUND holds its correction
  // at zero until the rail runs. From then on the correction must learn from
  // the ramp above the floor, after which no cycle may be cut, because the
  // plant has no knee, and every phase must carry its share.
  class fg_test_floor_ramp extends fg_test_base;
    real vref = 0.75;
    real inv_l_share = 0.88;
    int learn_clocks = 300000;
    int measure_clocks = 300000;

    function new(string name = "floor_ramp");
      super.new(name);
      budget_clocks = 300000 + longint'(learn_clocks) + longint'(measure_clocks);
    endfunction

    task body();
      bit ok;
      int bound;
      real mean, low, high, valley;
      int cut, pulses, floor_pulses;
      bit [31:0] raw;

      rail_defaults(12.0, vref, 1500, 150e-9, recommended_set(12.0));
      cfg.auto_phase = 0;
      cfg.inv_l[0] = round_real(inv_l_share * real'(cfg.inv_l[0]));
      bound = cfg.base_bound;
      cfg.base_bound = 0;
      env.plant.iload = 0.0;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;

      // The correction may learn from here on
      cfg.base_bound = bound;
      apply_settings();
      wait_clocks(learn_clocks);
      regs.read_phase(0, PH_BASE, raw);
      note($sformatf("phase 0 BASE %0d after %0d clocks of learning", $signed(raw[15:0]),
                     learn_clocks));

      // Measure
      env.mon.clear_counts();
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      env.clear_window();
      wait_clocks(measure_clocks);
      cut = 0;
      pulses = 0;
      floor_pulses = 0;
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        pulses++;
        if (pulse.truncated) cut++;
        if (pulse.rise_current < -3.2) floor_pulses++;
      end
      mean = 0.0;
      low = 1.0e9;
      high = -1.0e9;
      valley = 1.0e9;
      for (int p = 0; p < num_phases; p++) begin
        real m = env.phase_mean(p);
        mean += m / real'(num_phases);
        if (m < low) low = m;
        if (m > high) high = m;
        if (env.il_min[p] < valley) valley = env.il_min[p];
      end
      note($sformatf(
           "%0d pulses, %0d cut, %0d starting under the sense floor, phase means %.2f to %.2f A (mean %.2f A), lowest current %.2f A",
           pulses, cut, floor_pulses, low, high, mean, valley));
      check(pulses >= 1000 && floor_pulses >= pulses / 2, $sformatf(
            "only %0d of %0d pulses started under the sense floor", floor_pulses, pulses));
      check(cut == 0, $sformatf("%0d of %0d pulses cut with no knee in the plant", cut, pulses));
      check(high - low < 2.0, $sformatf("phase means spread from %.2f to %.2f A", low, high));
      check_regulation(vref, 0.010, 5000, "at the end");
      check_no_faults("at the end");
    endtask
  endclass

  // False truncations of a regulating rail with no knee in its plant, at the
  // recommended settings: 0.75 V from +CLEAN_VIN (5.0 V unless given) at
  // +PERIOD (1500 unless given), every built phase in the mask, inductors and
  // resistances spread 20 % with each INV_L matched to its own inductor, the
  // board's sense noise, and a constant 30 % load. The sense floor lies at
  // -8 A, under every valley, so the ramps start above it. After the rail has
  // settled, every cut pulse is a false truncation, and at most 0.1 % of the
  // pulses may be cut. The run is read in blocks of eight periods, which give
  // the worst spread of the phase currents over eight cycles and the range of
  // each phase's correction.
  class fg_test_clean_cut extends fg_test_base;
    real vref = 0.75;
    real vin = 5.0;
    real floor_amps = 8.0;
    real share_amps = 10.0;
    real spread = 0.2;
    real inv_l_share = 1.0;
    int period = 1500;
    int settle_clocks = 100000;
    int measure_clocks = 2000000;

    function new(string name = "clean_cut");
      super.new(name);
      void'($value$plusargs("PERIOD=%d", period));
      void'($value$plusargs("CLEAN_VIN=%f", vin));
      void'($value$plusargs("SPREAD=%f", spread));
      void'($value$plusargs("INV_L_SHARE=%f", inv_l_share));
      budget_clocks = 300000 + longint'(settle_clocks) + longint'(measure_clocks);
    endfunction

    task body();
      bit ok;
      int block, blocks;
      int pulses, cut, shown;
      int base_low[8];
      int base_high[8];
      real unbalance, worst_unbalance, mean, l_max;
      longint worst_clock;
      bit [31:0] raw;

      rail_defaults(vin, vref, period, 150e-9, recommended_set(vin));
      cfg.auto_phase = 0;
      env.adc.noise_lsb = BOARD_NOISE;
      env.plant.spread(spread);
      l_max = 0.0;
      for (int p = 0; p < num_phases; p++) if (env.plant.l0[p] > l_max) l_max = env.plant.l0[p];
      detection_scale(vref, l_max);
      env.adc.zero_code = current_code(floor_amps, sample_width);
      env.mon.sense_top = isense_lsb(sample_width) *
          (real'((1 << sample_width) - 1 - env.adc.zero_code) - 0.5);
      for (int p = 0; p < num_phases; p++) begin
        cfg.offset[p] = env.adc.zero_code;
        cfg.inv_l[p] = round_real(inv_l_share * real'(inv_l_code(env.plant.l0[p], sample_width)));
        cfg.knee_init[p] = cur_max(sample_width);
        env.plant.isat_nominal[p] = 100.0;
        base_low[p] = 32767;
        base_high[p] = -32768;
      end
      env.plant.iload = 0.3 * share_amps * real'(num_phases);
      env.plant.gload = 1.0;
      note($sformatf(
           "Vin %.2f V, PERIOD %0d, load %.2f A and 1 S, RATIO 0x%02h, SLOPE_MARGIN 0x%02h, FIT %0d, PERSIST %0d, BASE_SHIFT %0d, BASE_BOUND 0x%04h, KNEE_MARGIN %0d",
           vin, period, env.plant.iload, cfg.ratio, cfg.slope_margin, cfg.fit, cfg.persist,
           cfg.base_shift, cfg.base_bound, cfg.knee_margin < BOARD_NOISE ? BOARD_NOISE
           : cfg.knee_margin));
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 200000, ok);
      if (!ok) return;
      wait_clocks(settle_clocks);
      check_regulation(vref, 0.010, 5000, "settled");
      check_no_faults("settled");

      env.mon.clear_counts();
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      blocks = measure_clocks / (8 * period);
      worst_unbalance = 0.0;
      worst_clock = 0;
      shown = 0;
      for (block = 0; block < blocks; block++) begin
        env.clear_window();
        wait_clocks(8 * period);
        unbalance = phase_spread(env, (1 << num_phases) - 1, mean);
        for (int p = 0; p < num_phases; p++) begin
          regs.read_phase(p, PH_BASE, raw);
          if ($signed(raw[15:0]) < base_low[p]) base_low[p] = $signed(raw[15:0]);
          if ($signed(raw[15:0]) > base_high[p]) base_high[p] = $signed(raw[15:0]);
        end
        if (unbalance > worst_unbalance) begin
          worst_unbalance = unbalance;
          worst_clock = env.clock;
        end
        foreach (env.mon.pulses[k]) begin
          fg_pulse_t pulse = env.mon.pulses[k];
          if (pulse.truncated && shown < 5) begin
            shown++;
            note($sformatf("cut without a knee: %s request, phase %0d rise %0d width %0d, peak %.2f A",
                           pulse.cut.name(), pulse.phase, pulse.rise, pulse.width, pulse.peak));
          end
        end
        env.mon.pulses.delete();
      end
      pulses = env.mon.total(env.mon.n_pulses);
      cut = env.mon.total(env.mon.n_truncated);
      for (int p = 0; p < num_phases; p++)
        note($sformatf("phase %0d: L %.1f nH, INV_L %0d, %0d pulses, %0d cut, BASE %0d to %0d",
                       p, 1.0e9 * env.plant.l0[p], cfg.inv_l[p], env.mon.n_pulses[p],
                       env.mon.n_truncated[p], base_low[p], base_high[p]));
      note($sformatf(
           "%0d pulses, %0d cut (%.3f%%), worst spread of the phase currents over eight cycles %.2f%% (clock %0d)",
           pulses, cut, pulses > 0 ? 100.0 * real'(cut) / real'(pulses) : 0.0,
           100.0 * worst_unbalance, worst_clock));
      check(pulses >= num_phases * (measure_clocks / period) * 9 / 10, $sformatf(
            "only %0d pulses in %0d clocks", pulses, measure_clocks));
      check(real'(cut) <= 0.001 * real'(pulses), $sformatf(
            "false truncations %.3f%% (%0d of %0d pulses), limit 0.1%%",
            pulses > 0 ? 100.0 * real'(cut) / real'(pulses) : 0.0, cut, pulses));
      check_regulation(vref, 0.010, 5000, "at the end");
      check_no_faults("at the end");
    endtask
  endclass

  function automatic fg_test_base create_detect_test(string name);
    case (name)
      "precheck_band": begin
        fg_test_precheck_band t = new();
        return t;
      end
      "capacity_limit": begin
        fg_test_capacity_limit t = new();
        return t;
      end
      "learn_after_park": begin
        fg_test_learn_after_park t = new();
        return t;
      end
      "floor_ramp": begin
        fg_test_floor_ramp t = new();
        return t;
      end
      "clean_cut": begin
        fg_test_clean_cut t = new();
        return t;
      end
      "overload_4m": begin
        fg_test_overload_4m t = new();
        return t;
      end
      "precheck_before_pulse": begin
        fg_test_precheck_before_pulse t = new();
        return t;
      end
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
      "precheck_commit": begin
        fg_test_precheck_commit t = new();
        return t;
      end
      "precheck_stale": begin
        fg_test_precheck_stale t = new();
        return t;
      end
      "precheck_position": begin
        fg_test_precheck_position t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
