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

  function automatic fg_test_base create_phase_test(string name);
    case (name)
      "balance": begin
        fg_test_balance t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
