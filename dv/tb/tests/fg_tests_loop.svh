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
      real lsb = isense_lsb(sample_width);
      real uvp_volts, limit, rise, cut, step;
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

      // Every pulse is cut at the limit under the step, so its load must stay
      // within what the six phases carry there at the UVP threshold. A pre-check
      // cut may come ceil(410 / R) clocks early, which lowers the cut current.
      uvp_volts = 0.75 - real'(cfg.uvp_th) * VERR_LSB;
      limit = real'(cfg.knee_init[0] - cfg.knee_margin) * lsb;
      rise = (env.plant.vin_nominal - uvp_volts) * TCLK / env.plant.l0[0];
      cut = limit - $ceil(410.0 / (256.0 * rise / lsb)) * rise;
      step = $floor(10.0 * (limit_capacity(uvp_volts, cut, limit, num_phases) -
                            uvp_volts * env.plant.gload - base_load)) / 10.0;
      note($sformatf("cuts at %.2f A carry %.2f A at the UVP threshold %.3f V, step %.1f A", cut,
                     limit_capacity(uvp_volts, cut, limit, num_phases), uvp_volts, step));
      change(1500, 12, 4, cur_max(sample_width), step, "to 300 kHz");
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
      cfg.lead_en = 1;
      leg(0.5);
      leg(0.72);
    endtask
  endclass


  // Rail watch for the loop tests, sampled every clock in the background
  class fg_loop_test extends fg_test_base;
    bit watching;
    real vmin;
    real vmax;
    real track_worst;
    real il_low;
    longint pgood_low;

    function new(string name);
      super.new(name);
    endfunction

    function void watch_clear();
      vmin = 1.0e9;
      vmax = -1.0e9;
      track_worst = 0.0;
      il_low = 1.0e9;
      pgood_low = 0;
    endfunction

    function void watch_sample();
      real v = env.plant.vout;
      real deviation = v - real'(vif.vref_code) * DAC_LSB;
      if (deviation < 0.0) deviation = -deviation;
      if (v < vmin) vmin = v;
      if (v > vmax) vmax = v;
      if (deviation > track_worst) track_worst = deviation;
      for (int p = 0; p < num_phases; p++) if (env.plant.il[p] < il_low) il_low = env.plant.il[p];
      if (vif.pgood !== 1'b1) pgood_low++;
    endfunction

    task start_watch();
      watch_clear();
      fork
        forever begin
          @(negedge vif.clk);
          #3;
          if (watching) watch_sample();
        end
      join_none
    endtask

    // OVP and UVP thresholds around a reference, in volts
    function bit inside_protection(real vref, real low, real high);
      return low > vref - real'(cfg.uvp_th) * VERR_LSB && high < vref + real'(cfg.ovp_th) * VERR_LSB;
    endfunction

    // 4 MHz timing: short dead times, blanking and ADC latency
    function void fast_timing();
      cfg.period  = 112;
      cfg.max_on  = 112;
      cfg.dt_lh   = 4;
      cfg.dt_hl   = 4;
      cfg.blank   = 4;
      cfg.adc_lat = 1;
    endfunction

    function void slow_timing(int period);
      cfg.period  = period;
      cfg.max_on  = period;
      cfg.dt_lh   = 4;
      cfg.dt_hl   = 4;
      cfg.blank   = 12;
      cfg.adc_lat = 4;
    endfunction

    task zero_counts();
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

    function longint last_activation();
      return sb.model.act_from[$];
    endfunction

    // Truncated pulses the model reported in the given clocks
    function int truncated_between(longint first, longint last);
      int count = 0;
      foreach (sb.cycles[k])
      if (sb.cycles[k].truncated && sb.cycles[k].report_clock >= first &&
          sb.cycles[k].report_clock <= last)
        count++;
      return count;
    endfunction
  endclass

  // Frequency change by commit with a detection pending at the activation,
  // under a load that every phase carries below its knee at both periods.
  // One phase's codes are forced to full scale over its last old-period pulse,
  // so the peak test (or the pre-check at 4 MHz) cuts it, and the error
  // samples are held off from the cut to the activation. The loss of that
  // old-period pulse is then taken by the first sample under the new period.
  class fg_test_freq_change_commit extends fg_loop_test;
    real vref = 0.75;
    real load = 22.7;

    function new(string name = "freq_change_commit");
      super.new(name);
      budget_clocks = 400000;
    endfunction

    task settle(int clocks, string label);
      watch_clear();
      wait_clocks(clocks);
      note($sformatf("%s: Vout %.4f to %.4f", label, vmin, vmax));
      check(inside_protection(vref, vmin, vmax), $sformatf(
            "%s: Vout %.4f to %.4f left the OVP/UVP thresholds", label, vmin, vmax));
    endtask

    // Activation clock of the commit just copied, in model clocks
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

    task commit_pending(int old_period, string label);
      longint activation, start, taken_clock;
      real taken;
      int p = num_phases - 1;
      bit [31:0] value;
      int pending;

      watch_clear();
      regs.write("COMMIT", 1);
      activation = next_activation();
      start = activation - (old_period - 1 - sb.model.offset[p]);
      check(start > sb.model.now + 8, {label, ": commit written too late for the forced cut"});
      env.adc.force_phase = p;
      env.adc.force_value = (1 << sample_width) - 1;
      env.adc.force_from  = start + MODEL_CLOCK_OFFSET - 4;
      env.adc.force_until = activation + MODEL_CLOCK_OFFSET;
      wait_until_clock(start + MODEL_CLOCK_OFFSET);
      env.eadc.next_valid = activation + MODEL_CLOCK_OFFSET + 2;
      wait_until_clock(activation + MODEL_CLOCK_OFFSET + 2);
      env.adc.force_phase = -1;
      regs.read("COMMIT", value);
      check(!value[0], {label, ": commit still in flight after its activation"});
      sync_models();
      check(last_activation() == activation + 1, $sformatf(
            "%s: activation at %0d, predicted %0d", label, last_activation() - 1, activation));

      pending = truncated_between(start, activation);
      taken_clock = sb.model.sf_last_clock;
      taken = real'(sb.model.sf_last) / 4294967296.0;
      wait_clocks(60);
      note($sformatf(
           "%s: activation at %0d, %0d pulse cut before it, first loss taken at %0d (%.5f duty)",
           label, activation, pending, taken_clock, taken));
      check(pending > 0, {label, ": no truncation pending at the activation"});
      check(taken_clock > activation && taken_clock < activation + 16,
            {label, ": the pending loss was not taken by the first sample after the activation"});
      check(inside_protection(vref, vmin, vmax), $sformatf(
            "%s: Vout %.4f to %.4f around the activation", label, vmin, vmax));
    endtask

    task leg(int from_period, string label);
      bit ok;
      string up = $sformatf("%s to 4 MHz", label);
      string down = $sformatf("4 MHz to %s", label);

      rail_defaults(12.0, vref, from_period, 150e-9, "vin12");
      slow_timing(from_period);
      cfg.peak_backstop = 1;
      for (int p = 0; p < num_phases; p++) begin
        env.plant.isat_nominal[p] = 12.0;
        cfg.knee_init[p] = current_code(13.5, sample_width);
      end
      env.plant.iload = load;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      settle(30000, label);

      fast_timing();
      program_settings();
      commit_pending(from_period, up);
      settle(30000, {up, ", after the activation"});
      check_regulation(vref, 0.010, 8000, up);

      slow_timing(from_period);
      program_settings();
      commit_pending(112, down);
      settle(30000, {down, ", after the activation"});
      check_regulation(vref, 0.010, 8000, down);
      check_no_faults(label);
      regs.write("CTRL", 0);
    endtask

    task body();
      start_watch();
      watching = 1;
      leg(1500, "300 kHz");
      leg(450, "1 MHz");
    endtask
  endclass

  // Error samples stop for four periods while the slope test cuts every
  // cycle. Each phase keeps only its newest loss, so the first sample after
  // the gap lowers the history by about one cycle's loss per phase, not by
  // every loss of the gap.
  class fg_test_sf_gap extends fg_loop_test;
    real vref = 0.75;

    function new(string name = "sf_gap");
      super.new(name);
      budget_clocks = 220000;
    endfunction

    task body();
      bit ok;
      longint gap_from, gap_to;
      real lost = 0.0, expected, seen;
      int cut = 0, cycles = 0;

      rail_defaults(12.0, vref, 1500, 150e-9, "vin12");
      slow_timing(1500);
      cfg.aw_shift = 3;
      for (int p = 0; p < num_phases; p++) begin
        env.plant.isat_nominal[p] = 7.0;
        cfg.knee_init[p] = current_code(9.0, sample_width);
      end
      env.plant.iload = 24.0;
      start_watch();
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      wait_clocks(30000);
      watching = 1;
      watch_clear();

      // The gap, then one sample
      gap_from = sb.model.now;
      env.eadc.enabled = 0;
      wait_clocks(4 * 1500);
      gap_to = sb.model.now;
      env.eadc.enabled = 1;
      env.eadc.next_valid = env.clock + 1;
      wait_clocks(8);
      seen = real'(sb.model.sf_last) / 4294967296.0;
      check(sb.model.sf_last_clock > gap_to && sb.model.sf_last_clock < gap_to + 8,
            "the first sample after the gap took no loss");

      // Every pulse is cut at the knee here, so the command shows only in the
      // DUTY reads, which the scoreboard compares
      repeat (40) begin
        bit [31:0] raw;
        regs.read("DUTY", raw);
        wait_clocks(7);
      end

      // Mean loss of one cycle per phase over the gap, from the predicted cycles
      foreach (sb.cycles[k]) begin
        fg_cycle c = sb.cycles[k];
        if (c.report_clock < gap_from || c.report_clock > gap_to) continue;
        cycles++;
        if (c.ton > c.delivered) begin
          cut++;
          lost += real'(c.ton - c.delivered) / real'(c.period);
        end
      end
      expected = lost / real'(cycles) / real'(1 << cfg.aw_shift);
      note($sformatf(
           "%0d of %0d cycles cut in the gap, mean loss per cycle %.5f duty, first sample after it lowers the history by %.5f",
           cut, cycles, expected, seen));
      check(cut > num_phases, "the slope test did not cut through the gap");
      check(seen < 2.0 * expected, $sformatf(
            "the sample after the gap lowered the history by %.5f, more than twice one cycle's loss %.5f",
            seen, expected));
      wait_clocks(20000);
      note($sformatf("Vout %.4f to %.4f from the gap on", vmin, vmax));
      check(inside_protection(vref, vmin, vmax), "Vout left the OVP/UVP thresholds");
      check_no_faults("end of run");
    endtask
  endclass

  // A sample whose command the PWM cannot deliver holds the history. At
  // 4 MHz with MIN_OFF 87 the on-time bound is 17 clocks, below the duty that
  // 0.8 V at 5 V in needs, so the rail sags inside UVP with its history held,
  // and comes back without overshoot when MIN_OFF is lowered. DUTY is only
  // printed: with the history part held, b0 alone turns the growing error
  // into command.
  class fg_test_windup_min_off extends fg_loop_test;
    real vref = 0.80;

    function new(string name = "windup_min_off");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task read_duty(int clocks, output real mean, output real high);
      bit [31:0] raw;
      longint stop = env.clock + clocks;
      int count = 0;
      mean = 0.0;
      high = 0.0;
      while (env.clock < stop) begin
        regs.read("DUTY", raw);
        mean += real'(raw[15:0]) / 65536.0;
        if (real'(raw[15:0]) / 65536.0 > high) high = real'(raw[15:0]) / 65536.0;
        count++;
        wait_clocks(20);
      end
      mean /= real'(count);
    endtask

    task body();
      bit ok;
      real bound, mean, high, early_mean, early_high;
      longint held_before;
      rail_defaults(5.0, vref, 450, 150e-9, "vin5");
      slow_timing(450);
      env.plant.iload = 3.0;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      wait_clocks(20000);

      // 4 MHz with an on-time bound below the needed duty
      fast_timing();
      cfg.min_off = 87;
      bound = real'(((longint'(112 - 4 - 4 - 87) * ((longint'(1) << 32) / 112)) >>> 16)) / 65536.0;
      held_before = sb.model.bound_samples;
      start_watch();
      watching = 1;
      apply_settings();
      wait_clocks(2000);
      read_duty(8000, early_mean, early_high);
      wait_clocks(20000);
      read_duty(8000, mean, high);
      watching = 0;
      note($sformatf(
           "bound %.4f: DUTY mean %.4f (highest %.4f) early in the limit, %.4f (highest %.4f) 30000 clocks on, %0d held samples, Vout %.4f to %.4f",
           bound, early_mean, early_high, mean, high, sb.model.bound_samples - held_before, vmin,
           vmax));
      check(sb.model.bound_samples - held_before > 1000, "the history was not held at the bound");
      check(inside_protection(vref, vmin, vmax), $sformatf(
            "Vout %.4f to %.4f in the limit left the OVP/UVP thresholds", vmin, vmax));

      // Release the bound
      cfg.min_off = 8;
      watch_clear();
      watching = 1;
      apply_settings();
      wait_clocks(30000);
      watching = 0;
      note($sformatf("after the release: Vout %.4f to %.4f", vmin, vmax));
      check(vmax < vref + real'(cfg.pg_win) * VERR_LSB, $sformatf(
            "Vout overshot to %.4f after the release, outside the pgood window", vmax));
      check(inside_protection(vref, vmin, vmax), $sformatf(
            "Vout %.4f to %.4f after the release left the OVP/UVP thresholds", vmin, vmax));
      check_regulation(vref, 0.010, 8000, "after the release");
      check_no_faults("end of run");
    endtask
  endclass

  // Nonlinear load-step path on the reference board of the interface
  // specification: 3 A to 21 A and back after 60,000 clocks on two phases.
  // The path engages, every enabled phase comes back, and undershoot,
  // overshoot and recovery stay inside the specified bounds.
  class fg_test_nl_step extends fg_loop_test;
    real vref = 0.75;
    real light = 3.0;
    real heavy = 21.0;
    int step_period = 1500;
    int window_clocks = 60000;

    function new(string name = "nl_step");
      super.new(name);
      budget_clocks = 320000;
      void'($value$plusargs("STEP_PERIOD=%d", step_period));
    endfunction

    // Specified bounds in volts and clocks; a recovery bound of zero is none
    function void bounds(bit up, output real under, output real over, output int recovery);
      under = up ? 0.080 : 0.030;
      over = up ? 0.020 : 0.060;
      recovery = 25000;
      if (step_period == 1500 && up) begin
        over = 0.080;
        recovery = 12000;
      end
      if (step_period == 1500 && !up) recovery = 0;
      if (step_period == 112 && up) begin
        under = 0.065;
        recovery = 10000;
      end
    endfunction

    // One step, followed for the measuring window
    task step(bit up, string label);
      real under, over, under_max, over_max;
      int recovery, recovery_max;
      longint last_out = -1;
      longint nl_before = sb.model.nl_samples;
      longint all_active = -1;
      bit [31:0] raw;
      real v;

      env.plant.iload = up ? heavy : light;
      under = 0.0;
      over  = 0.0;
      for (int k = 0; k < window_clocks; k++) begin
        @(negedge vif.clk);
        #3;
        v = env.plant.vout;
        if (vref - v > under) under = vref - v;
        if (v - vref > over) over = v - vref;
        if (v < vref - 0.010 || v > vref + 0.010) last_out = k;
        if (all_active < 0 && popcount8(sb.model.mask) == num_phases) all_active = k;
      end
      recovery = int'(last_out + 1);
      bounds(up, under_max, over_max, recovery_max);
      note($sformatf(
           "%s: undershoot %.1f mV, overshoot %.1f mV, recovery %0d clocks (bounds %.0f, %.0f, %0d), %0d engaged samples, all phases from clock %0d",
           label, 1000.0 * under, 1000.0 * over, recovery, 1000.0 * under_max, 1000.0 * over_max,
           recovery_max, sb.model.nl_samples - nl_before, all_active));
      if (up) check(sb.model.nl_samples > nl_before, {label, ": the nonlinear path never engaged"});
      check(under <= under_max, $sformatf("%s: undershoot %.1f mV above %.0f mV", label,
                                          1000.0 * under, 1000.0 * under_max));
      check(over <= over_max, $sformatf("%s: overshoot %.1f mV above %.0f mV", label,
                                        1000.0 * over, 1000.0 * over_max));
      check(recovery_max == 0 || recovery <= recovery_max, $sformatf(
            "%s: recovery %0d clocks above %0d", label, recovery, recovery_max));
      if (up) begin
        regs.read("STATE", raw);
        check(raw[15:8] == 8'((1 << num_phases) - 1), $sformatf(
              "%s: phase mask 0x%02h after the step", label, raw[15:8]));
      end
    endtask

    task body();
      bit ok;
      bit [31:0] raw;
      string label = $sformatf("PERIOD %0d", step_period);

      rail_defaults(12.0, vref, 450, 150e-9, "vin12");
      slow_timing(450);
      cfg.nl_en = 1;
      cfg.nl_thresh = 20;
      cfg.nl_gain = 300;
      cfg.auto_phase = 1;
      cfg.min_phases = 2;
      cfg.drop_th = current_code(2.0, sample_width);
      cfg.add_th = current_code(6.0, sample_width);
      env.plant.iload = light;
      env.plant.gload = 1.0;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;

      // The period under test, then 60,000 clocks at the light load
      if (step_period == 112) fast_timing();
      else slow_timing(step_period);
      apply_settings();
      wait_clocks(window_clocks);
      regs.read("STATE", raw);
      note($sformatf("%s: %0d active phases at %.1f A", label, popcount8(int'(raw[15:8])), light));
      check(raw[15:8] == 8'h03, $sformatf("%s: phase mask 0x%02h before the step, expected two phases",
                                          label, raw[15:8]));

      step(1, $sformatf("%s, %.0f to %.0f A", label, light, heavy));
      step(0, $sformatf("%s, %.0f to %.0f A", label, heavy, light));
      check_no_faults(label);
    endtask
  endclass

  // A sample with the nonlinear path engaged drops the pending shortfall. Load
  // steps on saturating inductors make the slope test cut pulses while the
  // path is engaged, so such samples find reports pending. A design that kept
  // the shortfall would lower its history there and its on-times would leave
  // the model's.
  class fg_test_nl_shortfall extends fg_loop_test;
    real vref = 0.75;

    function new(string name = "nl_shortfall");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task body();
      bit ok;
      int truncations;
      rail_defaults(12.0, vref, 1500, 150e-9, "vin12");
      slow_timing(1500);
      cfg.nl_en = 1;
      cfg.nl_thresh = 8;
      cfg.nl_gain = 'h0100;
      for (int p = 0; p < num_phases; p++) env.plant.isat_nominal[p] = 10.0;
      env.plant.iload = 6.0;
      start_watch();
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      wait_clocks(10000);
      zero_counts();
      watching = 1;
      watch_clear();
      for (int k = 0; k < 4; k++) begin
        env.plant.iload = 24.0;
        wait_clocks(12000);
        env.plant.iload = 6.0;
        wait_clocks(12000);
      end
      read_truncations(truncations);
      note($sformatf(
           "%0d truncations, %0d nonlinear samples, %0d of them dropped a pending shortfall, Vout %.4f to %.4f",
           truncations, sb.model.nl_samples, sb.model.nl_discards, vmin, vmax));
      check(truncations > 0, "no pulse was cut");
      check(sb.model.nl_discards >= 3, $sformatf(
            "only %0d nonlinear samples found a shortfall pending", sb.model.nl_discards));
      check(inside_protection(vref, vmin, vmax), "Vout left the OVP/UVP thresholds");
      check_no_faults("end of run");
    endtask
  endclass

  // Enable into outputs charged to several levels below and above the target,
  // at both ends of the input range, or from 0 V at 4 MHz with +START_4MHZ.
  // Up to RUN the output is never pulled more than 15 mV below where it
  // started (or the target), at PERIOD 450 never rises more than 40 mV above
  // it, and no protection trips.
  class fg_test_precharge_levels extends fg_loop_test;
    real target = 0.75;
    real overshoot_limit = 0.040;

    function new(string name = "precharge_levels");
      super.new(name);
      budget_clocks = 1500000;
    endfunction

    task leg(real vin, real precharge, int period = 450);
      bit [31:0] raw;
      int state, last = SEQ_OFF;
      bit switched_early = 0;
      real floor_volts, top_volts;
      string label = $sformatf("%.0f V in, PERIOD %0d, precharge %.2f V", vin, period, precharge);

      rail_defaults(vin, target, 450, 150e-9, vin < 8.0 ? "vin5" : "vin12");
      if (period == 112) fast_timing();
      cfg.lead_en = 1;
      env.plant.iload = 0.0;
      env.plant.gload = 0.0;
      reset_dut();
      apply_settings();
      env.plant.precharge(precharge);
      watch_clear();
      watching = 1;
      enable_rail();
      while (env.clock < budget_clocks) begin
        read_state(state, raw);
        if (state == SEQ_PREBIAS && (vif.hs_on !== '0 || vif.ls_on !== '0)) switched_early = 1;
        check(state >= last && state <= SEQ_RUN, $sformatf(
              "%s: state %0d after %0d", label, state, last));
        last = state;
        if (state == SEQ_RUN) break;
        wait_clocks(5);
      end
      watching = 0;
      check(last == SEQ_RUN, $sformatf("%s: no RUN, last state %0d", label, last));
      check(!switched_early, {label, ": gates on in PREBIAS"});
      floor_volts = (precharge < target ? precharge : target) - 0.015;
      top_volts = (precharge > target ? precharge : target) + overshoot_limit;
      note($sformatf("%s: Vout %.4f to %.4f up to RUN, lowest phase current %.2f A", label, vmin,
                     vmax, il_low));
      check(vmin > floor_volts, $sformatf("%s: Vout pulled down to %.4f", label, vmin));

      // The specification bounds the overshoot of starts at PERIOD 450
      if (period == 450)
        check(vmax < top_volts, $sformatf("%s: Vout overshot to %.4f", label, vmax));
      // The output settles unloaded, then takes a load
      watch_clear();
      watching = 1;
      wait_clocks(20000);
      watching = 0;
      note($sformatf("%s: Vout %.4f to %.4f over 20000 clocks of RUN", label, vmin, vmax));
      env.plant.iload = 3.0;
      env.plant.gload = 1.0;
      wait_clocks(15000);
      check_regulation(target, 0.010, 5000, label);
      check_no_faults(label);
      regs.write("CTRL", 0);
    endtask

    task body();
      real levels[4] = '{0.0, 0.40, 0.72, 0.82};
      start_watch();
      if ($test$plusargs("START_4MHZ")) begin
        // From 0 V at 4 MHz, where MIN_ON pulses used to lift the early ramp
        leg(5.0, 0.0, 112);
        leg(12.0, 0.0, 112);
        return;
      end
      foreach (levels[k]) begin
        leg(5.0, levels[k]);
        leg(12.0, levels[k]);
      end
    endtask
  endclass

  // DVFS ramps between 0.55 V and 0.9 V under 12 A with the reference
  // feed-forward on, at 5 V and 12 V in and at every period corner. Vout stays
  // within the specified distance of the reference and pgood stays high for
  // the 60,000 clocks after each target commit.
  class fg_test_dvfs_track extends fg_loop_test;
    real track_limit = 0.032;
    int window_clocks = 60000;

    function new(string name = "dvfs_track");
      super.new(name);
      budget_clocks = 1400000;
    endfunction

    task ramp(real volts, string label);
      watch_clear();
      watching = 1;
      cfg.vref_target = dac_code(volts);
      regs.write("VREF_TARGET", cfg.vref_target);
      regs.commit();
      wait_clocks(window_clocks);
      watching = 0;
      note($sformatf(
           "%s: Vout %.4f to %.4f, worst distance from the reference %.1f mV, pgood low %0d clocks",
           label, vmin, vmax, 1000.0 * track_worst, pgood_low));
      check(track_worst <= track_limit, $sformatf("%s: Vout %.1f mV from the reference", label,
                                                  1000.0 * track_worst));
      check(pgood_low == 0, $sformatf("%s: pgood low for %0d clocks", label, pgood_low));
    endtask

    task run_at(real vin, int period);
      bit ok;
      string label = $sformatf("%.0f V in, PERIOD %0d", vin, period);
      rail_defaults(vin, 0.55, 450, 150e-9, vin < 8.0 ? "vin5" : "vin12");
      slow_timing(450);
      cfg.ff_en = 1;
      env.plant.iload = 12.0;
      reset_dut();
      apply_settings();
      start_up(0.55, 0.0, 80000, ok);
      if (!ok) return;
      if (period == 112) fast_timing();
      else slow_timing(period);
      apply_settings();
      wait_clocks(30000);
      check(vif.pgood === 1'b1, {label, ": pgood low before the ramps"});
      ramp(0.9, {label, ", up"});
      ramp(0.55, {label, ", down"});
      check_no_faults(label);
      regs.write("CTRL", 0);
    endtask

    task body();
      int periods[3] = '{1500, 450, 112};
      start_watch();
      foreach (periods[k]) begin
        run_at(5.0, periods[k]);
        run_at(12.0, periods[k]);
      end
    endtask
  endclass

  // Loop tests that check every shortfall against the Shortfall rule: the
  // least newest loss over the active phases, taken on the sample after F + 6.
  // They hold the phase mask fixed, because that rule counts a loss only when
  // every active phase was cut.
  class fg_shortfall_test extends fg_loop_test;
    longint sample_clock[$];
    longint sample_error[$];
    longint taken_clock[$];
    longint taken_value[$];
    longint seen_accept = -1;
    longint seen_taken = -1;
    bit logging;
    longint report_at[8][$];
    longint report_loss[8][$];
    int mismatches;
    int lossy_samples;
    int engaged_lossy;
    longint largest;

    function new(string name);
      super.new(name);
    endfunction

    // Accepted samples and the losses the model took, sampled every clock
    task start_log();
      fork
        forever begin
          @(negedge vif.clk);
          #3;
          if (logging) log_step();
        end
      join_none
    endtask

    function void log_step();
      if (sb.model.last_accept != seen_accept) begin
        seen_accept = sb.model.last_accept;
        sample_clock.push_back(seen_accept);
        sample_error.push_back(sb.model.seq_e);
      end
      if (sb.model.sf_last_clock != seen_taken) begin
        seen_taken = sb.model.sf_last_clock;
        taken_clock.push_back(seen_taken);
        taken_value.push_back(sb.model.sf_last);
      end
    endfunction

    // N of one report, converted with the period of its own start
    function longint newest_loss(fg_cycle c);
      longint clocks = (c.ton > c.delivered) ? longint'(c.ton - c.delivered) : 0;
      longint trim = (c.trim > 0) ? longint'(c.trim) : 0;
      longint value = clocks * (((longint'(1) << 32) / c.period) / 256) - 256 * trim;
      return (value > 0) ? value : 0;
    endfunction

    function void collect_reports(longint from);
      foreach (report_at[p]) begin
        report_at[p].delete();
        report_loss[p].delete();
      end
      foreach (sb.cycles[k]) begin
        fg_cycle c = sb.cycles[k];
        if (!c.reported || c.report_clock < from || !cfg.phase_en[c.phase]) continue;
        report_at[c.phase].push_back(c.report_clock);
        report_loss[c.phase].push_back(newest_loss(c));
      end
    endfunction

    // N_q as held in a clock: written on the edge that ends F + 2
    function longint held_loss(int q, longint clock);
      for (int i = report_at[q].size() - 1; i >= 0; i--)
        if (report_at[q][i] + 3 <= clock) return report_loss[q][i];
      return 0;
    endfunction

    // C of a report in clock F, the least N over the mask in F + 3
    function longint least_loss(longint report);
      longint least = -1;
      for (int q = 0; q < num_phases; q++) begin
        longint value;
        if (!cfg.phase_en[q]) continue;
        value = held_loss(q, report + 3);
        if (least < 0 || value < least) least = value;
      end
      return (least < 0) ? 0 : least;
    endfunction

    // sf of a sample in clock t whose predecessor came in clock previous:
    // each phase's newest report with t_prev < F + 6 <= t replaces its pending
    // loss
    function longint expected_shortfall(longint t, longint previous);
      longint sum = 0;
      longint sf;
      int active = popcount8(int'(cfg.phase_en));
      longint recip = (2 * 65536 / active + 1) / 2;
      for (int p = 0; p < num_phases; p++) begin
        for (int i = report_at[p].size() - 1; i >= 0; i--) begin
          longint report = report_at[p][i];
          if (report + 6 > t) continue;
          if (report + 6 > previous) sum += least_loss(report) >>> cfg.aw_shift;
          break;
        end
      end
      sf = (sum * recip) >>> 8;
      return (sf > (longint'(1) << 32)) ? (longint'(1) << 32) : sf;
    endfunction

    function longint taken_at(longint t);
      foreach (taken_clock[k]) if (taken_clock[k] == t) return taken_value[k];
      return 0;
    endfunction

    // Every sample with its valid in [from, to] against the rule. The
    // scoreboard holds the design's commands to the model's, so a design that
    // dropped or kept a loss the rule gives would fail there as well.
    function void check_samples(longint from, longint to, string label);
      mismatches = 0;
      lossy_samples = 0;
      engaged_lossy = 0;
      largest = 0;
      collect_reports(from - 4 * cfg.period - 64);
      for (int i = 1; i < sample_clock.size(); i++) begin
        longint t = sample_clock[i];
        longint expected, seen;
        longint magnitude = (sample_error[i] < 0) ? -sample_error[i] : sample_error[i];
        bit engaged = cfg.nl_en && magnitude > cfg.nl_thresh;
        if (t < from || t > to) continue;
        expected = expected_shortfall(t, sample_clock[i-1]);
        if (engaged && expected > 0) engaged_lossy++;
        if (engaged) expected = 0;
        if (expected > 0) lossy_samples++;
        if (expected > largest) largest = expected;
        seen = taken_at(t);
        if (seen != expected) begin
          mismatches++;
          if (mismatches <= 5)
            note($sformatf("%s: sample at %0d took %0d, the rule gives %0d%s", label, t, seen,
                           expected, engaged ? " (engaged)" : ""));
        end
      end
      note($sformatf(
           "%s: %0d samples with a loss by the rule, largest %.6f duty, %0d engaged samples with a loss pending, %0d mismatches",
           label, lossy_samples, real'(largest) / 4294967296.0, engaged_lossy, mismatches));
      check(mismatches == 0, $sformatf("%s: %0d samples took another loss than the rule gives",
                                       label, mismatches));
    endfunction

    task read_duty_for(int clocks);
      bit [31:0] raw;
      longint stop = env.clock + clocks;
      while (env.clock < stop) begin
        regs.read("DUTY", raw);
        wait_clocks(7);
      end
    endtask
  endclass

  // nl_shortfall with every phase cut: load steps on 10 A knees with the mask
  // fixed, so engaged samples find a loss by the least-loss rule and drop it
  class fg_test_nl_shortfall_all extends fg_shortfall_test;
    real vref = 0.75;

    function new(string name = "nl_shortfall_all");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task body();
      bit ok;
      int truncations;
      longint from;
      rail_defaults(12.0, vref, 1500, 150e-9, "vin12");
      slow_timing(1500);
      // Every active phase must be cut for a loss to count, so the mask stays fixed
      cfg.auto_phase = 0;
      cfg.nl_en = 1;
      cfg.nl_thresh = 8;
      cfg.nl_gain = 'h0100;
      for (int p = 0; p < num_phases; p++) env.plant.isat_nominal[p] = 10.0;
      env.plant.iload = 6.0;
      start_watch();
      start_log();
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      wait_clocks(10000);
      zero_counts();
      watching = 1;
      watch_clear();
      logging = 1;
      from = sb.model.now + 100;
      for (int k = 0; k < 4; k++) begin
        env.plant.iload = 24.0;
        read_duty_for(12000);
        env.plant.iload = 6.0;
        read_duty_for(12000);
      end
      logging = 0;
      read_truncations(truncations);
      check_samples(from, sb.model.now, "load steps");
      note($sformatf("%0d truncations, %0d nonlinear samples, Vout %.4f to %.4f", truncations,
                     sb.model.nl_samples, vmin, vmax));
      check(engaged_lossy >= 3, $sformatf(
            "only %0d engaged samples found a loss pending by the rule", engaged_lossy));
      check(lossy_samples >= 3 && largest >= 65536, $sformatf(
            "%0d samples took a loss, largest %0d, below one command LSB", lossy_samples, largest));
      check(inside_protection(vref, vmin, vmax), "Vout left the OVP/UVP thresholds");
      check_no_faults("end of run");
    endtask
  endclass

  // sf_gap with every phase cut: the inductors of every phase saturate at
  // 8 A for the four periods of the gap, below the peak of the load at
  // PERIOD 1500, and the first sample after the gap takes the least newest
  // loss once per phase
  class fg_test_sf_gap_all extends fg_shortfall_test;
    real vref = 0.75;
    real gap_knee = 8.0;
    real load;

    function new(string name = "sf_gap_all");
      super.new(name);
      budget_clocks = 220000;
    endfunction

    task body();
      bit ok;
      longint from, gap_from, gap_to, first = -1, previous = -1, expected;
      real summed = 0.0;
      real uvp_volts, cut;

      rail_defaults(12.0, vref, 1500, 150e-9, "vin12");
      slow_timing(1500);
      // Every active phase must be cut for a loss to count, so the mask stays fixed
      cfg.auto_phase = 0;
      // The sag of the gap engages the nonlinear path, which drops the loss
      // (nl_shortfall_all covers that), so the path stays off
      cfg.nl_en = 0;
      cfg.aw_shift = 3;

      // The loop gets no error sample in the gap, so the load must not exceed
      // what the cut phases carry at the UVP threshold. A slope cut ends the
      // pulse ADC_LAT + 5 clocks after its sample at the earliest, and that
      // sample lies at or past the knee, which bounds the cut current from below.
      uvp_volts = vref - real'(cfg.uvp_th) * VERR_LSB;
      cut = gap_knee + real'(cfg.adc_lat + TRUNC_LAT) * env.plant.sat_ratio[0] *
          (env.plant.vin_nominal - uvp_volts) * TCLK / env.plant.l0[0];
      load = $floor(10.0 * (limit_capacity(uvp_volts, cut, gap_knee, num_phases) -
                            uvp_volts * env.plant.gload)) / 10.0;
      note($sformatf("cuts at %.2f A or above carry %.2f A at the UVP threshold %.3f V, load %.1f A",
                     cut, limit_capacity(uvp_volts, cut, gap_knee, num_phases), uvp_volts, load));
      env.plant.iload = load;
      start_watch();
      start_log();
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      wait_clocks(20000);
      watching = 1;
      watch_clear();
      logging = 1;
      from = sb.model.now;
      read_duty_for(10000);

      // The gap, then the samples after it
      gap_from = sb.model.now;
      env.eadc.enabled = 0;
      for (int p = 0; p < num_phases; p++) env.plant.isat_nominal[p] = gap_knee;
      wait_clocks(4 * 1500);
      gap_to = sb.model.now;
      env.eadc.enabled = 1;
      env.eadc.next_valid = env.clock + 1;
      wait_clocks(8);
      for (int p = 0; p < num_phases; p++) env.plant.isat_nominal[p] = 100.0;
      read_duty_for(2000);
      logging = 0;

      check_samples(from, sb.model.now, "gap");
      foreach (sample_clock[i]) begin
        if (sample_clock[i] > gap_to && first < 0) first = sample_clock[i];
        if (sample_clock[i] <= gap_from) previous = sample_clock[i];
      end
      check(first > gap_to && first < gap_to + 8, "no sample right after the gap");
      check(truncated_between(gap_from, gap_to) >= 3 * num_phases, $sformatf(
            "%0d pulses cut in the gap", truncated_between(gap_from, gap_to)));
      expected = expected_shortfall(first, previous);

      // What every loss of the gap would have given, for the note only
      for (int p = 0; p < num_phases; p++)
        foreach (report_at[p][i])
          if (report_at[p][i] + 6 > previous && report_at[p][i] + 6 <= first)
            summed += real'(least_loss(report_at[p][i]) >>> cfg.aw_shift);
      note($sformatf(
           "first sample after the gap at %0d takes %.6f duty by the rule (model %.6f), every loss of the gap would give %.6f",
           first, real'(expected) / 4294967296.0, real'(taken_at(first)) / 4294967296.0,
           summed * real'((2 * 65536 / popcount8(int'(cfg.phase_en)) + 1) / 2) / 256.0 /
               4294967296.0));
      check(expected >= 65536, $sformatf(
            "the rule gives the sample after the gap %0d, below one command LSB", expected));
      check(taken_at(first) == expected, "the sample after the gap took another loss than the rule");
      wait_clocks(20000);
      note($sformatf("Vout %.4f to %.4f from the gap on", vmin, vmax));
      check(inside_protection(vref, vmin, vmax), "Vout left the OVP/UVP thresholds");
      check_no_faults("end of run");
    endtask
  endclass

  // freq_change_commit with every phase cut: the last old-period pulse of
  // each phase sees full-scale codes, so the peak test (or the pre-check at
  // 4 MHz) cuts it, and the error samples are held off to the activation.
  // The first sample under the new period takes the least loss, converted
  // with the old period.
  class fg_test_freq_change_commit_all extends fg_shortfall_test;
    real vref = 0.75;
    real load = 22.7;
    longint copy_latency;

    function new(string name = "freq_change_commit_all");
      super.new(name);
      budget_clocks = 400000;
    endfunction

    task settle(int clocks, string label);
      watch_clear();
      read_duty_for(clocks);
      note($sformatf("%s: Vout %.4f to %.4f", label, vmin, vmax));
      check(inside_protection(vref, vmin, vmax), $sformatf(
            "%s: Vout %.4f to %.4f left the OVP/UVP thresholds", label, vmin, vmax));
    endtask

    // Activation of a commit copied in clock copy, in model clocks
    function longint activation_after(longint copy);
      longint t = sb.model.now + 1;
      int m = sb.model.master;
      int period = sb.model.act.period;
      while (!(m == period - 1 && t - copy >= PREP_CLOCKS)) begin
        t++;
        m = (m == period - 1) ? 0 : m + 1;
      end
      return t;
    endfunction

    // Start of each phase's last old-period pulse before an activation
    function longint last_start(longint activation, int old_period, int p);
      return activation - (old_period - 1 - sb.model.offset[p]);
    endfunction

    function longint earliest_start(longint activation, int old_period);
      longint earliest = activation;
      for (int p = 0; p < num_phases; p++)
        if (last_start(activation, old_period, p) < earliest)
          earliest = last_start(activation, old_period, p);
      return earliest;
    endfunction

    // Force the earliest phase left in order, after the window before it. At
    // 4 MHz the window covers the off-time sample of the pre-check, which
    // cancels the pulse. At the slow periods it opens three quarters into the
    // on-time, so the cut is small and the rail stays out of UVP.
    task force_next(ref longint order[$], input longint activation, input int old_period);
      int p = 0;
      longint next = activation;
      longint from;
      longint on_clocks = (longint'(sb.model.duty) * old_period) >>> 16;
      if (env.adc.force_phase >= 0) wait_until_clock(env.adc.force_until + 1);
      for (int q = 0; q < num_phases; q++) if (order[q] < order[p]) p = q;
      for (int q = 0; q < num_phases; q++)
        if (q != p && order[q] > order[p] && order[q] - 6 < next) next = order[q] - 6;
      from = (old_period < 225) ? order[p] - 4 : order[p] + 1 + cfg.dt_lh + (3 * on_clocks) / 4;
      if (next > from + 16) next = from + 16;
      env.adc.force_value = (1 << sample_width) - 1;
      env.adc.force_from  = from + MODEL_CLOCK_OFFSET;
      env.adc.force_until = next + MODEL_CLOCK_OFFSET;
      env.adc.force_phase = p;
      order[p] = longint'(1) << 62;
    endtask

    task commit_all(int old_period, int new_period, string label);
      longint activation, predicted, order[$], from, first = -1, previous = -1, expected, first_error;
      bit [31:0] value;
      int cut = 0;

      // Commit where every phase's last old-period pulse still lies ahead,
      // with the first forced window set up before the write
      while (earliest_start(activation_after(sb.model.now + copy_latency), old_period) <=
             sb.model.now + 8)
        wait_clocks(1);
      watch_clear();
      from = sb.model.now;
      predicted = activation_after(sb.model.now + copy_latency);
      for (int p = 0; p < num_phases; p++) order.push_back(last_start(predicted, old_period, p));
      force_next(order, predicted, old_period);
      regs.write("COMMIT", 1);
      activation = activation_after(sb.model.copy_clock);
      check(activation == predicted, $sformatf(
            "%s: activation at %0d, predicted %0d before the write", label, activation, predicted));

      // The other phases in start order. Only the last cut counts (the others
      // find an uncut newest pulse), so the samples are held off from its
      // window to the activation.
      for (int k = 1; k < num_phases; k++) force_next(order, activation, old_period);
      env.eadc.next_valid = activation + MODEL_CLOCK_OFFSET + 2;
      wait_until_clock(env.adc.force_until + 1);
      env.adc.force_phase = -1;
      wait_until_clock(activation + MODEL_CLOCK_OFFSET + 2);
      regs.read("COMMIT", value);
      check(!value[0], {label, ": commit still in flight after its activation"});
      sync_models();
      check(last_activation() == activation + 1, $sformatf(
            "%s: activation at %0d, predicted %0d", label, last_activation() - 1, activation));
      read_duty_for(600);
      cut = truncated_between(earliest_start(activation, old_period), activation);

      check_samples(from - 2000, sb.model.now, label);
      foreach (sample_clock[i]) begin
        if (sample_clock[i] > activation && first < 0) begin
          first = sample_clock[i];
          first_error = sample_error[i];
        end
        if (sample_clock[i] <= activation) previous = sample_clock[i];
      end
      expected = expected_shortfall(first, previous);
      check(!(cfg.nl_en && (first_error > cfg.nl_thresh || -first_error > cfg.nl_thresh)),
            $sformatf("%s: the first sample after the activation (error %0d) engages the nonlinear path and drops the loss",
                      label, first_error));

      note($sformatf(
           "%s: activation at %0d, %0d pulses cut before it, first sample at %0d takes %.6f duty by the rule (model %.6f), about %.6f if converted with the new period",
           label, activation, cut, first, real'(expected) / 4294967296.0,
           real'(taken_at(first)) / 4294967296.0,
           real'(expected) * real'(old_period) / real'(new_period) / 4294967296.0));
      check(cut >= num_phases, $sformatf("%s: %0d pulses cut, not every phase", label, cut));
      check(first > activation && first < activation + 16, {label, ": no sample after the activation"});
      check(expected >= 65536, $sformatf("%s: the rule gives the first sample %0d, below one command LSB",
                                         label, expected));
      check(taken_at(first) == expected, {label, ": the first sample took another loss than the rule"});
      check(inside_protection(vref, vmin, vmax), $sformatf(
            "%s: Vout %.4f to %.4f around the activation", label, vmin, vmax));
    endtask

    task leg(int from_period, string label);
      bit ok;
      rail_defaults(12.0, vref, from_period, 150e-9, "vin12");
      slow_timing(from_period);
      // Every active phase must be cut for a loss to count, so the mask stays fixed
      cfg.auto_phase = 0;
      // The sag of the cuts engages the nonlinear path, which drops the loss
      // (nl_shortfall_all covers that), so the path stays off
      cfg.nl_en = 0;
      cfg.peak_backstop = 1;
      for (int p = 0; p < num_phases; p++) begin
        env.plant.isat_nominal[p] = 12.0;
        cfg.knee_init[p] = current_code(13.5, sample_width);
      end
      env.plant.iload = load;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      logging = 1;
      settle(30000, label);

      // Clocks from a COMMIT write to its copy, measured on a commit that changes nothing
      copy_latency = sb.model.now;
      regs.write("COMMIT", 1);
      copy_latency = sb.model.copy_clock - copy_latency;
      wait_clocks(3 * from_period);

      fast_timing();
      program_settings();
      commit_all(from_period, 112, $sformatf("%s to 4 MHz", label));
      settle(30000, $sformatf("%s to 4 MHz, after the activation", label));
      check_regulation(vref, 0.010, 8000, $sformatf("%s to 4 MHz", label));

      slow_timing(from_period);
      program_settings();
      commit_all(112, from_period, $sformatf("4 MHz to %s", label));
      settle(30000, $sformatf("4 MHz to %s, after the activation", label));
      check_regulation(vref, 0.010, 8000, $sformatf("4 MHz to %s", label));
      logging = 0;
      check_no_faults(label);
      regs.write("CTRL", 0);
    endtask

    task body();
      start_watch();
      start_log();
      watching = 1;
      leg(1500, "300 kHz");
      leg(450, "1 MHz");
    endtask
  endclass

  // DVFS ramp at PERIOD 112 on a light rail: a 1 S load and no current
  // source, with the feed-forward on. Vout stays within the specified
  // distance of the reference and pgood stays high for the 60,000 clocks
  // after each target commit.
  class fg_test_dvfs_light extends fg_test_dvfs_track;
    function new(string name = "dvfs_light");
      super.new(name);
      budget_clocks = 600000;
    endfunction

    task run_light(real vin);
      bit ok;
      string label = $sformatf("%.0f V in, PERIOD 112, 1 S load", vin);
      rail_defaults(vin, 0.55, 450, 150e-9, vin < 8.0 ? "vin5" : "vin12");
      slow_timing(450);
      cfg.ff_en = 1;
      env.plant.iload = 0.0;
      env.plant.gload = 1.0;
      reset_dut();
      apply_settings();
      start_up(0.55, 0.0, 80000, ok);
      if (!ok) return;
      fast_timing();
      apply_settings();
      wait_clocks(30000);
      check(vif.pgood === 1'b1, {label, ": pgood low before the ramps"});
      ramp(0.9, {label, ", up"});
      ramp(0.55, {label, ", down"});
      check_no_faults(label);
      regs.write("CTRL", 0);
    endtask

    task body();
      start_watch();
      run_light(5.0);
      run_light(12.0);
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
      "freq_change_commit": begin
        fg_test_freq_change_commit t = new();
        return t;
      end
      "nl_step": begin
        fg_test_nl_step t = new();
        return t;
      end
      "nl_shortfall": begin
        fg_test_nl_shortfall t = new();
        return t;
      end
      "precharge_levels": begin
        fg_test_precharge_levels t = new();
        return t;
      end
      "dvfs_track": begin
        fg_test_dvfs_track t = new();
        return t;
      end
      "sf_gap": begin
        fg_test_sf_gap t = new();
        return t;
      end
      "windup_min_off": begin
        fg_test_windup_min_off t = new();
        return t;
      end
      "nl_shortfall_all": begin
        fg_test_nl_shortfall_all t = new();
        return t;
      end
      "sf_gap_all": begin
        fg_test_sf_gap_all t = new();
        return t;
      end
      "freq_change_commit_all": begin
        fg_test_freq_change_commit_all t = new();
        return t;
      end
      "dvfs_light": begin
        fg_test_dvfs_light t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
