// Voltage loop over the input and switching range, included in fg_tb_pkg

  // Shared rail of the range tests: the reference board at 0.75 V with the
  // recommended settings, at any input and period
  class fg_range_test extends fg_loop_test;
    real vref = 0.75;
    real vin = 12.0;
    int period = 450;

    function new(string name);
      super.new(name);
      void'($value$plusargs("RANGE_VIN=%f", vin));
      void'($value$plusargs("RANGE_PERIOD=%d", period));
    endfunction

    function void range_rail(real volts, int clocks);
      rail_defaults(volts, vref, clocks, 150e-9, recommended_set(volts));
      recommended_ramp();
    endfunction

    task wait_pgood(int clocks);
      longint stop = env.clock + clocks;
      while (vif.pgood !== 1'b1 && env.clock < stop) @(negedge vif.clk);
      check(vif.pgood === 1'b1, $sformatf("%s: no pgood within %0d clocks", rail_label(), clocks));
    endtask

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
      budget_clocks = 800000;
    endfunction

    // Bounds of the load-step table in volts and clocks
    function void bounds(bit up, output real under, output real over, output int recovery);
      under = up ? 0.080 : 0.030;
      over = up ? 0.020 : 0.060;
      recovery = 25000;
      if (period == 1500 && up) begin
        over = 0.080;
        recovery = 12000;
      end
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
      check(recovery <= recovery_max, $sformatf(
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
      start_up(vref, 0.3, 450000, ok);
      if (!ok) return;

      // 60,000 clocks at the light load, down to MIN_PHASES
      wait_clocks(window_clocks);
      regs.read("STATE", raw);
      note($sformatf("%s: %0d active phases at %.1f A", label, popcount8(int'(raw[15:8])), light));
      check(raw[15:8] == 8'((1 << cfg.min_phases) - 1), $sformatf(
            "%s: phase mask 0x%02h before the step, expected %0d phases", label, raw[15:8],
            cfg.min_phases));

      step(1, $sformatf("%s, %.0f to %.0f A", label, light, heavy));
      step(0, $sformatf("%s, %.0f to %.0f A", label, heavy, light));
      check_no_faults(label);
    endtask
  endclass

  // One start at an input and period (+RANGE_VIN, +RANGE_PERIOD) from a
  // precharge (+START_PRE, volts), unloaded or with 3 A and 1 S from the first
  // clock of RUN (+START_LOAD=1) or from before EN (+START_LOAD=2), against
  // the start bounds up to RUN and over the first 60,000 clocks of RUN
  class fg_test_start_range extends fg_range_test;
    real precharge = 0.0;
    int load_case = 0;
    real start_load = 3.0;
    int run_clocks = 60000;

    function new(string name = "start_range");
      super.new(name);
      budget_clocks = 700000;
      void'($value$plusargs("START_PRE=%f", precharge));
      void'($value$plusargs("START_LOAD=%d", load_case));
    endfunction

    function string load_label();
      case (load_case)
        0: return "unloaded";
        1: return "3 A from RUN";
        default: return "3 A from before EN";
      endcase
    endfunction

    task body();
      int state, last;
      bit switched_early = 0;
      real top_volts, soft_floor, run_floor;
      real pre_high = -1.0e9, soft_low = 1.0e9, vs = -1.0;
      real run_low = 1.0e9, run_high = -1.0e9, settle_sum = 0.0;
      int settle_count = 0;
      real run_mean, v;
      string label = $sformatf("%s, precharge %.2f V, %s", rail_label(), precharge, load_label());

      range_rail(vin, period);
      env.plant.iload = (load_case == 2) ? start_load : 0.0;
      env.plant.gload = (load_case == 2) ? 1.0 : 0.0;
      reset_dut();
      apply_settings();
      env.plant.precharge(precharge);
      enable_rail();

      // EN to RUN, clock by clock on the model's state, which the scoreboard
      // holds to the ports
      last = SEQ_OFF;
      while (env.clock < budget_clocks) begin
        @(negedge vif.clk);
        #3;
        state = sb.model.seq;
        v = env.plant.vout;
        if (state == SEQ_PREBIAS && (vif.hs_on !== '0 || vif.ls_on !== '0)) switched_early = 1;
        if (state != last) begin
          check(state > last && state <= SEQ_RUN, $sformatf(
                "%s: state %0d after %0d", label, state, last));
          if (state == SEQ_SOFT_START) vs = v;
        end
        last = state;
        if (state == SEQ_RUN) break;
        if (v > pre_high) pre_high = v;
        if (state == SEQ_SOFT_START && v < soft_low) soft_low = v;
      end
      check(last == SEQ_RUN, $sformatf("%s: no RUN, last state %0d", label, last));
      check(!switched_early, {label, ": gates on in PREBIAS"});
      if (load_case != 2) vs = precharge;
      top_volts = (precharge > vref ? precharge : vref) + 0.040;
      soft_floor = (vs < vref ? vs : vref) - (load_case == 2 ? 0.030 : 0.015);
      note($sformatf(
           "figure %s: EN to RUN highest %.4f (bound %.4f), soft start lowest %.4f (bound %.4f, V_S %.4f)",
           label, pre_high, top_volts, soft_low, soft_floor, vs));
      check(pre_high < top_volts, $sformatf("%s: Vout rose to %.4f before RUN", label, pre_high));
      check(soft_low > soft_floor, $sformatf("%s: Vout fell to %.4f in soft start", label,
                                             soft_low));

      // Clocks 0 to 59,999 of RUN
      if (load_case == 1) begin
        env.plant.iload = start_load;
        env.plant.gload = 1.0;
      end
      for (int k = 0; k < run_clocks; k++) begin
        v = env.plant.vout;
        if (v < run_low) run_low = v;
        if (v > run_high) run_high = v;
        if (k >= run_clocks - 5000) begin
          settle_sum += v;
          settle_count++;
        end
        @(negedge vif.clk);
        #3;
      end
      run_mean = settle_sum / real'(settle_count);
      run_floor = vref - (load_case == 1 ? 0.060 : 0.030);
      note($sformatf(
           "figure %s: RUN clocks 0 to %0d Vout %.4f to %.4f (bounds %.4f, %.4f), clocks %0d on mean %.4f",
           label, run_clocks - 1, run_low, run_high, run_floor, top_volts, run_clocks - 5000,
           run_mean));
      check(run_high < top_volts, $sformatf("%s: Vout rose to %.4f in RUN", label, run_high));
      check(run_low > run_floor, $sformatf("%s: Vout fell to %.4f in RUN", label, run_low));
      check(run_mean > vref - 0.010 && run_mean < vref + 0.010, $sformatf(
            "%s: Vout mean %.4f at the end of the RUN window", label, run_mean));
      check_no_faults(label);
    endtask
  endclass

  // Release of 7 A per phase at once, at the build's phase count, one input
  // and one period (+RANGE_VIN, +RANGE_PERIOD). The load comes on after pgood,
  // is held for 40,000 clocks, and its constant part then drops to zero in one
  // clock. Vout stays below the release bound and no protection trips.
  class fg_test_release_range extends fg_range_test;
    real per_phase = 7.0;
    int hold_clocks = 40000;
    int window_clocks = 60000;

    function new(string name = "release_range");
      super.new(name);
      budget_clocks = 800000;
    endfunction

    task body();
      bit ok;
      real amps = per_phase * real'(num_phases);
      real over = 0.0, under = 0.0, v, before_mean, after_sum = 0.0, after_mean;
      real k_rate, vk = 0.0, surplus_k = 0.0, bound = 0.0;
      longint crossed = -1, engaged = -1, kill = -1;
      int active = 0;
      bit brake_before = 0;
      string label = $sformatf("%0d phases, %s, %.0f A release", num_phases, rail_label(), amps);

      range_rail(vin, period);
      env.plant.iload = 0.0;
      env.plant.gload = 0.0;
      reset_dut();
      apply_settings();
      start_up(vref, 0.0, 450000, ok);
      if (!ok) return;
      wait_pgood(60000);
      env.plant.gload = 1.0;
      ramp_load(amps, 20000);
      wait_clocks(hold_clocks - 5000);
      before_mean = 0.0;
      for (int k = 0; k < 5000; k++) begin
        @(negedge vif.clk);
        before_mean += env.plant.vout / 5000.0;
      end

      // The release: the plant steps one picosecond after this edge. The
      // bound starts from the kill clock K, the first clock after the brake
      // engages with every high side low.
      brake_before = sb.model.brake;
      env.plant.iload = 0.0;
      for (int k = 0; k < window_clocks; k++) begin
        @(negedge vif.clk);
        #3;
        v = env.plant.vout;
        if (v - vref > over) over = v - vref;
        if (vref - v > under) under = vref - v;
        if (crossed < 0 && v >= vref + 0.002 * real'(cfg.release_th)) crossed = k;
        if (engaged < 0 && sb.model.brake && !brake_before) engaged = k;
        brake_before = sb.model.brake;
        if (engaged >= 0 && kill < 0 && vif.hs_on === '0) begin
          kill = k;
          active = popcount8(sb.model.mask);
          vk = v - vref;
          surplus_k = env.plant.total_current() - env.plant.gload * v;
        end
        if (k >= window_clocks - 5000) after_sum += v;
      end
      after_mean = after_sum / 5000.0;
      if (kill >= 0) begin
        k_rate = real'(active) * vref / env.plant.l0[0];
        bound = vk + surplus_k * surplus_k / (2.0 * k_rate * env.plant.cout);
      end
      note($sformatf(
           "figure %s: overshoot %.1f mV, bound %.1f mV (v_K %.1f mV, surplus %.2f A, %0d active), K %0d clocks after the crossing, undershoot %.1f mV, %0d brake engagements, mean %.4f V before and %.4f V at the window end",
           label, 1000.0 * over, 1000.0 * bound, 1000.0 * vk, surplus_k, active, kill - crossed,
           1000.0 * under, sb.model.brake_samples, before_mean, after_mean));
      check(kill >= 0, {label, ": the brake never engaged with every high side low"});
      check(over < bound, $sformatf("%s: overshoot %.1f mV above the bound %.1f mV", label,
                                    1000.0 * over, 1000.0 * bound));
      check(crossed >= 0 && kill - crossed <= 24, $sformatf(
            "%s: kill clock %0d clocks after the crossing of RELEASE_TH, limit 24", label,
            kill - crossed));
      check(under < 0.050, $sformatf("%s: Vout fell %.1f mV below the reference", label,
                                     1000.0 * under));
      check_no_faults(label);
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
