// Regulation, reset, commit, protection and fault tests, included in fg_tb_pkg

  // Six-phase 12 V to 0.75 V rail at 1 MHz: soft start, regulation, load steps
  class fg_test_regulate extends fg_test_base;
    real vref = 0.75;
    real step_amps = 18.0;

    function new(string name = "regulate");
      super.new(name);
      budget_clocks = 320000;
    endfunction

    task body();
      bit ok;
      bit [31:0] raw;
      real mean, vmin, vmax;

      rail_defaults(12.0, vref, 450, 150e-9, "vin12");
      env.plant.iload = 6.0;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;

      wait_clocks(40000);
      check_regulation(vref, 0.010, 20000, "steady state");
      check(vif.pgood === 1'b1, "pgood low in regulation");
      regs.read("STATE", raw);
      check(raw[28] == 1'b1, "STATE.pgood low in regulation");

      // Load step up and back down
      env.plant.iload += step_amps;
      measure_vout(40000, mean, vmin, vmax);
      note($sformatf("step up: Vout min %.4f max %.4f", vmin, vmax));
      check(vmin > vref - 0.12 && vmax < vref + 0.12, "step up left the protection band");
      check_regulation(vref, 0.010, 10000, "after step up");

      env.plant.iload -= step_amps;
      measure_vout(40000, mean, vmin, vmax);
      note($sformatf("step down: Vout min %.4f max %.4f", vmin, vmax));
      check(vmin > vref - 0.12 && vmax < vref + 0.12, "step down left the protection band");
      check_regulation(vref, 0.010, 10000, "after step down");
      check(vif.pgood === 1'b1, "pgood low after the load steps");
      check_no_faults("end of run");

      // The inductors never saturate here, so no cycle may be cut
      for (int p = 0; p < num_phases; p++) begin
        bit [31:0] knee;
        regs.read_phase(p, PH_COUNT, raw);
        regs.read_phase(p, PH_KNEE, knee);
        note($sformatf("phase %0d COUNT 0x%06h KNEE 0x%04h", p, raw[23:0], knee[13:0]));
        check(raw[15:0] == 0, $sformatf("phase %0d: %0d cycles cut with no saturation", p, raw[15:0]
              ));
      end
    endtask
  endclass

  // Regulation through a load step that saturates the inductors for a few cycles,
  // so the peak limit cuts pulses until the currents settle below the knee. Short
  // enough for the gate-level netlist.
  class fg_test_regulate_trunc extends fg_test_base;
    int period = 450;
    real vref = 0.75;
    real isat = 7.0;
    real step_amps = 18.0;

    function new(string name = "regulate_trunc");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    function real highest_current();
      real highest = -100.0;
      for (int p = 0; p < num_phases; p++) if (env.il_max[p] > highest) highest = env.il_max[p];
      return highest;
    endfunction

    task body();
      bit ok;
      bit [31:0] status;
      int knee_code;
      real mean, vmin, vmax;

      rail_defaults(12.0, vref, period, 150e-9, "vin12");
      cfg.peak_backstop = 1;
      knee_code = current_code(isat, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = isat;
      end
      env.plant.iload = 6.0;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 100000, ok);
      if (!ok) return;
      wait_clocks(40000);
      check_regulation(vref, 0.010, 5000, "before the step");

      read_status(status);
      check(!status[ST_TRUNC], "a pulse was cut before the step");
      env.plant.iload += step_amps;
      measure_vout(20000, mean, vmin, vmax);
      note($sformatf("step up: Vout min %.4f max %.4f, highest phase current %.3f A", vmin, vmax,
                     highest_current()));
      read_status(status);
      check(status[ST_TRUNC], "the step cut no pulse");
      check(vmin > vref - 0.12 && vmax < vref + 0.12, "step up left the protection band");
      check_regulation(vref, 0.010, 10000, "after the step");
      note($sformatf("highest phase current once settled %.3f A", highest_current()));
      check(vif.pgood === 1'b1, "pgood low after the step");
      check_no_faults("end of run");
    endtask
  endclass

  // Start-up from a random flop state; the simulator supplies the state
  class fg_test_random_init extends fg_test_base;
    function new(string name = "random_init");
      super.new(name);
      budget_clocks = 150000;
    endfunction

    task body();
      bit ok;
      bit [31:0] raw;
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      env.plant.iload = 6.0;
      reset_dut(30);
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_OFF && raw[31] == 0 && raw[30] == 0, $sformatf(
            "STATE 0x%08h after reset", raw));
      regs.read("COMMIT", raw);
      check(raw == 0, "COMMIT busy after reset");
      regs.read("STATUS", raw);
      check(raw == 0, $sformatf("STATUS 0x%08h after reset", raw));
      apply_settings();
      start_up(0.75, 0.2, 100000, ok);
      if (!ok) return;
      wait_clocks(30000);
      check_regulation(0.75, 0.010, 10000, "after start-up");
      check(vif.pgood === 1'b1, "pgood low after start-up");
      check_no_faults("end of run");
    endtask
  endclass

  // Resets in mid-traffic, with an APB access in the first clock after each
  class fg_test_reset_mid_traffic extends fg_test_base;
    function new(string name = "reset_mid_traffic");
      super.new(name);
      budget_clocks = 400000;
    endfunction

    function bit [31:0] id_value();
      return {ID_VERSION, 4'h0, 4'(window), 4'(sample_width), 4'(num_phases), ID_CODE};
    endfunction

    // Reset with random bus and input traffic, then one transfer whose access
    // phase is the first clock with rst_n high
    task reset_with_access(bit write, bit [11:0] addr, bit [31:0] wdata, int hold,
                           output bit [31:0] rdata);
      @(negedge vif.clk);
      vif.rst_n = 0;
      env.reset_noise = 1;
      for (int k = 0; k < hold; k++) begin
        vif.psel = $urandom_range(1, 0);
        vif.penable = $urandom_range(1, 0);
        vif.pwrite = $urandom_range(1, 0);
        vif.paddr = 12'($urandom_range(63, 0) * 4);
        vif.pwdata = $urandom;
        vif.pstrb = $urandom_range(15, 0);
        @(negedge vif.clk);
      end
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      vif.pstrb = 4'hF;
      @(negedge vif.clk);
      vif.rst_n = 1;
      env.reset_noise = 0;
      vif.penable = 1;
      #100;
      check(vif.pready === 1'b1, "pready low in the first clock after reset");
      check(vif.pslverr === 1'b0, "pslverr in the first clock after reset");
      rdata = vif.prdata;
      @(negedge vif.clk);
      apb.idle();
    endtask

    task check_clean(string when);
      bit [31:0] raw;
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_OFF && raw[31:28] == 0, $sformatf(
            "%s: STATE 0x%08h, expected OFF with no Vin seen", when, raw));
      regs.read("STATUS", raw);
      check(raw == 0, $sformatf("%s: STATUS 0x%08h", when, raw));
      regs.read("LOG_STATUS", raw);
      check(raw == 0, $sformatf("%s: LOG_STATUS 0x%08h", when, raw));
      regs.read("COMMIT", raw);
      check(raw == 0, $sformatf("%s: COMMIT 0x%08h", when, raw));
      regs.read("PERIOD", raw);
      check(raw == 450, $sformatf("%s: PERIOD 0x%08h, expected the reset value", when, raw));
      regs.read("CNT_VERR_EARLY", raw);
      check(raw == 0, $sformatf("%s: CNT_VERR_EARLY %0d", when, raw));
      regs.read("DUTY", raw);
      check(raw == 0, $sformatf("%s: DUTY %0d", when, raw));
    endtask

    task body();
      bit ok;
      bit [31:0] raw;

      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      env.plant.iload = 6.0;
      reset_dut();
      apply_settings();
      start_up(0.75, 0.0, 80000, ok);
      if (!ok) return;
      wait_clocks(2000 + $urandom_range(449, 0));

      // Reset while switching, ID read in the first clock after it
      reset_with_access(0, ADDR_ID, 0, 40 + $urandom_range(20, 0), raw);
      check(raw == id_value(), $sformatf(
            "ID read 0x%08h in the first clock, expected 0x%08h", raw, id_value()));
      check_clean("after the first reset");
      regs.read("CNT_SAMPLE_ERR", raw);
      check(raw == 0, $sformatf("CNT_SAMPLE_ERR %0d after reset", raw));

      // Restart from whatever the output holds
      apply_settings();
      start_up(0.75, env.plant.vout, 80000, ok);
      if (!ok) return;
      wait_clocks(25000);
      check_regulation(0.75, 0.010, 10000, "after the first restart");

      // Reset again mid-cycle, IRQ_EN write in the first clock after it
      wait_clocks($urandom_range(449, 0));
      reset_with_access(1, ADDR_IRQ_EN, 32'h0000_8001, 35, raw);
      regs.read("IRQ_EN", raw);
      check(raw == 32'h0000_8001, $sformatf("IRQ_EN 0x%08h after a write in the first clock", raw));
      regs.write("IRQ_EN", 0);
      check_clean("after the second reset");

      apply_settings();
      start_up(0.75, env.plant.vout, 80000, ok);
      if (!ok) return;
      wait_clocks(25000);
      check_regulation(0.75, 0.010, 10000, "after the second restart");
      check(vif.pgood === 1'b1, "pgood low after the restart");
      check_no_faults("end of run");
    endtask
  endclass

  // Commit of a period change at each clock position in the last 40 clocks
  // before a wrap, checking every phase's starts around the activation
  class fg_test_commit_every_pos extends fg_test_base;
    int positions = 40;

    function new(string name = "commit_every_pos");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task body();
      bit ok;
      int current = 450;
      int bad = 0;
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      // Starts of every enabled phase are the subject, so the mask stays fixed
      cfg.auto_phase = 0;
      cfg.max_on = 400;
      env.plant.iload = 6.0;
      reset_dut();
      apply_settings();
      start_up(0.75, 0.3, 80000, ok);
      if (!ok) return;
      wait_clocks(10000);
      env.mon.keep_starts = 1;

      for (int distance = 1; distance <= positions; distance++) begin
        int next = (current == 450) ? 400 : 450;
        longint phase0_start, wrap, access, activation;
        int tries = 0;

        cfg.period = next;
        regs.write("PERIOD", next);

        // Latest wrap from phase 0, whose offset is zero
        for (int p = 0; p < num_phases; p++) env.mon.track[p].starts.delete();
        while (env.mon.track[0].starts.size() == 0) wait_clocks(1);
        phase0_start = env.mon.track[0].starts[$];
        wrap = phase0_start - 1;
        while (wrap - distance < env.clock + 4) wrap += current;
        access = wrap - distance;
        wait_until_clock(access - 2);
        regs.write("COMMIT", 1);
        if (apb.access_clock != access) begin
          fail($sformatf("COMMIT landed in clock %0d, wanted %0d", apb.access_clock, access));
          return;
        end

        // First wrap at least PREP_CLOCKS after the copy edge
        activation = wrap;
        while (activation - access < PREP_CLOCKS) activation += current;
        for (int p = 0; p < num_phases; p++) env.mon.track[p].starts.delete();
        wait_until_clock(activation + 2 * next + 8);

        for (int p = 0; p < num_phases; p++) begin
          longint expected[$];
          longint seen[$];
          expected.push_back(activation + 1 + offset_of(p, next, num_phases));
          expected.push_back(activation + 1 + next + offset_of(p, next, num_phases));
          if (activation - current + 1 + offset_of(p, current, num_phases) > access + 2)
            expected.push_front(activation - current + 1 + offset_of(p, current, num_phases));
          foreach (env.mon.track[p].starts[k]) begin
            longint start = env.mon.track[p].starts[k];
            if (start >= expected[0] - 2 && start <= activation + 2 * next) seen.push_back(start);
          end
          if (seen.size() != expected.size() || seen != expected) begin
            string text = "";
            bad++;
            foreach (seen[k]) text = {text, $sformatf(" %0d", seen[k] - activation)};
            if (bad <= 4)
              fail($sformatf(
                   "commit %0d clocks before wrap, period %0d to %0d: phase %0d starts at%s relative to the activation wrap, expected %0d then +%0d",
                   distance,
                   current,
                   next,
                   p,
                   text,
                   expected[expected.size()-2] - activation,
                   next
                   ));
          end
        end
        current = next;
      end
      note($sformatf("%0d commit positions checked, %0d mismatches", positions, bad));
      check_no_faults("end of run");
    endtask
  endclass

  // Maximum duty with long dead times at 4 MHz: every start on its slot, no deferral
  class fg_test_max_duty_4mhz extends fg_test_base;
    function new(string name = "max_duty_4mhz");
      super.new(name);
      budget_clocks = 120000;
    endfunction

    task body();
      bit ok;
      int defer, drops;
      int ton;
      int bad = 0;
      max_hold_rail(5.0, 0.40, 112, 112, 150e-9);
      cfg.dt_lh = 48;
      cfg.dt_hl = 48;
      cfg.min_off = 8;
      cfg.min_on = 4;
      cfg.blank = 4;
      cfg.adc_lat = 1;
      ton = 112 - 48 - 48 - 8;
      env.plant.gload = 2.0;
      reset_dut();
      apply_settings();
      env.mon.dt_lh_min = 48;
      env.mon.dt_hl_min = 48;
      env.mon.min_off   = 8;
      env.mon.max_width = ton;
      start_up(0.40, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(5000);

      clear_counter("CNT_DEFER");
      clear_counter("CNT_START_DROP");
      env.mon.keep_starts = 1;
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      for (int p = 0; p < num_phases; p++) env.mon.track[p].starts.delete();
      wait_clocks(20000);
      read_counter("CNT_DEFER", defer);
      read_counter("CNT_START_DROP", drops);
      check(defer == 0, $sformatf("%0d deferred starts at maximum duty", defer));
      check(drops == 0, $sformatf("%0d dropped starts at maximum duty", drops));

      foreach (env.mon.pulses[k])
        if (env.mon.pulses[k].width != ton) begin
          bad++;
          if (bad <= 3)
            fail($sformatf(
                 "phase %0d on-time %0d, expected the bound %0d",
                 env.mon.pulses[k].phase,
                 env.mon.pulses[k].width,
                 ton
                 ));
        end
      for (int p = 0; p < num_phases; p++) begin
        longint base = env.mon.track[0].starts[0];
        int relative = offset_of(p, 112, num_phases);
        for (int k = 1; k < env.mon.track[p].starts.size(); k++) begin
          longint start = env.mon.track[p].starts[k];
          if (start - env.mon.track[p].starts[k-1] != 112 || ((start - base - relative) % 112) != 0) begin
            bad++;
            if (bad <= 6)
              fail($sformatf(
                   "phase %0d start at %0d is off its slot (previous %0d, offset %0d)",
                   p,
                   start,
                   env.mon.track[p].starts[k-1],
                   relative
                   ));
          end
        end
        check(env.mon.track[p].starts.size() > 150, $sformatf(
              "phase %0d only %0d starts", p, env.mon.track[p].starts.size()));
      end
      note($sformatf("%0d pulses at the %0d-clock bound checked", env.mon.pulses.size(), ton));
    endtask
  endclass

  // Dropped and spurious current samples on a saturating rail
  class fg_test_sample_gaps extends fg_test_base;
    function new(string name = "sample_gaps");
      super.new(name);
      budget_clocks = 150000;
    endfunction

    task body();
      bit ok;
      bit [31:0] raw;
      int errors_seen;
      int spurious_start;
      int dropped_start[8];
      real isat = 8.0;
      max_hold_rail(5.0, 1.1, 450, 81, 220e-9);
      env.plant.gload   = real'(num_phases) * isat / 0.85;
      env.adc.noise_lsb = 1;
      reset_dut();
      apply_settings();
      start_up(1.1, 0.0, 60000, ok);
      if (!ok) return;

      // Every phase saturates at isat. A knee placed from a measured ramp can
      // land past the last useful strobe once the rail settles, and then no
      // pulse is ever cut, so the knee is fixed in amperes instead.
      wait_clocks(6000);
      for (int p = 0; p < num_phases; p++) env.plant.isat_nominal[p] = isat;
      wait_clocks(8000);

      // Counters cleared, then the faulty ADC switched on
      clear_counter("CNT_SAMPLE_ERR");
      for (int p = 0; p < num_phases; p++) begin
        regs.write_phase(p, PH_COUNT, 0);
        env.mon.expected_width[p] = 81;
      end
      regs.write("STATUS", 32'hFFFF);
      spurious_start = env.adc.spurious;
      for (int p = 0; p < 8; p++) dropped_start[p] = env.adc.dropped_phase[p];
      env.mon.clear_counts();
      env.adc.gap_permille = 20;
      env.adc.spurious_permille = 2;
      wait_clocks(30000);
      env.adc.gap_permille = 0;
      env.adc.spurious_permille = 0;
      wait_clocks(40);

      read_counter("CNT_SAMPLE_ERR", errors_seen);
      check(
          errors_seen >= env.adc.spurious - spurious_start - 1 &&
                errors_seen <= env.adc.spurious - spurious_start + 1,
          $sformatf(
          "CNT_SAMPLE_ERR %0d, %0d spurious valids sent",
          errors_seen,
          env.adc.spurious - spurious_start
          ));
      for (int p = 0; p < num_phases; p++) begin
        int sent = env.adc.dropped_phase[p] - dropped_start[p];
        regs.read_phase(p, PH_COUNT, raw);
        check(int'(raw[23:16]) >= sent - 1 && int'(raw[23:16]) <= sent + 1, $sformatf(
              "phase %0d COUNT drops %0d, %0d samples dropped", p, raw[23:16], sent));
        check(env.mon.n_measured[p] >= 4, $sformatf(
              "phase %0d: only %0d truncations measured with gaps", p, env.mon.n_measured[p]));
      end
      read_status(raw);
      check(raw[ST_SAMPLE_DROP] && raw[ST_SAMPLE_ERR], $sformatf(
            "STATUS 0x%04h misses SAMPLE_DROP or SAMPLE_ERR", raw[15:0]));
      check(env.mon.latency_violations == 0, env.mon.first_violation);
      note($sformatf(
           "%0d spurious, %0d dropped samples sent",
           env.adc.spurious - spurious_start,
           env.adc.dropped
           ));
    endtask
  endclass

  // OVP raised at random points of the cycle, under the dead-time monitor
  class fg_test_ovp_random extends fg_test_base;
    int faults = 3;

    function new(string name = "ovp_random");
      super.new(name);
      budget_clocks = 450000;
    endfunction

    task body();
      bit ok;
      bit [31:0] raw;
      int seen[$];
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      cfg.vdeb = 2;
      cfg.retry_max = 15;
      cfg.hiccup_time = 4;
      env.plant.iload = 6.0;
      reset_dut();
      apply_settings();
      start_up(0.75, 0.3, 80000, ok);
      if (!ok) return;

      for (int n = 0; n < faults; n++) begin
        bit reached;
        longint forced_at;
        wait_clocks(3000 + $urandom_range(449, 0));
        regs.write("STATUS", 32'hFFFF);

        // VDEB samples far below -OVP_TH
        env.eadc.force_code  = -200;
        env.eadc.force_count = cfg.vdeb + 1;
        while (env.eadc.force_count > 0) wait_clocks(1);
        forced_at = env.clock;
        wait_clocks(24);
        check(vif.hs_on === '0, $sformatf("OVP %0d: high side still on 24 clocks after the fault", n
              ));
        regs.read("STATE", raw);
        check(raw[2:0] == SEQ_FAULT_WAIT, $sformatf(
              "OVP %0d: STATE %0d, expected FAULT_WAIT", n, raw[2:0]));
        read_status(raw);
        check(raw[ST_OVP], $sformatf("OVP %0d: STATUS.OVP not set", n));
        regs.read("FAULT_LOG", raw);
        check(raw[31:28] == CAUSE_OVP && raw[27:24] == 4'hF, $sformatf(
              "OVP %0d: log entry 0x%08h", n, raw));
        do regs.read("FAULT_LOG", raw); while (raw != 0);

        // No high side at all until the retry
        while (env.clock < forced_at + 1024 - 64) begin
          check(vif.hs_on === '0, $sformatf("OVP %0d: high side on during FAULT_WAIT", n));
          wait_clocks(1);
        end
        seen.delete();
        wait_state(SEQ_RUN, 100000, seen, reached);
        check(reached, $sformatf("OVP %0d: no restart, states %s", n, state_list(seen)));
        if (!reached) return;
      end
      regs.read("STATE", raw);
      check(raw[27:24] == faults, $sformatf("STATE retries %0d after %0d faults", raw[27:24], faults
            ));
    endtask
  endclass

  // Two phases saturating together: the sheds would empty the set, so the
  // sequencer takes a saturation fault and latches
  class fg_test_sat_fault_2ph extends fg_test_base;
    function new(string name = "sat_fault_2ph");
      super.new(name);
      budget_clocks = 150000;
    endfunction

    task body();
      bit ok;
      bit [31:0] raw;
      bit faulted = 0;
      int knee_code;
      real isat = 8.0;
      real uvp_volts, rise, capacity;
      longint stop;
      max_hold_rail(5.0, 1.1, 450, 81, 220e-9);
      cfg.phase_en = 'h3;
      cfg.peak_backstop = 1;
      cfg.retry_max = 0;
      knee_code = current_code(isat, sample_width);
      env.plant.gload = 17.0;
      reset_dut();
      apply_settings();

      // The knees come in at RUN. Cut at their limit from 0 V, the two phases
      // charge the output too slowly to pass the UVP threshold by the end of
      // the soft start, where UVP is armed. In RUN they carry the load above
      // it, because their capacity at the threshold, with pre-check cuts up to
      // ceil(410 / R) clocks early, exceeds the load there.
      uvp_volts = 1.1 - real'(cfg.uvp_th) * VERR_LSB;
      rise = (env.plant.vin_nominal - uvp_volts) * TCLK / env.plant.l0[0];
      capacity = limit_capacity(uvp_volts, isat - $ceil(410.0 / (256.0 * rise /
          isense_lsb(sample_width))) * rise, isat, 2);
      note($sformatf("capacity %.2f A at the UVP threshold %.3f V against %.2f A", capacity,
                     uvp_volts, uvp_volts * env.plant.gload));
      check(capacity > uvp_volts * env.plant.gload, "the knees cannot carry the load above UVP");
      start_up(1.1, 0.0, 60000, ok);
      if (!ok) return;
      for (int p = 0; p < 2; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = isat;
        regs.write_phase(p, PH_KNEE_INIT, 32'(knee_code));
      end
      regs.commit();

      // Shedding armed once both phases cut every cycle
      wait_clocks(5000);
      cfg.shed_count = 4;
      regs.write("PHASE_TIMING", cfg.word("PHASE_TIMING"));
      regs.commit();
      stop = env.clock + 40000;
      while (env.clock < stop && !faulted) begin
        regs.read("STATE", raw);
        if (raw[2:0] == SEQ_RUN || raw[2:0] == SEQ_SOFT_START)
          check(raw[15:8] != 0, "active mask empty while running");
        if (raw[2:0] == SEQ_LATCHED) faulted = 1;
        wait_clocks(20);
      end
      check(faulted, "no saturation fault");
      if (!faulted) return;
      read_status(raw);
      check(raw[ST_SAT_FAULT], $sformatf("STATUS 0x%04h without SAT_FAULT", raw[15:0]));
      ok = 0;
      for (int k = 0; k < 8; k++) begin
        regs.read("FAULT_LOG", raw);
        if (raw[31:28] == CAUSE_SAT_FAULT) ok = 1;
      end
      check(ok, "no saturation fault in the log");

      // Kill holds both sides low
      repeat (2000) begin
        wait_clocks(1);
        if (vif.hs_on !== '0 || vif.ls_on !== '0) begin
          fail("gates active after the saturation fault");
          break;
        end
      end
      regs.write("CTRL", 0);
      wait_clocks(50);
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_OFF, $sformatf("STATE %0d after EN cleared", raw[2:0]));
    endtask
  endclass

  // Phase drop by AUTO_PHASE while the dropped phase is truncating every cycle
  class fg_test_drop_while_trunc extends fg_test_base;
    function new(string name = "drop_while_trunc");
      super.new(name);
      budget_clocks = 150000;
    endfunction

    task body();
      bit ok;
      bit [31:0] raw;
      int last = num_phases - 1;
      int knee_code;
      longint stopped;
      real isat = 3.0;
      if (num_phases < 2) begin
        fail("the test needs two phases or more, and this build has fewer");
        return;
      end
      max_hold_rail(5.0, 1.1, 450, 81, 220e-9);
      // One drop and nothing else: the mask is fixed until the drop is armed,
      // the rail sits far below its reference at DUTY_MAX, where the nonlinear
      // path would raise an add-all request on every sample, and 7 A per phase
      // is above the recommended ADD_TH
      cfg.auto_phase = 0;
      cfg.nl_en = 0;
      cfg.add_th = cur_max(sample_width);
      cfg.peak_backstop = 1;
      knee_code = current_code(isat, sample_width);
      cfg.knee_init[last] = knee_code;
      env.plant.isat_nominal[last] = isat;
      env.plant.gload = real'(num_phases) * 7.0 / 0.85;
      reset_dut();
      apply_settings();
      start_up(1.1, 0.0, 60000, ok);
      if (!ok) return;
      for (int p = 0; p < num_phases; p++) env.mon.expected_width[p] = 81;
      wait_clocks(5000);
      check(env.mon.n_truncated[last] > 5, $sformatf("phase %0d is not truncating", last));

      // Drop armed: the mean is always below DROP_TH, one drop allowed
      cfg.auto_phase = 1;
      cfg.min_phases = num_phases - 1;
      cfg.drop_th = cur_max(sample_width);
      cfg.dwell = 2;
      env.mon.keep_starts = 1;
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      for (int p = 0; p < num_phases; p++) env.mon.track[p].starts.delete();
      apply_settings();
      wait_clocks(20 * 450);

      regs.read("STATE", raw);
      check(raw[15:8] == ((1 << last) - 1), $sformatf("active mask 0x%02h after the drop", raw[15:8]
            ));
      // The dropped phase ended with a whole cycle and has stayed off since
      stopped = -1;
      foreach (env.mon.pulses[k])
        if (env.mon.pulses[k].phase == last) stopped = env.mon.pulses[k].fall;
      check(stopped > 0, "dropped phase never switched after the drop was armed");
      check(env.mon.track[last].last_hs_high < env.clock - 3 * 450,
            "dropped phase still switching");
      check(vif.ls_on[last] === 1'b0 && vif.hs_on[last] === 1'b0, "dropped phase holds a gate on");
      for (int p = 1; p < last; p++) begin
        longint base = env.mon.track[0].starts[$];
        longint start = env.mon.track[p].starts[$];
        int relative = offset_of(p, 450, last);
        check((start - base - relative) % 450 == 0, $sformatf(
              "phase %0d start %0d not at the %0d-phase offset %0d", p, start - base, last, relative
              ));
      end
    endtask
  endclass

  // A shed and a drop meeting in one frame evaluation. Phase 2 is cut in every
  // cycle and sheds after SHED_COUNT reports while the mean sits below DROP_TH,
  // so the highest phase is due for a drop. A sweep of DWELL moves the drop
  // across the shed frame. With MIN_PHASES one below the build, a drop in the
  // same frame as the shed, or after it, must be cancelled. The cuts that lead
  // to the shed are checked too, because the case says nothing when phase 2
  // escapes its knee now and then.
  class fg_test_shed_drop_same_frame extends fg_test_base;
    int shed_phase = 2;
    bit hold_mask;
    longint first;
    longint armed;

    function new(string name = "shed_drop_same_frame");
      super.new(name);
      budget_clocks = 260000;
    endfunction

    // Frame of a clock, counted in phase 0 starts up to it
    function int frame_of(longint clock);
      int frame = 0;
      foreach (env.mon.track[0].starts[k]) if (env.mon.track[0].starts[k] <= clock) frame++;
      return frame;
    endfunction

    // A report cut short. A request in the last high clock also counts as a
    // truncation, but it is one clock from running the pulse uncut.
    function bit cut_short(fg_cycle c);
      return c.truncated && c.delivered < c.ton;
    endfunction

    // Reports cut short among the newest count reports of phase p in model
    // clocks first to last - 1
    function int cut_before(int p, longint first, longint last, int count, output int seen);
      int cut = 0;
      seen = 0;
      for (int k = sb.cycles.size() - 1; k >= 0 && seen < count; k--) begin
        fg_cycle c = sb.cycles[k];
        if (c.phase != p || !c.reported || c.report_clock < first || c.report_clock >= last)
          continue;
        seen++;
        if (cut_short(c)) cut++;
      end
      return cut;
    endfunction

    // Longest run of reports of phase p cut short from model clock first on
    function int longest_cut_run(int p, longint first);
      int run = 0, longest = 0;
      foreach (sb.cycles[k]) begin
        fg_cycle c = sb.cycles[k];
        if (c.phase != p || !c.reported || c.report_clock < first) continue;
        run = cut_short(c) ? run + 1 : 0;
        if (run > longest) longest = run;
      end
      return longest;
    endfunction

    // Held rail with the shed phase saturating, up to the commit that sets
    // AUTO_PHASE, DWELL and SHED_COUNT together
    task hold_and_arm(int dwell, int min_phases, output bit ok);
      int knee_code = current_code(3.0, sample_width);

      // A pulse of the shed phase rises from zero, where the high side's body
      // diode leaves a current that went negative in the off-time, and crosses
      // the 3 A knee about 73 clocks in. At MAX_ON 88 the peak test cuts it 82
      // to 84 clocks in, from a strobe at least three clocks ahead of the last
      // useful one. At MAX_ON 81 the crossing fell on the last useful strobe,
      // and about a quarter of the pulses ran to MAX_ON uncut.
      max_hold_rail(5.0, 1.1, 450, 88, 220e-9);
      cfg.peak_backstop = 1;
      cfg.knee_init[shed_phase] = knee_code;
      env.plant.isat_nominal[shed_phase] = 3.0;
      env.plant.gload = real'(num_phases) * 6.0 / 0.85;

      // The rail sits far below its reference, where the nonlinear path would
      // raise an add-all request on every sample and restart the drop run in
      // every frame. An add whose run reaches DWELL would cancel the drop too.
      cfg.nl_en = 0;
      cfg.add_th = cur_max(sample_width);

      // Under the recommended DROP_TH a slow start can drop the highest phase
      // before the shed is armed, so AUTO_PHASE can wait for the commit below
      if (hold_mask) cfg.auto_phase = 0;
      reset_dut();
      first = env.clock - MODEL_CLOCK_OFFSET;
      apply_settings();
      start_up(1.1, 0.0, 60000, ok);
      if (!ok) return;

      // The held rail rings for about 10,000 clocks after RUN, and while Vout
      // swings the cuts of the shed phase reach the end of its on-time
      wait_clocks(15000);

      cfg.auto_phase = 1;
      cfg.min_phases = min_phases;
      cfg.drop_th = cur_max(sample_width);
      cfg.dwell = dwell;
      cfg.shed_count = 4;
      env.mon.keep_starts = 1;
      for (int p = 0; p < num_phases; p++) env.mon.track[p].starts.delete();
      armed = env.clock - MODEL_CLOCK_OFFSET;
      apply_settings();
    endtask

    // The SHED_COUNT reports that marked the shed phase were all cut short.
    // The frame that took the mark is one period before the wrap edge of its
    // SHED bit.
    function void check_premise(int dwell);
      longint shed_clock = -1;
      foreach (sb.model.sheds[k])
        if (sb.model.sheds[k].phase == shed_phase && sb.model.sheds[k].clock >= first)
          shed_clock = sb.model.sheds[k].clock;
      if (shed_clock >= 0) begin
        int seen;
        int cut = cut_before(shed_phase, first, shed_clock - cfg.period, cfg.shed_count, seen);
        check(cut == cfg.shed_count, $sformatf(
              "DWELL %0d: phase %0d cut short in %0d of its %0d cycles before the frame of its shed",
              dwell, shed_phase, cut, seen));
      end else begin
        int run = longest_cut_run(shed_phase, first);
        check(run >= cfg.shed_count, $sformatf(
              "DWELL %0d: phase %0d cut short in at most %0d cycles in a row, SHED_COUNT %0d", dwell,
              shed_phase, run, cfg.shed_count));
      end
    endfunction

    task trial(int dwell);
      bit ok;
      bit [31:0] raw;
      int last = num_phases - 1;
      bit [7:0] all = 8'((1 << num_phases) - 1);
      longint last_start_shed, last_start_drop;
      bit drop_stopped;

      hold_and_arm(dwell, num_phases - 1, ok);
      if (!ok) return;
      wait_clocks(24 * 450);
      check_premise(dwell);

      regs.read("STATE", raw);
      last_start_shed = env.mon.track[shed_phase].starts[$];
      last_start_drop = env.mon.track[last].starts[$];
      drop_stopped = env.mon.track[last].last_hs_high < env.clock - 2 * 450;
      check(env.mon.track[shed_phase].last_hs_high < env.clock - 2 * 450, $sformatf(
            "DWELL %0d: phase %0d not shed", dwell, shed_phase));
      if (!drop_stopped) begin
        check(raw[15:8] == (all & ~(8'(1) << shed_phase)), $sformatf(
              "DWELL %0d: active mask 0x%02h with the drop cancelled", dwell, raw[15:8]));
      end else begin
        int shed_frame = frame_of(last_start_shed);
        int drop_frame = frame_of(last_start_drop);
        check(drop_frame < shed_frame, $sformatf(
              "DWELL %0d: drop took effect in frame %0d, shed in frame %0d, below MIN_PHASES",
              dwell,
              drop_frame,
              shed_frame
              ));
        check(raw[15:8] == (all & ~(8'(1) << shed_phase) & ~(8'(1) << last)), $sformatf(
              "DWELL %0d: active mask 0x%02h after a drop and a shed", dwell, raw[15:8]));
      end
      check(raw[16+shed_phase] == 1'b1, $sformatf(
            "DWELL %0d: shed bit of phase %0d not in STATE", dwell, shed_phase));
      note($sformatf(
           "DWELL %0d: STATE 0x%08h, phase %0d %s",
           dwell,
           raw,
           last,
           drop_stopped ? "dropped before the shed" : "kept"
           ));
      cfg = new();
    endtask

    task body();
      if (num_phases < 3) begin
        fail("the test needs three phases or more, and this build has fewer");
        return;
      end
      for (int dwell = 2; dwell <= 6; dwell++) trial(dwell);
    endtask
  endclass

  // The same stimulus with the highest built phase saturating, so the drop
  // due in the frame of its shed has to pick between the shed phase and the
  // one below it. The drop takes the highest phase left after the sheds, and
  // MIN_PHASES two below the build lets it go ahead, so that frame removes two
  // phases on one wrap edge. Which frame took the shed and which ones took a
  // drop comes from the model, and the mask and SHED bits that follow from
  // them are worked out here and read from STATE around every edge.
  class fg_test_shed_drop_highest extends fg_test_shed_drop_same_frame;
    int same_frame_trials;

    function new(string name = "shed_drop_highest");
      super.new(name);
      budget_clocks = 260000;
      hold_mask = 1;
    endfunction

    function int highest(int mask);
      for (int p = 7; p >= 0; p--) if (mask[p]) return p;
      return -1;
    endfunction

    // STATE read 16 clocks before and 8 clocks after a wrap edge, in model clocks
    task check_edge(string label, longint clock, int mask_before, int shed_before, int mask_after,
                    int shed_after);
      bit [31:0] raw;
      wait_until_clock(clock - 16 + MODEL_CLOCK_OFFSET);
      regs.read("STATE", raw);
      check(raw[15:8] == mask_before && raw[23:16] == shed_before, $sformatf(
            "%s: before its wrap edge at %0d mask 0x%02h and SHED 0x%02h, expected 0x%02h and 0x%02h",
            label, clock, raw[15:8], raw[23:16], mask_before, shed_before));
      wait_until_clock(clock + 8 + MODEL_CLOCK_OFFSET);
      regs.read("STATE", raw);
      check(raw[15:8] == mask_after && raw[23:16] == shed_after, $sformatf(
            "%s: after its wrap edge at %0d mask 0x%02h and SHED 0x%02h, expected 0x%02h and 0x%02h",
            label, clock, raw[15:8], raw[23:16], mask_after, shed_after));
    endtask

    task highest_trial(int dwell);
      bit ok;
      bit [31:0] raw;
      int all = (1 << num_phases) - 1;
      int mask, shed_bits;
      int next = 0;
      longint stop, landing, last_edge, finish;
      longint shed_frame = -1, drop_frame = -1;
      longint leave[8];
      string order;

      hold_and_arm(dwell, num_phases - 2, ok);
      if (!ok) return;

      // Expected mask and SHED bits, moved on frame by frame as the model
      // resolves them. Every resolution lands one period after its frame,
      // because no commit is in flight once the settings are active.
      mask = all;
      shed_bits = 0;
      last_edge = -1;
      foreach (leave[p]) leave[p] = -1;
      stop = env.clock + 24 * 450;
      while (env.clock < stop) begin
        wait_clocks(1);
        while (next < sb.model.frames.size()) begin
          fg_frame_t frame = sb.model.frames[next];
          int left = mask & ~frame.sheds;
          int dropped = -1;
          string label;
          next++;
          if (frame.wrap < armed) continue;
          check(!frame.add, $sformatf("DWELL %0d: an add in the frame at %0d", dwell, frame.wrap));
          check((frame.sheds & ~(1 << shed_phase)) == 0, $sformatf(
                "DWELL %0d: the frame at %0d sheds 0x%02h", dwell, frame.wrap, frame.sheds));

          if (frame.sheds[shed_phase] && shed_frame < 0) shed_frame = frame.wrap;
          if (frame.drop && !frame.add && popcount8(left) - 1 >= cfg.min_phases) begin
            dropped = highest(left);
            left[dropped] = 0;
            if (drop_frame < 0) drop_frame = frame.wrap;
          end
          if (left == mask && frame.sheds == 0) continue;

          label = $sformatf("DWELL %0d: frame at %0d", dwell, frame.wrap);
          if (frame.sheds != 0) label = {label, $sformatf(" with the shed of 0x%02h", frame.sheds)};
          if (dropped >= 0) label = {label, $sformatf(" and the drop of phase %0d", dropped)};
          landing = frame.wrap + cfg.period;
          check_edge(label, landing, mask, shed_bits, left, shed_bits | frame.sheds);
          for (int p = 0; p < num_phases; p++) if (mask[p] && !left[p]) leave[p] = landing;
          mask = left;
          shed_bits |= frame.sheds;
          last_edge = landing;
        end
      end
      finish = env.clock - MODEL_CLOCK_OFFSET;

      check_premise(dwell);
      check(shed_frame >= 0, $sformatf("DWELL %0d: phase %0d never shed", dwell, shed_phase));
      check(drop_frame >= 0, $sformatf("DWELL %0d: no drop", dwell));
      if (shed_frame < 0 || drop_frame < 0) begin
        cfg = new();
        return;
      end

      if (drop_frame == shed_frame) begin
        same_frame_trials++;
        order = "drop in the frame of the shed";
      end else if (drop_frame < shed_frame) begin
        order = "drop before the shed";
      end else begin
        order = "drop after the shed";
      end

      // Phases out of the mask rise last in the frame before their edge, and
      // the others start in every frame after the last edge. A phase that
      // parks lowers its low side, which the monitor counts as a start, so
      // the phases that left are judged by their rises.
      for (int p = 0; p < num_phases; p++) begin
        longint rise = env.mon.track[p].rise - MODEL_CLOCK_OFFSET;
        if (leave[p] >= 0) begin
          check(rise <= leave[p] && rise > leave[p] - cfg.period, $sformatf(
                "DWELL %0d: phase %0d rose last at %0d, out of the mask from its edge at %0d",
                dwell, p, rise, leave[p]));
          check(env.mon.track[p].last_hs_high < env.clock - 2 * 450, $sformatf(
                "DWELL %0d: phase %0d out of the mask and still switching", dwell, p));
        end else begin
          int starts = 0;
          foreach (env.mon.track[p].starts[k])
            if (env.mon.track[p].starts[k] - MODEL_CLOCK_OFFSET > last_edge) starts++;
          check(starts >= (finish - last_edge) / cfg.period - 1, $sformatf(
                "DWELL %0d: phase %0d started %0d times in the %0d clocks after the last edge",
                dwell, p, starts, finish - last_edge));
          check(env.mon.track[p].last_hs_high >= env.clock - 2 * 450, $sformatf(
                "DWELL %0d: phase %0d in the mask and not switching", dwell, p));
        end
      end

      regs.read("STATE", raw);
      check(raw[15:8] == mask && raw[23:16] == shed_bits, $sformatf(
            "DWELL %0d: STATE 0x%08h at the end, expected mask 0x%02h and SHED 0x%02h", dwell, raw,
            mask, shed_bits));
      note($sformatf(
           "DWELL %0d: %s, shed in the frame at %0d, first drop in the frame at %0d, STATE 0x%08h",
           dwell, order, shed_frame, drop_frame, raw));
      cfg = new();
    endtask

    task body();
      if (num_phases < 3) begin
        fail("the test needs three phases or more, and this build has fewer");
        return;
      end
      shed_phase = num_phases - 1;
      for (int dwell = 1; dwell <= 4; dwell++) highest_trial(dwell);
      check(same_frame_trials > 0, "no DWELL put the drop in the frame of the shed");
    endtask
  endclass

  // UVP and OCP faults at random points of the switching cycle. Every kill
  // takes both gates of every phase low, and each fault retries after a short
  // hiccup.
  class fg_test_uvp_ocp_random extends fg_test_base;
    int faults = 4;

    function new(string name = "uvp_ocp_random");
      super.new(name);
      budget_clocks = 500000;
    endfunction

    task expect_kill(string label, longint from);
      longint stop = from + 200;
      wait_until_clock(from + 8);
      check(vif.hs_on === '0 && vif.ls_on === '0, $sformatf(
            "%s: gates hs %b ls %b 8 clocks after the fault sample", label, vif.hs_on, vif.ls_on));
      while (env.clock < stop) begin
        if (vif.hs_on !== '0 || vif.ls_on !== '0) begin
          fail($sformatf("%s: a gate came back at clock %0d during the kill", label, env.clock));
          break;
        end
        wait_clocks(1);
      end
    endtask

    task check_logged(string label, int status_bit, logic [3:0] cause, logic [3:0] phase);
      bit [31:0] raw;
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_FAULT_WAIT, $sformatf(
            "%s: STATE %0d, expected FAULT_WAIT", label, raw[2:0]));
      read_status(raw);
      check(raw[status_bit], $sformatf("%s: STATUS 0x%04h", label, raw[15:0]));
      regs.read("FAULT_LOG", raw);
      check(raw[31:28] == cause && raw[27:24] == phase, $sformatf(
            "%s: log entry 0x%08h, expected cause %0d phase 0x%h", label, raw, cause, phase));
      do regs.read("FAULT_LOG", raw); while (raw != 0);
      regs.write("STATUS", 32'hFFFF);
    endtask

    task uvp_fault(int n);
      string label = $sformatf("UVP %0d", n);
      env.eadc.force_code  = 200;
      env.eadc.force_count = cfg.vdeb;
      while (env.eadc.force_count > 0) wait_clocks(1);
      expect_kill(label, env.clock);
      check_logged(label, ST_UVP, CAUSE_UVP, 4'hF);
    endtask

    task ocp_fault(int n);
      int p = $urandom_range(num_phases - 1, 0);
      string label = $sformatf("OCP %0d on phase %0d", n, p);
      longint stop = env.clock + 3000;
      env.adc.forced_post_blank = 0;
      env.adc.force_value = (1 << sample_width) - 1;
      env.adc.force_from = env.clock;
      env.adc.force_until = stop;
      env.adc.force_phase = p;
      while (env.adc.forced_post_blank < cfg.ocp_deb && env.clock < stop) wait_clocks(1);
      env.adc.force_phase = -1;
      check(env.adc.forced_post_blank >= cfg.ocp_deb, {label, ": too few post-blanking samples"});
      expect_kill(label, env.adc.forced_last);
      check_logged(label, ST_OCP, CAUSE_OCP, 4'(p));
    endtask

    task body();
      bit ok;
      bit [31:0] raw;
      int seen[$];
      int limit;
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      // Faults land on random phases, so every enabled phase keeps switching
      cfg.auto_phase = 0;
      cfg.vdeb = 2;
      cfg.ocp_deb = 2;
      limit = current_code(20.0, sample_width);
      if (limit > ((1 << sample_width) - 1 - isense_zero_code(sample_width)) / 2)
        limit = ((1 << sample_width) - 1 - isense_zero_code(sample_width)) / 2;
      cfg.ocp_limit   = limit;
      cfg.retry_max   = 15;
      cfg.hiccup_time = 4;
      env.plant.iload = 6.0;
      reset_dut();
      apply_settings();
      start_up(0.75, 0.7, 80000, ok);
      if (!ok) return;
      wait_clocks(8000);
      check_no_faults("before the faults");

      for (int n = 0; n < faults; n++) begin
        bit reached;
        wait_clocks(3000 + $urandom_range(449, 0));
        if (n % 2 == 0) uvp_fault(n);
        else ocp_fault(n);
        seen.delete();
        wait_state(SEQ_RUN, 100000, seen, reached);
        check(reached, $sformatf("fault %0d: no restart, states %s", n, state_list(seen)));
        if (!reached) return;
        wait_clocks(6000);
      end
      regs.read("STATE", raw);
      check(raw[27:24] == faults, $sformatf("STATE retries %0d after %0d faults", raw[27:24], faults
            ));
    endtask
  endclass

  // Faults during soft start: OVP acts there, UVP is masked, and PREBIAS masks both.
  // The forced error codes also reach the compensator, and with the low sides held
  // off in soft start a large forced UVP code overshoots the rail into a real OVP.
  // The UVP check therefore runs at a low UVP_TH with a small forced code, and the
  // threshold returns to its default before the OVP check.
  class fg_test_fault_soft_start extends fg_test_base;
    function new(string name = "fault_soft_start");
      super.new(name);
      budget_clocks = 260000;
    endfunction

    task force_error(int code, int count);
      env.eadc.force_code  = code;
      env.eadc.force_count = count;
      while (env.eadc.force_count > 0) wait_clocks(1);
      wait_clocks(8);
    endtask

    task body();
      bit reached;
      bit [31:0] raw;
      int seen[$];
      longint forced_at;
      longint wait_length;
      real mean, vmin, vmax;
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      cfg.vdeb = 2;
      cfg.hiccup_time = 8;
      cfg.uvp_th = 8;
      env.plant.iload = 6.0;
      reset_dut();
      apply_settings();
      env.plant.precharge(0.4);
      enable_rail();

      // OVP in PREBIAS is masked
      wait_clocks(2000);
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_PREBIAS, $sformatf("STATE %0d, expected PREBIAS", raw[2:0]));
      force_error(-200, cfg.vdeb + 2);
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_PREBIAS, $sformatf("OVP in PREBIAS: STATE %0d", raw[2:0]));
      check_no_faults("OVP in PREBIAS");

      // UVP in soft start is masked
      wait_state(SEQ_SOFT_START, 60000, seen, reached);
      check(reached, {"no soft start, states ", state_list(seen)});
      if (!reached) return;
      wait_clocks(2000 + $urandom_range(449, 0));
      force_error(cfg.uvp_th, cfg.vdeb + 2);
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_SOFT_START, $sformatf("UVP in soft start: STATE %0d", raw[2:0]));
      measure_vout(1500, mean, vmin, vmax);
      note($sformatf(
           "after the forced UVP codes: Vout %.4f to %.4f V, reference %0d codes",
           vmin,
           vmax,
           vif.vref_code
           ));
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_SOFT_START, $sformatf(
            "1500 clocks after the forced UVP codes: STATE %0d", raw[2:0]));
      check_no_faults("UVP in soft start");
      cfg.uvp_th = 64;
      apply_settings();

      // OVP in soft start faults and retries
      wait_clocks(1000 + $urandom_range(449, 0));
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_SOFT_START, $sformatf("before the forced OVP: STATE %0d", raw[2:0]));
      env.eadc.force_code  = -200;
      env.eadc.force_count = cfg.vdeb;
      while (env.eadc.force_count > 0) wait_clocks(1);
      forced_at = env.clock;
      wait_clocks(8);
      check(vif.hs_on === '0, "OVP in soft start: high side on 8 clocks after the fault");
      check(vif.vref_code === '0, "OVP in soft start: reference not zero");
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_FAULT_WAIT, $sformatf("OVP in soft start: STATE %0d", raw[2:0]));
      read_status(raw);
      check(raw[ST_OVP] && !raw[ST_UVP], $sformatf("OVP in soft start: STATUS 0x%04h", raw[15:0]));
      regs.read("FAULT_LOG", raw);
      check(raw[31:28] == CAUSE_OVP, $sformatf("OVP in soft start: log entry 0x%08h", raw));
      regs.read("LOG_STATUS", raw);
      check(raw[3:0] == 0, $sformatf("OVP in soft start: %0d more log entries", raw[3:0]));

      // The state changes two clocks after the last forced valid, FAULT_WAIT lasts
      // HICCUP_TIME x 256 clocks, and the new ramp reaches code 1 one SS_INTERVAL
      // into PREBIAS.
      while (vif.hs_on === '0 && vif.vref_code === '0 &&
             env.clock < forced_at + longint'(cfg.hiccup_time) * 256 + 400)
        wait_clocks(1);
      wait_length = env.clock - forced_at;
      note($sformatf("reference left zero %0d clocks after the last forced OVP sample", wait_length
           ));
      check(vif.hs_on === '0, $sformatf(
            "clock %0d after the fault: high side on in FAULT_WAIT", wait_length));
      check(
          wait_length >= longint'(cfg.hiccup_time) * 256 + cfg.ss_interval - 4 &&
                wait_length <= longint'(cfg.hiccup_time) * 256 + cfg.ss_interval + 6,
          $sformatf(
          "reference left zero %0d clocks after the fault, expected %0d",
          wait_length,
          cfg.hiccup_time * 256 + 2 + cfg.ss_interval
          ));
      seen.delete();
      wait_state(SEQ_RUN, 120000, seen, reached);
      note({"states after the fault: ", state_list(seen)});
      check(reached, {"no restart after the soft-start fault, states ", state_list(seen)});
      if (!reached) return;
      wait_clocks(20000);
      check_regulation(0.75, 0.010, 10000, "after the restart");
    endtask
  endclass

  // Faults next to a commit activation and next to a shed. A single error
  // sample (VDEB 1) is placed a few clocks either side of the activation wrap,
  // and a sweep of fault times crosses the frame where a saturating phase sheds.
  class fg_test_fault_commit_shed extends fg_test_base;
    function new(string name = "fault_commit_shed");
      super.new(name);
      budget_clocks = 950000;
    endfunction

    task restart(string label);
      int seen[$];
      bit reached;
      wait_state(SEQ_RUN, 100000, seen, reached);
      check(reached, $sformatf("%s: no restart, states %s", label, state_list(seen)));
    endtask

    task commit_trial(int position, ref int current);
      bit [31:0] raw;
      int next = (current == 450) ? 400 : 450;
      longint wrap, access, activation, sample;
      string label = $sformatf("fault at %0d from the activation", position);

      cfg.period = next;
      regs.write("PERIOD", next);
      env.mon.keep_starts = 1;
      env.mon.track[0].starts.delete();
      while (env.mon.track[0].starts.size() == 0) wait_clocks(1);
      wrap = env.mon.track[0].starts[$] - 1;
      while (wrap - 40 < env.clock + 4) wrap += current;
      access = wrap - 40;
      wait_until_clock(access - 2);
      regs.write("COMMIT", 1);
      activation = wrap;
      while (activation - access < PREP_CLOCKS) activation += current;

      // The error sample lands exactly where asked
      sample = activation + position;
      env.eadc.next_valid = sample;
      env.eadc.force_code = 200;
      env.eadc.force_count = 1;
      wait_until_clock(sample + 10);
      check(vif.hs_on === '0 && vif.ls_on === '0, {label, ": gates on after the UVP"});
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_FAULT_WAIT, $sformatf("%s: STATE %0d", label, raw[2:0]));
      regs.read("COMMIT", raw);
      check(raw[0] == 0, {label, ": commit still in flight"});
      regs.read("PERIOD", raw);
      check(raw == next, $sformatf("%s: PERIOD reads %0d", label, raw));
      read_status(raw);
      check(raw[ST_UVP], $sformatf("%s: STATUS 0x%04h", label, raw[15:0]));
      do regs.read("FAULT_LOG", raw); while (raw != 0);
      regs.write("STATUS", 32'hFFFF);
      restart(label);

      // The restarted phases run at the committed period
      wait_clocks(4000);
      env.mon.track[0].starts.delete();
      wait_clocks(3 * next + 10);
      if (env.mon.track[0].starts.size() >= 2)
        check(env.mon.track[0].starts[$] - env.mon.track[0].starts[$-1] == next, $sformatf(
              "%s: phase 0 starts %0d apart, period %0d",
              label,
              env.mon.track[0].starts[$] - env.mon.track[0].starts[$-1],
              next
              ));
      else fail({label, ": phase 0 not switching after the restart"});
      current = next;
    endtask

    task shed_trial(int delay);
      bit ok;
      bit [31:0] raw;
      int shed_phase = 2;
      longint armed;
      bit shed_logged = 0, fault_logged = 0;
      string label = $sformatf("fault %0d clocks after the shed arming", delay);

      cfg = new();
      max_hold_rail(5.0, 1.1, 450, 81, 220e-9);
      cfg.peak_backstop = 1;
      cfg.vdeb = 1;
      cfg.hiccup_time = 4;
      cfg.knee_init[shed_phase] = current_code(3.0, sample_width);
      env.plant.isat_nominal[shed_phase] = 3.0;
      env.plant.gload = real'(num_phases) * 6.0 / 0.85;
      reset_dut();
      apply_settings();
      start_up(1.1, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(3000);
      cfg.shed_count = 4;
      regs.write("PHASE_TIMING", cfg.word("PHASE_TIMING"));
      regs.commit();
      armed = env.clock;
      env.eadc.next_valid = armed + delay;
      env.eadc.force_code = 255;
      env.eadc.force_count = 1;
      wait_until_clock(armed + delay + 10);
      check(vif.hs_on === '0, {label, ": high side on after the UVP"});

      // SHED bits and the mask never overlap, and every event is logged
      repeat (20) begin
        regs.read("STATE", raw);
        check((raw[15:8] & raw[23:16]) == 0, $sformatf(
              "%s: STATE 0x%08h, shed phase in the mask", label, raw));
        wait_clocks(40);
      end
      do begin
        regs.read("FAULT_LOG", raw);
        if (raw[31:28] == CAUSE_UVP) fault_logged = 1;
        if (raw[31:28] == CAUSE_SHED && raw[27:24] == shed_phase) shed_logged = 1;
      end while (raw != 0);
      regs.read("SHED", raw);
      check(fault_logged, {label, ": no UVP entry in the log"});
      check(raw[shed_phase] == shed_logged, $sformatf(
            "%s: SHED 0x%02h but shed entry logged %0d", label, raw[7:0], shed_logged));
      note($sformatf("%s: SHED 0x%02h", label, raw[7:0]));
      restart(label);
      regs.read("STATE", raw);
      check((raw[15:8] & raw[23:16]) == 0, $sformatf(
            "%s: STATE 0x%08h after the restart", label, raw));
    endtask

    task body();
      bit ok;
      int current = 450;
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      cfg.vdeb = 1;
      cfg.hiccup_time = 4;
      cfg.retry_max = 15;
      cfg.max_on = 400;
      env.plant.iload = 6.0;
      reset_dut();
      apply_settings();
      start_up(0.75, 0.7, 80000, ok);
      if (!ok) return;
      wait_clocks(5000);
      for (int position = -3; position <= 2; position++) commit_trial(position, current);

      if (num_phases < 3) return;
      for (int delay = 1200; delay <= 3000; delay += 300) shed_trial(delay);
    endtask
  endclass

  // Hiccup and latch: RETRY_MAX 2 gives two timed FAULT_WAIT periods and then
  // LATCHED, which holds until EN is cleared; RETRY_MAX 0 latches at once
  class fg_test_hiccup_latch extends fg_test_base;
    function new(string name = "hiccup_latch");
      super.new(name);
      budget_clocks = 400000;
    endfunction

    task overvoltage();
      env.eadc.force_code  = -200;
      env.eadc.force_count = cfg.vdeb;
      while (env.eadc.force_count > 0) wait_clocks(1);
    endtask

    // Clocks from the first FAULT_WAIT read to the first read of another state
    task wait_plant_settled(int timeout_clocks);
      longint stop = env.clock + timeout_clocks;
      real largest;
      do begin
        wait_clocks(100);
        largest = 0.0;
        for (int p = 0; p < num_phases; p++) begin
          if (env.plant.il[p] > largest) largest = env.plant.il[p];
          if (-env.plant.il[p] > largest) largest = -env.plant.il[p];
        end
      end while (largest > 0.05 && env.clock < stop);
      note($sformatf(
           "restart after the latch: largest phase current %.3f A, Vout %.4f V",
           largest,
           env.plant.vout
           ));
    endtask

    task time_fault_wait(output longint length, output int next_state);
      int state;
      bit [31:0] raw;
      longint first = -1, stop = env.clock + 20000;
      length = -1;
      next_state = -1;
      while (env.clock < stop) begin
        read_state(state, raw);
        if (first < 0 && state == SEQ_FAULT_WAIT) first = apb.access_clock;
        else if (first >= 0 && state != SEQ_FAULT_WAIT) begin
          length = apb.access_clock - first;
          next_state = state;
          return;
        end
      end
    endtask

    task body();
      bit ok, reached;
      bit [31:0] raw;
      int seen[$];
      longint length;
      int next_state;
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      cfg.vdeb = 2;
      cfg.hiccup_time = 8;
      cfg.retry_max = 2;
      env.plant.iload = 6.0;
      reset_dut();
      apply_settings();
      start_up(0.75, 0.7, 80000, ok);
      if (!ok) return;

      for (int n = 1; n <= 2; n++) begin
        wait_clocks(4000 + $urandom_range(449, 0));
        overvoltage();
        time_fault_wait(length, next_state);
        note($sformatf(
             "retry %0d: FAULT_WAIT seen for %0d clocks, then state %0d", n, length, next_state));
        check(next_state == SEQ_PREBIAS, $sformatf(
              "retry %0d: state %0d after FAULT_WAIT", n, next_state));
        check(length >= 8 * 256 - 4 && length <= 8 * 256 + 4, $sformatf(
              "retry %0d: FAULT_WAIT %0d clocks, expected %0d", n, length, 8 * 256));
        regs.read("STATE", raw);
        check(raw[27:24] == n, $sformatf("retry %0d: STATE retries %0d", n, raw[27:24]));
        seen.delete();
        wait_state(SEQ_RUN, 100000, seen, reached);
        check(reached, $sformatf("retry %0d: no RUN, states %s", n, state_list(seen)));
        if (!reached) return;
      end

      // Third fault latches and holds
      wait_clocks(4000);
      overvoltage();
      wait_clocks(8);
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_LATCHED, $sformatf("third fault: STATE %0d, expected LATCHED", raw[2:0]
            ));
      repeat (10) begin
        wait_clocks(3 * 256);
        regs.read("STATE", raw);
        check(raw[2:0] == SEQ_LATCHED, $sformatf("LATCHED left for state %0d", raw[2:0]));
        check(vif.hs_on === '0 && vif.vref_code === '0, "switching or reference while LATCHED");
      end

      // EN low clears the latch and the retries
      regs.write("CTRL", 0);
      wait_clocks(4);
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_OFF && raw[27:24] == 0, $sformatf("after EN cleared: STATE 0x%08h", raw
            ));
      regs.write("STATUS", 32'hFFFF);
      do regs.read("FAULT_LOG", raw); while (raw != 0);

      // The latched OVP held the low sides on, so the output filter still rings
      // with several amps per phase. We let the body diodes end that current
      // before the restart, because the stored energy alone overshoots a ramp
      // that starts from zero.
      wait_plant_settled(40000);

      // RETRY_MAX 0 latches at the first fault
      cfg.retry_max = 0;
      regs.write("HICCUP", cfg.word("HICCUP"));
      regs.commit();
      start_up(0.75, env.plant.vout, 80000, ok);
      if (!ok) return;
      wait_clocks(4000);
      overvoltage();
      wait_clocks(8);
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_LATCHED && raw[27:24] == 0, $sformatf(
            "RETRY_MAX 0: STATE 0x%08h, expected LATCHED with no retry", raw));
      regs.read("FAULT_LOG", raw);
      check(raw[31:28] == CAUSE_OVP, $sformatf("RETRY_MAX 0: log entry 0x%08h", raw));
    endtask
  endclass

  // Start positions of every active phase against the interleave offsets, for
  // several periods and phase masks. A commit that changes PERIOD and a phase
  // that joins load the targets at once. Otherwise each offset moves towards its
  // target by at most STEP per frame, so the test follows every start through the
  // move and then checks the positions at the targets.
  class fg_test_start_offsets extends fg_test_base;
    int last_period = 450;
    int last_mask;

    function new(string name = "start_offsets");
      super.new(name);
      budget_clocks = 700000;
    endfunction

    function int rank_in(int mask, int p);
      int rank = 0;
      for (int q = 0; q < p; q++) if (mask[q]) rank++;
      return rank;
    endfunction

    // Frames a bounded move needs from the old offsets to the new targets. The
    // new PERIOD is active at the activating edge with the old mask, so its
    // offsets are the old mask's targets at the new PERIOD when PERIOD changes.
    function int move_frames(int period, int mask, output bit joins);
      int step = period / 128 + 1;
      int frames = 0;
      joins = (mask & ~last_mask) != 0;
      if (joins) return 0;
      for (int p = 0; p < num_phases; p++) begin
        int old_offset, new_offset, distance;
        if (!mask[p]) continue;
        old_offset = offset_of(rank_in(last_mask, p), period, $countones(last_mask));
        new_offset = offset_of(rank_in(mask, p), period, $countones(mask));
        distance = (new_offset > old_offset) ? new_offset - old_offset : old_offset - new_offset;
        if ((distance + step - 1) / step > frames) frames = (distance + step - 1) / step;
      end
      return frames;
    endfunction

    task check_starts(int period, int mask);
      bit [31:0] raw;
      int active[$];
      longint base;
      int bad = 0;
      int spacing_bad = 0;
      int frames;
      int step = period / 128 + 1;
      int shortest = period, longest = period;
      bit joins;
      string label = $sformatf("PERIOD %0d, PHASE_EN 0x%02h", period, mask);

      frames = move_frames(period, mask, joins);
      note($sformatf("%s: from PERIOD %0d and mask 0x%02h, %s, %0d frames of move expected",
                     label, last_period, last_mask,
                     joins ? "a phase joins" : "no phase joins", frames));

      // Follow the starts through the move. Where a phase joins, the mask edge
      // one frame after the activation loads the targets, so the record begins
      // after it.
      cfg.period   = period;
      cfg.max_on   = period;
      cfg.phase_en = mask;
      apply_settings();
      if (joins) wait_clocks(period + period / 2);
      else wait_clocks(8);
      env.mon.keep_starts = 1;
      for (int p = 0; p < num_phases; p++) env.mon.track[p].starts.delete();
      wait_clocks((frames + 4) * period + 2000);
      env.mon.keep_starts = 0;
      for (int p = 0; p < num_phases; p++) begin
        longint starts[$] = env.mon.track[p].starts;
        if (!mask[p]) continue;
        for (int j = 1; j < starts.size(); j++) begin
          longint apart = starts[j] - starts[j-1];
          if (apart < shortest) shortest = int'(apart);
          if (apart > longest) longest = int'(apart);
          if (apart < period - step || apart > period + step) begin
            spacing_bad++;
            if (spacing_bad <= 3)
              fail($sformatf("%s: phase %0d starts %0d apart during the move, outside %0d +- %0d",
                             label, p, apart, period, step));
          end
        end
      end
      note($sformatf("%s: starts during the move %0d to %0d clocks apart (STEP %0d)", label,
                     shortest, longest, step));
      last_period = period;
      last_mask = mask;

      // Every offset at its target
      regs.read("STATE", raw);
      check(raw[15:8] == mask, $sformatf("%s: active mask 0x%02h", label, raw[15:8]));
      env.mon.keep_starts = 1;
      for (int p = 0; p < num_phases; p++) env.mon.track[p].starts.delete();
      wait_clocks(4 * period + 10);
      env.mon.keep_starts = 0;

      for (int p = 0; p < num_phases; p++) if (mask[p]) active.push_back(p);
      if (env.mon.track[active[0]].starts.size() < 3) begin
        fail({label, ": rank 0 phase not switching"});
        return;
      end
      base = env.mon.track[active[0]].starts[0];
      for (int p = 0; p < num_phases; p++) begin
        longint starts[$] = env.mon.track[p].starts;
        if (!mask[p]) begin
          check(starts.size() == 0, $sformatf(
                "%s: inactive phase %0d started %0d times", label, p, starts.size()));
          continue;
        end
        foreach (active[k]) begin
          if (active[k] != p) continue;
          check(starts.size() >= 3, $sformatf(
                "%s: phase %0d started %0d times", label, p, starts.size()));
          foreach (starts[j]) begin
            longint relative = (starts[j] - base) % period;
            if (relative < 0) relative += period;
            if (relative != offset_of(k, period, active.size())) begin
              bad++;
              if (bad <= 3)
                fail($sformatf(
                     "%s: phase %0d (rank %0d of %0d) starts %0d after the rank 0 phase, expected %0d",
                     label, p, k, active.size(), relative, offset_of(k, period, active.size())));
            end
            if (j > 0 && starts[j] - starts[j-1] != period) begin
              bad++;
              if (bad <= 3)
                fail($sformatf("%s: phase %0d starts %0d apart", label, p, starts[j] - starts[j-1]
                     ));
            end
          end
        end
      end
      note($sformatf("%s: %0d active phases checked, %0d errors", label, active.size(), bad));
    endtask

    task body();
      bit ok;
      int all = (1 << num_phases) - 1;
      int periods[3] = '{450, 997, 240};
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      last_mask = all;
      // The offsets of each PHASE_EN mask are the subject, so the mask stays fixed, and
      // the release brake stays off because its kill holds back the starts being measured
      cfg.auto_phase = 0;
      cfg.release_th = 0;
      env.plant.iload = 4.0;
      reset_dut();
      apply_settings();
      start_up(0.75, 0.5, 80000, ok);
      if (!ok) return;
      foreach (periods[k]) begin
        int mask = $urandom_range(all, 1);
        check_starts(periods[k], all);
        check_starts(periods[k], mask);
      end
      check_starts(450, 1 << (num_phases - 1));
      check_starts(450, all);
      check_no_faults("end of run");
    endtask
  endclass

  // Frequency change from 4 MHz to 300 kHz with a detection pending at the
  // activation, under 22.7 A, which the phases carry at both periods. The 5 A
  // knee of the 4 MHz set lets the pre-check cut the currents that overshoot
  // after a step from 12 A, and COMMIT is written at the first cut, so pulses
  // are still being cut when the 300 kHz set (13.5 A knee, the plant's
  // inductors saturating at 12 A) activates.
  class fg_test_freq_pending_down extends fg_test_base;
    real vref = 0.75;
    real load = 22.7;

    function new(string name = "freq_pending_down");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task watch(int clocks, string label);
      real mean, vmin, vmax;
      measure_vout(clocks, mean, vmin, vmax);
      note($sformatf("%s: Vout %.4f to %.4f, mean %.4f", label, vmin, vmax, mean));
      check(vmin > vref - real'(cfg.uvp_th) * VERR_LSB && vmax < vref + real'(cfg.ovp_th) * VERR_LSB,
            $sformatf("%s: Vout %.4f to %.4f left the OVP/UVP thresholds", label, vmin, vmax));
    endtask

    function int truncated_between(longint first, longint last);
      int count = 0;
      foreach (sb.cycles[k])
      if (sb.cycles[k].truncated && sb.cycles[k].report_clock >= first &&
          sb.cycles[k].report_clock <= last)
        count++;
      return count;
    endfunction

    task body();
      bit ok;
      bit [31:0] value;
      int records, waited = 0, pending, earlier;
      longint write_clock, activation, step_clock;

      rail_defaults(12.0, vref, 112, 150e-9, "vin12");
      cfg.dt_lh   = 4;
      cfg.dt_hl   = 4;
      cfg.blank   = 4;
      cfg.adc_lat = 1;
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = current_code(5.0, sample_width);
        env.plant.isat_nominal[p] = 12.0;
      end
      env.plant.iload = 12.0;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 80000, ok);
      if (!ok) return;
      watch(20000, "4 MHz");
      records = sb.truncs.size();
      check_regulation(vref, 0.010, 5000, "4 MHz before the step");
      check(sb.truncs.size() == records, $sformatf(
            "%0d pulses cut in regulation before the step", sb.truncs.size() - records));

      // The 300 kHz set waits in the programmed registers
      cfg.period  = 1500;
      cfg.max_on  = 1500;
      cfg.blank   = 12;
      cfg.adc_lat = 4;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = current_code(13.5, sample_width);
      program_settings();

      // Load step, and the commit at the first cut
      records = sb.truncs.size();
      env.plant.iload = load;
      step_clock = sb.model.now;
      env.clear_window();
      while (sb.truncs.size() == records && waited < 8000) begin
        wait_clocks(2);
        waited += 2;
      end
      check(sb.truncs.size() > records, "no pulse cut within 8000 clocks of the step");
      write_clock = sb.model.now;
      regs.write("COMMIT", 1);
      waited = 0;
      do begin
        regs.read("COMMIT", value);
        waited += 3;
      end while (value[0] && waited < 4000);
      check(!value[0], "commit still in flight at its timeout");
      sync_models();
      activation = sb.model.act_from[$] - 1;
      earlier = truncated_between(write_clock - 112, write_clock);
      pending = truncated_between(write_clock, activation);
      note($sformatf(
           "commit written at %0d, %0d clocks after the step, active from %0d: %0d pulses cut in the 4 MHz period before the write, %0d from the write to the activation",
           write_clock, write_clock - step_clock, activation + 1, earlier, pending));
      note($sformatf("Vout %.4f to %.4f from the step to the activation", env.win_min, env.win_max));
      check(pending > 0, "no pulse cut between the COMMIT write and the activation");
      check(env.win_min > vref - real'(cfg.uvp_th) * VERR_LSB &&
                env.win_max < vref + real'(cfg.ovp_th) * VERR_LSB,
            $sformatf("Vout %.4f to %.4f around the activation", env.win_min, env.win_max));

      watch(30000, "300 kHz after the activation");
      check_regulation(vref, 0.010, 10000, "300 kHz");
      check(vif.pgood === 1'b1, "pgood low at 300 kHz");
      check_no_faults("end of run");
    endtask
  endclass

  // A short run that draws on every random source of the bench: spread
  // inductors, sense and error noise, dropped and spurious current samples,
  // saturating pulses and a reset with noise on the inputs. Its post-check
  // runs it again with every trace and dump option and compares the ports in
  // every clock, so an option that shifts the run fails it.
  class fg_test_trace_repeat extends fg_test_base;
    real vref = 0.75;
    real isat = 7.0;

    function new(string name = "trace_repeat");
      super.new(name);
      budget_clocks = 110000;
    endfunction

    task body();
      bit ok;
      bit [31:0] raw;
      int spurious_start, dropped_start, cut_start, knee_code;

      rail_defaults(12.0, vref, 450, 150e-9, "vin12");
      cfg.peak_backstop = 1;
      knee_code = current_code(isat, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = isat;
      end
      env.plant.spread(0.2, 1);
      env.adc.noise_lsb = 2;
      env.eadc.noise_lsb = 1;
      env.plant.iload = 6.0;
      env.mon.keep_pulses = 1;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 90000, ok);
      if (!ok) return;
      wait_clocks(3000 + $urandom_range(449, 0));

      // Saturating step with a faulty current converter
      spurious_start = env.adc.spurious;
      dropped_start = env.adc.dropped;
      cut_start = env.mon.total(env.mon.n_truncated);
      env.adc.gap_permille = 10;
      env.adc.spurious_permille = 2;
      env.plant.iload += 18.0;
      wait_clocks(6000 + $urandom_range(449, 0));
      env.adc.gap_permille = 0;
      env.adc.spurious_permille = 0;
      env.plant.iload -= 18.0;
      wait_clocks(3000);
      note($sformatf(
           "%0d pulses scored, %0d cut in the step, %0d samples dropped, %0d spurious valids",
           env.mon.pulses.size(), env.mon.total(env.mon.n_truncated) - cut_start,
           env.adc.dropped - dropped_start, env.adc.spurious - spurious_start));
      check(env.mon.total(env.mon.n_truncated) > cut_start, "the step cut no pulse");
      check(env.adc.dropped > dropped_start && env.adc.spurious > spurious_start,
            "the converter dropped no sample or sent no spurious valid");
      check_no_faults("after the step");

      // Reset with noise on every input, then the register block from reset
      @(negedge vif.clk);
      env.reset_noise = 1;
      reset_dut(30 + $urandom_range(20, 0));
      env.reset_noise = 0;
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_OFF, $sformatf("STATE 0x%08h after the reset", raw));
      apply_settings();
      enable_rail();
      wait_clocks(2000);
      regs.read("STATE", raw);
      check(raw[2:0] == SEQ_PREBIAS, $sformatf("STATE 0x%08h after EN, expected PREBIAS", raw));
    endtask
  endclass

  // OVP at 0.75 V under 6 A at one input (+DISCHARGE_VIN): the low sides
  // discharge the output until the end condition of the OVP discharge, the
  // output never goes below 0 V through the hiccup, and the restart after it
  // reaches RUN and regulates
  class fg_test_ovp_discharge extends fg_test_base;
    real vref = 0.75;
    real vin = 12.0;

    function new(string name = "ovp_discharge");
      super.new(name);
      budget_clocks = 650000;
      void'($value$plusargs("DISCHARGE_VIN=%f", vin));
    endfunction

    task body();
      bit ok, reached, both_low;
      bit [31:0] raw;
      int seen[$];
      int state;
      real vlow = 1.0e9, ilow = 1.0e9, vfault;
      longint fault_clock = -1, quiet_clock = -1, wait_end;
      string label = $sformatf("%.1f V in", vin);

      rail_defaults(vin, vref, 450, 150e-9, recommended_set(vin));
      env.plant.iload = 6.0;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 120000, ok);
      if (!ok) return;
      wait_clocks(20000 + $urandom_range(449, 0));
      check(vif.pgood === 1'b1, {label, ": no pgood before the fault"});

      // The error converter reports an overvoltage for VDEB samples
      vfault = env.plant.vout;
      env.eadc.force_code  = -200;
      env.eadc.force_count = cfg.vdeb;

      // From the fault to the end of FAULT_WAIT, clock by clock
      wait_end = env.clock + 40000 + longint'(cfg.hiccup_time) * 256;
      while (env.clock < wait_end) begin
        @(negedge vif.clk);
        #3;
        state = sb.model.seq;
        if (fault_clock < 0 && (state == SEQ_FAULT_WAIT || state == SEQ_LATCHED))
          fault_clock = env.clock;
        if (fault_clock < 0) continue;
        if (env.plant.vout < vlow) vlow = env.plant.vout;
        for (int p = 0; p < num_phases; p++) if (env.plant.il[p] < ilow) ilow = env.plant.il[p];
        both_low = (vif.hs_on === '0 && vif.ls_on === '0);
        if (quiet_clock < 0 && both_low) quiet_clock = env.clock;
        if (!both_low) quiet_clock = -1;
        if (state != SEQ_FAULT_WAIT) break;
      end
      note($sformatf(
           "figure %s: OVP at %.4f V, lowest Vout %.5f V and lowest phase current %.2f A until FAULT_WAIT ended, gates all low from %0d clocks after the fault",
           label, vfault, vlow, ilow, quiet_clock < 0 ? -1 : quiet_clock - fault_clock));
      check(fault_clock >= 0, {label, ": no fault state after the forced OVP"});
      check(vlow >= 0.0, $sformatf("%s: Vout went down to %.4f V after the OVP", label, vlow));
      check(quiet_clock >= 0, $sformatf(
            "%s: the low sides were still switched at the end of FAULT_WAIT", label));
      read_status(raw);
      check(raw[ST_OVP], $sformatf("%s: STATUS 0x%04h without OVP", label, raw[15:0]));

      // Restart after the hiccup
      wait_state(SEQ_RUN, 150000, seen, reached);
      note({"states after the fault: ", state_list(seen)});
      check(reached, $sformatf("%s: no RUN after the hiccup, states %s", label, state_list(seen)));
      if (!reached) return;
      regs.read("STATE", raw);
      check(raw[27:24] == 1, $sformatf("%s: STATE 0x%08h, expected one retry used", label, raw));
      wait_clocks(30000);
      check_regulation(vref, 0.010, 10000, {label, ", after the restart"});
      regs.read("LOG_STATUS", raw);
      check(raw[3:0] == 1, $sformatf("%s: %0d fault-log entries, expected the OVP alone", label,
                                     raw[3:0]));
    endtask
  endclass

  // A commit in FAULT_WAIT that lowers HICCUP_TIME below the clocks already
  // waited. The wait must end in the first clock of the new value, that is on
  // the edge after the activating wrap, and the converter must start again.
  class fg_test_hiccup_lowered extends fg_test_base;
    function new(string name = "hiccup_lowered");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task overvoltage();
      env.eadc.force_code  = -200;
      env.eadc.force_count = cfg.vdeb;
      while (env.eadc.force_count > 0) wait_clocks(1);
    endtask

    task body();
      bit ok, reached;
      bit [31:0] raw;
      int seen[$];
      int state;
      longint fault_seen, commit_clock, last_busy, first_idle, first_out, late_read;
      longint stop;

      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      cfg.vdeb = 2;
      cfg.hiccup_time = 4;
      cfg.retry_max = 3;
      env.plant.iload = 6.0;
      reset_dut();
      apply_settings();
      start_up(0.75, 0.7, 80000, ok);
      if (!ok) return;
      wait_clocks(4000);

      // Fault a few dozen clocks into a frame, so that a commit written 600
      // clocks into the wait activates well before its 1,024 clocks are up
      while (vif.hs_on[0] !== 1'b0) wait_clocks(1);
      while (vif.hs_on[0] !== 1'b1) wait_clocks(1);
      overvoltage();
      stop = env.clock + 200;
      do read_state(state, raw); while (state != SEQ_FAULT_WAIT && env.clock < stop);
      check(state == SEQ_FAULT_WAIT, $sformatf("no FAULT_WAIT after the overvoltage, STATE 0x%08h",
                                               raw));
      if (state != SEQ_FAULT_WAIT) return;
      fault_seen = apb.access_clock;

      // HICCUP_TIME 1 and COMMIT 600 clocks into the wait
      wait_until_clock(fault_seen + 594);
      regs.write("HICCUP", 32'h0003_0001);
      regs.write("COMMIT", 1);
      commit_clock = apb.access_clock;

      // STATE read back to back: the commit bit falls in the clock after the
      // activating wrap w, which is the last clock of FAULT_WAIT
      last_busy  = -1;
      late_read  = -1;
      first_idle = -1;
      first_out  = -1;
      stop = fault_seen + 1024 + 40;
      while (env.clock < stop && first_out < 0) begin
        read_state(state, raw);
        if (raw[31]) last_busy = apb.access_clock;
        else if (first_idle < 0) first_idle = apb.access_clock;
        if (state != SEQ_FAULT_WAIT) first_out = apb.access_clock;
        else if (first_idle >= 0 && apb.access_clock > first_idle && late_read < 0)
          late_read = apb.access_clock;
      end
      check(late_read < 0, $sformatf(
            "FAULT_WAIT still read at clock %0d, after the commit cleared by clock %0d", late_read,
            first_idle));
      note($sformatf(
           "fault seen at %0d, COMMIT at %0d, commit in flight last read at %0d, clear at %0d, wait left by %0d",
           fault_seen, commit_clock, last_busy, first_idle, first_out));
      check(first_out >= 0, $sformatf("FAULT_WAIT not left by clock %0d, 1,024 clocks after the fault",
                                      stop));
      if (first_out < 0) return;
      check(first_idle >= 0 && first_idle - 1 >= commit_clock + 32,
            "activation not seen at least 32 clocks after the commit");
      check(first_out < fault_seen + 1024 - 8, $sformatf(
            "wait left at %0d, the case needs the activation before the old wait's end", first_out));
      check(first_out >= last_busy + 2, $sformatf(
            "state %0d read at %0d, before the first clock of the new HICCUP_TIME", state, first_out));
      check(state == SEQ_PREBIAS, $sformatf("state %0d after FAULT_WAIT, expected PREBIAS", state));
      check(raw[27:24] == 1, $sformatf("STATE retries %0d after one fault", raw[27:24]));

      // The converter restarts and regulates
      wait_state(SEQ_RUN, 100000, seen, reached);
      check(reached, $sformatf("no RUN after the wait, states %s", state_list(seen)));
      if (!reached) return;
      wait_clocks(20000);
      check_regulation(0.75, 0.010, 10000, "after the restart");
      read_status(raw);
      check(raw[ST_OVP] && !raw[ST_UVP] && !raw[ST_OCP] && !raw[ST_SAT_FAULT],
            $sformatf("STATUS 0x%04h, expected the one OVP", raw[15:0]));
    endtask
  endclass

  // A reset of exactly one clock edge while the rail switches with a loaded
  // knee. A read of KNEE takes its access phase in the first clock after the
  // reset. Every register must then read its reset value, and with no
  // KNEE_INIT written since, a run that confirms knees must leave KNEE at
  // 0x1FFF, because its floor is 0x1800 again.
  class fg_test_reset_one_clock extends fg_test_base;
    real isat = 8.0;

    function new(string name = "reset_one_clock");
      super.new(name);
      budget_clocks = 150000;
    endfunction

    // Reset values of the register tables, as address, value and compared bits
    function void reset_table(ref bit [11:0] addr[$], ref bit [31:0] value[$],
                              ref bit [31:0] used[$]);
      bit [11:0] a[$];
      bit [31:0] v[$];
      bit [31:0] m[$];
      bit [7:0] built = 8'((1 << num_phases) - 1);
      a = '{12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020,
            12'h024};
      v = '{{8'h01, 4'h0, 4'(window), 4'(sample_width), 4'(num_phases), 8'h46}, 0, 0, 0, 0,
            {16'h0000, built, 8'h00}, 0, 0, 0, 0};
      m = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
            32'hBFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};

      // Shadowed settings
      a = {a, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054, 12'h058, 12'h05C, 12'h060,
           12'h064, 12'h068, 12'h06C, 12'h070, 12'h074, 12'h078, 12'h07C, 12'h080, 12'h084,
           12'h088, 12'h08C, 12'h090, 12'h094, 12'h098, 12'h09C, 12'h0B8, 12'h0BC, 12'h0D8};
      v = {v, 32'd450, 32'h0808, 32'h0804, 32'd1500, 32'h040C, 32'h0100 | 32'(built),
           32'h0322_0418, 0, 32'h0100, 32'h0400, 32'h0003_4000, 0, 32'hE000, 32'h1FFF, 0,
           32'h0100_0400, 32'h0008, 0, 32'h0040_0040, 32'h0004_4040, 32'h0004_1FFF,
           32'h0003_0400, 32'h1010, 32'h0018, 0, 0, 0};
      repeat (27) m.push_back(32'hFFFF_FFFF);
      for (int k = 0; k < 6; k++) begin
        a.push_back(12'h0C0 + 12'(4 * k));
        a.push_back(12'h0E0 + 12'(4 * k));
        v.push_back(0);
        v.push_back(0);
        m.push_back(32'hFFFF_FFFF);
        m.push_back(32'hFFFF_FFFF);
      end

      // Counters
      for (int k = 0; k < 6; k++) begin
        a.push_back(12'h0A0 + 12'(4 * k));
        v.push_back(0);
        m.push_back(32'hFFFF_FFFF);
      end

      // Per-phase blocks: GAIN, OFFSET, INV_L, KNEE_INIT, KNEE, BASE, AVG_TRIM, COUNT
      for (int p = 0; p < num_phases; p++) begin
        bit [31:0] phase_values[8] = '{32'h0800, 0, 0, 32'h1FFF, 32'h1FFF, 0, 0, 0};
        for (int k = 0; k < 8; k++) begin
          a.push_back(12'h100 + 12'(32 * p + 4 * k));
          v.push_back(phase_values[k]);
          m.push_back(32'hFFFF_FFFF);
        end
      end
      addr = a;
      value = v;
      used = m;
    endfunction

    // rst_n low for one clock edge with random bus and input traffic, and the
    // setup phase of a KNEE read in that clock, so its access phase is the
    // first clock after the reset
    task one_clock_reset(int phase, output bit [31:0] knee);
      @(negedge vif.clk);
      vif.rst_n = 0;
      env.reset_noise = 1;
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 12'h110 + 12'(32 * phase);
      vif.pwdata = $urandom;
      vif.pstrb = 4'h0;
      @(negedge vif.clk);
      vif.rst_n = 1;
      env.reset_noise = 0;
      vif.penable = 1;
      #100;
      check(vif.hs_on === '0 && vif.ls_on === '0 && vif.isense_strobe === '0 &&
            vif.vref_code === '0 && vif.irq === 1'b0 && vif.pgood === 1'b0, $sformatf(
            "outputs in the first clock after the reset: hs %b ls %b strobe %b vref %0d irq %b pgood %b",
            vif.hs_on, vif.ls_on, vif.isense_strobe, vif.vref_code, vif.irq, vif.pgood));
      check(vif.pready === 1'b1 && vif.pslverr === 1'b0, $sformatf(
            "KNEE read in the first clock after the reset: pready %b pslverr %b", vif.pready,
            vif.pslverr));
      knee = vif.prdata;
      @(negedge vif.clk);
      apb.idle();
    endtask

    task body();
      bit ok;
      bit [31:0] raw;
      bit [11:0] addr[$];
      bit [31:0] value[$];
      bit [31:0] used[$];
      int knee_code;
      int cuts;
      int phase;

      // A rail pinned at MAX_ON whose inductors saturate, with the knee loaded
      max_hold_rail(5.0, 1.1, 450, 81, 220e-9);
      knee_code = current_code(isat + 4.0, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = isat;
      end
      cfg.auto_phase = 0;
      env.plant.gload = real'(num_phases) * 7.0 / 0.85;
      reset_dut();
      apply_settings();
      start_up(1.1, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(3000 + $urandom_range(449, 0));
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_KNEE, raw);
        check(raw[13:0] != 14'h1FFF, $sformatf("phase %0d: KNEE 0x%04h before the reset, no load seen",
                                               p, raw[13:0]));
      end

      // One reset edge while switching
      phase = $urandom_range(num_phases - 1, 0);
      wait_clocks($urandom_range(449, 0));
      one_clock_reset(phase, raw);
      check(raw == 32'h1FFF, $sformatf(
            "phase %0d: KNEE 0x%08h in the first clock after a one-clock reset, expected 0x1FFF",
            phase, raw));

      // Every register at its reset value
      reset_table(addr, value, used);
      foreach (addr[k]) begin
        regs.read_addr(addr[k], raw);
        check((raw & used[k]) == value[k], $sformatf(
              "0x%03h reads 0x%08h after the one-clock reset, expected 0x%08h", addr[k], raw,
              value[k]));
      end

      // Knees confirmed with no KNEE_INIT written stay at 0x1FFF
      unwritten.push_back("KNEE_INIT");
      apply_settings();
      start_up(1.1, env.plant.vout, 60000, ok);
      if (!ok) return;
      wait_clocks(20 * 450);
      cuts = 0;
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        cuts += raw[15:0];
        regs.read_phase(p, PH_KNEE, raw);
        check(raw == 32'h1FFF, $sformatf("phase %0d: KNEE 0x%08h after cuts, expected 0x1FFF", p, raw
              ));
      end
      note($sformatf("%0d cycles cut after the reset", cuts));
      check(cuts > 0, "no cycle cut after the reset, so the knee floor was not exercised");
    endtask
  endclass

  // Writes that strobe only byte 2 or 3 of every register with a current
  // field, from reset. The fields keep their reset values, the converter then
  // starts on them, and neither OCP nor a cut comes from a field read as -1.
  class fg_test_strobe_current_fields extends fg_test_base;
    function new(string name = "strobe_current_fields");
      super.new(name);
      budget_clocks = 120000;
    endfunction

    task body();
      bit ok, err;
      bit [31:0] raw;
      bit [11:0] addr[$];
      bit [31:0] expect_value[$];
      bit [31:0] writable[$];
      bit [3:0] strobes[2] = '{4'h4, 4'h8};

      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      env.plant.iload = 6.0;
      reset_dut();

      // OCP, ADD_TH, DROP_TH, KNEE_MARGIN, DISCHARGE and every KNEE_INIT
      addr = '{12'h090, 12'h074, 12'h078, 12'h05C, 12'h0B8};
      expect_value = '{32'h0004_1FFF, 32'h1FFF, 0, 0, 0};
      writable = '{32'h000F_3FFF, 32'h3FFF, 32'h3FFF, 32'h3FFF, 32'h3FFF};
      for (int p = 0; p < num_phases; p++) begin
        addr.push_back(12'h10C + 12'(32 * p));
        expect_value.push_back(32'h1FFF);
        writable.push_back(32'h3FFF);
      end
      foreach (addr[k]) begin
        foreach (strobes[j]) begin
          bit [31:0] data;
          bit [31:0] bytes;
          data = (addr[k] == 12'h090 && strobes[j] == 4'h4) ? 32'h0002_0000 : 32'hFFFF_FFFF;
          for (int b = 0; b < 4; b++) bytes[8*b+:8] = strobes[j][b] ? 8'hFF : 8'h00;
          expect_value[k] = ((expect_value[k] & ~bytes) | (data & bytes & ~32'h3FFF)) & writable[k];
          apb.transfer(1, addr[k], data, strobes[j], raw, err);
          check(!err, $sformatf("write to 0x%03h with pstrb %b answered pslverr", addr[k], strobes[j]
                ));
          regs.read_addr(addr[k], raw);
          check(raw == expect_value[k], $sformatf(
                "0x%03h reads 0x%08h after a write of 0x%08h with pstrb %b, expected 0x%08h",
                addr[k], raw, data, strobes[j], expect_value[k]));
        end
      end

      // Start on those fields, OCP_DEB 2 from the strobed write
      cfg.ocp_limit = 'h1FFF;
      cfg.ocp_deb = 2;
      cfg.add_th = 'h1FFF;
      cfg.drop_th = 0;
      cfg.knee_margin = 0;
      cfg.neg_limit = 0;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = 'h1FFF;
      unwritten = '{"OCP", "ADD_TH", "DROP_TH", "KNEE_MARGIN", "DISCHARGE", "KNEE_INIT"};
      apply_settings();
      start_up(0.75, 0.7, 80000, ok);
      if (!ok) return;
      wait_clocks(15000);
      check_regulation(0.75, 0.010, 10000, "on the strobed fields");
      check_no_faults("end of run");
      foreach (addr[k]) begin
        regs.read_addr(addr[k], raw);
        check(raw == expect_value[k], $sformatf("0x%03h reads 0x%08h at the end, expected 0x%08h",
                                                addr[k], raw, expect_value[k]));
      end
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_KNEE, raw);
        check(raw == 32'h1FFF, $sformatf("phase %0d: KNEE 0x%08h, expected 0x1FFF", p, raw));
        regs.read_phase(p, PH_COUNT, raw);
        check(raw[15:0] == 0, $sformatf("phase %0d: %0d cycles cut", p, raw[15:0]));
      end
    endtask
  endclass

  function automatic fg_test_base create_core_test(string name);
    case (name)
      "regulate": begin
        fg_test_regulate t = new();
        return t;
      end
      "regulate_trunc": begin
        fg_test_regulate_trunc t = new();
        return t;
      end
      // The knees of the other periods leave the phases the same headroom
      // over the 24 A after the step as 7 A does at 1 MHz, where six phases
      // limited at the knee carry 6 (7 A - 2.34 A), half the nominal ripple
      // taken off, which is 28 A. At 300 kHz the ripple alone is 15.6 A, so a
      // 7 A knee would cut every pulse at any load.
      "regulate_trunc_4m": begin
        fg_test_regulate_trunc t = new("regulate_trunc_4m");
        t.period = 112;
        t.vref = 0.55;
        t.isat = 5.1;
        return t;
      end
      "regulate_trunc_300k": begin
        fg_test_regulate_trunc t = new("regulate_trunc_300k");
        t.period = 1500;
        t.isat = 12.5;
        return t;
      end
      "freq_pending_down": begin
        fg_test_freq_pending_down t = new();
        return t;
      end
      "random_init": begin
        fg_test_random_init t = new();
        return t;
      end
      "reset_mid_traffic": begin
        fg_test_reset_mid_traffic t = new();
        return t;
      end
      "commit_every_pos": begin
        fg_test_commit_every_pos t = new();
        return t;
      end
      "max_duty_4mhz": begin
        fg_test_max_duty_4mhz t = new();
        return t;
      end
      "sample_gaps": begin
        fg_test_sample_gaps t = new();
        return t;
      end
      "ovp_random": begin
        fg_test_ovp_random t = new();
        return t;
      end
      "sat_fault_2ph": begin
        fg_test_sat_fault_2ph t = new();
        return t;
      end
      "drop_while_trunc": begin
        fg_test_drop_while_trunc t = new();
        return t;
      end
      "shed_drop_same_frame": begin
        fg_test_shed_drop_same_frame t = new();
        return t;
      end
      "shed_drop_highest": begin
        fg_test_shed_drop_highest t = new();
        return t;
      end
      "uvp_ocp_random": begin
        fg_test_uvp_ocp_random t = new();
        return t;
      end
      "fault_soft_start": begin
        fg_test_fault_soft_start t = new();
        return t;
      end
      "fault_commit_shed": begin
        fg_test_fault_commit_shed t = new();
        return t;
      end
      "hiccup_latch": begin
        fg_test_hiccup_latch t = new();
        return t;
      end
      "start_offsets": begin
        fg_test_start_offsets t = new();
        return t;
      end
      "trace_repeat": begin
        fg_test_trace_repeat t = new();
        return t;
      end
      "ovp_discharge": begin
        fg_test_ovp_discharge t = new();
        return t;
      end
      "hiccup_lowered": begin
        fg_test_hiccup_lowered t = new();
        return t;
      end
      "reset_one_clock": begin
        fg_test_reset_one_clock t = new();
        return t;
      end
      "strobe_current_fields": begin
        fg_test_strobe_current_fields t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
