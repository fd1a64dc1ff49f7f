// Characterization runs of the phase currents and the loop command, included in fg_tb_pkg

  // Per-phase cycle records taken from the ports and the plant
  class fg_char_stats;
    int num_phases;
    real current_sum[8];
    real current_square[8];
    real step_worst[8];
    real ton_sum[8];
    real ton_square[8];
    int cycles[8];

    // Running cycle of each phase, delimited by the rise of hs_on
    real open_sum[8];
    int open_clocks[8];
    int open_ton[8];
    real last_mean[8];
    bit started[8];
    bit hs_before[8];

    function new(int num_phases);
      this.num_phases = num_phases;
    endfunction

    function void clock(logic [7:0] hs, fg_plant plant);
      for (int p = 0; p < num_phases; p++) begin
        bit high = (hs[p] === 1'b1);
        if (high && !hs_before[p]) begin
          if (started[p] && open_clocks[p] > 0) close_cycle(p);
          started[p] = 1;
          open_sum[p] = 0.0;
          open_clocks[p] = 0;
          open_ton[p] = 0;
        end
        if (started[p]) begin
          open_sum[p] += plant.il[p];
          open_clocks[p]++;
          if (high) open_ton[p]++;
        end
        hs_before[p] = high;
      end
    endfunction

    function void close_cycle(int p);
      real mean = open_sum[p] / real'(open_clocks[p]);
      if (cycles[p] > 0) begin
        real change = mean - last_mean[p];
        if (change < 0.0) change = -change;
        if (change > step_worst[p]) step_worst[p] = change;
      end
      last_mean[p] = mean;
      current_sum[p] += mean;
      current_square[p] += mean * mean;
      ton_sum[p] += real'(open_ton[p]);
      ton_square[p] += real'(open_ton[p]) * real'(open_ton[p]);
      cycles[p]++;
    endfunction

    function real current_mean(int p);
      return current_sum[p] / real'(cycles[p]);
    endfunction

    function real current_sigma(int p);
      return deviation(current_sum[p], current_square[p], cycles[p]);
    endfunction

    function real ton_mean(int p);
      return ton_sum[p] / real'(cycles[p]);
    endfunction

    function real ton_sigma(int p);
      return deviation(ton_sum[p], ton_square[p], cycles[p]);
    endfunction

    function real deviation(real sum, real square, int count);
      real mean = sum / real'(count);
      real variance = square / real'(count) - mean * mean;
      return (variance > 0.0) ? $sqrt(variance) : 0.0;
    endfunction
  endclass

  // Shared steps: a rail at one period with the power stages spread +-20%
  class fg_char_base extends fg_test_base;
    int period = 450;
    int duty_reads;
    real duty_sum;
    real duty_square;
    int duty_low;
    int duty_high;
    int trace_reads;
    bit fixed_mask;

    function new(string name);
      super.new(name);
      void'($value$plusargs("CHAR_TRACE=%d", trace_reads));
    endfunction

    function bit finite(real value);
      return value == value && value < 1.0e12 && value > -1.0e12;
    endfunction

    // Worst deviation of the plant's phase means from their mean, as a fraction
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

    task spread_at(real load, int settle_clocks, string label);
      real mean, vmean, vmin, vmax, worst;
      string text = "";
      env.plant.iload = load * 10.0 * real'(num_phases);
      wait_clocks(settle_clocks);
      measure_vout(40 * period, vmean, vmin, vmax);
      worst = spread_of(mean);
      for (int p = 0; p < num_phases; p++) text = {text, $sformatf(" %.3f", env.phase_mean(p))};
      note($sformatf(
           "%s: PERIOD %0d load %.0f%%: phase means%s A, mean %.3f A, worst %.1f%%, Vout %.4f V, %.1f mV peak to peak",
           label, period, 100.0 * load, text, mean, 100.0 * worst, vmean, 1000.0 * (vmax - vmin)));
      check(finite(worst) && mean > 0.0, $sformatf("%s: no phase spread measured", label));
      check(finite(vmax - vmin) && vmax >= vmin, $sformatf("%s: no output ripple measured", label));
    endtask

    // Cycle records of every phase over a number of cycles, with the duty
    // command read back through DUTY as fast as the bus allows
    task watch(int cycles, string label);
      fg_char_stats stats = new(num_phases);
      bit stop = 0;
      real vin = env.plant.vin;
      real resistance, duty_sigma;
      duty_reads = 0;
      duty_sum = 0.0;
      duty_square = 0.0;
      duty_low = 65535;
      duty_high = 0;
      fork
        begin
          repeat (cycles * period) begin
            @(negedge vif.clk);
            #2;
            stats.clock(vif.hs_on, env.plant);
          end
          stop = 1;
        end
        begin
          while (!stop) begin
            bit [31:0] raw;
            regs.read("DUTY", raw);
            duty_reads++;
            duty_sum += real'(raw[15:0]);
            duty_square += real'(raw[15:0]) * real'(raw[15:0]);
            if (int'(raw[15:0]) < duty_low) duty_low = int'(raw[15:0]);
            if (int'(raw[15:0]) > duty_high) duty_high = int'(raw[15:0]);
            if (duty_reads <= trace_reads)
              note($sformatf("%s: clock %0d DUTY %0d hs_on %b", label, env.clock, raw[15:0],
                             vif.hs_on[7:0]));
          end
        end
      join

      check(duty_reads > 0, $sformatf("%s: no duty command read", label));
      duty_sigma = stats.deviation(duty_sum, duty_square, duty_reads);
      resistance = 0.6e-3 + env.plant.rds_on;
      note($sformatf(
           "%s: PERIOD %0d duty command over %0d reads: sigma %.1f LSB, range %0d to %0d (%0d LSB), sigma as phase current %.3f A",
           label, period, duty_reads, duty_sigma, duty_low, duty_high, duty_high - duty_low,
           vin * duty_sigma / 65536.0 / resistance));
      check(finite(duty_sigma), $sformatf("%s: duty sigma not finite", label));
      for (int p = 0; p < num_phases; p++) begin
        check(stats.cycles[p] >= cycles / 2, $sformatf(
              "%s: phase %0d closed %0d cycles of %0d", label, p, stats.cycles[p], cycles));
        if (stats.cycles[p] == 0) continue;
        note($sformatf(
             "%s: PERIOD %0d phase %0d: %0d cycles, cycle current %.3f A sigma %.3f A worst step %.3f A, on-time %.2f clocks sigma %.3f",
             label, period, p, stats.cycles[p], stats.current_mean(p), stats.current_sigma(p),
             stats.step_worst[p], stats.ton_mean(p), stats.ton_sigma(p)));
        check(finite(stats.current_sigma(p)) && finite(stats.ton_sigma(p)) &&
              stats.ton_mean(p) > 0.0, $sformatf("%s: phase %0d figures not finite", label, p));
      end
    endtask

    task start_rail(output bit ok);
      int wanted = period;
      void'($value$plusargs("PERIOD=%d", wanted));
      rail_defaults(12.0, 0.75, period, 150e-9, "vin12");
      if (fixed_mask) cfg.auto_phase = 0;
      env.plant.spread(0.2, 1);
      env.plant.iload = 0.1 * 10.0 * real'(num_phases);
      reset_dut();
      apply_settings();
      start_up(0.75, 0.3, 100000, ok);
      if (!ok || wanted == period) return;

      // Start-up at 4 MHz trips OVP in soft start, so every rail starts at
      // PERIOD 450 and moves to its own period in run
      period = wanted;
      cfg.period = period;
      cfg.max_on = period;
      apply_settings();
      wait_clocks(20000);
    endtask
  endclass

  // Balance off and on at one period: spread of the phase means at 30% and
  // 40% load, and the cycle-to-cycle wander of current, on-time and command
  class fg_test_char_spread extends fg_char_base;
    function new(string name = "char_spread");
      super.new(name);
      budget_clocks = 1200000;
      // Every phase is characterized, so the mask stays fixed
      fixed_mask = 1;
    endfunction

    task body();
      bit ok;
      int settle;
      if (num_phases < 2) begin
        fail("the test needs two phases or more, and this build has fewer");
        return;
      end
      start_rail(ok);
      if (!ok) return;

      // Five L/R time constants, at least 40 cycles
      settle = 5 * 18750;
      if (settle < 40 * period) settle = 40 * period;
      spread_at(0.3, settle, "balance off");
      spread_at(0.4, settle, "balance off");
      watch(100, "balance off");

      // Balance on with the settings of the reference board
      balance_setting(cfg, sample_width);
      void'($value$plusargs("BAL_GAIN=%d", cfg.bal_gain));
      void'($value$plusargs("BAL_KI=%d", cfg.bal_ki));
      apply_settings();
      spread_at(0.4, settle, "balance on");
      watch(100, "balance on");
      check_no_faults("end of run");
    endtask
  endclass

  // Balance after a load step with the reference-board settings: the spread
  // of the phase means 200 cycles after a step from LOW to HIGH percent load
  class fg_test_char_step extends fg_char_base;
    function new(string name = "char_step");
      super.new(name);
      budget_clocks = 1500000;
    endfunction

    task body();
      bit ok;
      int low = 10;
      int high = 40;
      real mean, vmean, vmin, vmax, worst;
      string text = "";
      if (num_phases < 2) begin
        fail("the test needs two phases or more, and this build has fewer");
        return;
      end
      void'($value$plusargs("LOW=%d", low));
      void'($value$plusargs("HIGH=%d", high));
      start_rail(ok);
      if (!ok) return;

      balance_setting(cfg, sample_width);
      void'($value$plusargs("BAL_GAIN=%d", cfg.bal_gain));
      void'($value$plusargs("BAL_KI=%d", cfg.bal_ki));
      apply_settings();
      env.plant.iload = 0.01 * real'(low) * 10.0 * real'(num_phases);
      wait_clocks(300 * period);

      env.plant.iload = 0.01 * real'(high) * 10.0 * real'(num_phases);
      wait_clocks(200 * period);
      measure_vout(40 * period, vmean, vmin, vmax);
      worst = spread_of(mean);
      for (int p = 0; p < num_phases; p++) text = {text, $sformatf(" %.3f", env.phase_mean(p))};
      note($sformatf(
           "PERIOD %0d, %0d%% to %0d%% load, BAL_GAIN %0d BAL_KI %0d: 200 cycles after the step phase means%s A, mean %.3f A, worst %.1f%%",
           period, low, high, cfg.bal_gain, cfg.bal_ki, text, mean, 100.0 * worst));
      check(finite(worst) && mean > 0.0, "no phase spread measured");
      watch(40, "after the step");
      check_no_faults("end of run");
    endtask
  endclass

  // The plant alone, driven open loop: a one-clock step of one phase's on-time
  // against the hand calculation Vin / (PERIOD R) with time constant L / R
  class fg_test_char_plant extends fg_test_base;
    function new(string name = "char_plant");
      super.new(name);
      budget_clocks = 50000;
    endfunction

    task step_response(int period);
      fg_plant plant = new(2);
      int ton = 29 * period / 450;
      int offset = period / 2;
      int dead = 8;
      real resistance = plant.dcr[0] + plant.rds_on * plant.rds_scale[0];
      real expected_step = plant.vin_nominal / (real'(period) * resistance);
      real expected_tau = plant.l0[0] / resistance;
      real level_before, level_after, crossing;
      real history[$];
      int settle_cycles, run_cycles;
      if (ton < 3) ton = 3;
      // Enough load that neither phase current reaches zero in a dead time,
      // where the body diode would change the switch voltage
      plant.iload = 2.0 * expected_step + (plant.vin_nominal - 0.75) * real'(ton) * TCLK /
          plant.l0[0] + 10.0;
      plant.gload = 0.0;
      plant.precharge(0.75);
      plant.il[0] = plant.iload / 2.0;
      plant.il[1] = plant.iload / 2.0;
      settle_cycles = int'(10.0 * expected_tau / (TCLK * real'(period)));
      run_cycles = int'(12.0 * expected_tau / (TCLK * real'(period)));

      for (int cycle = 0; cycle < settle_cycles + run_cycles; cycle++) begin
        real difference = 0.0;
        for (int t = 0; t < period; t++) begin
          logic [7:0] hs = '0;
          logic [7:0] ls = '0;
          for (int p = 0; p < 2; p++) begin
            int position = (t + period - p * offset) % period;
            int width = ton + ((p == 0 && cycle >= settle_cycles) ? 1 : 0);
            if (position >= dead && position < dead + width) hs[p] = 1'b1;
            if (position >= 2 * dead + width && position < period - dead) ls[p] = 1'b1;
          end
          plant.step(hs, ls);
          difference += plant.il[0] - plant.il[1];
        end
        history.push_back(difference / real'(period));
      end

      level_before = 0.0;
      for (int k = settle_cycles - 20; k < settle_cycles; k++) level_before += history[k];
      level_before /= 20.0;
      level_after = 0.0;
      for (int k = history.size() - 20; k < history.size(); k++) level_after += history[k];
      level_after /= 20.0;

      // The area above a first-order step response is its time constant. The
      // cycle averages integrate exactly, and the step itself comes dead + ton
      // clocks into its cycle.
      crossing = 0.0;
      for (int k = settle_cycles; k < history.size(); k++)
        crossing += (level_after - history[k]) / (level_after - level_before);
      crossing = crossing * real'(period) * TCLK - real'(dead + ton) * TCLK;

      note($sformatf(
           "PERIOD %0d: one-clock step moves i0 - i1 by %.3f A (hand %.3f A), time constant %.2f us (hand L/R %.2f us)",
           period, level_after - level_before, expected_step, 1.0e6 * crossing, 1.0e6 * expected_tau));
      check(level_after - level_before > 0.97 * expected_step && level_after - level_before < 1.03 * expected_step,
            $sformatf("PERIOD %0d: step %.3f A against %.3f A", period, level_after - level_before,
                      expected_step));
      check(crossing > 0.95 * expected_tau && crossing < 1.05 * expected_tau, $sformatf(
            "PERIOD %0d: time constant %.2f us against %.2f us", period, 1.0e6 * crossing,
            1.0e6 * expected_tau));
    endtask

    task body();
      reset_dut();
      step_response(1500);
      step_response(450);
      step_response(112);
    endtask
  endclass

  function automatic fg_test_base create_char_test(string name);
    case (name)
      "char_spread": begin
        fg_test_char_spread t = new();
        return t;
      end
      "char_step": begin
        fg_test_char_step t = new();
        return t;
      end
      "char_plant": begin
        fg_test_char_plant t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
