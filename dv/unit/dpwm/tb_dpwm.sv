// Unit testbench of fg_dpwm, checked clock by clock against dpwm_ref_pkg
module tb_dpwm;
  timeunit 1ns; timeprecision 100ps;

  import fg_pkg::*;
  import dpwm_ref_pkg::*;

  localparam int NUM_PHASES = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Unit connections
  fg_cfg_if #(.NUM_PHASES(NUM_PHASES)) cfg_bus ();
  fg_loop_if loop_bus ();
  fg_phase_if #(.NUM_PHASES(NUM_PHASES)) phase_bus ();
  fg_trunc_if #(.NUM_PHASES(NUM_PHASES)) trunc_bus ();
  fg_seq_if seq_bus ();
  fg_pwm_if #(.NUM_PHASES(NUM_PHASES)) pwm_bus ();
  fg_stat_if #(.NUM_PHASES(NUM_PHASES)) stat_bus ();

  logic [NUM_PHASES-1:0] hs_on;
  logic [NUM_PHASES-1:0] ls_on;

  fg_dpwm #(
      .NUM_PHASES(NUM_PHASES)
  ) u_dpwm (
      .clk   (clk),
      .rst_n (rst_n),
      .hs_on (hs_on),
      .ls_on (ls_on),
      .cfg   (cfg_bus.sink),
      .loop  (loop_bus.sink),
      .phases(phase_bus.sink),
      .trunc (trunc_bus.sink),
      .seq   (seq_bus.sink),
      .pwm   (pwm_bus.source),
      .stat  (stat_bus.dpwm)
  );

  // Stub drivers of the other units
  cfg_t active;
  logic [DUTY_W-1:0] duty;
  logic [NUM_PHASES-1:0] mask;
  logic [PERIOD_W-1:0] offset[NUM_PHASES];
  logic signed [TRIM_W-1:0] trim[NUM_PHASES];
  logic [NUM_PHASES-1:0] req;
  logic [CYC_W-1:0] req_cyc[NUM_PHASES];
  logic run;
  logic soft_start;
  logic ready;
  kill_e kill;

  assign cfg_bus.active = active;
  assign loop_bus.duty = duty;
  assign loop_bus.ready = ready;
  assign phase_bus.mask = mask;
  assign trunc_bus.req = req;
  assign seq_bus.run = run;
  assign seq_bus.kill = kill;
  assign seq_bus.state = soft_start ? SEQ_SOFT_START : SEQ_RUN;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_drive
    assign phase_bus.offset[p] = offset[p];
    assign phase_bus.trim[p] = trim[p];
    assign trunc_bus.req_cyc[p] = req_cyc[p];
  end

  // Settings, mask and offsets staged for the next wrap edge
  bit frame_pending;
  cfg_t active_next;
  logic [NUM_PHASES-1:0] mask_next;
  logic [PERIOD_W-1:0] offset_next[NUM_PHASES];

  // Bookkeeping
  dpwm_ref model;
  bit model_live;
  bit check_start_position;
  bit after_reset_edge;
  int errors;
  int reset_checks;
  longint clocks;
  longint budget;
  string test_name;
  string fail_reason;
  int ton_log[$];
  int start_count[NUM_PHASES];
  int kill_count[3];

  // First start of each phase after ready rises
  bit resume_watch;
  longint resume_seen[NUM_PHASES];

  // Messages are formatted only on a mismatch, which keeps the long tests fast
  `define DPWM_CHECK(ok, what) if (!(ok)) mismatch(what)

  function automatic void mismatch(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s at %0t: %s", test_name, $time, what);
  endfunction

  function automatic void fail(string reason);
    if (fail_reason == "") fail_reason = reason;
  endfunction

  // Registered outputs of the current clock against the reference
  function automatic void compare_outputs();
    model.period = int'(active.period);
    `DPWM_CHECK(pwm_bus.master === PERIOD_W'(model.master), $sformatf(
                "master %0d, expected %0d", pwm_bus.master, model.master));
    `DPWM_CHECK(pwm_bus.wrap === model.wrap(), $sformatf(
                "wrap %b at master %0d", pwm_bus.wrap, model.master));
    for (int p = 0; p < NUM_PHASES; p++) begin
      `DPWM_CHECK(hs_on[p] === model.hs(p), $sformatf(
                  "phase %0d hs_on %b, expected %b", p, hs_on[p], model.hs(p)));
      `DPWM_CHECK(ls_on[p] === model.ls(p), $sformatf(
                  "phase %0d ls_on %b, expected %b", p, ls_on[p], model.ls(p)));
      `DPWM_CHECK(pwm_bus.hs[p] === hs_on[p], $sformatf("phase %0d pwm.hs differs from hs_on", p));
      `DPWM_CHECK(pwm_bus.hs_rise[p] === model.hs_rise(p), $sformatf(
                  "phase %0d hs_rise %b", p, pwm_bus.hs_rise[p]));
      `DPWM_CHECK(pwm_bus.cyc[p] === CYC_W'(model.cyc[p]), $sformatf(
                  "phase %0d cyc %0d, expected %0d", p, pwm_bus.cyc[p], model.cyc[p]));
      `DPWM_CHECK(pwm_bus.ton_valid[p] === model.ton_valid(p), $sformatf(
                  "phase %0d ton_valid %b", p, pwm_bus.ton_valid[p]));
      if (model.ton_valid(p)) begin
        `DPWM_CHECK(pwm_bus.ton[p] === TON_W'(model.ton[p]), $sformatf(
                    "phase %0d ton %0d, expected %0d", p, pwm_bus.ton[p], model.ton[p]));
      end
      `DPWM_CHECK(pwm_bus.report_valid[p] === model.report_valid(p), $sformatf(
                  "phase %0d report_valid %b, expected %b",
                  p,
                  pwm_bus.report_valid[p],
                  model.report_valid(
                      p
                  )
                  ));
      if (model.report_valid(p)) begin
        `DPWM_CHECK(
            pwm_bus.report[p].cyc === CYC_W'(model.rep_cyc[p]), $sformatf(
            "phase %0d report cyc %0d, expected %0d", p, pwm_bus.report[p].cyc, model.rep_cyc[p]));
        `DPWM_CHECK(
            pwm_bus.report[p].ton_cmd === TON_W'(model.ton[p]), $sformatf(
            "phase %0d report ton_cmd %0d, expected %0d", p, pwm_bus.report[p].ton_cmd, model.ton[p]
            ));
        `DPWM_CHECK(pwm_bus.report[p].ton_dlv === TON_W'(model.rep_dlv[p]), $sformatf(
                    "phase %0d report ton_dlv %0d, expected %0d",
                    p,
                    pwm_bus.report[p].ton_dlv,
                    model.rep_dlv[p]
                    ));
        `DPWM_CHECK(
            pwm_bus.report[p].trunc === model.rep_trunc[p], $sformatf(
            "phase %0d report trunc %b, expected %b", p, pwm_bus.report[p].trunc, model.rep_trunc[p]
            ));
      end
      `DPWM_CHECK(stat_bus.trunc[p] === (model.report_valid(p) && model.rep_trunc[p]), $sformatf(
                  "phase %0d stat.trunc %b", p, stat_bus.trunc[p]));
      `DPWM_CHECK(stat_bus.stale[p] === model.stale_q[p], $sformatf(
                  "phase %0d stat.stale %b", p, stat_bus.stale[p]));
      `DPWM_CHECK(stat_bus.late[p] === model.late_q[p], $sformatf(
                  "phase %0d stat.late %b", p, stat_bus.late[p]));
      `DPWM_CHECK(stat_bus.defer[p] === model.defer_q[p], $sformatf(
                  "phase %0d stat.defer %b", p, stat_bus.defer[p]));
      `DPWM_CHECK(stat_bus.start_drop[p] === model.drop_q[p], $sformatf(
                  "phase %0d stat.start_drop %b", p, stat_bus.start_drop[p]));
    end
  endfunction

  function automatic void load_inputs();
    model.in_duty = int'(duty);
    model.in_run = run;
    model.in_ready = ready;
    model.in_soft_start = soft_start;
    model.in_kill = kill;
    model.in_timing.period = int'(active.period);
    model.in_timing.dt_lh = int'(active.dt_lh);
    model.in_timing.dt_hl = int'(active.dt_hl);
    model.in_timing.min_on = int'(active.min_on);
    model.in_timing.min_off = int'(active.min_off);
    model.in_timing.max_on = int'(active.max_on);
    for (int p = 0; p < NUM_PHASES; p++) begin
      model.in_offset[p] = int'(offset[p]);
      model.in_mask[p] = mask[p];
      model.in_trim[p] = int'(trim[p]);
      model.in_req[p] = req[p];
      model.in_req_cyc[p] = int'(req_cyc[p]);
    end
  endfunction

  // Monitor
  always @(posedge clk) begin
    clocks++;
    if (budget > 0 && clocks > budget) fail($sformatf("clock budget of %0d exceeded", budget));

    if (after_reset_edge) begin
      `DPWM_CHECK(hs_on === '0 && ls_on === '0, "gate enables not low after a reset edge");
      reset_checks++;
    end
    after_reset_edge = !rst_n;

    if (model_live) compare_outputs();
    if (!rst_n) begin
      model.reset();
      model_live = 1'b1;
    end else if (model_live) begin
      load_inputs();
      model.step();
      for (int p = 0; p < NUM_PHASES; p++) begin
        `DPWM_CHECK(pwm_bus.start[p] === model.start_now[p], $sformatf(
                    "phase %0d start %b, expected %b", p, pwm_bus.start[p], model.start_now[p]));
        `DPWM_CHECK(!(pwm_bus.start[p] && !ready), $sformatf(
                    "phase %0d started while the loop was not ready", p));
        if (pwm_bus.start[p] && resume_watch && resume_seen[p] < 0) resume_seen[p] = clocks;
        if (pwm_bus.start[p]) begin
          start_count[p]++;
          if (check_start_position) begin
            `DPWM_CHECK(pwm_bus.master == offset[p], $sformatf(
                        "phase %0d started at master %0d, offset %0d", p, pwm_bus.master, offset[p]
                        ));
          end
        end
        if (p == 0 && pwm_bus.ton_valid[p]) ton_log.push_back(int'(pwm_bus.ton[p]));
      end
    end
  end

  // Frame updates land in the first clock after a wrap edge
  always @(negedge clk) begin
    if (frame_pending && model_live && rst_n && model.master == 0) begin
      active = active_next;
      mask = mask_next;
      offset = offset_next;
      frame_pending = 1'b0;
    end
  end

  // Helpers
  function automatic cfg_t make_cfg(int period, int dt_lh, int dt_hl, int min_on, int min_off,
                                    int max_on);
    cfg_t c;
    c = '0;
    c.period = PERIOD_W'(period);
    c.dt_lh = DT_W'(dt_lh);
    c.dt_hl = DT_W'(dt_hl);
    c.min_on = MIN_ON_W'(min_on);
    c.min_off = MIN_OFF_W'(min_off);
    c.max_on = TON_W'(max_on);
    return c;
  endfunction

  // Legal timing as the commit clamps leave it
  function automatic cfg_t random_cfg(int period);
    int dt_lh;
    int dt_hl;
    int min_on;
    int min_off;
    int max_on;
    dt_lh   = $urandom_range(4, 24);
    dt_hl   = $urandom_range(4, 24);
    min_on  = $urandom_range(1, 24);
    min_off = $urandom_range(1, 40);
    if (period - dt_lh - dt_hl - min_off < min_on) begin
      dt_lh   = 8;
      dt_hl   = 8;
      min_off = 8;
      min_on  = 4;
    end
    max_on = ($urandom_range(0, 2) == 0) ? $urandom_range(min_on, period) : period;
    return make_cfg(period, dt_lh, dt_hl, min_on, min_off, max_on);
  endfunction

  // Interleave offsets of the active phases, inactive ones at zero
  task automatic interleave(input int period, input logic [NUM_PHASES-1:0] m,
                            output logic [PERIOD_W-1:0] o[NUM_PHASES]);
    int count;
    int rank;
    longint recip;
    count = $countones(m);
    recip = longint'(count_recip(4'(count)));
    rank  = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      o[p] = '0;
      if (m[p]) begin
        o[p] = PERIOD_W'((longint'(rank) * period * recip) / 65536);
        rank++;
      end
    end
  endtask

  task automatic stage_frame(input cfg_t c, input logic [NUM_PHASES-1:0] m);
    logic [PERIOD_W-1:0] o[NUM_PHASES];
    interleave(int'(c.period), m, o);
    active_next = c;
    mask_next = m;
    offset_next = o;
    frame_pending = 1'b1;
  endtask

  task automatic wait_frame_applied();
    while (frame_pending) @(negedge clk);
  endtask

  task automatic set_now(input cfg_t c, input logic [NUM_PHASES-1:0] m);
    logic [PERIOD_W-1:0] o[NUM_PHASES];
    interleave(int'(c.period), m, o);
    active = c;
    mask   = m;
    offset = o;
  endtask

  task automatic clocks_wait(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic frames_wait(input int count);
    repeat (count) begin
      @(negedge clk);
      while (model.master != 0) @(negedge clk);
    end
  endtask

  task automatic quiet_inputs();
    req = '0;
    kill = KILL_NONE;
    run = 1'b0;
    soft_start = 1'b0;
    ready = 1'b1;
    duty = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      trim[p] = '0;
      req_cyc[p] = '0;
    end
  endtask

  task automatic apply_reset(input int count);
    @(negedge clk);
    rst_n = 1'b0;
    clocks_wait(count);
    rst_n = 1'b1;
  endtask

  function automatic logic [DUTY_W-1:0] random_duty();
    case ($urandom_range(
        0, 9
    ))
      0: return '0;
      1: return '1;
      2: return DUTY_W'($urandom_range(1, 300));
      3: return DUTY_W'($urandom_range(60000, 65535));
      default: return DUTY_W'($urandom_range(0, 65535));
    endcase
  endfunction

  function automatic logic signed [TRIM_W-1:0] random_trim();
    case ($urandom_range(
        0, 5
    ))
      0: return '0;
      1: return TRIM_W'($urandom_range(0, 4095));
      default: return TRIM_W'($signed($urandom_range(0, 400)) - 200);
    endcase
  endfunction

  function automatic int random_period();
    case ($urandom_range(
        0, 4
    ))
      0: return 112;
      1: return 1500;
      default: return $urandom_range(112, 1500);
    endcase
  endfunction

  // Random requests with a wrong cycle id, and with the current one once the pulse is over
  task automatic stray_requests(input int count);
    repeat (count) begin
      int p;
      clocks_wait($urandom_range(5, 200));
      p = $urandom_range(0, NUM_PHASES - 1);
      req[p] = 1'b1;
      if ($urandom_range(0, 1) == 0) begin
        req_cyc[p] = pwm_bus.cyc[p] + CYC_W'($urandom_range(1, 15));
      end else begin
        req_cyc[p] = pwm_bus.cyc[p];
      end
      @(negedge clk);
      req[p] = 1'b0;
    end
  endtask

  // Tests

  task automatic test_ton_arith();
    budget = 900_000;
    set_now(make_cfg(450, 8, 8, 4, 8, 1500), '1);
    run = 1'b1;
    fork
      begin : duty_driver
        forever begin
          clocks_wait($urandom_range(1, 80));
          duty = random_duty();
          if ($urandom_range(0, 3) == 0) trim[$urandom_range(0, NUM_PHASES-1)] = random_trim();
        end
      end
    join_none
    for (int frame = 0; frame < 700; frame++) begin
      if ($urandom_range(0, 2) == 0) stage_frame(random_cfg(random_period()), '1);
      frames_wait(1);
    end
    disable fork;
    if (model.n_free < 500) fail($sformatf("only %0d unclamped on-times", model.n_free));
    if (model.n_skip == 0 || model.n_clamp_low == 0 || model.n_clamp_high == 0) begin
      fail($sformatf(
           "clamp cases not all seen: skip %0d low %0d high %0d",
           model.n_skip,
           model.n_clamp_low,
           model.n_clamp_high
           ));
    end
  endtask

  // Commands below MIN_ON at short periods give MIN_ON pulses at the density of the command
  task automatic test_low_duty();
    int min_ons[4] = '{4, 5, 9, 12};
    budget = 900_000;
    set_now(make_cfg(112, 4, 4, 4, 8, 112), 6'b001111);
    run = 1'b1;
    foreach (min_ons[i]) begin
      for (int trial = 0; trial < 3; trial++) begin
        cfg_t c;
        longint command;
        longint y;
        longint sum;
        int pulses;
        c = make_cfg(112, 4, 4, min_ons[i], 8, 112);
        trim[0] = '0;
        y = $urandom_range(1, 16 * min_ons[i] - 1);
        command = (y * 4096 + 111) / 112;
        duty = DUTY_W'(command);
        y = (command * 112) / 4096;
        stage_frame(c, 6'b001111);
        wait_frame_applied();
        frames_wait(2);
        ton_log.delete();
        while (ton_log.size() < 128) @(negedge clk);
        sum = 0;
        pulses = 0;
        foreach (ton_log[k]) begin
          sum += ton_log[k];
          if (ton_log[k] != 0) pulses++;
          if (ton_log[k] != 0 && ton_log[k] != min_ons[i]) begin
            fail($sformatf("MIN_ON %0d y %0d: on-time %0d", min_ons[i], y, ton_log[k]));
          end
        end
        if (16 * sum > 128 * y + 16 * min_ons[i] || 16 * sum + 16 * min_ons[i] < 128 * y) begin
          fail($sformatf(
               "MIN_ON %0d y %0d/16: 128 on-times add to %0d clocks, expected %0d/16 within one pulse",
               min_ons[i],
               y,
               sum,
               128 * y
               ));
        end
        if (pulses == 0 || pulses == 128) begin
          fail($sformatf("MIN_ON %0d y %0d: %0d pulses of 128", min_ons[i], y, pulses));
        end
      end
    end
  endtask

  task automatic test_duty_res();
    int periods[10] = '{112, 113, 200, 333, 450, 451, 777, 1000, 1499, 1500};
    budget = 600_000;
    set_now(make_cfg(450, 8, 8, 4, 8, 1500), 6'b001111);
    run = 1'b1;
    foreach (periods[i]) begin
      for (int trial = 0; trial < 2; trial++) begin
        cfg_t c;
        int ub;
        longint target;
        longint command;
        longint y;
        longint sum;
        c = make_cfg(periods[i], 8, 8, 4, 8, periods[i]);
        ub = periods[i] - 24;
        target = $urandom_range(16 * 4 + 1, 16 * ub - 2);
        trim[0] = TRIM_W'($signed($urandom_range(0, 200)) - 100);
        command = (target * 4096 + periods[i] - 1) / periods[i] - longint'(trim[0]);
        if (command > 65535) command = 65535;
        duty = DUTY_W'(command);
        y = ((command + longint'(trim[0])) * periods[i]) / 4096;
        stage_frame(c, 6'b001111);
        wait_frame_applied();
        frames_wait(2);
        ton_log.delete();
        while (ton_log.size() < 16) @(negedge clk);
        sum = 0;
        foreach (ton_log[k]) sum += ton_log[k];
        if (sum != y) begin
          fail($sformatf(
               "PERIOD %0d duty %0d trim %0d: 16 on-times add to %0d, expected %0d",
               periods[i],
               duty,
               trim[0],
               sum,
               y
               ));
        end
        if (sum * 4096 - (command + longint'(trim[0])) * periods[i] >= 4096 ||
            (command + longint'(trim[0])) * periods[i] - sum * 4096 >= 4096) begin
          fail($sformatf(
               "PERIOD %0d: average on-time %0d/16 not within 1/16 of the command", periods[i], sum
               ));
        end
      end
    end
  endtask

  task automatic test_max_duty();
    int variants[2][4] = '{'{53, 53, 4, 2}, '{63, 40, 8, 1}};
    budget = 120_000;
    check_start_position = 1'b1;
    foreach (variants[v]) begin
      int earlier;
      quiet_inputs();
      set_now(make_cfg(112, variants[v][0], variants[v][1], variants[v][2], variants[v][3], 112),
              6'b001111);
      duty = '1;
      for (int p = 0; p < NUM_PHASES; p++) trim[p] = TRIM_W'($urandom_range(0, 2047));
      apply_reset(2);
      run = 1'b1;
      earlier = start_count[0];
      frames_wait(300);
      if (start_count[0] - earlier < 298) begin
        fail($sformatf("phase 0 started %0d times in 300 frames", start_count[0] - earlier));
      end
    end
    if (model.n_defer != 0 || model.n_drop != 0) fail("deferral at maximum duty");
    if (model.n_clamp_high < 1000) fail("on-time not at its bound");
  endtask

  task automatic test_period_change();
    budget = 900_000;
    set_now(make_cfg(1500, 8, 8, 4, 8, 1500), '1);
    run  = 1'b1;
    duty = 16'hE000;
    fork
      begin : duty_driver
        forever begin
          clocks_wait($urandom_range(50, 2000));
          duty = DUTY_W'($urandom_range(16'h4000, 16'hFFFF));
        end
      end
    join_none
    for (int frame = 0; frame < 400; frame++) begin
      logic [NUM_PHASES-1:0] m;
      int period;
      m = NUM_PHASES'($urandom_range(1, 63));
      if ($urandom_range(0, 3) == 0) m = '1;
      period = (frame % 2 == 0) ? $urandom_range(112, 240) : $urandom_range(1100, 1500);
      stage_frame(random_cfg(period), m);
      frames_wait($urandom_range(1, 3));
    end
    disable fork;
    if (model.n_defer == 0 || model.n_drop == 0) begin
      fail($sformatf("deferred %0d, dropped %0d", model.n_defer, model.n_drop));
    end
  endtask

  task automatic sweep_phase(input int p, input int top);
    for (int k = 1; k <= top; k++) begin
      do @(posedge clk); while (!(pwm_bus.start[p] && rst_n));
      repeat (k - 1) @(negedge clk);
      @(negedge clk);
      req[p] = 1'b1;
      req_cyc[p] = pwm_bus.cyc[p];
      @(negedge clk);
      if (k % 3 == 0) begin
        req_cyc[p] = pwm_bus.cyc[p];
      end else begin
        req[p] = 1'b0;
      end
      @(negedge clk);
      req[p] = 1'b0;
    end
  endtask

  task automatic test_trunc_sweep();
    budget = 400_000;
    set_now(make_cfg(450, 8, 8, 4, 8, 450), 6'b001111);
    run = 1'b1;
    duty = 16'd8738;
    trim[1] = 12'sd100;
    trim[2] = -12'sd100;
    for (int p = 0; p < 4; p++) begin
      automatic int q = p;
      fork
        sweep_phase(q, 90);
      join_none
    end
    fork
      stray_requests(400);
    join_none
    wait fork;
    if (model.n_trunc < 200 || model.n_cancel < 20 || model.n_late < 50 || model.n_stale < 50) begin
      fail($sformatf(
           "truncated %0d, cancelled %0d, late %0d, stale %0d",
           model.n_trunc,
           model.n_cancel,
           model.n_late,
           model.n_stale
           ));
    end
  endtask

  task automatic kill_driver(input int count);
    repeat (count) begin
      kill_e kind;
      clocks_wait($urandom_range(1, 2500));
      kind = ($urandom_range(0, 1) == 0) ? KILL_LS_OFF : KILL_LS_TIME;
      kill = kind;
      kill_count[int'(kind)]++;
      if ($urandom_range(0, 2) == 0) clocks_wait($urandom_range(1, 6));
      else clocks_wait($urandom_range(20, 1500));
      if ($urandom_range(0, 5) == 0) begin
        kill = (kind == KILL_LS_OFF) ? KILL_LS_TIME : KILL_LS_OFF;
        clocks_wait($urandom_range(1, 300));
      end
      kill = KILL_NONE;
    end
  endtask

  task automatic test_kill_random();
    budget = 900_000;
    set_now(make_cfg(300, 8, 8, 4, 8, 300), '1);
    run  = 1'b1;
    duty = 16'h6000;
    fork
      begin : traffic
        forever begin
          clocks_wait($urandom_range(1, 200));
          duty = random_duty();
          if ($urandom_range(0, 9) == 0) run = ($urandom_range(0, 7) != 0);
          if ($urandom_range(0, 19) == 0) ready = ($urandom_range(0, 3) != 0);
          if ($urandom_range(0, 9) == 0) soft_start = 1'($urandom);
        end
      end
      begin : frames
        forever begin
          logic [NUM_PHASES-1:0] m;
          m = ($urandom_range(0, 2) == 0) ? NUM_PHASES'($urandom_range(1, 63)) : '1;
          stage_frame(random_cfg($urandom_range(150, 600)), m);
          frames_wait($urandom_range(1, 6));
        end
      end
      stray_requests(2000);
    join_none
    kill_driver(300);
    disable fork;
    run = 1'b1;
    ready = 1'b1;
    soft_start = 1'b0;
    if (model.n_first < 50 || model.n_second < 50)
      fail($sformatf("first pulses %0d, second pulses %0d", model.n_first, model.n_second));
    if (kill_count[KILL_LS_OFF] < 50 || kill_count[KILL_LS_TIME] < 50 || model.n_kill_cut < 30)
    begin
      fail($sformatf(
           "kills: %0d low side off, %0d low side timed, %0d pulses cut",
           kill_count[KILL_LS_OFF],
           kill_count[KILL_LS_TIME],
           model.n_kill_cut
           ));
    end
  endtask

  // The first start of an idle phase in soft start scales the period of the product down to
  // 15/32, its next start up to 9/8, and every other start uses the period itself
  task automatic test_first_pulse();
    int period;
    int expected;
    int got;
    budget = 600_000;
    for (int round = 0; round < 24; round++) begin
      period = random_period();
      set_now(make_cfg(period, 4, 4, 4, 8, period), '1);
      duty = DUTY_W'($urandom_range(2000, 20000));
      soft_start = (round % 4) != 3;
      run = 1'b1;

      // The first pulse of phase 0, worked out here from the command
      do @(posedge clk); while (!pwm_bus.start[0]);
      repeat (3) @(negedge clk);
      expected = int'((longint'(duty) * (period / 2 - period / 32)) / 4096 / 16);
      if (!soft_start) expected = int'((longint'(duty) * period) / 4096 / 16);
      got = int'(pwm_bus.ton[0]);
      if (expected < 4 ? (got != 0 && got != 4) : (got < expected || got > expected + 1)) begin
        fail($sformatf(
             "round %0d: first on-time %0d at PERIOD %0d and duty %0d, expected %0d",
             round,
             got,
             period,
             duty,
             expected
             ));
      end
      frames_wait(3);

      // Idle again by a stop, a cutting kill or the mask
      case (round % 3)
        0: run = 1'b0;
        1: kill = KILL_LS_OFF;
        default: mask = '0;
      endcase
      frames_wait(2);
      run  = 1'b0;
      kill = KILL_NONE;
      mask = '1;
      clocks_wait($urandom_range(1, 50));
    end
    if (model.n_first < 60 || model.n_second < 60)
      fail($sformatf("first pulses %0d, second pulses %0d", model.n_first, model.n_second));
  endtask

  task automatic test_inactive();
    budget = 120_000;
    set_now(make_cfg(300, 8, 8, 4, 8, 300), 6'b001111);
    run  = 1'b1;
    duty = 16'h8000;
    frames_wait(10);

    // Phase 3 leaves the mask in the middle of its on-time
    stage_frame(active, 6'b000111);
    wait_frame_applied();
    frames_wait(2);
    repeat (2 * 300) begin
      @(negedge clk);
      if (hs_on[3] || ls_on[3]) fail("phase 3 still switching after leaving the mask");
    end
    if (model.n_park == 0) fail("no phase parked");

    // Sequencer stops in the middle of a frame
    clocks_wait($urandom_range(10, 290));
    run = 1'b0;
    frames_wait(2);
    repeat (300) begin
      @(negedge clk);
      if (hs_on != '0 || ls_on != '0) fail("gate enables active with the sequencer stopped");
    end

    // Back on, with every phase
    run = 1'b1;
    stage_frame(active, '1);
    wait_frame_applied();
    begin
      int earlier[NUM_PHASES];
      earlier = start_count;
      frames_wait(4);
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (start_count[p] - earlier[p] < 3) fail($sformatf("phase %0d did not return", p));
      end
    end
  endtask

  task automatic test_reset_mid();
    budget = 500_000;
    set_now(make_cfg(450, 8, 8, 4, 8, 450), '1);
    run  = 1'b1;
    duty = 16'h5000;
    fork
      begin : traffic
        forever begin
          clocks_wait($urandom_range(1, 150));
          duty = random_duty();
          trim[$urandom_range(0, NUM_PHASES-1)] = random_trim();
          soft_start = 1'($urandom);
        end
      end
      begin : frames
        forever begin
          stage_frame(random_cfg($urandom_range(112, 900)), NUM_PHASES'($urandom_range(1, 63)));
          frames_wait($urandom_range(1, 4));
        end
      end
      stray_requests(2000);
    join_none
    repeat (40) begin
      clocks_wait($urandom_range(20, 8000));
      rst_n = 1'b0;
      if ($urandom_range(0, 1) == 0) kill = KILL_LS_OFF;
      clocks_wait($urandom_range(1, 5));
      kill  = KILL_NONE;
      rst_n = 1'b1;
    end
    disable fork;
    if (reset_checks < 80)
      fail($sformatf("only %0d clocks checked after reset edges", reset_checks));
  endtask

  // End one pulse of phase p in clock s + delay, then watch for its report in s + 3
  task automatic early_end(input int p, input int delay, input int kind, output bit seen);
    logic [CYC_W-1:0] cycle;
    do @(posedge clk); while (!(pwm_bus.start[p] && rst_n));
    repeat (delay) @(negedge clk);
    cycle = pwm_bus.cyc[p];
    case (kind)
      0: begin
        req[p] = 1'b1;
        req_cyc[p] = cycle;
      end
      1: kill = KILL_LS_TIME;
      default: kill = KILL_LS_OFF;
    endcase
    @(negedge clk);
    req[p] = 1'b0;
    kill   = KILL_NONE;

    seen   = 1'b0;
    for (int offset = delay + 1; offset <= 4; offset++) begin
      if (offset > delay + 1) @(negedge clk);
      if (pwm_bus.report_valid[p] !== (offset == 3)) begin
        fail($sformatf(
             "phase %0d ended in s + %0d: report_valid %b in s + %0d",
             p,
             delay,
             pwm_bus.report_valid[p],
             offset
             ));
      end else if (offset == 3) begin
        if (pwm_bus.report[p].cyc !== cycle || pwm_bus.report[p].ton_dlv !== '0
            || pwm_bus.report[p].trunc !== (kind == 0)) begin
          fail($sformatf(
               "phase %0d ended in s + %0d: report cyc %0d dlv %0d trunc %b",
               p,
               delay,
               pwm_bus.report[p].cyc,
               pwm_bus.report[p].ton_dlv,
               pwm_bus.report[p].trunc
               ));
        end
        seen = 1'b1;
      end
    end
  endtask

  task automatic test_early_end();
    int reports;
    budget = 80_000;
    set_now(make_cfg(300, 8, 8, 4, 8, 300), '1);
    run  = 1'b1;
    duty = 16'h6000;
    frames_wait(2);
    reports = 0;
    for (int trial = 0; trial < 180; trial++) begin
      bit seen;
      early_end(trial % NUM_PHASES, 1 + (trial / NUM_PHASES) % 2, (trial / (2 * NUM_PHASES)) % 3,
                seen);
      if (seen) reports++;
    end
    // Only the pulses ended in s + 1 have to hold their report for the on-time
    if (reports != 180 || model.n_early_cut < 90) begin
      fail($sformatf(
           "%0d of 180 reports in s + 3, %0d held reports in the model", reports, model.n_early_cut
           ));
    end
  endtask

  task automatic test_random_init();
    budget = 200_000;
    set_now(make_cfg(200, 8, 8, 4, 8, 200), '1);
    run  = 1'b1;
    duty = 16'h9000;
    fork
      begin : traffic
        forever begin
          clocks_wait($urandom_range(1, 100));
          duty = random_duty();
          if ($urandom_range(0, 7) == 0) stage_frame(random_cfg(random_period()), '1);
        end
      end
      stray_requests(500);
    join_none
    clocks_wait(100_000);
    disable fork;
    if (start_count[0] < 100) fail("phase 0 hardly started after the random start");
  endtask

  // Raise ready in a random clock of the frame. Every masked phase is idle, so each must start
  // at its next offset match and not before.
  task automatic resume_check(input string stage);
    int period;
    int at;
    longint rise;
    longint due[NUM_PHASES];
    period = int'(active.period);
    clocks_wait($urandom_range(1, period));
    foreach (resume_seen[p]) resume_seen[p] = -1;
    resume_watch = 1'b1;
    ready = 1'b1;
    rise = clocks + 1;
    at = int'(pwm_bus.master);
    for (int p = 0; p < NUM_PHASES; p++) due[p] = rise + (int'(offset[p]) - at + period) % period;
    clocks_wait(2 * period + 4);
    resume_watch = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (mask[p] && resume_seen[p] != due[p]) begin
        fail($sformatf(
             "%s: phase %0d first started %0d clocks after ready rose, expected %0d",
             stage,
             p,
             resume_seen[p] - rise,
             due[p] - rise
             ));
      end
    end
  endtask

  task automatic gates_quiet(input string stage, input int count);
    repeat (count) begin
      @(negedge clk);
      if (hs_on != '0 || ls_on != '0) begin
        fail($sformatf("%s: gate enables active while the loop is not ready", stage));
      end
    end
  endtask

  task automatic test_ready_gate();
    int parks;
    int held;
    int waited;
    budget = 60_000;
    set_now(make_cfg(300, 8, 8, 4, 8, 300), '1);
    duty  = 16'h6000;
    ready = 1'b0;
    run   = 1'b1;

    // Sequencer running, loop without its first command
    gates_quiet("before the first command", 5 * 300);
    if (model.n_starts != 0) fail("a phase started before the loop was ready");
    resume_check("first command");
    frames_wait(3);

    // Ready falls mid-cycle: every phase finishes its cycle and parks
    clocks_wait($urandom_range(1, 299));
    ready = 1'b0;
    parks = model.n_park;
    frames_wait(3);
    gates_quiet("after ready fell", 300);
    if (model.n_park - parks < NUM_PHASES) fail("not every phase parked when ready fell");
    resume_check("after ready fell");

    // Long pulses, then a short period, so the new offsets come while phases are busy
    duty = '1;
    stage_frame(make_cfg(1500, 8, 8, 4, 8, 1500), '1);
    wait_frame_applied();
    frames_wait(2);
    stage_frame(make_cfg(112, 8, 8, 4, 8, 112), '1);
    wait_frame_applied();
    waited = 0;
    while (stat_bus.defer == '0 && waited < 3000) begin
      @(negedge clk);
      waited++;
    end
    if (stat_bus.defer == '0) begin
      fail("no deferred start after the period change");
    end else begin
      // The start is pending now and must not go ahead once the phase is free
      ready = 1'b0;
      held  = model.n_defer_held;
      clocks_wait(1800);
      gates_quiet("with a deferred start held", 112);
      if (model.n_defer_held == held) fail("no deferred start met a low ready");
      resume_check("after deferred starts");
    end
  endtask

  // Requests for the cycle just started, from its first clock to shortly after the hold
  task automatic early_requests(input int count);
    repeat (count) begin
      int p;
      p = $urandom_range(0, NUM_PHASES - 1);
      do @(posedge clk); while (!(pwm_bus.start[p] && rst_n));
      repeat ($urandom_range(0, 5)) @(negedge clk);
      @(negedge clk);
      req[p] = 1'b1;
      req_cyc[p] = pwm_bus.cyc[p];
      @(negedge clk);
      req[p] = 1'b0;
    end
  endtask

  // Phase 0 starts a held cycle shortly before the wrap that takes it out of the mask, and a
  // kill of either kind comes in that cycle
  task automatic held_leave_mask(input int count);
    cfg_t c;
    logic [PERIOD_W-1:0] o[NUM_PHASES];
    c = make_cfg(112, 4, 4, 4, 8, 112);
    for (int p = 0; p < NUM_PHASES; p++) trim[p] = '0;
    repeat (count) begin
      duty = '0;
      interleave(112, '1, o);
      o[0] = PERIOD_W'($urandom_range(104, 111));
      active_next = c;
      mask_next = '1;
      offset_next = o;
      frame_pending = 1'b1;
      wait_frame_applied();
      frames_wait(2);
      do @(posedge clk); while (!pwm_bus.start[0]);
      stage_frame(c, NUM_PHASES'(6'b111110));
      @(negedge clk);
      while (model.master != 0) @(negedge clk);
      clocks_wait($urandom_range(0, 3));
      kill = ($urandom_range(0, 3) == 0) ? KILL_LS_OFF : KILL_LS_TIME;
      clocks_wait($urandom_range(1, 40));
      kill = KILL_NONE;
      frames_wait(2);
    end
  endtask

  // Skipped cycles from the low-side time keep ls_on high, also under truncation, kill and
  // mask changes
  task automatic test_held();
    budget = 900_000;
    set_now(make_cfg(112, 4, 4, 4, 8, 112), '1);
    run = 1'b1;
    fork
      begin : commands
        forever begin
          clocks_wait($urandom_range(1, 150));
          case ($urandom_range(
              0, 3
          ))
            0: duty = '0;
            1: duty = DUTY_W'($urandom_range(1, 600));
            2: duty = DUTY_W'($urandom_range(0, 200));
            default: duty = random_duty();
          endcase
          trim[$urandom_range(0, NUM_PHASES-1)] = TRIM_W'($signed($urandom_range(0, 400)) - 200);
        end
      end
      begin : frames
        forever begin
          logic [NUM_PHASES-1:0] m;
          cfg_t c;
          m = ($urandom_range(0, 1) == 0) ? NUM_PHASES'($urandom_range(1, 63)) : '1;
          c = ($urandom_range(0, 3) == 0) ? random_cfg($urandom_range(112, 300)) :
              make_cfg(112, 4, 4, 4, 8, 112);
          stage_frame(c, m);
          frames_wait($urandom_range(1, 8));
        end
      end
      early_requests(3000);
    join_none
    kill_driver(200);
    disable fork;
    run   = 1'b1;
    ready = 1'b1;
    held_leave_mask(60);
    if (model.n_held_start < 200 || model.n_held_late < 200 || model.n_held_trunc < 20 ||
        model.n_held_kill < 10) begin
      fail($sformatf(
           "held cycles: %0d at the start, %0d late, %0d truncated, %0d killed",
           model.n_held_start,
           model.n_held_late,
           model.n_held_trunc,
           model.n_held_kill
           ));
    end
    $display("held cycles: %0d at the start, %0d late, %0d truncated, %0d killed",
             model.n_held_start, model.n_held_late, model.n_held_trunc, model.n_held_kill);
  endtask

  // Failures of the bound checkers
  function automatic int unsigned checker_failures();
    int unsigned total;
    total = 0;
    total += u_dpwm.g_phase[0].u_phase.u_checker.failures;
    total += u_dpwm.g_phase[1].u_phase.u_checker.failures;
    total += u_dpwm.g_phase[2].u_phase.u_checker.failures;
    total += u_dpwm.g_phase[3].u_phase.u_checker.failures;
    total += u_dpwm.g_phase[4].u_phase.u_checker.failures;
    total += u_dpwm.g_phase[5].u_phase.u_checker.failures;
    return total;
  endfunction

  // Run
  initial begin
    int hold;
    model = new(NUM_PHASES);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ton_arith";
    quiet_inputs();
    active = make_cfg(450, 8, 8, 4, 8, 1500);
    mask   = '1;
    for (int p = 0; p < NUM_PHASES; p++) offset[p] = '0;

    // Reset from power-up, with the inputs moving for the random start test
    hold = (test_name == "random_init") ? $urandom_range(1, 4) : 3;
    repeat (hold) begin
      @(negedge clk);
      if (test_name == "random_init") begin
        req   = NUM_PHASES'($urandom);
        kill  = kill_e'($urandom_range(0, 2));
        run   = 1'($urandom);
        ready = 1'($urandom);
        duty  = DUTY_W'($urandom);
      end
    end
    @(negedge clk);
    quiet_inputs();
    rst_n = 1'b1;

    case (test_name)
      "ton_arith": test_ton_arith();
      "duty_res": test_duty_res();
      "low_duty": test_low_duty();
      "max_duty": test_max_duty();
      "period_change": test_period_change();
      "trunc_sweep": test_trunc_sweep();
      "kill_random": test_kill_random();
      "inactive": test_inactive();
      "reset_mid": test_reset_mid();
      "random_init": test_random_init();
      "early_end": test_early_end();
      "ready_gate": test_ready_gate();
      "first_pulse": test_first_pulse();
      "held": test_held();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    clocks_wait(2000);
    if (model.n_starts == 0) fail("no cycle started");
    if (errors != 0 && fail_reason == "") fail($sformatf("%0d mismatches", errors));
    if (checker_failures() != 0)
      fail($sformatf("%0d checker assertion failures", checker_failures()));
    $display(
        "%s: %0d clocks, %0d starts, %0d free, %0d skip, %0d low, %0d high, %0d trunc, %0d cancel, %0d late, %0d stale, %0d defer, %0d drop, %0d kill cuts, %0d parks, %0d deferred starts held",
        test_name, clocks, model.n_starts, model.n_free, model.n_skip, model.n_clamp_low,
        model.n_clamp_high, model.n_trunc, model.n_cancel, model.n_late, model.n_stale,
        model.n_defer, model.n_drop, model.n_kill_cut, model.n_park, model.n_defer_held);
    if (fail_reason == "") begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, fail_reason);
      $fatal(1);
    end
  end

  // Watchdog for a test stuck in a wait
  always @(negedge clk) begin
    if (fail_reason != "" && budget > 0 && clocks > budget) begin
      $display("FAIL %s: %s", test_name, fail_reason);
      $fatal(1);
    end
  end

endmodule
