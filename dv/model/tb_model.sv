// Self-test of the reference model on synthetic snapshots
module tb_model;
  import fg_pkg::*;
  import fg_model_pkg::*;

  localparam int NUM_PHASES = 6;
  localparam int SAMPLE_WIDTH = 10;
  localparam int WINDOW = 6;
  localparam longint BUDGET = 200000;

  int failures;
  longint clock;
  fg_model m;
  fg_port_snap_t s;

  // Plant of the detection case
  longint valid_at[NUM_PHASES][$];
  int code_at[NUM_PHASES][$];
  int post_count[NUM_PHASES];
  int strobes_since_rise[NUM_PHASES];
  longint knee_valid[$];
  int knee_idx[$];
  int knee_k;

  function automatic void check(bit cond, string what);
    if (!cond) begin
      failures++;
      $display("check failed: %s", what);
    end
  endfunction

  function automatic void clear_snap();
    s = '{default: 0};
    s.rst_n = 1;
  endfunction

  function automatic void tick();
    s.cycle = clock;
    m.step(s);
    clock++;
    if (clock > BUDGET) begin
      $display("FAIL model_selftest: clock budget of %0d exceeded", BUDGET);
      $fatal(1);
    end
  endfunction

  function automatic void reset_model(int clocks);
    m = new(NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    clear_snap();
    s.rst_n = 0;
    for (int i = 0; i < clocks; i++) tick();
    clear_snap();
  endfunction

  function automatic void apb_write(int addr, int data);
    clear_snap();
    s.psel   = 1;
    s.paddr  = addr;
    s.pwrite = 1;
    s.pwdata = data;
    s.pstrb  = 4'hF;
    tick();
    s.penable = 1;
    s.pready  = 1;
    tick();
    clear_snap();
  endfunction

  // Slope and quadratic sums of known sequences
  function automatic void test_sums();
    longint x[$];
    for (int mm = 4; mm <= 8; mm++) begin
      x.delete();
      for (int k = 0; k < mm; k++) x.push_back(37 + 5 * k);
      check(slope_sum(x, mm) == 5 * slope_norm(mm), $sformatf("ramp slope sum m=%0d", mm));
      check(curv_sum(x, mm) == 0, $sformatf("ramp quadratic sum m=%0d", mm));
      check(slope_readout(slope_sum(x, mm), mm) == 80, $sformatf("ramp readout m=%0d", mm));
      x.delete();
      for (int k = 0; k < mm; k++) x.push_back(k * k);
      check(curv_sum(x, mm) == curv_norm(mm), $sformatf("square quadratic sum m=%0d", mm));
    end
    x = '{100, 102, 104, 106, 108, 118};
    check(curv_sum(x, 6) == 40, "bend quadratic sum");
    check(slope_sum(x, 6) == 110, "bend slope sum");
    check(floor_div(-7, 2) == -4 && floor_div(7, 2) == 3 && floor_div(-8, 4) == -2,
          "floor division");
  endfunction

  // Commit copy, preparation time and activation at the wrap
  function automatic void test_commit();
    longint copy_edge, expect_active;
    bit [31:0] value;
    reset_model(3);
    check(m.master == 0, "master counter starts at zero");
    for (int i = 0; i < 400; i++) tick();
    apb_write(ADDR_PERIOD, 300);
    check(m.prog.get(ADDR_PERIOD) == 300 && m.act.period == 450,
          "period write lands in the programmed set only");

    // Commit access phase in clock copy_edge
    clear_snap();
    s.psel   = 1;
    s.paddr  = ADDR_COMMIT;
    s.pwrite = 1;
    s.pwdata = 1;
    s.pstrb  = 4'h1;
    tick();
    s.penable = 1;
    copy_edge = clock;
    tick();
    clear_snap();

    // First wrap clock at least 32 clocks after the copy edge
    expect_active = -1;
    begin
      longint t, mc;
      mc = (copy_edge - 3) % 450;
      for (t = copy_edge; expect_active < 0; t++) begin
        if (((t - 3) % 450) == 449 && t - copy_edge >= PREP_CLOCKS) expect_active = t;
      end
    end
    while (clock <= expect_active + 1) begin
      void'(m.read_value(ADDR_COMMIT, value));
      if (clock <= expect_active)
        check(value == 1, $sformatf("COMMIT reads one in clock %0d", clock));
      else check(value == 0, "COMMIT reads zero after the activation");
      if (clock <= expect_active) check(m.act.period == 450, "old period until the activation");
      check(!m.apb_error(ADDR_COMMIT, 1, 4'h1, 1) == (clock > expect_active), $sformatf(
            "second commit refused while in flight, clock %0d", clock));
      tick();
    end
    check(m.act.period == 300, "new period after the activation");
    check(m.master == 1, "master counter restarts at the activation");
  endfunction

  // Clamps at the copy
  function automatic void test_clamps();
    reset_model(2);
    apb_write(ADDR_PERIOD, 50);
    apb_write(ADDR_DEADTIME, 32'h0001);
    apb_write(ADDR_SAT_CFG, 32'h0007_0418);
    apb_write(ADDR_COMMIT, 1);
    check(m.pend.period == 112 && m.pend.dt_lh == 4 && m.pend.dt_hl == 4,
          "period and dead-time clamps");
    check(m.pend.persist == 4, "persist clamp");
    check(m.status[ST_CFG_ERR], "clamp sets CFG_ERR");
    check(m.prog.get(ADDR_PERIOD) == 50, "programmed set keeps the written value");
    for (int i = 0; i < 600; i++) tick();
    apb_write(ADDR_DEADTIME, 32'h3F3F);
    apb_write(ADDR_ON_LIMITS, 32'h0A05);
    apb_write(ADDR_COMMIT, 1);
    check(m.pend.dt_lh == 8 && m.pend.dt_hl == 8 && m.pend.min_off == 8 && m.pend.min_on == 4,
          "timing as a whole takes the reset values");
    check(m.apb_error(12'h002, 0, 0, 0) && m.apb_error(12'h028, 0, 0, 0),
          "misaligned and unmapped reads");
    check(m.apb_error(ADDR_PHASE_BASE + PHASE_STRIDE * NUM_PHASES, 0, 0, 0),
          "phase block above NUM_PHASES");
    check(m.apb_error(ADDR_ID, 1, 4'h1, 0) && !m.apb_error(ADDR_ID, 1, 4'h0, 0), "read-only write");
  endfunction

  // On-time arithmetic and dither at a fixed duty
  function automatic void test_ton();
    int sum, count;
    longint  last_serial;
    fg_cycle c;
    reset_model(2);
    m.ctrl_en = 1;
    m.seq = SEQ_RUN;
    m.loop_ready = 1;
    m.duty = 16'h4000;
    sum = 0;
    count = 0;
    last_serial = -1;
    while (count < 16) begin
      tick();
      c = m.cur[0];
      if (c != null && c.serial != last_serial) begin
        last_serial = c.serial;
        check(c.rise == c.start + 1 + 8, "high side rises DT_LH after the start");
        check(c.y == 1800, $sformatf("y is 1800, got %0d", c.y));
        sum += c.ton;
        count++;
      end
    end
    check(sum == 1800, $sformatf("16 on-times sum to y, got %0d", sum));
    check(m.offset[1] == 75 && m.offset[5] == 375, $sformatf(
          "six-phase offsets %0d %0d", m.offset[1], m.offset[5]));
  endfunction

  // Compensator arithmetic
  function automatic void test_loop();
    reset_model(2);
    m.ctrl_en = 1;
    m.seq = SEQ_RUN;
    m.act.coef[0][0] = 1 << 20;
    m.act.coef[0][3] = 1 << 22;
    for (int n = 0; n < 3; n++) begin
      clear_snap();
      s.verr_valid = 1;
      s.verr_code  = 10;
      tick();
      clear_snap();
      for (int i = 0; i < 19; i++) tick();
      check(m.duty == 2560 * (n + 1), $sformatf("duty after sample %0d is %0d", n, m.duty));
    end
    clear_snap();
    s.verr_valid = 1;
    s.verr_code  = 10;
    tick();
    clear_snap();
    for (int i = 0; i < 5; i++) tick();
    s.verr_valid = 1;
    s.verr_code  = 10;
    tick();
    clear_snap();
    check(m.counters[5] == 1, "early error sample counted");
  endfunction

  // A shortfall lowers all three history values, so the next command drops
  // by sf times the sum of the feedback coefficients
  function automatic void test_history();
    fg_model plain, cut;
    int codes[5] = '{10, 12, 9, 11, 10};
    longint recip, cr, sf, old_v[3], expected_drop;
    plain = new(NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    cut   = new(NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    foreach (codes[n]) begin
      fg_model twin[2];
      twin[0] = plain;
      twin[1] = cut;
      foreach (twin[i]) begin
        if (n == 0) begin
          twin[i].ctrl_en = 1;
          twin[i].seq = SEQ_RUN;
          twin[i].act.coef[0][0] = 1 << 20;
          twin[i].act.coef[0][3] = 3 << 21;
          twin[i].act.coef[0][4] = -(3 << 20);
          twin[i].act.coef[0][5] = 1 << 20;
        end
      end
      if (n == 3) begin
        cut.shortfall_p = 200;
        old_v = cut.v_hist;
      end
      for (int i = 0; i < 20; i++) begin
        clear_snap();
        s.cycle = clock;
        if (i == 0) begin
          s.verr_valid = 1;
          s.verr_code  = 9'(codes[n]);
        end
        plain.step(s);
        cut.step(s);
        clock++;
      end
      if (n == 3) begin
        recip = (longint'(1) << 32) / 450;
        cr = (65536 + 3) / 6;
        sf = (200 * recip * cr) >>> 16;
        check(cut.shortfall_p == 0, "shortfall clocks cleared when used");
        check(cut.v_hist[0] == plain.v_hist[0] - sf, $sformatf(
              "newest history lowered by sf %0d: %0d vs %0d", sf, cut.v_hist[0], plain.v_hist[0]));
        check(cut.v_hist[1] == old_v[0] - sf && cut.v_hist[2] == old_v[1] - sf,
              "older history values lowered by the same sf");
        check(plain.v_hist[1] - cut.v_hist[1] == sf && plain.v_hist[2] - cut.v_hist[2] == sf,
              "both older values differ from the uncut loop by sf");
        check(cut.duty == plain.duty, "the command of the cut sample itself is unchanged");
      end
      if (n == 4) begin
        expected_drop = (sf + 32768) >>> 16;
        check(
            plain.duty - cut.duty >= expected_drop - 1 && plain.duty - cut.duty <= expected_drop + 1,
            $sformatf(
            "next command lower by about sf with unit feedback sum: %0d vs %0d",
            plain.duty - cut.duty,
            expected_drop
            ));
      end
    end
  endfunction

  // Soft start from the reference 40, ramped at four clocks a code, with
  // VREF_SCALE 1.25 and a unit integrator. Returns the first SOFT_START clock.
  // With at_zero set, a sample of zero error ends PREBIAS while the reference
  // is still zero.
  function automatic longint start_soft(int vin_code, int vin_late_code, bit at_zero = 0);
    longint soft_first;
    reset_model(2);
    m.act.vref_target = 40;
    m.act.ss_interval = at_zero ? 64 : 4;
    m.act.vref_scale = 1280;
    m.act.coef[0][0] = 1 << 20;
    m.act.coef[0][1] = 1 << 20;
    m.act.coef[0][3] = 1 << 22;
    m.ctrl_en = 1;
    soft_first = -1;
    for (int i = 0; i < 400 && soft_first < 0; i++) begin
      clear_snap();
      if (i == 10 && vin_code >= 0) begin
        s.vin_valid = 1;
        s.vin_code  = 12'(vin_code);
      end
      if (i == 20 && !at_zero) begin
        s.verr_valid = 1;
        s.verr_code  = -9'sd3;
      end
      if (i == 12 && at_zero) begin
        s.verr_valid = 1;
        s.verr_code  = 0;
      end
      if (m.seq == SEQ_SOFT_START) begin
        soft_first = clock;
        if (vin_late_code >= 0) begin
          s.vin_valid = 1;
          s.vin_code  = 12'(vin_late_code);
        end
      end
      tick();
    end
    check(soft_first > 0, "ramp reaches soft start");
    return soft_first;
  endfunction

  // Error samples at the given clocks after S, duty of every clock up to S + last.
  // Clocks run before the call are filled with the duty of the last one.
  function automatic void run_soft(longint soft_first, int at[$], int codes[$], int last,
                                   ref int duty_seen[$]);
    duty_seen.delete();
    while (duty_seen.size() < clock - soft_first) duty_seen.push_back(m.duty);
    while (clock <= soft_first + last) begin
      clear_snap();
      foreach (at[k]) begin
        if (clock == soft_first + at[k]) begin
          s.verr_valid = 1;
          s.verr_code  = 9'(codes[k]);
        end
      end
      tick();
      duty_seen.push_back(m.duty);
    end
  endfunction

  function automatic void test_preload();
    longint soft_first;
    int duty_seen[$];
    int lat, expect_d0;
    bit early_command;
    lat = m.preload_lat;

    // R = floor(40 * 1280 / 1024) = 50 Vin codes, D0 = floor(65536 * 50 / 2000).
    // The Vin valid in the first soft-start clock comes too late to count.
    expect_d0 = 1638;
    soft_first = start_soft(2000, 1000);
    check(m.preload_duty == expect_d0, $sformatf(
          "preload duty %0d, expected %0d", m.preload_duty, expect_d0));
    check(m.preload_at == soft_first + lat, "preload lands PRELOAD_LAT after S");
    while (clock < soft_first + lat) begin
      clear_snap();
      check(m.v_hist[0] == 0, "history still clear before S + PRELOAD_LAT");
      tick();
    end
    foreach (m.v_hist[k])
    check(m.v_hist[k] == 65536 * longint'(expect_d0), $sformatf(
          "history value %0d preloaded in clock S + PRELOAD_LAT", k));
    check(m.e_hist[0] == 0 && m.e_hist[1] == 0, "error history zero after the preload");

    // First sample at exactly S + PRELOAD_LAT: D0 plus 256 per error code
    soft_first = start_soft(2000, -1);
    run_soft(soft_first, '{lat}, '{10}, lat + VLOOP_LAT + 2, duty_seen);
    check(duty_seen[lat+VLOOP_LAT-1] == 0, "no command before the sample's VLOOP_LAT");
    check(duty_seen[lat+VLOOP_LAT] == expect_d0 + 2560, $sformatf(
          "first command %0d, expected D0 + 2560 = %0d", duty_seen[lat+VLOOP_LAT], expect_d0 + 2560
          ));

    // Samples before S + PRELOAD_LAT give no command and leave no error history,
    // but still reach the protection
    soft_first = start_soft(2000, -1);
    m.act.ovp_th = 4;
    m.act.vdeb = 2;
    m.act.hiccup_time = 4;
    run_soft(soft_first, '{2, lat - 1}, '{-5, -6}, lat + VLOOP_LAT + 4, duty_seen);
    early_command = 0;
    foreach (duty_seen[k]) if (duty_seen[k] != 0) early_command = 1;
    check(!early_command, "samples before the preload give no command");
    check(m.seq == SEQ_FAULT_WAIT && m.status[ST_OVP], "samples before the preload trip OVP");

    soft_first = start_soft(2000, -1);
    run_soft(soft_first, '{lat - 1, lat + 16}, '{7, 10}, lat + 16 + VLOOP_LAT + 1, duty_seen);
    early_command = 0;
    for (int k = 0; k < lat + 16 + VLOOP_LAT; k++) if (duty_seen[k] != 0) early_command = 1;
    check(!early_command, "a sample in the clock before S + PRELOAD_LAT gives no command");
    check(duty_seen[lat+16+VLOOP_LAT] == expect_d0 + 2560, $sformatf(
          "an early sample adds nothing to the first command: %0d vs %0d",
          duty_seen[lat+16+VLOOP_LAT],
          expect_d0 + 2560
          ));

    // No Vin valid yet gives D0 zero
    soft_first = start_soft(-1, 1000);
    check(m.preload_duty == 0, "no Vin before S gives a zero preload");
    run_soft(soft_first, '{lat}, '{10}, lat + VLOOP_LAT + 1, duty_seen);
    check(duty_seen[lat+VLOOP_LAT] == 2560, "first command from a zero preload");

    // A low Vin stops D0 at DUTY_MAX, while Vin at or below R, a zero Vin code
    // or a zero reference give no preload
    soft_first = start_soft(57, -1);
    check(m.preload_duty == m.act.duty_max, "preload stops at DUTY_MAX");
    soft_first = start_soft(58, -1);
    check(m.preload_duty == 56496, $sformatf("preload just below DUTY_MAX, got %0d", m.preload_duty));
    soft_first = start_soft(50, -1);
    check(m.preload_duty == 0, "Vin equal to R gives a zero preload");
    soft_first = start_soft(40, -1);
    check(m.preload_duty == 0, "Vin below R gives a zero preload");
    soft_first = start_soft(0, -1);
    check(m.preload_duty == 0, "a zero Vin code gives a zero preload");
    soft_first = start_soft(2000, -1, 1);
    check(m.vref == 0 && m.preload_duty == 0, $sformatf(
          "a zero reference gives a zero preload, vref %0d preload %0d", m.vref, m.preload_duty));

    // The preloaded history is summed with the feedback set of clock S, even
    // when a gated sample comes after a coefficient change
    soft_first = start_soft(2000, -1);
    while (clock < soft_first + 5) begin
      clear_snap();
      tick();
    end
    m.act.coef[0][3] = 1 << 21;
    run_soft(soft_first, '{lat - 2, lat + 14}, '{3, 10}, lat + 14 + VLOOP_LAT + 1, duty_seen);
    check(duty_seen[lat+14+VLOOP_LAT] == expect_d0 + 2560, $sformatf(
          "first command with the coefficients of clock S: %0d vs %0d",
          duty_seen[lat+14+VLOOP_LAT],
          expect_d0 + 2560
          ));

    // The loop stopping before S + PRELOAD_LAT cancels the preload
    soft_first = start_soft(2000, -1);
    while (clock <= soft_first + lat + 2) begin
      clear_snap();
      if (clock == soft_first + 3) m.ctrl_en = 0;
      tick();
    end
    check(m.seq == SEQ_OFF && m.v_hist[0] == 0 && m.v_hist[2] == 0,
          "no preload after the loop stopped");
  endfunction

  // Plant of the detection cases: feeds back the model's own strobes
  function automatic void plant_tick(int knee_at);
    for (int p = 0; p < NUM_PHASES; p++) begin
      s.isense_valid[p] = 0;
      if (valid_at[p].size() > 0 && valid_at[p][0] == clock) begin
        void'(valid_at[p].pop_front());
        s.isense_valid[p] = 1;
        s.isense_code[p]  = code_at[p].pop_front();
      end
    end
    tick();
    for (int p = 0; p < NUM_PHASES; p++) begin
      fg_cycle c;
      int code;
      c = m.cur[p];
      if (!m.hs_now[p]) begin
        post_count[p] = 0;
        strobes_since_rise[p] = 0;
      end
      if (!m.strobe_now[p]) continue;
      code = 100;
      if (m.hs_now[p] && clock - 1 - c.rise >= c.blank) begin
        int k;
        k = post_count[p]++;
        code = (k <= knee_at) ? 100 + 2 * k : 100 + 2 * knee_at + 10 * (k - knee_at);
        if (p == 0 && k == knee_at + 1) begin
          knee_valid.push_back(clock - 1 + m.act.adc_lat);
          knee_idx.push_back(strobes_since_rise[p]);
        end
      end
      if (m.hs_now[p]) strobes_since_rise[p]++;
      valid_at[p].push_back(clock - 1 + m.act.adc_lat);
      code_at[p].push_back(code);
    end
  endfunction

  function automatic int phase0_truncs();
    int n;
    n = 0;
    foreach (m.truncs[i]) if (m.truncs[i].phase == 0) n++;
    return n;
  endfunction

  function automatic void test_detect();
    fg_trunc_rec t;
    fg_cycle c;
    reset_model(2);
    foreach (valid_at[p]) begin
      valid_at[p].delete();
      code_at[p].delete();
      post_count[p] = 0;
      strobes_since_rise[p] = 0;
    end
    knee_valid.delete();
    knee_idx.delete();
    m.ctrl_en = 1;
    m.seq = SEQ_RUN;
    m.duty = 16'h8000;
    m.act.persist = 1;
    m.seq = SEQ_OFF;
    m.ctrl_en = 0;
    clear_snap();
    s.vin_valid = 1;
    s.vin_code  = 2000;
    tick();
    clear_snap();
    for (int i = 0; i < 10; i++) tick();
    m.ctrl_en = 1;
    m.seq = SEQ_RUN;
    m.loop_ready = 1;
    m.duty = 16'h8000;
    while (phase0_truncs() < 2) plant_tick(4);

    foreach (m.truncs[i]) begin
      if (m.truncs[i].phase == 0) begin
        t = m.truncs[i];
        break;
      end
    end
    c = m.by_id[0][t.cyc];
    check(t.phase == 0 && t.kind == "slope", $sformatf(
          "first truncation on phase 0 by slope, got %0d %s", t.phase, t.kind));
    check(t.valid_clock == knee_valid[0], $sformatf(
          "confirming valid %0d, expected %0d", t.valid_clock, knee_valid[0]));
    check(t.sample_idx == knee_idx[0], $sformatf(
          "confirming idx %0d, expected %0d", t.sample_idx, knee_idx[0]));
    check(t.predicted_fall == knee_valid[0] + TRUNC_LAT,
          "high side falls five clocks after the valid");
    check(c.slope_mode && c.ton == 225, $sformatf(
          "slope mode with TON 225, got %0d %0d", c.slope_mode, c.ton));
    check(m.truncs[0].phase == 1 && m.truncs[0].kind == "slope", "phase 1 truncates too");
    check(m.knee[0] == 4658, $sformatf(
          "knee learned once in each of two cycles (8191, 6172, 4658), got %0d", m.knee[0]));
    check(m.corr[0] == 0, "no correction learned from truncated cycles");
  endfunction

  // Peak mode and the pre-check at a short on-time
  function automatic void test_precheck();
    fg_trunc_rec t;
    reset_model(2);
    m.ctrl_en = 1;
    m.seq = SEQ_RUN;
    m.loop_ready = 1;
    m.duty = 16'h0800;
    m.act.blank = 0;
    m.knee[0] = 100;
    m.last_off_x[0] = 100;
    clear_snap();
    while (m.truncs.size() < 1) tick();
    t = m.truncs[0];
    check(t.phase == 0 && t.kind == "precheck", $sformatf(
          "pre-check request, got phase %0d %s", t.phase, t.kind));
    check(t.cancelled, "pre-check cancels a pulse that has not risen");
    check(t.request_clock == t.start + m.precheck_lat, "pre-check request clock");
    check(!m.cur[0].slope_mode && m.cur[0].useful < 5, "short on-time runs in peak mode");
  endfunction

  // Scoreboard against a second model whose outputs stand in for the design
  function automatic void test_loopback();
    fg_model twin;
    fg_scoreboard sb;
    fg_port_snap_t t;
    bit [31:0] value;
    int errors;
    twin = new(NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    sb   = new(NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    for (longint c = 0; c < 20000; c++) begin
      t = '{default: 0};
      t.cycle = c;
      t.rst_n = c >= 4;
      if (c == 10 || c == 11) begin
        t.psel = 1;
        t.penable = c == 11;
        t.pwrite = 1;
        t.paddr = ADDR_CTRL;
        t.pwdata = 1;
        t.pstrb = 1;
      end
      if (c % 40 == 5 && c > 100) begin
        t.psel = 1;
        t.penable = 0;
        t.paddr = ADDR_DUTY;
      end
      if (c % 40 == 6 && c > 100) begin
        t.psel = 1;
        t.penable = 1;
        t.paddr = ADDR_DUTY;
      end
      t.verr_valid = (c % 17) == 0;
      t.verr_code  = 9'(c % 7);
      t.vin_valid  = (c % 300) == 0;
      t.vin_code   = 1500;
      for (int p = 0; p < NUM_PHASES; p++) begin
        t.isense_valid[p] = ($urandom % 5) != 0;
        t.isense_code[p]  = 12'($urandom % 300);
      end
      if (t.rst_n) begin
        twin.begin_clock(t);
        for (int p = 0; p < NUM_PHASES; p++) begin
          t.hs_on[p] = twin.hs_now[p];
          t.ls_on[p] = twin.ls_now[p];
          t.isense_strobe[p] = twin.strobe_now[p];
        end
        t.vref_code = 12'(twin.vref_hist[$]);
        t.pgood = twin.pgood_q;
        t.pready = t.psel && t.penable;
        if (t.pready) t.pslverr = twin.apb_error(t.paddr, t.pwrite, t.pstrb, t.pwdata);
        if (t.pready && !t.pwrite && !t.pslverr) void'(twin.read_value(t.paddr, value));
        else value = 0;
        t.prdata = value;
        twin.end_clock(t);
      end else begin
        twin.reset_clock(t);
      end
      sb.sample(t);
    end
    errors = sb.report();
    check(errors == 0, "loopback scoreboard has no mismatch");
    check(sb.cycles_checked[0] > 10, "loopback checked cycles");

    // A corrupted gate must be caught
    sb   = new(NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    twin = new(NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    for (longint c = 0; c < 3000; c++) begin
      t = '{default: 0};
      t.cycle = c;
      t.rst_n = c >= 4;
      if (c == 10 || c == 11) begin
        t.psel = 1;
        t.penable = c == 11;
        t.pwrite = 1;
        t.paddr = ADDR_CTRL;
        t.pwdata = 1;
        t.pstrb = 1;
      end
      if (t.rst_n) begin
        twin.begin_clock(t);
        for (int p = 0; p < NUM_PHASES; p++) begin
          t.isense_strobe[p] = twin.strobe_now[p];
          t.hs_on[p] = twin.hs_now[p];
          t.ls_on[p] = twin.ls_now[p];
        end
        t.pready = t.psel && t.penable;
        if (c == 2500) t.ls_on[2] = !t.ls_on[2];
        twin.end_clock(t);
      end else twin.reset_clock(t);
      sb.sample(t);
    end
    check(sb.mismatches == 1 && sb.kind_count.exists("ls"),
          "injected ls_on glitch is reported once");
  endfunction


  // Strobe slot follows the ADC_LAT of the clock before, strobes stay four apart
  function automatic void test_strobes();
    longint last, gap_min, slot_move;
    reset_model(2);
    last = -1;
    gap_min = 100;
    slot_move = -1;
    for (int i = 0; i < 40; i++) begin
      tick();
      check(!(i == 0 && m.strobe_now[0]), "no strobe in clock 0 after reset");
    end
    m.act.adc_lat = 1;
    m.act_hist.push_back(m.act);
    m.act_from.push_back(clock);
    for (int i = 0; i < 40; i++) begin
      tick();
      if (m.strobe_now[3]) begin
        if (last >= 0 && clock - 1 - last < gap_min) gap_min = clock - 1 - last;
        if (slot_move < 0 && m.slot(clock - 1) == 2) slot_move = clock - 1;
        last = clock - 1;
      end
    end
    check(gap_min >= 4, $sformatf("strobes of one phase at least four apart, got %0d", gap_min));
    check(slot_move >= 0, "phase 3 strobe moves to slot 2 with ADC_LAT 1");
  endfunction

  // No-strobe writes, counter clears by strobe, current fields, clamp order
  function automatic void test_registers();
    bit [31:0] value;
    reset_model(2);
    check(!m.apb_error(12'h003, 1, 4'h0, 0) && !m.apb_error(12'h7F0, 1, 4'h0, 0) && !m.apb_error(
          ADDR_ID, 1, 4'h0, 0), "a write with no strobe never errs");
    apb_write(ADDR_ADD_TH, 32'h0000_0F00);
    void'(m.read_value(ADDR_ADD_TH, value));
    check(value == 32'h3F00, $sformatf("current field reads sign-extended from CUR_W, got %h", value
          ));
    void'(m.read_value(ADDR_DROP_TH, value));
    check(value == 0, "DROP_TH reset");
    void'(m.read_value(ADDR_PHASE_BASE + PH_KNEE_INIT, value));
    check(value == 32'h1FFF, "KNEE_INIT reset reads as written");
    m.counters[5] = 7;
    clear_snap();
    s.psel   = 1;
    s.paddr  = ADDR_CNT_VERR_EARLY;
    s.pwrite = 1;
    s.pstrb  = 4'h4;
    tick();
    s.penable = 1;
    tick();
    check(m.counters[5] == 7, "a counter write without pstrb[1:0] does not clear");
    apb_write(ADDR_ON_LIMITS, 32'h0850);
    apb_write(ADDR_DEADTIME, 32'h3F3F);
    apb_write(ADDR_MAX_ON, 32'h0010);
    apb_write(ADDR_PERIOD, 200);
    apb_write(ADDR_COMMIT, 1);
    check(m.pend.min_on == 4 && m.pend.max_on == 16,
          "MAX_ON is raised to MIN_ON after the timing check");
    apb_write(ADDR_MAX_ON, 1400);
    for (int i = 0; i < 600; i++) tick();
    apb_write(ADDR_COMMIT, 1);
    check(m.pend.max_on == 1400, "MAX_ON above PERIOD is not clamped");
  endfunction

  // Lane item of phase 1 for the averaging cases
  function automatic void average_one(int cyc, longint x, bit drop = 0);
    fg_lane_item it;
    it = new();
    it.phase = 1;
    it.cyc = cyc;
    it.x = x;
    it.drop = drop;
    it.lane_clock = clock;
    m.average_item(it);
  endfunction

  function automatic longint cycle_y(longint sum, int period);
    return (sum * ((longint'(1) << 32) / period)) >>> 22;
  endfunction

  // Whole-cycle average: N = PERIOD/4 samples of one cycle id
  function automatic void test_average();
    longint sum;
    reset_model(2);
    m.act.avg_shift = 0;

    // Samples before the first start belong to no cycle
    for (int k = 0; k < 120; k++) average_one(0, 40);
    check(m.avg_y_q.size() == 0, "no average before the phase's first start");

    // Cycles 1 and 2 are the two newest starts, cycle 2 with PERIOD 300
    m.newest_count[1] = 2;
    m.newest_id[1] = '{2, 1};
    m.newest_period[1] = '{300, 450};
    for (int k = 0; k < 130; k++) average_one(1, 40 + (k % 2));
    check(m.avg_y_q.size() == 1, "one cycle average after N samples");
    check(m.avg_y_q[$] == cycle_y(56 * 81, 450), $sformatf("cycle average Y, got %0d", m.avg_y_q[$]));

    // A drop marker repeats the previous sample on the lane, also after another drop
    sum = 0;
    for (int k = 0; k < 75; k++) begin
      if (k == 20 || k == 21) average_one(2, 0, 1);
      else average_one(2, k == 19 ? 90 : 30);
      sum += (k >= 19 && k <= 21) ? 90 : 30;
    end
    check(m.avg_y_q.size() == 2, "a cycle with two drop markers still gives an average");
    check(m.avg_y_q[$] == cycle_y(sum, 300), $sformatf(
          "drop markers count as the previous sample with N and RECIP of PERIOD 300: %0d vs %0d",
          m.avg_y_q[$], cycle_y(sum, 300)));

    // A sample of neither newest start voids the running sum for good
    m.newest_id[1] = '{3, 2};
    m.newest_period[1] = '{450, 300};
    for (int k = 0; k < 50; k++) average_one(3, 60);
    average_one(7, 60);
    for (int k = 0; k < 80; k++) average_one(3, 60);
    check(m.avg_y_q.size() == 2, "a sample of a foreign cycle voids the running sum");

    // The N-th sample gives no update while the phase is out of the mask
    m.newest_id[1] = '{4, 3};
    m.newest_period[1] = '{450, 450};
    for (int k = 0; k < 111; k++) average_one(4, 60);
    m.mask = 6'b111101;
    average_one(4, 60);
    check(m.avg_y_q.size() == 2, "no average for a phase out of the mask");

    // Out of the mask no new sum begins, even for a newest start
    for (int k = 0; k < 30; k++) average_one(3, 60);
    m.mask = 6'b111111;
    for (int k = 0; k < 100; k++) average_one(3, 60);
    check(m.avg_y_q.size() == 2, "a sum begun out of the mask is never completed");

    // Leaving the mask voids the running sum
    m.mask = 6'b111111;
    m.newest_id[1] = '{5, 4};
    for (int k = 0; k < 100; k++) average_one(5, 60);
    m.set_mask(6'b111101);
    m.set_mask(6'b111111);
    for (int k = 0; k < 20; k++) average_one(5, 60);
    check(m.avg_y_q.size() == 2, "a phase that leaves the mask completes no average");
  endfunction

  // A sample on which the nonlinear path is engaged clears P and lowers nothing
  function automatic void test_nl_shortfall();
    fg_model plain, cut;
    fg_model twin[2];
    int codes[3] = '{10, 120, 10};
    plain = new(NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    cut   = new(NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    twin[0] = plain;
    twin[1] = cut;
    foreach (twin[i]) begin
      twin[i].ctrl_en = 1;
      twin[i].seq = SEQ_RUN;
      twin[i].act.coef[0][0] = 1 << 20;
      twin[i].act.coef[0][3] = 1 << 22;
      twin[i].act.nl_en = 1;
      twin[i].act.nl_thresh = 64;
      twin[i].act.nl_gain = 100;
    end
    foreach (codes[n]) begin
      if (n == 1) cut.shortfall_p = 300;
      for (int i = 0; i < 20; i++) begin
        clear_snap();
        s.cycle = clock;
        if (i == 0) begin
          s.verr_valid = 1;
          s.verr_code  = 9'(codes[n]);
        end
        plain.step(s);
        cut.step(s);
        clock++;
      end
      if (n == 1) begin
        check(cut.shortfall_p == 0, "an engaged sample clears P");
        check(cut.v_hist == plain.v_hist, "an engaged sample lowers no history value");
        check(cut.duty == plain.duty && cut.duty > plain.v_hist[0] >>> 16,
              "the engaged command carries the nonlinear term");
      end
    end
    check(cut.duty == plain.duty, "the shortfall before an engaged sample is forgotten");

    // The same shortfall on a linear sample lowers the history
    cut.shortfall_p = 300;
    clear_snap();
    s.cycle = clock;
    s.verr_valid = 1;
    s.verr_code = 10;
    plain.step(s);
    cut.step(s);
    clock++;
    check(cut.v_hist[0] < plain.v_hist[0], "a linear sample uses the shortfall");
  endfunction

  // No phase starts before the loop's first command is on the duty output
  function automatic void test_loop_ready();
    longint soft_first, command_at, first_start, expect_start;
    fg_cycle c;
    int lat;
    lat = m.preload_lat;
    soft_first = start_soft(2000, -1);
    command_at = -1;
    first_start = -1;
    expect_start = -1;
    while (clock <= soft_first + lat + VLOOP_LAT + 2 * 450) begin
      clear_snap();
      if (clock == soft_first + lat + 80) begin
        s.verr_valid = 1;
        s.verr_code  = 5;
      end
      if (command_at < 0 && clock == soft_first + lat + 80 + VLOOP_LAT) command_at = clock;
      if (command_at >= 0 && expect_start < 0)
        for (int p = 0; p < NUM_PHASES; p++) if (m.master == m.offset[p]) expect_start = clock;
      tick();
      for (int p = 0; p < NUM_PHASES; p++) begin
        c = m.cur[p];
        if (c != null && first_start < 0) first_start = c.start;
      end
    end
    check(command_at > 0 && m.duty == 1638 + 1280, $sformatf(
          "first command D0 + 5 * 256, got %0d", m.duty));
    check(first_start == expect_start, $sformatf(
          "first start %0d, expected at the first offset match from clock %0d, %0d",
          first_start, command_at, expect_start));

    // Stopping the loop makes it wait for a new first command
    m.ctrl_en = 0;
    tick();
    tick();
    check(!m.loop_ready, "the loop is not ready after it stopped");
  endfunction

  // Correction step rounded to nearest, and which cycles teach it
  function automatic void test_learning();
    fg_cycle c;
    int step[5] = '{5, 4, -4, -5, 3};
    int expect_corr[5] = '{1, 2, 2, 1, 1};
    reset_model(2);
    m.act.base_shift = 3;
    foreach (step[i]) begin
      c = new();
      c.armed = 1;
      c.first_count = 4;
      c.curv3_failed = 1;
      c.expected = 100;
      c.early_slope = 100 + m.corr[0] + step[i];
      m.learn_correction(0, c);
      check(m.corr[0] == expect_corr[i], $sformatf(
            "step %0d of F - E - C rounds to a correction of %0d, got %0d", step[i],
            expect_corr[i], m.corr[0]));
    end

    c.early_slope = 100 + m.corr[0] + 80;
    c.curv3_failed = 0;
    m.learn_correction(0, c);
    check(m.corr[0] == 1, "a cycle whose curvature test passed at n = 3 teaches nothing");
    c.curv3_failed = 1;
    c.knee_in_first4 = 1;
    m.learn_correction(0, c);
    check(m.corr[0] == 1, "a cycle at the knee in its first four samples teaches nothing");
    c.knee_in_first4 = 0;
    c.raised = 1;
    m.learn_correction(0, c);
    check(m.corr[0] == 1, "a truncated cycle teaches nothing");
    c.raised = 0;
    m.learn_correction(0, c);
    check(m.corr[0] == 11, $sformatf("a steep clean cycle teaches, got %0d", m.corr[0]));

    m.act.base_shift = 0;
    m.act.base_bound = 'hFFFF;
    c.early_slope = 100 + 40000;
    m.learn_correction(0, c);
    check(m.corr[0] == 32767, "BASE_BOUND above 32767 acts as 32767");
  endfunction

  initial begin
    failures = 0;
    clock = 0;
    test_sums();
    test_commit();
    test_clamps();
    test_ton();
    test_loop();
    test_history();
    test_preload();
    test_detect();
    test_precheck();
    test_strobes();
    test_registers();
    test_average();
    test_nl_shortfall();
    test_loop_ready();
    test_learning();
    test_loopback();
    if (failures == 0) $display("PASS model_selftest");
    else begin
      $display("FAIL model_selftest: %0d checks failed", failures);
      $fatal(1);
    end
    $finish;
  end
endmodule
