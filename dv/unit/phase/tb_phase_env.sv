// fg_phase at one build: stimulus, reference model and the tests
module tb_phase_env
  import fg_pkg::*;
#(
    parameter int NUM_PHASES   = 6,
    parameter int SAMPLE_WIDTH = 10
) (
    input logic enable
);

  localparam int NUM_LANES = num_lanes(NUM_PHASES);
  localparam int CUR_W = SAMPLE_WIDTH + 2;
  localparam int CUR_HI = (1 << (CUR_W - 1)) - 1;
  localparam int CUR_LO = -(1 << (CUR_W - 1));
  localparam int PHASE_LAT = 9;
  localparam int AVG_LAT = 3;
  localparam int PREP = 32;

  typedef logic [NUM_PHASES-1:0] mask_t;
  localparam mask_t BUILT = '1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  fg_cfg_if #(.NUM_PHASES(NUM_PHASES)) cfg ();
  fg_stat_if #(.NUM_PHASES(NUM_PHASES)) stat ();
  fg_lane_if #(
      .NUM_LANES(NUM_LANES),
      .CUR_W(CUR_W)
  ) lane ();
  fg_pwm_if #(.NUM_PHASES(NUM_PHASES)) pwm ();
  fg_loop_if loop ();
  fg_phase_if #(.NUM_PHASES(NUM_PHASES)) phases ();
  fg_seq_if seq ();

  fg_phase #(
      .NUM_PHASES  (NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.sink),
      .lane(lane.sink),
      .pwm(pwm.sink),
      .loop(loop.sink),
      .seq(seq.sink),
      .phases(phases.source),
      .stat(stat.phase)
  );

  initial begin
    wait (enable);
    forever #1 clk = ~clk;
  end

  // -------------------------------------------------------------------------
  // Test controls
  // -------------------------------------------------------------------------

  string test_name;
  int errors = 0;
  longint cycle = 0;
  longint budget = 200000;

  // Plant and traffic
  int level[NUM_PHASES];
  int plant_shift = 0;  // trim moves the current by trim >>> plant_shift
  bit plant_trim = 1'b0;
  int noise = 2;
  int valid_pct = 90;
  int drop_pct = 3;
  int trunc_mode[NUM_PHASES];  // 0 never, 1 always, 2 half
  int report_every = 97;
  int report_jitter = 3;
  bit reports_on = 1'b0;

  // One-clock requests
  mask_t clear_req = '0;
  mask_t clear_at_wrap = '0;
  bit add_all_req = 1'b0;
  bit commit_req = 1'b0;
  cfg_t commit_cfg;

  // Master counter and commit state
  int master = 0;
  int prep_count = 0;
  bit activate_next = 1'b0;
  int report_timer[NUM_PHASES];

  function automatic cfg_t default_cfg();
    cfg_t c;
    c            = '0;
    c.period     = 11'd450;
    c.phase_en   = 8'(BUILT);
    c.min_phases = 4'd1;
    c.avg_shift  = 3'd4;
    c.trim_max   = 11'd256;
    c.dwell      = 8'd8;
    c.add_th     = 14'h1FFF;
    c.drop_th    = 14'h0;
    c.shed_count = 8'd0;
    return c;
  endfunction

  // -------------------------------------------------------------------------
  // Driver: inputs for the coming clock, set at the falling edge
  // -------------------------------------------------------------------------

  function automatic int clamp_current(input int value);
    if (value > CUR_HI) return CUR_HI;
    if (value < CUR_LO) return CUR_LO;
    return value;
  endfunction

  always @(negedge clk) begin
    int period;
    if (enable) begin
      cycle <= cycle + 1;

      // Commit: copy, preparation, activation on a wrap clock
      if (cfg.activate) begin
        cfg.active       = commit_cfg;
        cfg.commit_armed = 1'b0;
      end
      cfg.activate = 1'b0;
      if (commit_req && !cfg.commit_armed) begin
        cfg.commit_armed = 1'b1;
        cfg.next_period  = commit_cfg.period;
        prep_count       = 0;
        commit_req       = 1'b0;
      end else if (cfg.commit_armed && prep_count < PREP) begin
        prep_count++;
      end

      // Master counter
      period = int'(cfg.active.period);
      if (!rst_n || pwm.wrap) master = 0;
      else master = master + 1;
      pwm.master = PERIOD_W'(master);
      pwm.wrap   = (master == period - 1);
      if (pwm.wrap && cfg.commit_armed && prep_count >= PREP) cfg.activate = 1'b1;

      // Lanes: phase 4l+s in slot s
      for (int l = 0; l < NUM_LANES; l++) begin
        int p;
        p               = l * LANE_PHASES + int'(cycle % 4);
        lane.valid[l]   = 1'b0;
        lane.drop[l]    = 1'b0;
        lane.phase[l]   = PHASE_IDX_W'(p);
        lane.tag[l]     = tag_t'($urandom);
        lane.current[l] = CUR_W'($urandom);
        if (p < NUM_PHASES && rst_n) begin
          if ($urandom_range(99) < valid_pct) begin
            int value;
            value = level[p] + int'($urandom_range(2 * noise)) - noise;
            if (plant_trim) value = value + (int'(phases.trim[p]) >>> plant_shift);
            lane.valid[l]   = 1'b1;
            lane.current[l] = CUR_W'(clamp_current(value));
          end else if ($urandom_range(99) < drop_pct) begin
            lane.drop[l] = 1'b1;
          end
        end
      end

      // End-of-pulse reports
      for (int p = 0; p < NUM_PHASES; p++) begin
        pwm.report_valid[p] = 1'b0;
        pwm.report[p]       = pwm_report_t'($urandom);
        if (reports_on && rst_n) begin
          if (report_timer[p] <= 0) begin
            report_timer[p] = report_every + int'($urandom_range(2 * report_jitter)) -
                report_jitter;
            pwm.report_valid[p] = 1'b1;
            case (trunc_mode[p])
              0: pwm.report[p].trunc = 1'b0;
              1: pwm.report[p].trunc = 1'b1;
              default: pwm.report[p].trunc = 1'($urandom);
            endcase
          end else begin
            report_timer[p]--;
          end
        end
      end

      loop.add_all = add_all_req;
      add_all_req = 1'b0;
      cfg.shed_clear = NUM_PHASES'(clear_req);
      clear_req = '0;
      if (pwm.wrap && clear_at_wrap != '0) begin
        cfg.shed_clear = cfg.shed_clear | clear_at_wrap;
        clear_at_wrap  = '0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Reference model
  // -------------------------------------------------------------------------

  longint avg_seen    [NUM_PHASES];  // visible in this clock
  longint avg_last    [NUM_PHASES];  // newest value, visible AVG_LAT clocks later
  longint avg_queue   [NUM_PHASES]                                                [AVG_LAT];
  bit     avg_queued  [NUM_PHASES]                                                [AVG_LAT];
  bit     sample_seen [ NUM_LANES];
  int     sample_phase[ NUM_LANES];
  int     sample_value[ NUM_LANES];

  mask_t m_mask, m_shed, m_plan, m_plan_shed, m_event;
  int m_count;
  int m_offset        [NUM_PHASES];
  int m_trim          [NUM_PHASES];
  bit m_sat;
  int shed_run        [NUM_PHASES];
  bit add_all_pending;
  int add_dwell, drop_dwell;

  // Frame snapshot and pending results
  bit snap_valid;
  bit snap_run, snap_add_all;
  mask_t snap_mask, snap_take, snap_blocked;
  longint snap_avg         [NUM_PHASES];
  int     pend_when;
  int     pend_trim        [NUM_PHASES];
  bit     pend_sat;
  longint model_clock;

  // Observed events for the tests
  int     sat_seen;
  int     evals_done;
  int     shed_drop_frames;
  mask_t  shed_events_seen;

  function automatic int popcount(input mask_t m);
    int n;
    n = 0;
    for (int i = 0; i < NUM_PHASES; i++) n += int'(m[i]);
    return n;
  endfunction

  function automatic int reset_offset(input int p);
    return int'((longint'(p) * 450 * longint'(count_recip(4'(NUM_PHASES)))) >>> 16);
  endfunction

  task automatic model_reset();
    for (int p = 0; p < NUM_PHASES; p++) begin
      avg_seen[p] = 0;
      avg_last[p] = 0;
      m_offset[p] = reset_offset(p);
      m_trim[p]   = 0;
      shed_run[p] = 0;
      for (int k = 0; k < AVG_LAT; k++) avg_queued[p][k] = 1'b0;
    end
    for (int l = 0; l < NUM_LANES; l++) sample_seen[l] = 1'b0;
    m_mask = BUILT;
    m_plan = BUILT;
    m_shed = '0;
    m_plan_shed = '0;
    m_event = '0;
    m_count = NUM_PHASES;
    m_sat = 1'b0;
    add_all_pending = 1'b0;
    add_dwell = 0;
    drop_dwell = 0;
    snap_valid = 1'b0;
    pend_when = -1;
    model_clock = 0;
  endtask

  function automatic mask_t lowest(input mask_t m);
    for (int i = 0; i < NUM_PHASES; i++) if (m[i]) return mask_t'(1) << i;
    return '0;
  endfunction

  function automatic mask_t highest(input mask_t m);
    for (int i = NUM_PHASES - 1; i >= 0; i--) if (m[i]) return mask_t'(1) << i;
    return '0;
  endfunction

  function automatic longint floor_div(input longint num, input longint den);
    longint q;
    q = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) q = q - 1;
    return q;
  endfunction

  // Frame evaluation with the settings after the wrap edge
  task automatic evaluate();
    longint sum, mean, recip;
    int n;
    bit add_fire, drop_fire;
    mask_t enabled, eligible, remaining, resolved;
    cfg_t c;
    c = cfg.active;
    n = popcount(snap_mask);
    recip = longint'(count_recip(4'(n)));
    sum = 0;
    for (int p = 0; p < NUM_PHASES; p++) if (snap_mask[p]) sum += snap_avg[p];
    mean = floor_div(sum * recip, 64'sd1 << 24);

    for (int p = 0; p < NUM_PHASES; p++) begin
      longint t;
      longint tmax;
      tmax = longint'(c.trim_max);
      if (snap_run && c.bal_en && snap_mask[p]) begin
        t = longint'(m_trim[p]) +
            floor_div(longint'(c.bal_gain) * (mean - floor_div(snap_avg[p], 256)), 64);
        if (t > tmax) t = tmax;
        if (t < -tmax) t = -tmax;
      end else begin
        t = 0;
      end
      pend_trim[p] = int'(t);
    end

    add_fire  = 1'b0;
    drop_fire = 1'b0;
    if (!snap_run || !c.auto_phase) begin
      add_dwell  = 0;
      drop_dwell = 0;
    end else begin
      int dwell;
      dwell = (c.dwell == 0) ? 1 : int'(c.dwell);
      if (mean > longint'($signed(c.add_th))) begin
        add_dwell++;
        if (add_dwell >= dwell) begin
          add_fire  = 1'b1;
          add_dwell = 0;
        end
      end else begin
        add_dwell = 0;
      end
      if (mean < longint'($signed(c.drop_th))) begin
        drop_dwell++;
        if (drop_dwell >= dwell) begin
          drop_fire  = 1'b1;
          drop_dwell = 0;
        end
      end else begin
        drop_dwell = 0;
      end
    end

    enabled   = c.phase_en[NUM_PHASES-1:0];
    eligible  = enabled & ~(snap_blocked | snap_take);
    remaining = m_plan & eligible;
    if (!c.auto_phase || snap_add_all) resolved = eligible;
    else if (add_fire) resolved = remaining | lowest(eligible & ~remaining);
    else if (drop_fire && popcount(remaining) > int'(c.min_phases))
      resolved = remaining & ~highest(remaining);
    else resolved = remaining;

    if (snap_take != '0 && drop_fire) shed_drop_frames++;
    pend_sat = snap_run && (resolved == '0);
    if (snap_run && resolved != '0) begin
      m_plan      = resolved;
      m_plan_shed = m_plan_shed | snap_take;
    end
    evals_done++;
  endtask

  task automatic check_outputs();
    if (phases.mask !== m_mask) report_error($sformatf("mask %b expected %b", phases.mask, m_mask));
    if (phases.count !== 4'(m_count))
      report_error($sformatf("count %0d expected %0d", phases.count, m_count));
    if (phases.shed !== m_shed) report_error($sformatf("shed %b expected %b", phases.shed, m_shed));
    if (phases.sat_fault !== m_sat)
      report_error($sformatf("sat_fault %b expected %b", phases.sat_fault, m_sat));
    if (stat.shed_event !== m_event)
      report_error($sformatf("shed_event %b expected %b", stat.shed_event, m_event));
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (phases.offset[p] !== PERIOD_W'(m_offset[p]))
        report_error($sformatf("offset[%0d] %0d expected %0d", p, phases.offset[p], m_offset[p]));
      if (phases.trim[p] !== TRIM_W'(m_trim[p]))
        report_error($sformatf("trim[%0d] %0d expected %0d", p, $signed(phases.trim[p]), m_trim[p]
                     ));
      if (stat.avg[p] !== CUR_MAX_W'(floor_div(avg_seen[p], 256)))
        report_error(
            $sformatf(
            "avg[%0d] %0d expected %0d", p, $signed(stat.avg[p]), floor_div(avg_seen[p], 256)));
    end
  endtask

  function automatic void report_error(input string text);
    errors++;
    if (errors <= 10) $display("[%0t] %s: %s", $time, test_name, text);
  endfunction

  task automatic model_step();
    bit wrap, run, apply;
    mask_t clear, idle;
    int period;
    wrap  = pwm.wrap;
    run   = seq.run;
    clear = cfg.shed_clear;

    // Averages: last clock's lane samples use this clock's AVG_SHIFT
    for (int l = 0; l < NUM_LANES; l++) begin
      if (sample_seen[l]) begin
        int p;
        p = sample_phase[l];
        avg_last[p] = avg_last[p] + floor_div(256 * longint'(sample_value[l]) - avg_last[p],
                                              64'sd1 << cfg.active.avg_shift);
        avg_queue[p][AVG_LAT-2] = avg_last[p];
        avg_queued[p][AVG_LAT-2] = 1'b1;
      end
      sample_seen[l]  = lane.valid[l];
      sample_phase[l] = int'(lane.phase[l]);
      sample_value[l] = int'($signed(lane.current[l]));
    end

    // Evaluation of the previous wrap clock's snapshot
    if (snap_valid) begin
      evaluate();
      pend_when  = int'(model_clock) + PHASE_LAT - 2;
      snap_valid = 1'b0;
    end

    // Snapshot of this wrap clock
    if (wrap) begin
      snap_valid   = 1'b1;
      snap_run     = run;
      snap_mask    = m_mask;
      snap_blocked = m_shed | m_plan_shed;
      snap_add_all = run && (add_all_pending || loop.add_all);
      snap_take    = '0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        snap_avg[p] = avg_seen[p];
        if (run && cfg.active.shed_count != 0 && shed_run[p] >= int'(cfg.active.shed_count))
          snap_take[p] = 1'b1;
      end
    end

    // Shed runs and the fast-add request
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!run || snap_take[p] && wrap || m_shed[p] || m_plan_shed[p]) shed_run[p] = 0;
      else if (pwm.report_valid[p])
        shed_run[p] = pwm.report[p].trunc ? ((shed_run[p] < 255) ? shed_run[p] + 1 : 255) : 0;
    end
    if (!run || wrap) add_all_pending = 1'b0;
    else if (loop.add_all) add_all_pending = 1'b1;

    // Plan follows the idle set while stopped
    idle = cfg.active.phase_en[NUM_PHASES-1:0] & ~(m_shed | m_plan_shed);
    if (!run) m_plan = idle;

    // Apply on a wrap edge unless a commit is waiting
    period  = cfg.commit_armed ? int'(cfg.next_period) : int'(cfg.active.period);
    apply   = wrap && (!cfg.commit_armed || cfg.activate) && (m_plan != '0);
    m_shed  = m_shed & ~clear;
    m_event = '0;
    if (apply) begin
      int rank;
      rank = 0;
      m_mask = m_plan;
      m_count = popcount(m_plan);
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (m_plan[p]) begin
          m_offset[p] = int'((longint'(rank) * period * longint'(count_recip(4'(m_count)))) >>> 16);
          rank++;
        end else begin
          m_offset[p] = 0;
        end
      end
      m_shed      = m_shed | m_plan_shed;
      m_event     = m_plan_shed;
      m_plan_shed = '0;
    end

    // Trims and the saturation fault after PHASE_LAT
    m_sat = 1'b0;
    if (int'(model_clock) == pend_when) begin
      for (int p = 0; p < NUM_PHASES; p++) m_trim[p] = pend_trim[p];
      m_sat = pend_sat;
      pend_when = -1;
    end
    if (m_sat) sat_seen++;
    shed_events_seen |= m_event;

    // Averages visible next clock
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (avg_queued[p][0]) avg_seen[p] = avg_queue[p][0];
      for (int k = 0; k < AVG_LAT - 1; k++) begin
        avg_queue[p][k]  = avg_queue[p][k+1];
        avg_queued[p][k] = avg_queued[p][k+1];
      end
      avg_queued[p][AVG_LAT-1] = 1'b0;
    end
    model_clock++;
  endtask

  always @(posedge clk) begin
    if (enable) begin
      if (!rst_n) begin
        model_reset();
      end else begin
        check_outputs();
        model_step();
      end
      if (cycle > budget) begin
        $display("FAIL %s: clock budget of %0d exceeded", test_name, budget);
        $fatal(1);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Sequencing helpers
  // -------------------------------------------------------------------------

  task automatic clocks(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Wait for a wrap clock, then to the middle of the frame
  task automatic mid_frame();
    @(posedge clk iff pwm.wrap);
    clocks(int'(cfg.active.period) / 2);
  endtask

  task automatic frames(input int n);
    repeat (n) mid_frame();
  endtask

  task automatic set_run(input bit value);
    mid_frame();
    seq.run = value;
  endtask

  task automatic do_reset(input int length);
    rst_n = 1'b0;
    clocks(length);
    rst_n = 1'b1;
  endtask

  task automatic do_commit(input cfg_t next);
    mid_frame();
    commit_cfg = next;
    commit_req = 1'b1;
    @(posedge clk iff cfg.activate);
    @(negedge clk);
  endtask

  task automatic expect_true(input bit condition, input string text);
    if (!condition) report_error(text);
  endtask

  // -------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------

  task automatic t_ema();
    cfg_t c;
    budget = 60000;
    for (int round = 0; round < 8; round++) begin
      for (int p = 0; p < NUM_PHASES; p++)
      level[p] = int'($urandom_range(CUR_HI - CUR_LO)) + CUR_LO;
      noise = (round % 2) ? 40 : 2;
      c = cfg.active;
      c.avg_shift = 3'(round);
      cfg.active = c;
      clocks(int'($urandom_range(400, 1500)));
    end
    expect_true(phases.mask == BUILT, "idle mask is not every enabled phase");
  endtask

  task automatic t_mean();
    cfg_t c;
    budget = 60000;
    seq.run = 1'b1;
    c = cfg.active;
    c.bal_en = 1'b1;
    c.avg_shift = 3'd1;
    for (int round = 0; round < 12; round++) begin
      c.bal_gain = 8'($urandom);
      c.trim_max = 11'($urandom);
      c.period   = 11'($urandom_range(112, 700));
      do_commit(c);
      for (int p = 0; p < NUM_PHASES; p++)
      level[p] = int'($urandom_range(CUR_HI - CUR_LO)) + CUR_LO;
      if (round % 3 == 0)
        for (int p = 0; p < NUM_PHASES; p++) level[p] = (round % 2) ? CUR_HI : CUR_LO;
      frames(3);
    end
  endtask

  task automatic t_balance();
    cfg_t c;
    int   base;
    longint mean, worst;
    budget = 150000;
    base   = CUR_HI / 3;
    for (int p = 0; p < NUM_PHASES; p++)
      level[p] = base + (base * (int'($urandom_range(40)) - 20)) / 100;
    level[0] = base + base / 5;
    if (NUM_PHASES > 1) level[NUM_PHASES-1] = base - base / 5;
    plant_trim = 1'b1;
    plant_shift = 1;
    noise = 2;
    c = cfg.active;
    c.period = 11'd200;
    c.bal_en = 1'b1;
    c.bal_gain = 8'd32;
    c.avg_shift = 3'd2;
    c.trim_max = 11'd2047;
    do_commit(c);
    set_run(1'b1);
    frames(200);
    mean = 0;
    for (int p = 0; p < NUM_PHASES; p++) mean += floor_div(longint'($signed(stat.avg[p])), 1);
    mean  = mean / NUM_PHASES;
    worst = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      longint gap;
      gap = longint'($signed(stat.avg[p])) - mean;
      if (gap < 0) gap = -gap;
      if (gap > worst) worst = gap;
    end
    $display("balance: mean %0d, worst gap %0d", mean, worst);
    expect_true(worst * 20 <= mean, $sformatf("balance off by %0d of %0d", worst, mean));
  endtask

  task automatic t_add_drop();
    cfg_t c;
    int   count_before;
    budget = 200000;
    if (NUM_PHASES < 2) return;
    c = cfg.active;
    c.period = 11'd150;
    c.auto_phase = 1'b1;
    c.dwell = 8'd3;
    c.min_phases = 4'd2;
    c.add_th = 14'd600;
    c.drop_th = 14'd200;
    c.avg_shift = 3'd1;
    do_commit(c);
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 100;
    set_run(1'b1);
    frames(4 * NUM_PHASES + 8);
    expect_true(m_count == 2 || NUM_PHASES < 2, $sformatf("low load left %0d phases", m_count));
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 900;
    count_before = m_count;
    frames(4 * NUM_PHASES + 8);
    expect_true(m_count == NUM_PHASES, $sformatf("high load left %0d phases", m_count));
    // Mean toggling across the threshold restarts the run count
    for (int round = 0; round < 6; round++) begin
      for (int p = 0; p < NUM_PHASES; p++) level[p] = (round % 2) ? 900 : 100;
      frames(2);
    end
    c.dwell = 8'd0;
    do_commit(c);
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 100;
    frames(NUM_PHASES + 4);
    expect_true(count_before > 0, "no phases");
  endtask

  task automatic t_fast_add();
    cfg_t c;
    budget = 100000;
    if (NUM_PHASES < 2) return;
    c = cfg.active;
    c.period = 11'd150;
    c.auto_phase = 1'b1;
    c.dwell = 8'd1;
    c.min_phases = 4'd1;
    c.drop_th = 14'd200;
    c.add_th = 14'h1FFF;
    c.avg_shift = 3'd0;
    do_commit(c);
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 100;
    set_run(1'b1);
    for (int round = 0; round < 4; round++) begin
      frames(NUM_PHASES + 3);
      expect_true(m_count == 1, $sformatf("drop to one phase left %0d", m_count));
      for (int p = 0; p < NUM_PHASES; p++) level[p] = 300;
      clocks(int'($urandom_range(10, 100)));
      add_all_req = 1'b1;
      frames(2);
      expect_true(m_count == NUM_PHASES, $sformatf("fast add gave %0d phases", m_count));
      for (int p = 0; p < NUM_PHASES; p++) level[p] = 100;
    end
  endtask

  task automatic t_shed();
    cfg_t c;
    budget = 150000;
    if (NUM_PHASES < 2) begin
      // One phase: a shed would empty the set
      c = cfg.active;
      c.period = 11'd120;
      c.shed_count = 8'd3;
      do_commit(c);
      reports_on   = 1'b1;
      report_every = 40;
      set_run(1'b1);
      trunc_mode[0] = 1;
      frames(4);
      expect_true(sat_seen > 0 && phases.shed == '0, "single phase shed did not fault");
      return;
    end
    c = cfg.active;
    c.period = 11'd200;
    c.shed_count = 8'd4;
    do_commit(c);
    reports_on   = 1'b1;
    report_every = 60;
    set_run(1'b1);
    trunc_mode[1] = 2;
    frames(6);
    trunc_mode[1] = 1;
    frames(6);
    expect_true(phases.shed[1] && !phases.mask[1], "phase 1 not shed");
    trunc_mode[1] = 0;
    clear_req = mask_t'(2);
    frames(3);
    expect_true(!phases.shed[1] && phases.mask[1], "phase 1 did not return after the clear");
    c.shed_count = 8'd0;
    do_commit(c);
    trunc_mode[0] = 1;
    frames(6);
    expect_true(phases.shed == '0, "shed with SHED_COUNT zero");
  endtask

  task automatic t_shed_sat();
    cfg_t c;
    budget = 100000;
    c = cfg.active;
    c.period = 11'd200;
    c.shed_count = 8'd3;
    do_commit(c);
    reports_on = 1'b1;
    report_every = 50;
    report_jitter = 0;
    set_run(1'b1);
    // Every phase saturates together
    for (int p = 0; p < NUM_PHASES; p++) begin
      trunc_mode[p]   = 1;
      report_timer[p] = 5;
    end
    frames(4);
    expect_true(sat_seen > 0, "no saturation fault");
    expect_true(phases.shed == '0 && phases.mask == BUILT, "mask not kept on the saturation fault");
    for (int p = 0; p < NUM_PHASES; p++) trunc_mode[p] = 0;
    frames(3);
    // One phase first, then the last one would empty the set
    if (NUM_PHASES == 2) begin
      sat_seen = 0;
      trunc_mode[0] = 1;
      frames(4);
      expect_true(phases.shed == 2'b01 && phases.mask == 2'b10 && sat_seen == 0,
                  "single shed failed");
      trunc_mode[0] = 0;
      trunc_mode[1] = 1;
      frames(4);
      expect_true(sat_seen > 0 && phases.mask == 2'b10, "last phase shed did not fault");
    end
  endtask

  task automatic t_shed_drop();
    cfg_t c;
    budget = 150000;
    if (NUM_PHASES < 4) return;
    c = cfg.active;
    c.period = 11'd200;
    c.shed_count = 8'd2;
    c.auto_phase = 1'b1;
    c.dwell = 8'd4;
    c.min_phases = 4'd2;
    c.drop_th = 14'd200;
    c.avg_shift = 3'd1;
    do_commit(c);
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 500;
    reports_on   = 1'b1;
    report_every = 45;
    set_run(1'b1);
    frames(3);
    // Low load with a shed arriving in the dropping frame
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 100;
    for (int round = 0; round < NUM_PHASES; round++) begin
      frames(2);
      trunc_mode[0] = 1;
      frames(2);
      trunc_mode[0] = 0;
      clear_req = mask_t'(1);
      frames(1);
    end
    expect_true(m_count >= 2, "below MIN_PHASES");
    expect_true(shed_drop_frames > 0, "no frame had a shed and a drop together");
    c.min_phases = 4'(NUM_PHASES);
    do_commit(c);
    frames(2 * NUM_PHASES);
  endtask

  task automatic t_shed_clear();
    cfg_t c;
    budget = 100000;
    if (NUM_PHASES < 2) return;
    c = cfg.active;
    c.period = 11'd200;
    c.shed_count = 8'd2;
    do_commit(c);
    reports_on   = 1'b1;
    report_every = 45;
    set_run(1'b1);
    trunc_mode[1] = 1;
    frames(3);
    expect_true(phases.shed[1], "phase 1 not shed");
    trunc_mode[1] = 0;
    clear_req = mask_t'(2);
    frames(3);
    // New shed and a clear on the same edge: the shed wins
    trunc_mode[1] = 1;
    @(posedge clk iff (m_plan_shed[1]));
    clear_at_wrap = mask_t'(2);
    frames(2);
    expect_true(phases.shed[1] && !phases.mask[1], "clear beat a new shed");
    trunc_mode[1] = 0;
    clear_req = mask_t'(2);
    frames(3);
    expect_true(!phases.shed[1] && phases.mask[1], "phase 1 did not return");
  endtask

  task automatic t_commit();
    cfg_t c;
    budget = 200000;
    if (NUM_PHASES < 2) return;
    c = cfg.active;
    c.period = 11'd300;
    c.auto_phase = 1'b1;
    c.dwell = 8'd1;
    c.drop_th = 14'd200;
    c.avg_shift = 3'd0;
    do_commit(c);
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 100;
    set_run(1'b1);
    for (int round = 0; round < 10; round++) begin
      // Arm a period change right after an evaluation, so the mask change waits
      @(posedge clk iff pwm.wrap);
      clocks(int'($urandom_range(12, int'(cfg.active.period) - 2)));
      c.period   = 11'($urandom_range(112, 500));
      commit_cfg = c;
      commit_req = 1'b1;
      @(posedge clk iff cfg.activate);
      @(negedge clk);
      if (m_count == 1) begin
        for (int p = 0; p < NUM_PHASES; p++) level[p] = 300;
        add_all_req = 1'b1;
      end else begin
        for (int p = 0; p < NUM_PHASES; p++) level[p] = 100;
      end
    end
    // Period change alone moves the offsets at the activation
    c.auto_phase = 1'b0;
    for (int round = 0; round < 6; round++) begin
      c.period = 11'($urandom_range(112, 1500));
      do_commit(c);
      frames(1);
    end
  endtask

  task automatic t_offsets();
    cfg_t c;
    budget = 400000;
    c = cfg.active;
    for (int n = 1; n <= NUM_PHASES; n++) begin
      for (int round = 0; round < 6; round++) begin
        mask_t en;
        en = '0;
        while (popcount(en) < n) en[$urandom_range(NUM_PHASES-1)] = 1'b1;
        c.phase_en = 8'(en);
        c.period = (round == 0) ?
            11'd112 : (round == 1) ? 11'd1500 : 11'($urandom_range(112, 1500));
        do_commit(c);
        frames(2);
        expect_true(m_mask == en && phases.mask == en, $sformatf(
                    "mask %b for enable %b", phases.mask, en));
      end
    end
    set_run(1'b1);
    frames(2);
  endtask

  task automatic t_reset();
    cfg_t c;
    budget = 100000;
    c = cfg.active;
    c.period = 11'd150;
    c.bal_en = 1'b1;
    c.bal_gain = 8'd40;
    c.shed_count = 8'd2;
    do_commit(c);
    reports_on   = 1'b1;
    report_every = 40;
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 200 + 40 * p;
    set_run(1'b1);
    if (NUM_PHASES > 1) trunc_mode[NUM_PHASES-1] = 1;
    for (int round = 0; round < 5; round++) begin
      frames(3);
      clocks(int'($urandom_range(int'(c.period))));
      rst_n = 1'b0;
      cfg.active = default_cfg();
      cfg.commit_armed = 1'b0;
      cfg.activate = 1'b0;
      commit_req = 1'b0;
      seq.run = 1'b0;
      clocks(int'($urandom_range(1, 5)));
      rst_n = 1'b1;
      expect_true(phases.mask == BUILT && phases.shed == '0, "reset values");
      clocks(20);
      do_commit(c);
      set_run(1'b1);
    end
  endtask

  task automatic t_random();
    budget = 400000;
    t_random_rounds(40);
  endtask

  task automatic t_random_rounds(input int rounds);
    cfg_t c;
    reports_on = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      c = cfg.active;
      c.period = 11'($urandom_range(112, 400));
      c.auto_phase = 1'($urandom);
      c.bal_en = 1'($urandom);
      c.bal_gain = 8'($urandom);
      c.avg_shift = 3'($urandom);
      c.dwell = 8'($urandom_range(0, 3));
      c.min_phases = 4'($urandom_range(1, NUM_PHASES));
      c.add_th = 14'($urandom_range(0, 800));
      c.drop_th = 14'($urandom_range(0, 400));
      c.shed_count = 8'($urandom_range(0, 4));
      c.trim_max = 11'($urandom);
      c.phase_en = 8'($urandom) | 8'(1 << $urandom_range(NUM_PHASES - 1));
      do_commit(c);
      for (int p = 0; p < NUM_PHASES; p++) begin
        level[p] = int'($urandom_range(1000));
        trunc_mode[p] = int'($urandom_range(2));
      end
      report_every = int'($urandom_range(30, 120));
      if ($urandom_range(3) == 0) add_all_req = 1'b1;
      if ($urandom_range(3) == 0) clear_req = mask_t'($urandom);
      if ($urandom_range(4) == 0) set_run(!seq.run);
      else if (!seq.run) set_run(1'b1);
      frames(int'($urandom_range(1, 4)));
    end
  endtask

  // Starts from whatever the flops hold; every output must be known after reset
  task automatic t_rand_init();
    budget = 100000;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if ($isunknown(phases.offset[p]) || $isunknown(phases.trim[p]) || $isunknown(stat.avg[p]))
        report_error($sformatf("phase %0d output unknown after reset", p));
    end
    if ($isunknown({phases.mask, phases.shed, phases.count, phases.sat_fault, stat.shed_event}))
      report_error("set outputs unknown after reset");
    t_random_rounds(8);
  endtask

  // -------------------------------------------------------------------------
  // Main
  // -------------------------------------------------------------------------

  initial begin
    wait (enable);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ema";
    cfg.active = default_cfg();
    cfg.commit_armed = 1'b0;
    cfg.next_period = '0;
    cfg.activate = 1'b0;
    cfg.enable = 1'b0;
    cfg.shed_clear = '0;
    cfg.knee_load = '0;
    cfg.period_recip = '0;
    seq.run = 1'b0;
    seq.state = SEQ_OFF;
    seq.kill = KILL_NONE;
    seq.vref = '0;
    seq.restart = 1'b0;
    loop.add_all = 1'b0;
    loop.duty = '0;
    loop.duty_update = 1'b0;
    loop.err_valid = 1'b0;
    loop.err = '0;
    loop.nl_active = 1'b0;
    pwm.wrap = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      level[p] = 0;
      trunc_mode[p] = 0;
      report_timer[p] = int'($urandom_range(report_every));
    end
    sat_seen = 0;
    evals_done = 0;
    shed_drop_frames = 0;
    shed_events_seen = '0;
    do_reset(4);
    clocks(10);

    case (test_name)
      "ema":        t_ema();
      "mean":       t_mean();
      "balance":    t_balance();
      "add_drop":   t_add_drop();
      "fast_add":   t_fast_add();
      "shed":       t_shed();
      "shed_sat":   t_shed_sat();
      "shed_drop":  t_shed_drop();
      "shed_clear": t_shed_clear();
      "commit":     t_commit();
      "offsets":    t_offsets();
      "reset":      t_reset();
      "random":     t_random();
      "rand_init":  t_rand_init();
      default:      report_error($sformatf("unknown test %s", test_name));
    endcase
    clocks(20);

    if (evals_done == 0 && test_name != "ema") report_error("no frame was evaluated");
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1);
    end
  end

endmodule
