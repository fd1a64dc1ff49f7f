// Voltage loop, frequency change and sequencing tests, included in fg_tb_pkg

  // DVFS ramp 0.55 V to 0.9 V at 5 V and 12 V in: the baseline follows, no truncation
  class fg_test_dvfs_ramp extends fg_test_base;
    function new(string name = "dvfs_ramp");
      super.new(name);
      budget_clocks = 300000;
    endfunction

    task ramp_at(real vin, string coef_set);
      bit ok;
      bit [31:0] raw;
      rail_defaults(vin, 0.55, 450, 150e-9, coef_set);
      env.plant.iload   = 12.0;
      env.adc.noise_lsb = 1;
      reset_dut();
      apply_settings();
      start_up(0.55, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(20000);
      for (int p = 0; p < num_phases; p++) regs.write_phase(p, PH_COUNT, 0);
      regs.write("STATUS", 32'hFFFF);

      cfg.vref_target = dac_code(0.9);
      regs.write("VREF_TARGET", cfg.vref_target);
      regs.commit();
      wait_clocks(40000);
      check_regulation(0.9, 0.010, 10000, $sformatf("%.0f V in after the ramp", vin));
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        check(raw[15:0] == 0, $sformatf(
              "%.0f V in: phase %0d truncated %0d cycles in the ramp", vin, p, raw[15:0]));
      end
      read_status(raw);
      check(!raw[ST_TRUNC], $sformatf("%.0f V in: STATUS.TRUNC set", vin));
      check_no_faults($sformatf("%.0f V in", vin));
    endtask

    task body();
      ramp_at(5.0, "vin5");
      ramp_at(12.0, "vin12");
    endtask
  endclass

  // Frequency change by commit in both directions while the detector is cutting.
  // A load step just before each commit makes the phases saturate, so requests
  // are in flight when the new period activates.
  class fg_test_freq_change extends fg_test_base;
    real base_load = 24.0;

    function new(string name = "freq_change");
      super.new(name);
      budget_clocks = 300000;
    endfunction

    task watch(int clocks, string label);
      real mean, vmin, vmax;
      measure_vout(clocks, mean, vmin, vmax);
      note($sformatf("%s: Vout %.4f to %.4f, mean %.4f", label, vmin, vmax, mean));
      check(vmin > 0.75 - 0.128 && vmax < 0.75 + 0.128, $sformatf(
            "%s: Vout %.4f to %.4f left the OVP/UVP thresholds", label, vmin, vmax));
    endtask

    // Load step, truncations seen, then the commit and the load back
    task change(int period, int blank, int adc_lat, int knee_code, real step, string label);
      bit [31:0] raw;
      int truncations = 0;
      for (int p = 0; p < num_phases; p++) regs.write_phase(p, PH_COUNT, 0);
      env.plant.iload = base_load + step;
      watch(3000, {label, ", load step"});
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        truncations += int'(raw[15:0]);
      end
      note($sformatf("%s: %0d truncations before the commit", label, truncations));
      check(truncations > 0, {label, ": no truncation pending at the commit"});

      cfg.period  = period;
      cfg.blank   = blank;
      cfg.adc_lat = adc_lat;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = knee_code;
      apply_settings();
      env.plant.iload = base_load;
      watch(30000, {label, ", after the commit"});
    endtask

    task body();
      bit ok;
      // Short dead times: at 4 MHz each clock of dead time costs 0.6% of duty
      rail_defaults(12.0, 0.75, 1500, 150e-9, "vin12");
      cfg.max_on = 112;
      cfg.dt_lh  = 4;
      cfg.dt_hl  = 4;
      for (int p = 0; p < num_phases; p++) env.plant.isat_nominal[p] = 10.0;
      env.plant.iload = base_load;
      reset_dut();
      apply_settings();
      start_up(0.75, 0.3, 80000, ok);
      if (!ok) return;
      watch(20000, "300 kHz");

      // 300 kHz to 4 MHz while the slope detector cuts the stepped load
      change(112, 4, 1, cur_max(sample_width), 12.0, "to 4 MHz");
      check_regulation(0.75, 0.010, 10000, "4 MHz");

      // A 10 A peak limit at 4 MHz, then back while it cuts the stepped load
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = current_code(10.0, sample_width);
        regs.write_phase(p, PH_KNEE_INIT, 32'(cfg.knee_init[p]));
      end
      regs.commit();
      watch(20000, "4 MHz with a 10 A peak limit");
      change(1500, 12, 4, cur_max(sample_width), 40.0, "to 300 kHz");
      check_no_faults("end of run");
    endtask
  endclass

  // Frequency change by commit in both directions while a detection is
  // pending, at loads that the saturation-limited phases can carry. Both
  // directions keep Vout inside the OVP and UVP thresholds. The 4 MHz stage
  // also forces one pre-check cancellation on phase 0 and logs how far the
  // duty command moves after it.
  class fg_test_freq_change_pending extends fg_test_base;
    real vref = 0.75;
    real base_load = 12.0;
    real run_min = 1.0e9;
    real run_max = -1.0e9;

    function new(string name = "freq_change_pending");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task watch(int clocks, string label);
      real mean, vmin, vmax;
      measure_vout(clocks, mean, vmin, vmax);
      if (vmin < run_min) run_min = vmin;
      if (vmax > run_max) run_max = vmax;
      note($sformatf("%s: Vout %.4f to %.4f, mean %.4f", label, vmin, vmax, mean));
      check(vmin > vref - 0.128 && vmax < vref + 0.128, $sformatf(
            "%s: Vout %.4f to %.4f left the OVP/UVP thresholds", label, vmin, vmax));
    endtask

    task clear_counts();
      for (int p = 0; p < num_phases; p++) regs.write_phase(p, PH_COUNT, 32'h0000_00FF);
    endtask

    task read_truncations(output int total);
      bit [31:0] raw;
      total = 0;
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        total += int'(raw[15:0]);
      end
    endtask

    // COMMIT write with the load changed in the same clock, then the activation
    task commit_with_load(real load);
      bit [31:0] value;
      int waited = 0;
      regs.write("COMMIT", 1);
      env.plant.iload = load;
      env.clear_window();
      do begin
        regs.read("COMMIT", value);
        waited += 3;
      end while (value[0] && waited < 4000);
      check(!value[0], "commit still in flight at its timeout");
      if (env.win_min < run_min) run_min = env.win_min;
      if (env.win_max > run_max) run_max = env.win_max;
      check(env.win_min > vref - 0.128 && env.win_max < vref + 0.128, $sformatf(
            "Vout %.4f to %.4f around the activation", env.win_min, env.win_max));
      sync_models();
    endtask

    task read_duty_trace(int clocks, ref real trace[$]);
      bit [31:0] raw;
      longint stop = env.clock + clocks;
      while (env.clock < stop) begin
        regs.read("DUTY", raw);
        trace.push_back(real'(raw[15:0]) / 65536.0);
      end
    endtask

    // One off-time sample of phase 0 forced far above the knee, so the
    // pre-check of the next start cancels that pulse
    task precheck_cancel();
      real trace_before[$], trace_after[$];
      real mean = 0.0, low = 1.0, high = 0.0, after_low = 1.0;
      longint start;
      bit [31:0] raw;
      int cut0 = 0, cut_other = 0;

      env.mon.keep_starts = 1;
      env.mon.track[0].starts.delete();
      wait_clocks(3 * cfg.period);
      clear_counts();
      read_duty_trace(400, trace_before);
      foreach (trace_before[k]) begin
        mean += trace_before[k];
        if (trace_before[k] < low) low = trace_before[k];
        if (trace_before[k] > high) high = trace_before[k];
      end
      mean /= real'(trace_before.size());

      start = env.mon.track[0].starts[$];
      while (start < env.clock + 20) start += cfg.period;
      env.adc.force_value = (1 << sample_width) - 1;
      env.adc.force_from  = start - 3;
      env.adc.force_until = start;
      env.adc.force_phase = 0;
      wait_until_clock(start + 1);
      env.adc.force_phase = -1;
      read_duty_trace(100, trace_after);
      foreach (trace_after[k]) if (trace_after[k] < after_low) after_low = trace_after[k];
      wait_clocks(2 * cfg.period);

      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        if (p == 0) cut0 = int'(raw[15:0]);
        else cut_other += int'(raw[15:0]);
      end
      note($sformatf(
           "pre-check cancellation at clock %0d: DUTY %.4f mean (%.4f to %.4f) before, lowest %.4f within 100 clocks after",
           start,
           mean,
           low,
           high,
           after_low
           ));
      check(cut0 == 1 && cut_other == 0, $sformatf(
            "forced pre-check: phase 0 cut %0d times, other phases %0d, expected 1 and 0",
            cut0,
            cut_other
            ));
      env.mon.keep_starts = 0;
    endtask

    task body();
      bit ok;
      int truncations;

      rail_defaults(12.0, vref, 1500, 150e-9, "vin12");
      cfg.dt_lh = 4;
      cfg.dt_hl = 4;
      for (int p = 0; p < num_phases; p++) env.plant.isat_nominal[p] = 10.0;
      env.plant.iload = base_load;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 80000, ok);
      if (!ok) return;
      watch(20000, "300 kHz");

      // 300 kHz to 4 MHz, committed while the slope test cuts a load step
      cfg.period  = 112;
      cfg.max_on  = 112;
      cfg.blank   = 4;
      cfg.adc_lat = 1;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = current_code(5.0, sample_width);
      program_settings();
      clear_counts();
      env.plant.iload = 22.0;
      watch(1500, "300 kHz, load step");
      read_truncations(truncations);
      note($sformatf("to 4 MHz: %0d truncations before the commit", truncations));
      check(truncations > 0, "to 4 MHz: no truncation pending at the commit");
      commit_with_load(22.0);
      watch(30000, "4 MHz with a 5 A peak limit");
      check_regulation(vref, 0.010, 10000, "4 MHz");

      precheck_cancel();
      watch(10000, "4 MHz after the pre-check cancellation");

      // 4 MHz to 300 kHz, committed while the peak limit cuts a load step
      cfg.period  = 1500;
      cfg.max_on  = 1500;
      cfg.blank   = 12;
      cfg.adc_lat = 4;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = cur_max(sample_width);
      program_settings();
      clear_counts();
      env.plant.iload = 36.0;
      watch(600, "4 MHz, load step");
      read_truncations(truncations);
      note($sformatf("to 300 kHz: %0d truncations before the commit", truncations));
      check(truncations > 0, "to 300 kHz: no truncation pending at the commit");
      commit_with_load(base_load);
      watch(30000, "300 kHz");
      check_regulation(vref, 0.010, 10000, "300 kHz");
      note($sformatf("Vout %.4f to %.4f over the whole run", run_min, run_max));
      check_no_faults("end of run");
    endtask
  endclass

  // Enable into a precharged output: the gates stay off in PREBIAS, no OVP,
  // and Vout rises from the precharge without a dip
  class fg_test_precharge_start extends fg_test_base;
    function new(string name = "precharge_start");
      super.new(name);
      budget_clocks = 320000;
    endfunction

    task leg(real precharge);
      bit [31:0] raw;
      int state, last = SEQ_OFF;
      longint stop;
      real low = 1.0e9, high = -1.0e9;
      bit switched_early = 0;
      string label = $sformatf("precharge %.2f V", precharge);

      // No load until RUN, because a loaded output would sag during the long
      // PREBIAS ramp with the gates off and hide what the controller does
      env.plant.iload = 0.0;
      env.plant.gload = 0.0;
      reset_dut();
      apply_settings();
      env.plant.precharge(precharge);
      enable_rail();
      stop = env.clock + 120000;
      while (env.clock < stop) begin
        read_state(state, raw);
        if (env.plant.vout < low) low = env.plant.vout;
        if (env.plant.vout > high) high = env.plant.vout;
        if (state == SEQ_PREBIAS && (vif.hs_on !== '0 || vif.ls_on !== '0)) switched_early = 1;
        check(state >= last && state <= SEQ_RUN, $sformatf(
              "%s: state %0d after %0d", label, state, last));
        last = state;
        if (state == SEQ_RUN) break;
        wait_clocks(5);
      end
      check(last == SEQ_RUN, $sformatf("%s: no RUN, last state %0d", label, last));
      check(!switched_early, {label, ": gates on in PREBIAS"});
      note($sformatf("%s: Vout %.4f to %.4f up to RUN", label, low, high));
      check(low > precharge - 0.015, $sformatf("%s: Vout dipped to %.4f", label, low));
      check(high < 0.75 + 0.040, $sformatf("%s: Vout overshot to %.4f", label, high));
      env.plant.iload = 3.0;
      env.plant.gload = 1.0;
      wait_clocks(20000);
      check_regulation(0.75, 0.010, 10000, label);
      check_no_faults(label);
      regs.write("CTRL", 0);
    endtask

    task body();
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      leg(0.5);
      leg(0.72);
    endtask
  endclass

  function automatic fg_test_base create_loop_test(string name);
    case (name)
      "dvfs_ramp": begin
        fg_test_dvfs_ramp t = new();
        return t;
      end
      "freq_change": begin
        fg_test_freq_change t = new();
        return t;
      end
      "freq_change_pending": begin
        fg_test_freq_change_pending t = new();
        return t;
      end
      "precharge_start": begin
        fg_test_precharge_start t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
