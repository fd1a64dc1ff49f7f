// Phase management and current balance tests, included in fg_tb_pkg

  // Current balance with inductors and power stages spread +-20%: every phase
  // within 5% of the mean, 200 switching cycles after a step to 40% load
  class fg_test_balance extends fg_test_base;
    function new(string name = "balance");
      super.new(name);
      budget_clocks = 330000;
    endfunction

    // Largest deviation from the mean of the phase means, as a fraction
    function real spread_of(output real mean);
      real worst = 0.0;
      mean = 0.0;
      for (int p = 0; p < num_phases; p++) mean += env.phase_mean(p);
      mean /= real'(num_phases);
      for (int p = 0; p < num_phases; p++) begin
        real deviation = (env.phase_mean(p) - mean) / mean;
        if (deviation < 0.0) deviation = -deviation;
        if (deviation > worst) worst = deviation;
      end
      return worst;
    endfunction

    task body();
      bit ok;
      real mean, vmin, vmax, total, worst;
      real   avg_tolerance;
      string text;
      // Two sense LSBs for the floor of the readout and the sampled ripple
      avg_tolerance = 2.0 * isense_lsb(sample_width) + 0.05;
      if (num_phases < 2) begin
        fail("the test needs two phases or more, and this build has fewer");
        return;
      end
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      env.plant.spread(0.2, 1);
      env.plant.iload = 0.1 * 10.0 * real'(num_phases);
      reset_dut();
      apply_settings();
      start_up(0.75, 0.3, 100000, ok);
      if (!ok) return;

      // Without balancing the spread shows
      env.plant.iload = 0.4 * 10.0 * real'(num_phases);
      wait_clocks(60000);
      measure_vout(18000, mean, vmin, vmax);
      worst = spread_of(total);
      note($sformatf("balance off: worst phase %.1f%% from the mean of %.2f A", 100.0 * worst, total
           ));

      // Balance on, then a step from 10% to 40% load. The phase averages are
      // taken over whole cycles, so a short average (2^2 cycles) carries no ripple.
      cfg.bal_en = 1;
      cfg.bal_gain = 32;
      cfg.avg_shift = 2;
      cfg.trim_max = 1023;
      void'($value$plusargs("BAL_GAIN=%d", cfg.bal_gain));
      void'($value$plusargs("AVG_SHIFT=%d", cfg.avg_shift));
      apply_settings();
      env.avg_shift   = cfg.avg_shift;
      env.plant.iload = 0.1 * 10.0 * real'(num_phases);
      wait_clocks(40000);
      env.plant.iload = 0.4 * 10.0 * real'(num_phases);
      wait_clocks(200 * 450);
      measure_vout(40 * 450, mean, vmin, vmax);
      worst = spread_of(total);
      text  = "";
      for (int p = 0; p < num_phases; p++) text = {text, $sformatf(" %.3f", env.phase_mean(p))};
      note($sformatf(
           "balance on, 200 cycles after the step: phase means%s A, worst %.1f%%",
           text,
           100.0 * worst
           ));
      // The AVG field against the plant's own cycle means, averaged alike
      for (int p = 0; p < num_phases; p++) begin
        bit [31:0] raw;
        real reading, truth;
        regs.read_phase(p, PH_AVG_TRIM, raw);
        truth   = env.cycle_average[p];
        reading = real'($signed(raw[13:0])) * isense_lsb(sample_width);
        note($sformatf(
             "phase %0d: plant mean %.3f A, cycle average %.3f A, AVG %.3f A, trim %0d",
             p,
             env.phase_mean(
                 p
             ),
             truth,
             reading,
             $signed(
                 raw[27:16]
             )
             ));
        check(reading - truth <= avg_tolerance && truth - reading <= avg_tolerance, $sformatf(
              "phase %0d AVG reads %.3f A, plant cycle average %.3f A", p, reading, truth));
      end
      check(worst <= 0.05, $sformatf("phase current %.1f%% from the mean, limit 5%%", 100.0 * worst
            ));
      check_no_faults("end of run");
    endtask
  endclass

  // Phase tests whose plant never saturates. The inductors are spread against
  // one nominal INV_L, so we keep the slope test from confirming (largest RATIO
  // and CURV_MIN) to avoid a false cut disturbing the balance or the duty.
  class fg_phase_test extends fg_test_base;
    function new(string name);
      super.new(name);
    endfunction

    // +DETECT leaves the detector at its reset thresholds
    function void quiet_detector();
      if ($test$plusargs("DETECT")) return;
      cfg.ratio = 'hFF;
      cfg.curv_min = 'hFF;
      cfg.peak_backstop = 0;
    endfunction
  endclass

  //--------------------------------------------------------------------------
  // Power-stage plant against a hand calculation
  //--------------------------------------------------------------------------

  // The plant is driven by a gate pattern of our own at a fixed on-time, with a
  // resistive load so that it has a DC operating point. One phase's on-time is
  // stepped by one clock. Its current moves against the others by
  // Vin * dTon / PERIOD / R with the time constant L / R, where R is the
  // inductor's DCR plus the stage resistance.
  class fg_test_plant_step extends fg_test_base;
    real amps_per_phase = 12.0;

    function new(string name = "plant_step");
      super.new(name);
      budget_clocks = 20000;
    endfunction

    function real path_resistance(fg_plant plant, int p);
      return plant.dcr[p] + plant.rds_on * plant.rds_scale[p];
    endfunction

    // Gate pattern of one phase at position pos of its cycle
    function void gates(int pos, int ton, output bit high, output bit low);
      high = pos > cfg.dt_lh && pos <= cfg.dt_lh + ton;
      low  = pos > cfg.dt_lh + ton + cfg.dt_hl;
    endfunction

    // Whole cycles of phase 0, with the mean current of every phase and the
    // mean output voltage per cycle
    function void run_cycles(fg_plant plant, int period, int ton[8], int cycles,
                             ref real means[$][8], ref real vouts[$]);
      for (int c = 0; c < cycles; c++) begin
        real sum[8];
        real vsum = 0.0;
        foreach (sum[p]) sum[p] = 0.0;
        for (int t = 0; t < period; t++) begin
          logic [7:0] hs = '0, ls = '0;
          for (int p = 0; p < plant.num_phases; p++) begin
            int pos = (t - offset_of(p, period, plant.num_phases) + period) % period;
            bit high, low;
            gates(pos, ton[p], high, low);
            hs[p] = high;
            ls[p] = low;
          end
          plant.step(hs, ls);
          for (int p = 0; p < plant.num_phases; p++) sum[p] += plant.il[p];
          vsum += plant.vout;
        end
        for (int p = 0; p < 8; p++) sum[p] /= real'(period);
        means.push_back(sum);
        vouts.push_back(vsum / real'(period));
      end
    endfunction

    function fg_plant new_plant(real vin, int period, int phases, output int ton);
      fg_plant plant = new(phases);
      plant.vin_nominal = vin;
      plant.gload = real'(phases) * amps_per_phase / 0.75;
      ton = round_real(real'(period) * 0.8 / vin);
      return plant;
    endfunction

    // Equal phases: the difference between phase 0 and the mean of the others
    // rises to A = Vin / (PERIOD * R) per clock of step, with r(n) = 1 - d(n) / A
    // falling by exp(-T / tau) per cycle
    function void equal_phases(int period);
      fg_plant plant;
      int ton, base, phases = 6;
      int tons[8];
      real means[$][8];
      real vouts[$];
      real settled, after, expected, tau_expected, tau_seen, resistance, cycle_time;
      real diff[$];
      int n1 = 1, n2 = -1;

      plant = new_plant(12.0, period, phases, ton);
      foreach (tons[p]) tons[p] = ton;
      cycle_time = real'(period) * TCLK;
      run_cycles(plant, period, tons, 40 + 400000 / period, means, vouts);
      base = means.size();
      tons[0] = ton + 1;
      run_cycles(plant, period, tons, 10 * 20000 / period + 20, means, vouts);
      foreach (means[k]) begin
        real others = 0.0;
        for (int p = 1; p < phases; p++) others += means[k][p];
        diff.push_back(means[k][0] - others / real'(phases - 1));
      end

      resistance = path_resistance(plant, 0);
      expected = plant.vin_nominal / (real'(period) * resistance);
      tau_expected = plant.l0[0] / resistance;
      settled = diff[base-1];
      after = diff[$];
      for (int k = base + n1; k < diff.size(); k++) begin
        if (1.0 - (diff[k] - settled) / (after - settled) < 0.1) begin
          n2 = k - base;
          break;
        end
      end
      if (n2 <= n1) begin
        fail($sformatf("PERIOD %0d: no settling seen in the differential current", period));
        return;
      end
      tau_seen = cycle_time * real'(n2 - n1) / $ln(
          (1.0 - (diff[base+n1] - settled) / (after - settled)) /
          (1.0 - (diff[base+n2] - settled) / (after - settled)));
      note($sformatf(
           "PERIOD %0d, on-time %0d to %0d: step %.3f A against %.3f A by hand, tau %.2f us against %.2f us",
           period,
           ton,
           ton + 1,
           after - settled,
           expected,
           1.0e6 * tau_seen,
           1.0e6 * tau_expected
           ));
      check(after - settled > 0.98 * expected && after - settled < 1.02 * expected, $sformatf(
            "PERIOD %0d: differential step %.3f A, hand figure %.3f A", period, after - settled,
            expected));
      check(tau_seen > 0.97 * tau_expected && tau_seen < 1.03 * tau_expected, $sformatf(
            "PERIOD %0d: time constant %.2f us, hand figure %.2f us", period, 1.0e6 * tau_seen,
            1.0e6 * tau_expected));
    endfunction

    // Spread phases: every phase moves by (Vin dTon / PERIOD - dVout) / R of its own
    function void spread_phases(int period);
      fg_plant plant;
      int ton, base, phases = 6, stepped;
      int tons[8];
      real means[$][8];
      real vouts[$];
      real scale, dvout;

      plant = new_plant(12.0, period, phases, ton);
      plant.spread(0.2, 1);
      stepped = $urandom_range(phases - 1, 0);
      foreach (tons[p]) tons[p] = ton;
      run_cycles(plant, period, tons, 40 + 400000 / period, means, vouts);
      base = means.size();
      tons[stepped] = ton + 1;
      run_cycles(plant, period, tons, 12 * 24000 / period + 20, means, vouts);
      dvout = vouts[$] - vouts[base-1];
      scale = plant.vin_nominal / (real'(period) * path_resistance(plant, stepped));
      for (int p = 0; p < phases; p++) begin
        real seen = means[$][p] - means[base-1][p];
        real expected = -dvout / path_resistance(plant, p);
        if (p == stepped) expected += plant.vin_nominal / (real'(period) * path_resistance(plant, p));
        note($sformatf(
             "PERIOD %0d spread, phase %0d%s: L %.1f nH, R %.2f mOhm, moved %.3f A, by hand %.3f A",
             period,
             p,
             p == stepped ? " stepped" : "",
             1.0e9 * plant.l0[p],
             1.0e3 * path_resistance(plant, p),
             seen,
             expected
             ));
        check(seen - expected < 0.02 * scale && expected - seen < 0.02 * scale, $sformatf(
              "PERIOD %0d spread: phase %0d moved %.3f A, hand figure %.3f A", period, p, seen,
              expected));
      end
    endfunction

    task body();
      int periods[3] = '{1500, 450, 112};
      reset_dut();
      foreach (periods[k]) begin
        equal_phases(periods[k]);
        spread_phases(periods[k]);
      end
      wait_clocks(100);
    endtask
  endclass

  //--------------------------------------------------------------------------
  // Duty resolution at the ports
  //--------------------------------------------------------------------------

  // A loop that only holds its preload gives a constant command D, so every
  // window of 16 consecutive on-times of a phase must average D * PERIOD / 65536
  // clocks within 1/16 clock. Periods from 112 to 1500 are swept by commit.
  class fg_test_duty_res extends fg_phase_test;
    real worst_counts;
    int windows;

    function new(string name = "duty_res");
      super.new(name);
      budget_clocks = 1600000;
    endfunction

    task hold_rail(real vin, real vout);
      bit ok;
      rail_defaults(vin, vout, 450, 150e-9, "vin12");
      for (int k = 0; k < 6; k++) begin
        cfg.coef_a[k] = (k == 3) ? 1 << 22 : 0;
        cfg.coef_b[k] = cfg.coef_a[k];
      end
      cfg.ovp_th = 255;
      cfg.uvp_th = 255;
      cfg.vdeb = 8;

      // The held command alone sets every on-time: no trim, no nonlinear term,
      // no brake and a fixed mask
      cfg.bal_en = 0;
      cfg.nl_en = 0;
      cfg.release_th = 0;
      cfg.auto_phase = 0;
      quiet_detector();
      env.plant.iload = 0.0;
      env.plant.gload = 2.0;
      reset_dut();
      apply_settings();
      start_up(vout, vout, 200000, ok);
    endtask

    task measure(int period, real vin);
      bit [31:0] duty_before, duty_after;
      real exact;
      int pulses = 40;

      cfg.period = period;
      cfg.max_on = period;
      apply_settings();
      wait_clocks(3 * period);
      regs.read("DUTY", duty_before);
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      wait_clocks(pulses * period);
      env.mon.keep_pulses = 0;
      regs.read("DUTY", duty_after);
      check(duty_before == duty_after, $sformatf(
            "PERIOD %0d: command moved from 0x%04h to 0x%04h", period, duty_before[15:0],
            duty_after[15:0]));
      exact = real'(duty_before[15:0]) * real'(period) / 65536.0;

      for (int p = 0; p < num_phases; p++) begin
        int widths[$];
        int phase_windows = 0;
        real phase_worst = 0.0;
        foreach (env.mon.pulses[k]) if (env.mon.pulses[k].phase == p) widths.push_back(env.mon.pulses[k].width);
        for (int first = 0; first + 16 <= widths.size(); first++) begin
          int sum = 0;
          real error;
          for (int k = first; k < first + 16; k++) sum += widths[k];
          error = real'(sum) / 16.0 - exact;
          if (error < 0.0) error = -error;
          if (error > phase_worst) phase_worst = error;
          phase_windows++;
        end
        windows += phase_windows;
        if (phase_worst > worst_counts) worst_counts = phase_worst;
        check(phase_windows >= pulses - 20, $sformatf(
              "Vin %.0f V, PERIOD %0d, phase %0d: only %0d windows of 16 pulses", vin, period, p,
              phase_windows));
        check(phase_worst <= 1.0 / 16.0, $sformatf(
              "Vin %.0f V, PERIOD %0d, phase %0d: 16-cycle mean off the command by %.4f clocks",
              vin, period, p, phase_worst));
      end
      note($sformatf("Vin %.0f V, PERIOD %0d: command 0x%04h, %.4f clocks exact", vin, period,
                     duty_before[15:0], exact));
    endtask

    task body();
      real vins[2] = '{12.0, 5.0};
      real vouts[2] = '{0.75, 0.9};
      int periods[$] = '{112, 127, 200, 333, 450, 700, 1024, 1499, 1500};
      periods.push_back($urandom_range(1499, 113));
      periods.push_back($urandom_range(1499, 113));
      foreach (vins[r]) begin
        hold_rail(vins[r], vouts[r]);
        if (failed) return;
        foreach (periods[k]) measure(periods[k], vins[r]);
        check_no_faults($sformatf("end of the %.0f V rail", vins[r]));
      end
      note($sformatf("%0d windows of 16 cycles, worst mean %.4f clocks from the command, limit 0.0625",
                     windows, worst_counts));
    endtask
  endclass

  //--------------------------------------------------------------------------
  // Balance after load steps across the switching range
  //--------------------------------------------------------------------------

  // Balance register setting shared by every balance case, from the
  // specification's rule: the gains of the reference design (255 and 200 at
  // 50 mA per current LSB and 5 mV per Vin code, 150 nH) scale with the current
  // LSB over the Vin LSB, and BAL_SHIFT takes what does not fit in eight bits.
  // At 25 mA per LSB that is 128 and 100.
  function automatic void balance_setting(fg_settings cfg, int sample_width);
    real scale = (isense_lsb(sample_width) / VIN_LSB) / 10.0;
    real gain = 255.0 * scale;
    real ki = 200.0 * scale;
    int shift = 0;
    while (gain > 255.5 && shift < 3) begin
      gain  = gain / 2.0;
      ki    = ki / 2.0;
      shift = shift + 1;
    end
    cfg.bal_en = 1;
    cfg.bal_gain = clamp_int(round_real(gain), 1, 255);
    cfg.bal_ki = clamp_int(round_real(ki), 0, 255);
    cfg.bal_shift = shift;
    cfg.trim_max = 1023;
  endfunction

  // Largest deviation of a phase mean from the mean of the active phases
  function automatic real phase_spread(fg_env env, int mask, output real mean);
    real worst = 0.0;
    int count = 0;
    mean = 0.0;
    for (int p = 0; p < env.num_phases; p++)
    if (mask[p]) begin
      mean += env.phase_mean(p);
      count++;
    end
    if (count == 0) return 0.0;
    mean /= real'(count);
    for (int p = 0; p < env.num_phases; p++)
    if (mask[p]) begin
      real deviation = (env.phase_mean(p) - mean) / mean;
      if (deviation < 0.0) deviation = -deviation;
      if (deviation > worst) worst = deviation;
    end
    return worst;
  endfunction

  // Inductors and power stages spread +-20% at 12 V to 0.75 V, 10 A per phase
  // rated. For each of 300 kHz, 1 MHz and 4 MHz the load steps from 10% to 40%
  // and from 30% to 80%, each after 200 cycles at the lower load, and every
  // phase mean over the 40 cycles that follow the first 200 after the step must
  // lie within 5% of the mean of the phases. +BAL_LIGHT steps from 10% to the
  // lowest load of the target, 30%, instead.
  class fg_test_balance_step extends fg_phase_test;
    real rating = 10.0;
    int settle_cycles = 200;
    int measure_cycles = 40;

    function new(string name = "balance_step");
      super.new(name);
      budget_clocks = 2500000;
    endfunction

    task load_step(int period, real low, real high);
      real mean, vmin, vmax, total, worst;
      string text = "";
      bit [31:0] raw;

      env.plant.iload = low * rating * real'(num_phases);
      wait_clocks(settle_cycles * period);
      env.plant.iload = high * rating * real'(num_phases);
      wait_clocks(200 * period);
      measure_vout(measure_cycles * period, mean, vmin, vmax);
      worst = phase_spread(env, (1 << num_phases) - 1, total);
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_AVG_TRIM, raw);
        text = {text, $sformatf(" %.3f/%0d", env.phase_mean(p), $signed(raw[27:16]))};
      end
      note($sformatf(
           "PERIOD %0d, load %0d%% to %0d%%: worst phase %.2f%% from the mean of %.3f A, Vout %.4f V; mean A/trim%s",
           period,
           round_real(100.0 * low),
           round_real(100.0 * high),
           100.0 * worst,
           total,
           mean,
           text
           ));
      check(total > 0.9 * high * rating && total < 1.1 * high * rating, $sformatf(
            "PERIOD %0d, load %0d%% to %0d%%: mean phase current %.3f A against a load of %.3f A",
            period, round_real(100.0 * low), round_real(100.0 * high), total, high * rating));
      check(worst <= 0.05, $sformatf(
            "PERIOD %0d, load %0d%% to %0d%%: phase mean %.2f%% from the mean, limit 5%%", period,
            round_real(100.0 * low), round_real(100.0 * high), 100.0 * worst));
    endtask

    task body();
      bit ok;
      int periods[3] = '{1500, 450, 112};
      if (num_phases < 2) begin
        fail("the test needs two phases or more, and this build has fewer");
        return;
      end
      rail_defaults(12.0, 0.75, periods[0], 150e-9, "vin12");
      balance_setting(cfg, sample_width);
      quiet_detector();

      // Going from one case to the next unloads the rail from 80% to 10%, which
      // at eight phases can overshoot into OVP at its reset threshold
      cfg.uvp_th = 255;
      cfg.ovp_th = 255;
      cfg.vdeb = 8;

      // Loop error mean of the balance setting
      cfg.err_avg = 4;
      env.plant.spread(0.2, 1);
      for (int p = 0; p < num_phases; p++)
      note($sformatf("phase %0d: L %.1f nH, R %.2f mOhm", p, 1.0e9 * env.plant.l0[p],
                     1.0e3 * (env.plant.dcr[p] + env.plant.rds_on * env.plant.rds_scale[p])));
      env.plant.iload = 0.1 * rating * real'(num_phases);
      reset_dut();
      apply_settings();
      start_up(0.75, 0.3, 150000, ok);
      if (!ok) return;
      foreach (periods[k]) begin
        if (periods[k] != cfg.period) begin
          cfg.period = periods[k];
          cfg.max_on = periods[k];
          apply_settings();
        end
        if ($test$plusargs("BAL_LIGHT")) load_step(periods[k], 0.1, 0.3);
        else begin
          load_step(periods[k], 0.1, 0.4);
          load_step(periods[k], 0.3, 0.8);
        end
      end
      check_no_faults("end of run");
    endtask
  endclass

  //--------------------------------------------------------------------------
  // Adds, drops and sheds under the balance law
  //--------------------------------------------------------------------------

  // Shared set-up of the mask tests: six-phase style rail at 1 MHz, 40% load,
  // inductors spread, balance on and AUTO_PHASE on with nothing to add or drop
  class fg_mask_test extends fg_phase_test;
    real rating = 10.0;
    int period = 450;

    function new(string name);
      super.new(name);
    endfunction

    task start_rail(output bit ok);
      rail_defaults(12.0, 0.75, period, 150e-9, "vin12");
      balance_setting(cfg, sample_width);
      quiet_detector();
      cfg.auto_phase = 1;
      cfg.min_phases = 2;
      cfg.dwell = 2;
      cfg.add_th = cur_max(sample_width);
      cfg.drop_th = 0;

      // Adds and drops of one phase at a time are the subject, and the
      // nonlinear path would bring every phase back at once
      cfg.nl_en = 0;

      // A phase whose pulses are all cancelled costs the loop a large shortfall
      // at once, so the rail dips well past the reset UVP threshold while the
      // phase is being shed
      cfg.uvp_th = 255;
      cfg.ovp_th = 255;
      cfg.vdeb = 8;
      env.plant.spread(0.2, 1);
      env.plant.iload = 0.4 * rating * real'(num_phases);
      reset_dut();
      apply_settings();
      start_up(0.75, 0.3, 150000, ok);
    endtask

    task read_mask(output int active, output int shed);
      bit [31:0] raw;
      regs.read("STATE", raw);
      active = int'(raw[15:8]);
      shed   = int'(raw[23:16]);
    endtask

    task read_trim(int p, output int trim);
      bit [31:0] raw;
      regs.read_phase(p, PH_AVG_TRIM, raw);
      trim = int'($signed(raw[27:16]));
    endtask

    // Cuts on every cycle of one phase, until its knee is restored. The knee is
    // set far below zero, because the balance raises the trim of a phase that
    // is cut and a knee inside the ripple lets some pulses through.
    task cut_phase(int p, bit on);
      cfg.peak_backstop = on;
      cfg.knee_init[p] = on ? -cur_max(sample_width) : cur_max(sample_width);
      cfg.shed_count = on ? 4 : 0;
      apply_settings();
    endtask

    // No protection fault, and a log that holds only the shed of one phase
    task check_shed_only(int shed_phase, string when);
      bit [31:0] status, entry;
      int sheds = 0;
      read_status(status);
      check(
          status[ST_OVP] == 0 && status[ST_UVP] == 0 && status[ST_OCP] == 0 &&
                status[ST_SAT_FAULT] == 0,
          $sformatf("%s: fault in STATUS 0x%04h", when, status[15:0]));
      for (int k = 0; k < 9; k++) begin
        regs.read("FAULT_LOG", entry);
        if (entry == 0) break;
        if (entry[31:28] == 5 && entry[27:24] == shed_phase) sheds++;
        else fail($sformatf("%s: log entry cause %0d phase %0d", when, entry[31:28], entry[27:24]));
      end
      check(sheds == 1, $sformatf("%s: %0d shed entries of phase %0d in the log", when, sheds,
                                  shed_phase));
    endtask

    // Wait for a mask change, polling STATE; the new mask is returned
    task wait_mask_change(int old_mask, int timeout_clocks, output int new_mask);
      int shed;
      longint stop = env.clock + timeout_clocks;
      do begin
        read_mask(new_mask, shed);
        if (new_mask != old_mask) return;
        wait_clocks(20);
      end while (env.clock < stop);
    endtask
  endclass

  // Drops down to MIN_PHASES, adds back to every phase, then a shed. A phase
  // that leaves the set reads a zero trim, and an added phase reads the start
  // trim in its first frame. The scoreboard holds every trim to the model, so
  // it also shows that the mean is taken over the active phases only.
  class fg_test_balance_mask extends fg_mask_test;
    int start_trim = 0;

    function new(string name = "balance_mask");
      super.new(name);
      budget_clocks = 400000;
    endfunction

    task check_out_trims(int mask, string when);
      for (int p = 0; p < num_phases; p++) begin
        int trim;
        if (mask[p]) continue;
        read_trim(p, trim);
        check(trim == 0, $sformatf("%s: phase %0d out of the set reads trim %0d", when, p, trim));
      end
    endtask

    task body();
      bit ok;
      int mask, next, shed, trim, seen_adds = 0, seen_drops = 0;
      int all = (1 << num_phases) - 1;
      int shed_phase = 1;
      if (num_phases < 3) begin
        fail("the test needs three phases or more, and this build has fewer");
        return;
      end
      start_rail(ok);
      if (!ok) return;
      wait_clocks(60 * period);
      begin
        int moved = 0;
        for (int p = 0; p < num_phases; p++) begin
          read_trim(p, trim);
          if (trim != 0) moved++;
        end
        check(moved > 0, "no phase carries a trim with the inductors spread");
      end

      // Drops to MIN_PHASES
      cfg.drop_th = cur_max(sample_width);
      apply_settings();
      mask = all;
      while (popcount8(mask) > cfg.min_phases) begin
        wait_mask_change(mask, 8 * period, next);
        if (next == mask) break;
        check((next & ~mask) == 0 && popcount8(mask & ~next) == 1, $sformatf(
              "drop: mask 0x%02h to 0x%02h", mask, next));
        seen_drops++;
        mask = next;
      end
      check(mask == (1 << cfg.min_phases) - 1, $sformatf("drops ended at mask 0x%02h", mask));
      wait_clocks(3 * period);
      check_out_trims(mask, "after the drops");
      wait_clocks(40 * period);

      // Adds back to every phase
      cfg.drop_th = 0;
      cfg.add_th = 0;
      apply_settings();
      while (mask != all) begin
        int added;
        wait_mask_change(mask, 8 * period, next);
        if (next == mask) break;
        added = next & ~mask;
        check((mask & ~next) == 0 && popcount8(added) == 1, $sformatf(
              "add: mask 0x%02h to 0x%02h", mask, next));
        for (int p = 0; p < num_phases; p++)
        if (added[p]) begin
          read_trim(p, trim);
          check(trim == start_trim, $sformatf(
                "added phase %0d reads trim %0d in its first frame, start trim %0d", p, trim,
                start_trim));
        end
        seen_adds++;
        mask = next;
      end
      check(mask == all, $sformatf("adds ended at mask 0x%02h", mask));
      wait_clocks(40 * period);

      // Shed of one phase
      cut_phase(shed_phase, 1);
      wait_mask_change(mask, 60 * period, next);
      read_mask(next, shed);
      check(next == (all & ~(1 << shed_phase)) && shed == (1 << shed_phase), $sformatf(
            "shed: mask 0x%02h, shed bits 0x%02h", next, shed));
      cut_phase(shed_phase, 0);
      wait_clocks(3 * period);
      check_out_trims(next, "after the shed");
      wait_clocks(40 * period);

      // Back by software
      regs.write("SHED", 1 << shed_phase);
      wait_mask_change(next, 8 * period, mask);
      check(mask == all, $sformatf("after the SHED clear the mask is 0x%02h", mask));
      wait_clocks(40 * period);
      note($sformatf("%0d drops and %0d adds seen, then a shed of phase %0d and its return",
                     seen_drops, seen_adds, shed_phase));
      check_shed_only(shed_phase, "end of run");
    endtask
  endclass

  // A shed phase stays off, both gates low, through many frames of adds, drops,
  // load steps and add-all requests of the nonlinear path, until software
  // clears its SHED bit
  class fg_test_shed_hold extends fg_mask_test;
    bit watching;
    int watch_phase;
    int gate_violations;
    longint first_violation = -1;
    longint watched_clocks;

    function new(string name = "shed_hold");
      super.new(name);
      budget_clocks = 450000;
    endfunction

    task watch();
      forever begin
        @(negedge vif.clk);
        if (!watching) continue;
        watched_clocks++;
        if (vif.hs_on[watch_phase] !== 1'b0 || vif.ls_on[watch_phase] !== 1'b0) begin
          gate_violations++;
          if (first_violation < 0) first_violation = env.clock;
        end
      end
    endtask

    task body();
      bit ok;
      int mask, shed, next, previous, grown = 0, shrunk = 0;
      int all = (1 << num_phases) - 1;
      if (num_phases < 3) begin
        fail("the test needs three phases or more, and this build has fewer");
        return;
      end
      watch_phase = $urandom_range(num_phases - 1, 0);
      start_rail(ok);
      if (!ok) return;
      fork
        watch();
      join_none
      wait_clocks(20 * period);

      cut_phase(watch_phase, 1);
      wait_mask_change(all, 60 * period, mask);
      read_mask(mask, shed);
      check(shed == (1 << watch_phase) && !mask[watch_phase], $sformatf(
            "phase %0d not shed: mask 0x%02h, shed bits 0x%02h", watch_phase, mask, shed));
      cut_phase(watch_phase, 0);
      wait_clocks(2 * period);
      watching = 1;

      // Adds, drops, load steps and add-all requests
      cfg.nl_en = 1;
      cfg.nl_thresh = 10;
      previous = mask;
      for (int round = 0; round < 12; round++) begin
        real load = 0.2 + 0.6 * urand();
        case (round % 3)
          0: begin
            cfg.drop_th = cur_max(sample_width);
            cfg.add_th  = cur_max(sample_width);
          end
          1: begin
            cfg.drop_th = 0;
            cfg.add_th  = 0;
          end
          default: begin
            cfg.drop_th = 0;
            cfg.add_th  = cur_max(sample_width);
          end
        endcase
        apply_settings();
        env.plant.iload = load * rating * real'(num_phases);
        for (int poll = 0; poll < 10; poll++) begin
          wait_clocks(3 * period);
          read_mask(mask, shed);
          check(shed == (1 << watch_phase) && !mask[watch_phase], $sformatf(
                "round %0d: mask 0x%02h, shed bits 0x%02h", round, mask, shed));
          if (popcount8(mask) > popcount8(previous)) grown++;
          if (popcount8(mask) < popcount8(previous)) shrunk++;
          previous = mask;
        end
        note($sformatf("round %0d: load %.0f%%, mask 0x%02h, shed bits 0x%02h", round,
                       100.0 * load, mask, shed));
      end
      check(grown >= 2 && shrunk >= 2, $sformatf(
            "the set grew %0d times and shrank %0d times, two of each wanted", grown, shrunk));

      // Software re-enables it
      cfg.auto_phase = 0;
      cfg.nl_en = 0;
      apply_settings();
      watching = 0;
      regs.write("SHED", 1 << watch_phase);
      wait_mask_change(mask, 8 * period, next);
      wait_clocks(3 * period);
      read_mask(mask, shed);
      check(mask == all && shed == 0, $sformatf(
            "after the SHED clear: mask 0x%02h, shed bits 0x%02h", mask, shed));
      check(env.mon.track[watch_phase].last_hs_high > env.clock - 2 * period, $sformatf(
            "phase %0d not switching after the SHED clear", watch_phase));
      note($sformatf("phase %0d held off for %0d clocks with %0d gate clocks on", watch_phase,
                     watched_clocks, gate_violations));
      check(watched_clocks > 100 * period, "too short a hold");
      check(gate_violations == 0, $sformatf(
            "shed phase %0d had a gate on in %0d clocks, first at clock %0d", watch_phase,
            gate_violations, first_violation));
      check_shed_only(watch_phase, "end of run");
    endtask
  endclass

  // A commit that leaves no enabled phase unshed takes a saturation fault and
  // keeps the mask. PHASE_EN is fixed during FAULT_WAIT and activates at the
  // first wrap after the restart, in RUN. That frame must resolve the phase
  // still in the mask, and the rail must run on it with no second fault.
  class fg_test_empty_set_restart extends fg_test_base;
    real vref = 0.3;

    function new(string name = "empty_set_restart");
      super.new(name);
      budget_clocks = 120000;
    endfunction

    task body();
      bit ok;
      bit [31:0] raw;
      int state;
      int seen[$];
      bit [7:0] all = 8'((1 << num_phases) - 1);
      bit [7:0] others = all & ~8'h01;
      int sat_entries;
      longint stop;
      bit busy_in_run;

      if (num_phases < 2) begin
        fail("the test needs two phases or more, and this build has fewer");
        return;
      end

      // Phases 1 and up cut at 10 codes by the peak test alone, phase 0 never
      rail_defaults(12.0, vref, 1500, 150e-9, "vin12");
      cfg.auto_phase = 1;
      cfg.add_th = 'h1FFF;
      cfg.drop_th = (-(1 << (sample_width + 1))) & 'h3FFF;
      cfg.nl_en = 0;
      cfg.shed_count = 1;
      cfg.peak_backstop = 1;
      cfg.hiccup_time = 1;
      cfg.retry_max = 1;
      cfg.pre_track = 0;
      cfg.uvp_th = 255;
      cfg.ovp_th = 255;
      cfg.vdeb = 8;
      cfg.knee_init[0] = cur_max(sample_width);
      for (int p = 1; p < num_phases; p++) cfg.knee_init[p] = 10;
      env.vadc.enabled = 0;
      reset_dut();
      apply_settings();
      start_up(vref, 0.0, 60000, ok);
      if (!ok) return;
      stop = env.clock + 10 * 1500;
      do begin
        regs.read("STATE", raw);
        wait_clocks(100);
      end while ((raw[15:8] != 8'h01 || raw[23:16] != others) && env.clock < stop);
      check(raw[15:8] == 8'h01 && raw[23:16] == others, $sformatf(
            "STATE 0x%08h, expected phase 0 alone with the others shed", raw));
      regs.write("STATUS", 32'hFFFF);
      do regs.read("FAULT_LOG", raw); while (raw != 0);

      // KNEE_INIT high everywhere and PHASE_EN without phase 0: the set is empty
      cfg.ss_interval = 1;
      cfg.phase_en = others;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = cur_max(sample_width);
      program_settings();
      regs.write("COMMIT", 1);
      stop = env.clock + 2 * 1500 + 200;
      do read_state(state, raw); while (state != SEQ_FAULT_WAIT && env.clock < stop);
      check(state == SEQ_FAULT_WAIT, $sformatf("STATE 0x%08h, expected FAULT_WAIT", raw));
      if (state != SEQ_FAULT_WAIT) return;
      check(raw[15:8] == 8'h01 && raw[23:16] == others && raw[27:24] == 1, $sformatf(
            "STATE 0x%08h in FAULT_WAIT, expected mask 0x01, the others shed and one retry", raw));
      read_status(raw);
      check(raw[ST_SAT_FAULT], $sformatf("STATUS 0x%04h without SAT_FAULT", raw[15:0]));

      // PHASE_EN fixed while waiting
      cfg.phase_en = all;
      regs.write("PHASE_CFG", cfg.word("PHASE_CFG"));
      regs.write("COMMIT", 1);
      regs.write("STATUS", 32'hFFFF);
      read_state(state, raw);
      check(state == SEQ_FAULT_WAIT, $sformatf("commit written in state %0d, not FAULT_WAIT", state));

      // The restart reaches RUN before the activation
      busy_in_run = 0;
      stop = env.clock + 1500;
      do begin
        read_state(state, raw);
        if (state == SEQ_RUN && raw[31]) busy_in_run = 1;
      end while (raw[31] && env.clock < stop);
      check(!raw[31], "commit still in flight one period after the fault");
      check(busy_in_run, "the case needs RUN before the activation, and RUN was not seen first");

      // Four frames on phase 0, and no second fault
      wait_clocks(4 * 1500);
      read_state(state, raw);
      check(state == SEQ_RUN && raw[15:8] == 8'h01 && raw[23:16] == others && raw[27:24] == 1,
            $sformatf("STATE 0x%08h, expected RUN on phase 0 after one retry", raw));
      read_status(raw);
      check(!raw[ST_SAT_FAULT] && !raw[ST_OVP] && !raw[ST_UVP] && !raw[ST_OCP], $sformatf(
            "STATUS 0x%04h after the restart", raw[15:0]));
      sat_entries = 0;
      do begin
        regs.read("FAULT_LOG", raw);
        if (raw[31:28] == 4) sat_entries++;
        else if (raw != 0) fail($sformatf("log entry 0x%08h", raw));
      end while (raw != 0);
      check(sat_entries == 1, $sformatf("%0d saturation faults in the log, expected one", sat_entries
            ));
      check(env.mon.track[0].last_hs_high > env.clock - 2 * 1500, "phase 0 not switching");
      for (int p = 1; p < num_phases; p++)
        check(env.mon.track[p].last_hs_high < env.clock - 4 * 1500, $sformatf(
              "shed phase %0d switched after the restart", p));
      wait_clocks(20000);
      check_regulation(vref, 0.010, 6000, "on phase 0");
    endtask
  endclass

  // PHASE_EN holds phase 1 alone, phase 1 is shed and the mask holds phase 0.
  // The resolved set is empty, so every frame while the sequencer runs takes
  // a saturation fault and keeps the mask, and no stop loads the empty set
  // either. Each restart therefore switches phase 0 until its first frame,
  // which faults again, until RETRY_MAX latches. Phase 0 starts only in the
  // clock after a wrap and once the loop is ready, so a restart whose first
  // frame comes within about 40 clocks of soft start does not switch it.
  class fg_test_empty_set_latch extends fg_test_base;
    int shed_phase = 1;

    // Clocks from the wrap clock of a faulting frame to its kill
    int kill_latency = 10;

    typedef struct {
      int state;
      bit [31:0] raw;
      longint clock;
    } state_seen_t;

    function new(string name = "empty_set_latch");
      super.new(name);
      budget_clocks = 90000;
    endfunction

    // Phase 0 pulses rising in clocks first to last, and the newest of them
    function int pulses_between(longint first, longint last, output longint rise,
                                output longint fall);
      int count = 0;
      rise = -1;
      fall = -1;
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        if (pulse.phase != 0 || pulse.rise < first || pulse.rise > last) continue;
        count++;
        rise = pulse.rise;
        fall = pulse.fall;
      end
      return count;
    endfunction

    // Phase 0 cycles with an on-time that the model starts in clocks first
    // to last
    function int model_starts(longint first, longint last);
      int count = 0;
      foreach (sb.cycles[k]) begin
        fg_cycle c = sb.cycles[k];
        longint start = c.start + MODEL_CLOCK_OFFSET;
        if (c.phase == 0 && start >= first && start <= last && c.ton > 0) count++;
      end
      return count;
    endfunction

    task body();
      bit ok;
      bit [31:0] raw;
      int state;
      longint stop, commit_clock, latched_clock;
      state_seen_t seen[$];
      int restarts, faults, switched;
      int shed_entries, sat_entries, other_entries;
      bit [7:0] shed_bit = 8'(1) << shed_phase;

      if (num_phases < 2) begin
        fail("the test needs two phases or more, and this build has fewer");
        return;
      end

      // Phases 0 and 1 on a rail held at MAX_ON, phase 1 with a 3 A knee. In
      // RUN its pulses cross the knee about 73 clocks in and the peak test
      // cuts every one of them, so it sheds once SHED_COUNT is set.
      max_hold_rail(5.0, 1.1, 450, 88, 220e-9);
      cfg.phase_en = 8'h03;
      cfg.auto_phase = 0;
      cfg.peak_backstop = 1;
      cfg.hiccup_time = 4;
      cfg.knee_init[shed_phase] = current_code(3.0, sample_width);
      env.plant.isat_nominal[shed_phase] = 3.0;
      env.plant.gload = 2.0 * 6.0 / 0.85;
      env.mon.keep_pulses = 1;
      reset_dut();
      apply_settings();
      start_up(1.1, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(5000);
      cfg.shed_count = 4;
      regs.write("PHASE_TIMING", cfg.word("PHASE_TIMING"));
      regs.commit();
      stop = env.clock + 20 * cfg.period;
      do begin
        regs.read("STATE", raw);
        wait_clocks(50);
      end while ((raw[15:8] != 8'h01 || raw[23:16] != shed_bit) && env.clock < stop);
      check(raw[2:0] == SEQ_RUN && raw[15:8] == 8'h01 && raw[23:16] == shed_bit, $sformatf(
            "STATE 0x%08h, expected RUN with phase %0d shed and phase 0 alone", raw,
            shed_phase));
      if (failed) return;
      read_status(raw);
      check(!raw[ST_OVP] && !raw[ST_UVP] && !raw[ST_OCP] && !raw[ST_SAT_FAULT], $sformatf(
            "STATUS 0x%04h before the commit", raw[15:0]));
      regs.write("STATUS", 32'hFFFF);
      shed_entries = 0;
      other_entries = 0;
      do begin
        regs.read("FAULT_LOG", raw);
        if (raw[31:24] == {CAUSE_SHED, 4'(shed_phase)}) shed_entries++;
        else if (raw != 0) other_entries++;
      end while (raw != 0);
      check(shed_entries == 1 && other_entries == 0, $sformatf(
            "%0d shed entries of phase %0d and %0d others in the log before the commit",
            shed_entries, shed_phase, other_entries));
      wait_clocks(4 * cfg.period);

      // PHASE_EN without phase 0, polled back to back up to the latch
      cfg.phase_en = shed_bit;
      regs.write("PHASE_CFG", cfg.word("PHASE_CFG"));
      regs.write("COMMIT", 1);
      commit_clock = apb.access_clock;
      stop = env.clock + 100000;
      do begin
        read_state(state, raw);
        if (seen.size() == 0 || seen[$].state != state) begin
          state_seen_t entry;
          entry.state = state;
          entry.raw = raw;
          entry.clock = apb.access_clock;
          seen.push_back(entry);
        end
      end while (state != SEQ_LATCHED && state != SEQ_OFF && env.clock < stop);
      check(state == SEQ_LATCHED, $sformatf("state %0d, no latch within 100,000 clocks",
                                            state));
      if (state != SEQ_LATCHED) return;
      latched_clock = apb.access_clock;
      wait_clocks(50);

      // RUN, then per retry FAULT_WAIT, PREBIAS and SOFT_START, then LATCHED
      restarts = 0;
      faults = 0;
      switched = 0;
      check(seen[0].state == SEQ_RUN, $sformatf("state %0d at the commit", seen[0].state));
      for (int k = 1; k < seen.size(); k++) begin
        state_seen_t entry = seen[k];
        int expected = (seen[k-1].state == SEQ_RUN || seen[k-1].state == SEQ_SOFT_START) ?
            (faults < cfg.retry_max ? SEQ_FAULT_WAIT : SEQ_LATCHED) :
            seen[k-1].state == SEQ_FAULT_WAIT ? SEQ_PREBIAS : SEQ_SOFT_START;
        check(entry.state == expected, $sformatf(
              "state %0d after %0d at clock %0d, expected %0d", entry.state, seen[k-1].state,
              entry.clock, expected));
        if (entry.state == SEQ_FAULT_WAIT || entry.state == SEQ_LATCHED) begin
          int used;
          faults++;
          used = faults < cfg.retry_max ? faults : cfg.retry_max;
          check(entry.raw[27:24] == used && entry.raw[15:8] == 8'h01 &&
                entry.raw[23:16] == shed_bit, $sformatf(
                "fault %0d: STATE 0x%08h, expected mask 0x01, SHED 0x%02h and %0d retries used",
                faults, entry.raw, shed_bit, used));
        end

        // The frame of the activation faults while phase 0 is in its pulse.
        // Phase 0 starts in the clock after each wrap clock W.
        if (seen[k-1].state == SEQ_RUN) begin
          longint rise, fall, wrap;
          void'(pulses_between(entry.clock - cfg.period, entry.clock, rise, fall));
          wrap = rise - 2 - cfg.dt_lh;
          check(rise >= 0 && wrap - commit_clock >= PREP_CLOCKS &&
                wrap - commit_clock < PREP_CLOCKS + cfg.period, $sformatf(
                "RUN: phase 0 pulse from %0d after the commit at %0d, not in the activation frame",
                rise, commit_clock));
          check(fall == wrap + kill_latency + 1, $sformatf(
                "RUN: phase 0 high from %0d to %0d, not cut by the kill of the activation frame",
                rise, fall));
        end

        // A restart faults at its first frame, which comes within a period
        if (seen[k-1].state == SEQ_SOFT_START) begin
          longint rise, fall;
          int pulses = pulses_between(seen[k-1].clock - cfg.period, entry.clock, rise, fall);
          int predicted = model_starts(seen[k-1].clock - cfg.period, entry.clock);
          restarts++;
          check(entry.clock - seen[k-1].clock <= cfg.period + kill_latency + 4, $sformatf(
                "restart %0d: soft start from clock %0d to %0d, longer than a frame", restarts,
                seen[k-1].clock, entry.clock));
          check(pulses == predicted && pulses <= 1, $sformatf(
                "restart %0d: %0d phase 0 pulses, the model predicts %0d", restarts, pulses,
                predicted));
          if (pulses == 1) begin
            switched++;
            check(fall == rise - 2 - cfg.dt_lh + kill_latency + 1, $sformatf(
                  "restart %0d: phase 0 high from %0d to %0d, not cut by the kill of its frame",
                  restarts, rise, fall));
          end
          note($sformatf("restart %0d: soft start seen at %0d, STATE 0x%08h at %0d, %s",
                         restarts, seen[k-1].clock, entry.raw, entry.clock,
                         pulses == 1 ? $sformatf("phase 0 high from %0d to %0d", rise, fall) :
                         "phase 0 not started"));
        end
      end
      check(faults == cfg.retry_max + 1 && restarts == cfg.retry_max, $sformatf(
            "%0d faults and %0d restarts, RETRY_MAX %0d", faults, restarts, cfg.retry_max));
      check(switched > 0, "no restart switched phase 0, so the case was not reached");

      // Only phase 0 switches after the commit, and only inside the restarts
      for (int p = 1; p < num_phases; p++)
        check(env.mon.track[p].last_hs_high < commit_clock &&
              env.mon.track[p].last_ls_high < commit_clock, $sformatf(
              "phase %0d switched after the commit, high side last at %0d, low side at %0d", p,
              env.mon.track[p].last_hs_high, env.mon.track[p].last_ls_high));
      begin
        longint rise, fall;
        int pulses = pulses_between(seen[1].clock, latched_clock, rise, fall);
        check(pulses == switched, $sformatf(
              "%0d phase 0 pulses from the first fault to the latch, %0d of them in soft start",
              pulses, switched));
      end
      wait_clocks(2000);
      check(env.mon.track[0].last_hs_high <= latched_clock &&
            env.mon.track[0].last_ls_high < seen[1].clock, $sformatf(
            "phase 0 gates after the first fault: high side last at %0d, low side at %0d",
            env.mon.track[0].last_hs_high, env.mon.track[0].last_ls_high));

      // Latched on the saturation fault, with the mask and SHED bits kept
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_LATCHED && raw[15:8] == 8'h01 && raw[23:16] == shed_bit &&
            raw[27:24] == cfg.retry_max, $sformatf(
            "STATE 0x%08h, expected LATCHED, mask 0x01, SHED 0x%02h and %0d retries", raw,
            shed_bit, cfg.retry_max));
      read_status(raw);
      check(raw[ST_SAT_FAULT] && !raw[ST_OVP] && !raw[ST_UVP] && !raw[ST_OCP], $sformatf(
            "STATUS 0x%04h, expected SAT_FAULT alone of the faults", raw[15:0]));
      sat_entries = 0;
      other_entries = 0;
      do begin
        regs.read("FAULT_LOG", raw);
        if (raw[31:28] == CAUSE_SAT_FAULT && raw[27:24] == 4'hF) sat_entries++;
        else if (raw != 0) begin
          other_entries++;
          note($sformatf("log entry 0x%08h", raw));
        end
      end while (raw != 0);
      check(sat_entries == cfg.retry_max + 1 && other_entries == 0, $sformatf(
            "%0d saturation faults and %0d other entries in the log, expected %0d and none",
            sat_entries, other_entries, cfg.retry_max + 1));
      note($sformatf("%0d restarts, phase 0 switched in %0d, latched at clock %0d", restarts,
                     switched, latched_clock));

      // Only EN leaves the latch
      regs.write("CTRL", 0);
      wait_clocks(50);
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_OFF && raw[27:24] == 0, $sformatf("STATE 0x%08h after EN cleared",
                                                               raw));
    endtask
  endclass

  // A truncated report just after a wrap and a clean report of the same
  // phase before the next one. The mark of the first report must hold, so
  // the frame at the next wrap takes it and the shed lands on the wrap edge
  // after that. Phase 5 starts 375 clocks into each frame, and at MAX_ON 90
  // its pulse runs past the wrap. A commit of MAX_ON 40 and SHED_COUNT 1
  // activates at wrap W, full-scale samples cut the pulse in flight after W,
  // and the next pulse, at MAX_ON 40, ends clean before W + 450.
  class fg_test_shed_mark_held extends fg_test_base;
    function new(string name = "shed_mark_held");
      super.new(name);
      budget_clocks = 80000;
    endfunction

    task body();
      bit ok;
      bit [31:0] raw;
      int target;
      longint rise, wrap, activation, stop;
      longint last_rise;
      bit shed_logged;

      if (num_phases < 2) begin
        fail("the test needs two phases or more, and this build has fewer");
        return;
      end
      target = num_phases - 1;
      max_hold_rail(5.0, 1.2, 450, 90, 470e-9);
      cfg.auto_phase = 0;
      cfg.peak_backstop = 1;
      cfg.knee_margin = 0;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = 100;
      env.vadc.enabled = 0;
      env.plant.gload = 1.0;
      reset_dut();
      apply_settings();
      start_up(1.2, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(4000);

      // No cut in the last frames before the commit
      for (int p = 0; p < num_phases; p++) regs.write_phase(p, PH_COUNT, 32'hFFFF);
      wait_clocks(3 * 450);
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        check(raw[15:0] == 0, $sformatf("phase %0d: %0d cycles cut before the commit", p, raw[15:0]));
      end

      // Wrap grid from phase 0, whose offset is zero: hs_on rises DT_LH + 2
      // clocks after the wrap clock
      cfg.max_on = 40;
      cfg.shed_count = 1;
      regs.write("MAX_ON", cfg.word("MAX_ON"));
      regs.write("PHASE_TIMING", cfg.word("PHASE_TIMING"));
      while (vif.hs_on[0] !== 1'b0) wait_clocks(1);
      while (vif.hs_on[0] !== 1'b1) wait_clocks(1);
      rise = env.clock;
      wrap = rise - 2 - cfg.dt_lh;
      wait_until_clock(wrap + 100);
      regs.write("COMMIT", 1);
      activation = wrap + 450;
      check(activation - apb.access_clock >= 40, "COMMIT too late for the next wrap");

      // Full scale on phase 5 from just after the activating wrap
      env.adc.force_phase = target;
      env.adc.force_value = (1 << sample_width) - 1;
      env.adc.force_from = activation + 2;
      env.adc.force_until = activation + 24;
      wait_until_clock(activation + 30);
      env.adc.force_phase = -1;
      regs.read("COMMIT", raw);
      check(raw[0] == 0, "commit still in flight after the predicted activation");

      // Before the wrap edge of the shed the phase still switches
      wait_until_clock(activation + 2 * 450 - 20);
      regs.read("SHED", raw);
      check(raw == 0, $sformatf("SHED 0x%02h before the wrap edge of the shed", raw[7:0]));
      wait_until_clock(activation + 2 * 450 + 10);
      regs.read("SHED", raw);
      check(raw[target] == 1'b1 && raw == (32'(1) << target), $sformatf(
            "SHED 0x%02h after the wrap edge, expected phase %0d", raw[7:0], target));
      last_rise = env.mon.track[target].last_hs_high;
      wait_clocks(3 * 450);
      check(env.mon.track[target].last_hs_high < activation + 2 * 450 + 2, $sformatf(
            "phase %0d high side on at %0d, after its shed", target,
            env.mon.track[target].last_hs_high));
      check(last_rise > activation + 450, $sformatf(
            "phase %0d did not switch in the frame before its shed", target));
      regs.read("STATE", raw);
      check(raw[23:16] == (8'(1) << target) && raw[15:8] == 8'((1 << target) - 1), $sformatf(
            "STATE 0x%08h after the shed", raw));
      shed_logged = 0;
      do begin
        regs.read("FAULT_LOG", raw);
        if (raw[31:28] == 5 && raw[27:24] == target) shed_logged = 1;
        else if (raw != 0) fail($sformatf("log entry 0x%08h", raw));
      end while (raw != 0);
      check(shed_logged, "no shed entry in the log");
    endtask
  endclass

  function automatic fg_test_base create_phase_test(string name);
    case (name)
      "balance": begin
        fg_test_balance t = new();
        return t;
      end
      "duty_res": begin
        fg_test_duty_res t = new();
        return t;
      end
      "balance_step": begin
        fg_test_balance_step t = new();
        return t;
      end
      "balance_mask": begin
        fg_test_balance_mask t = new();
        return t;
      end
      "shed_hold": begin
        fg_test_shed_hold t = new();
        return t;
      end
      "plant_step": begin
        fg_test_plant_step t = new();
        return t;
      end
      "empty_set_restart": begin
        fg_test_empty_set_restart t = new();
        return t;
      end
      "empty_set_latch": begin
        fg_test_empty_set_latch t = new();
        return t;
      end
      "shed_mark_held": begin
        fg_test_shed_mark_held t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
