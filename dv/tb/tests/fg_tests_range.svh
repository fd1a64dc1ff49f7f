// Voltage loop over the input and switching range, included in fg_tb_pkg

  // Shared rail of the range tests: the reference board at 0.75 V with the
  // load-step settings of the specification, at any input and period
  class fg_range_test extends fg_loop_test;
    real vref = 0.75;
    real vin = 12.0;
    int period = 450;

    function new(string name);
      super.new(name);
      void'($value$plusargs("RANGE_VIN=%f", vin));
      void'($value$plusargs("RANGE_PERIOD=%d", period));
    endfunction

    function string coef_for_vin(real volts);
      if (volts < 6.0) return "vin5";
      if (volts < 9.0) return "vin7";
      return "vin12";
    endfunction

    function void range_rail(real volts, int clocks);
      rail_defaults(volts, vref, clocks, 150e-9, coef_for_vin(volts));
      if (clocks == 112) fast_timing();
      else slow_timing(clocks);
      cfg.nl_en = 1;
      cfg.nl_thresh = 20;
      cfg.nl_gain = 300;
      cfg.auto_phase = 1;
      cfg.min_phases = 2;
      cfg.drop_th = current_code(2.0, sample_width);
      cfg.add_th = current_code(6.0, sample_width);
    endfunction

    function string rail_label();
      return $sformatf("%.1f V in, PERIOD %0d", vin, period);
    endfunction

    // Load moved in a straight line over the given clocks
    task ramp_load(real to, int clocks);
      real from = env.plant.iload;
      int steps = clocks / 100;
      for (int k = 1; k <= steps; k++) begin
        env.plant.iload = from + (to - from) * real'(k) / real'(steps);
        wait_clocks(100);
      end
    endtask
  endclass

  // Load steps of 3 A to 21 A and back with the nonlinear path at one input
  // and period (+RANGE_VIN, +RANGE_PERIOD), against the load-step bounds
  class fg_test_step_range extends fg_range_test;
    real light = 3.0;
    real heavy = 21.0;
    int window_clocks = 60000;

    function new(string name = "step_range");
      super.new(name);
      budget_clocks = 420000;
    endfunction

    // Bounds of the load-step table in volts and clocks; recovery zero is none
    function void bounds(bit up, output real under, output real over, output int recovery);
      under = up ? 0.080 : 0.030;
      over = up ? 0.020 : 0.060;
      recovery = 25000;
      if (period == 1500 && up) begin
        over = 0.080;
        recovery = 12000;
      end
      if (period == 1500 && !up) recovery = 0;
      if (period == 112 && up) begin
        under = 0.065;
        recovery = 10000;
      end
    endfunction

    task step(bit up, string label);
      real under = 0.0, over = 0.0, under_max, over_max, v;
      int recovery, recovery_max;
      longint last_out = -1;
      longint nl_before = sb.model.nl_samples;
      longint all_active = -1;
      bit [31:0] raw;

      env.plant.iload = up ? heavy : light;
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
           "figure %s: undershoot %.1f mV, overshoot %.1f mV, recovery %0d clocks (bounds %.0f, %.0f, %0d), %0d engaged samples, all phases from clock %0d",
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
      string label = rail_label();

      range_rail(vin, period);
      env.plant.iload = light;
      env.plant.gload = 1.0;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 150000, ok);
      if (!ok) return;

      // 60,000 clocks at the light load, down to two phases
      wait_clocks(window_clocks);
      regs.read("STATE", raw);
      note($sformatf("%s: %0d active phases at %.1f A", label, popcount8(int'(raw[15:8])), light));
      check(raw[15:8] == 8'h03, $sformatf(
            "%s: phase mask 0x%02h before the step, expected two phases", label, raw[15:8]));

      step(1, $sformatf("%s, %.0f to %.0f A", label, light, heavy));
      step(0, $sformatf("%s, %.0f to %.0f A", label, heavy, light));
      check_no_faults(label);
    endtask
  endclass

  // Starts at one period (+RANGE_PERIOD) in three legs, each from 0 V, from
  // below or from above the target, at 5 V or 12 V in, unloaded or with 3 A
  // from the first clock of RUN. Vout is bounded up to RUN and over the first
  // 60,000 clocks of RUN, and no protection trips.
  class fg_test_start_range extends fg_range_test;
    real below = 0.40;
    real above = 0.82;
    real run_load = 3.0;
    int run_clocks = 60000;

    function new(string name = "start_range");
      super.new(name);
      budget_clocks = 1000000;
    endfunction

    // Start bounds of the specification, up to RUN
    function void start_bounds(real precharge, output real low, output real high);
      low  = (precharge < vref ? precharge : vref) - 0.015;
      high = (precharge > vref ? precharge : vref) + 0.040;
    endfunction

    task leg(real volts, real precharge, bit loaded);
      bit [31:0] raw;
      int state, last = SEQ_OFF;
      bit switched_early = 0;
      real low, high, run_mean;
      real settle_sum = 0.0;
      int settle_count = 0;
      string label = $sformatf("%.0f V in, PERIOD %0d, precharge %.2f V, %s", volts, period,
                               precharge, loaded ? "3 A in RUN" : "unloaded");

      range_rail(volts, period);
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
      start_bounds(precharge, low, high);
      note($sformatf("figure %s: up to RUN Vout %.4f to %.4f (bounds %.4f, %.4f)", label, vmin,
                     vmax, low, high));
      check(vmin > low, $sformatf("%s: Vout pulled down to %.4f up to RUN", label, vmin));
      check(vmax < high, $sformatf("%s: Vout rose to %.4f up to RUN", label, vmax));

      // First clocks of RUN, with the mean of the last 5,000
      if (loaded) begin
        env.plant.iload = run_load;
        env.plant.gload = 1.0;
      end
      watch_clear();
      watching = 1;
      for (int k = 0; k < run_clocks; k++) begin
        @(negedge vif.clk);
        #3;
        if (k >= run_clocks - 5000) begin
          settle_sum += env.plant.vout;
          settle_count++;
        end
      end
      watching = 0;
      run_mean = settle_sum / real'(settle_count);
      note($sformatf("figure %s: first %0d clocks of RUN Vout %.4f to %.4f, last 5000 mean %.4f",
                     label, run_clocks, vmin, vmax, run_mean));
      check(inside_protection(vref, vmin, vmax), $sformatf(
            "%s: Vout %.4f to %.4f in RUN left the OVP/UVP thresholds", label, vmin, vmax));
      check_no_faults(label);
      regs.write("CTRL", 0);
    endtask

    // Three legs per period, chosen so that every pair of levels of the four
    // factors (period, precharge, input, load) meets in some leg
    task body();
      start_watch();
      case (period)
        112: begin
          leg(5.0, 0.0, 0);
          leg(12.0, below, 1);
          leg(5.0, above, 1);
        end
        225: begin
          leg(12.0, 0.0, 1);
          leg(5.0, below, 0);
          leg(12.0, above, 0);
        end
        450: begin
          leg(5.0, 0.0, 1);
          leg(12.0, below, 0);
          leg(5.0, above, 0);
        end
        900: begin
          leg(12.0, 0.0, 0);
          leg(5.0, below, 1);
          leg(12.0, above, 1);
        end
        1500: begin
          leg(12.0, 0.0, 1);
          leg(5.0, below, 0);
          leg(5.0, above, 1);
        end
        default: fail($sformatf("no legs for PERIOD %0d", period));
      endcase
    endtask
  endclass

  // Release of 7 A per phase at once, at the build's phase count and one
  // period (+RANGE_PERIOD). The load is raised slowly in RUN, held, and then
  // dropped to zero. The overshoot stays under the release bound and no
  // protection trips.
  class fg_test_release_range extends fg_range_test;
    real per_phase = 7.0;
    int window_clocks = 60000;

    function new(string name = "release_range");
      super.new(name);
      budget_clocks = 450000;
    endfunction

    // Overshoot with every high side off at the release. The phase currents
    // fall together at Vout / L over T, so the capacitor takes a triangle of
    // charge while the ESR drop shrinks with the current; the peak comes at
    // T - ESR C.
    function real release_floor(real amps);
      real c = env.plant.cout;
      real esr = env.plant.esr;
      real fall = env.plant.l0[0] * amps / (real'(num_phases) * vref);
      real t = fall - esr * c;
      if (t < 0.0) t = 0.0;
      return (amps * t - amps * t * t / (2.0 * fall)) / c + esr * amps * (1.0 - t / fall);
    endfunction

    task body();
      bit ok;
      real amps = per_phase * real'(num_phases);
      real over = 0.0, floor_volts, v;
      longint last_out = -1;
      string label = $sformatf("%0d phases, %s, %.0f A release", num_phases, rail_label(), amps);

      range_rail(vin, period);
      env.plant.iload = 0.0;
      env.plant.gload = 1.0;
      reset_dut();
      apply_settings();
      start_up(vref, 0.0, 150000, ok);
      if (!ok) return;
      wait_clocks(10000);
      ramp_load(amps, 40000);
      wait_clocks(40000);
      check_regulation(vref, 0.010, 5000, {label, ", before the release"});

      env.plant.iload = 0.0;
      for (int k = 0; k < window_clocks; k++) begin
        @(negedge vif.clk);
        #3;
        v = env.plant.vout;
        if (v - vref > over) over = v - vref;
        if (v < vref - 0.010 || v > vref + 0.010) last_out = k;
      end
      floor_volts = release_floor(amps);
      note($sformatf(
           "figure %s: overshoot %.1f mV (floor %.1f mV, OVP at %.0f mV), recovery %0d clocks",
           label, 1000.0 * over, 1000.0 * floor_volts, 1000.0 * real'(cfg.ovp_th) * VERR_LSB,
           last_out + 1));
      check(over < real'(cfg.ovp_th) * VERR_LSB, $sformatf(
            "%s: overshoot %.1f mV reached the OVP threshold", label, 1000.0 * over));
      check_no_faults(label);
      check_regulation(vref, 0.010, 5000, {label, ", after the release"});
    endtask
  endclass

  function automatic fg_test_base create_range_test(string name);
    case (name)
      "step_range": begin
        fg_test_step_range t = new();
        return t;
      end
      "start_range": begin
        fg_test_start_range t = new();
        return t;
      end
      "release_range": begin
        fg_test_release_range t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
