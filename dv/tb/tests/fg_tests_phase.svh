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
        note("needs two phases or more");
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

  function automatic fg_test_base create_phase_test(string name);
    case (name)
      "balance": begin
        fg_test_balance t = new();
        return t;
      end
      "plant_step": begin
        fg_test_plant_step t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
