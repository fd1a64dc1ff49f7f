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
  localparam int AVG_W = CUR_W + 8;
  localparam int SAT_LAT = 9;
  localparam int PHASE_AVG_LAT = 7;
  localparam int SHIFT_CLOCK = PHASE_AVG_LAT - 2;  // AVG_SHIFT is read here
  localparam int PREP = 32;
  localparam int HISTORY = 64;

  typedef logic [NUM_PHASES-1:0] mask_t;
  localparam mask_t BUILT = '1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic vin_valid = 1'b0;
  logic [VIN_INDEX_W-1:0] vin_index = '0;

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
      .vin_valid(vin_valid),
      .vin_index(vin_index),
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
  int valid_pct = 100;  // the rest of the due samples leave a gap on the lane
  int drop_permille = 1;  // of the due samples, sent as drop markers
  int ripple = 0;  // triangle amplitude around the level
  int ripple_on_pct = 30;  // rising part of the triangle
  int lane_delay = 7;  // strobe to lane, ADC_LAT + 3
  int skip_pct = 0;  // starts left out
  int stray_pct = 0;  // samples with a wrong cycle id
  int tag_shift = 0;  // tags ahead of the starts by this many ids
  bit park_current = 1'b0;  // phases out of the mask carry only noise
  int trunc_mode[NUM_PHASES];  // 0 never, 1 always, 2 half
  int vin_level = 75;  // top seven bits of a 12 V code at 5 mV
  int vin_every = 40;
  int report_every = 97;
  int report_jitter = 3;
  bit reports_on = 1'b0;
  mask_t report_once = '0;  // one report in the coming clock
  mask_t report_once_trunc = '0;

  // One-clock requests
  mask_t clear_req = '0;
  mask_t clear_at_wrap = '0;
  bit add_all_req = 1'b0;
  bit commit_req = 1'b0;
  cfg_t commit_cfg;

  // Master counter and commit state
  int master = 0;
  int prep_count = 0;
  longint drive_clock = 0;
  int cycle_id[NUM_PHASES];
  int since_start[NUM_PHASES];
  int cyc_history[NUM_PHASES][HISTORY];
  int position_history[NUM_PHASES][HISTORY];
  bit mask_history[NUM_PHASES][HISTORY];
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

  // Zero-mean triangle: rising for ripple_on_pct of the period, falling after
  function automatic int ripple_at(input int position, input int period);
    int rise;
    rise = (period * ripple_on_pct) / 100;
    if (rise < 1) rise = 1;
    if (position >= period) position = period - 1;
    if (position < rise) return -ripple + (2 * ripple * position) / rise;
    return ripple - (2 * ripple * (position - rise)) / (period - rise);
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

      cfg.period_recip = RECIP_W'((64'd1 << RECIP_SHIFT) / longint'(cfg.active.period));

      // Cycles: the id steps on the edge that ends a start clock
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (!rst_n) begin
          cycle_id[p]    = 0;
          since_start[p] = 0;
        end else if (pwm.start[p]) begin
          cycle_id[p]    = (cycle_id[p] + 1) % 16;
          since_start[p] = 0;
        end else begin
          since_start[p]++;
        end
        pwm.cyc[p] = CYC_W'(cycle_id[p]);
        pwm.start[p] = rst_n && seq.run && phases.mask[p] && (master == int'(phases.offset[p])) &&
            ($urandom_range(99) >= skip_pct);
        cyc_history[p][drive_clock%HISTORY] = cycle_id[p];
        position_history[p][drive_clock%HISTORY] = since_start[p];
        mask_history[p][drive_clock%HISTORY] = phases.mask[p];
      end

      // Lanes: phase 4l+s in slot s, tagged at its strobe lane_delay clocks back
      for (int l = 0; l < NUM_LANES; l++) begin
        int p;
        p               = l * LANE_PHASES + int'(drive_clock % 4);
        lane.valid[l]   = 1'b0;
        lane.drop[l]    = 1'b0;
        lane.phase[l]   = PHASE_IDX_W'(p);
        lane.tag[l]     = tag_t'($urandom);
        lane.current[l] = CUR_W'($urandom);
        if (p < NUM_PHASES && rst_n && drive_clock >= lane_delay) begin
          int strobe;
          strobe = int'((drive_clock - lane_delay) % HISTORY);
          lane.tag[l].cyc = CYC_W'(cyc_history[p][strobe] + tag_shift);
          if ($urandom_range(99) < stray_pct) lane.tag[l].cyc = CYC_W'($urandom);
          if ($urandom_range(999) < drop_permille) begin
            lane.drop[l]    = 1'b1;
            lane.current[l] = '0;
          end else if ($urandom_range(99) < valid_pct) begin
            int value;
            value = level[p] + int'($urandom_range(2 * noise)) - noise +
                ripple_at(position_history[p][strobe], period);
            if (park_current && !mask_history[p][strobe])
              value = int'($urandom_range(2 * noise)) - noise;
            if (plant_trim) value = value + (int'(phases.trim[p]) >>> plant_shift);
            lane.valid[l]   = 1'b1;
            lane.current[l] = CUR_W'(clamp_current(value));
          end
        end
      end
      drive_clock++;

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
        if (report_once[p] && rst_n) begin
          pwm.report_valid[p] = 1'b1;
          pwm.report[p].trunc = report_once_trunc[p];
        end
      end
      report_once = '0;

      vin_valid = rst_n && ($urandom_range(vin_every - 1) == 0);
      vin_index = vin_valid ? VIN_INDEX_W'(vin_level) : VIN_INDEX_W'($urandom);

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

  longint avg_seen      [NUM_PHASES];  // visible in this clock
  longint avg_next      [NUM_PHASES];  // newest value, waiting to show

  // Settings of the cycle ids of the two newest starts
  int     start_last    [NUM_PHASES];
  bit     start_known   [NUM_PHASES]                                    [16];
  int     start_target  [NUM_PHASES]                                    [16];
  longint start_recip   [NUM_PHASES]                                    [16];

  // Sum of the cycle in progress
  int     sum_id        [NUM_PHASES];
  bit     sum_live      [NUM_PHASES];
  int     sum_count     [NUM_PHASES];
  longint sum_value     [NUM_PHASES];
  int     sum_target    [NUM_PHASES];
  longint sum_recip     [NUM_PHASES];
  longint held          [NUM_PHASES];  // current of the previous sample

  // Sum voided by leaving the mask, followed on to see if parked samples would finish it
  bit     shadow_live   [NUM_PHASES];
  int     shadow_id     [NUM_PHASES];
  int     shadow_count  [NUM_PHASES];
  int     shadow_target [NUM_PHASES];

  // Finished cycle on its way to the average
  longint finish_clock  [NUM_PHASES];
  longint finish_mean   [NUM_PHASES];
  int     cycles_done   [NUM_PHASES];
  int     starts_seen   [NUM_PHASES];

  // Averages of parked phases
  longint leave_clock   [NUM_PHASES];
  longint parked_average[NUM_PHASES];
  int     parked_checks;

  // Newest cycle averages, ready bits and the balance state
  longint newest_seen   [NUM_PHASES];
  bit     ready_seen    [NUM_PHASES];
  bit     seed_next     [NUM_PHASES];
  bit     reseed        [NUM_PHASES];
  int     vin_held;
  longint m_integ       [NUM_PHASES];
  longint bal_error     [NUM_PHASES];
  longint bal_read      [NUM_PHASES];
  longint bal_integ     [NUM_PHASES];
  longint bal_kp, bal_ki;
  bit     bal_step       [NUM_PHASES];
  longint bal_wrap;
  int     snap_vin;
  bit     snap_ready     [NUM_PHASES];
  bit     snap_trunc     [NUM_PHASES];
  bit     trunc_seen     [NUM_PHASES];
  longint bal_integ_error[NUM_PHASES];
  int     bal_shift;
  bit     frame_live;
  longint snap_newest    [NUM_PHASES];
  int     balance_writes;

  mask_t m_mask, m_shed, m_plan, m_plan_shed, m_event;
  int m_count;
  int m_offset[NUM_PHASES];
  bit m_move[NUM_PHASES];
  int m_trim[NUM_PHASES];
  bit m_sat;
  int shed_run[NUM_PHASES];
  bit shed_mark[NUM_PHASES];
  bit add_all_pending;
  int add_dwell, drop_dwell;

  // Frame snapshot and pending results
  bit snap_valid;
  bit snap_run, snap_add_all, snap_stale;
  mask_t snap_mask, snap_plan, snap_take, snap_blocked;
  longint snap_avg         [NUM_PHASES];
  int     pend_when;
  bit     pend_sat;
  longint model_clock;

  // Observed events for the tests
  int     sat_seen;
  int     evals_done;
  int     shed_drop_frames;
  int     drops_used;
  int     parked_voids;
  int     parked_finishes;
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
      avg_next[p] = 0;
      m_offset[p] = reset_offset(p);
      m_move[p] = 1'b0;
      m_trim[p] = 0;
      m_integ[p] = 0;
      newest_seen[p] = 0;
      ready_seen[p] = 1'b0;
      seed_next[p] = 1'b0;
      reseed[p] = 1'b0;
      bal_step[p] = 1'b0;
      shed_run[p] = 0;
      shed_mark[p] = 1'b0;
      for (int c = 0; c < 16; c++) start_known[p][c] = 1'b0;
      start_last[p] = -1;
      sum_id[p] = 0;
      sum_live[p] = 1'b0;
      held[p] = 0;
      shadow_live[p] = 1'b0;
      finish_clock[p] = -1;
      leave_clock[p] = -1;
    end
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
    vin_held = 0;
    bal_wrap = -100;
    frame_live = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      trunc_seen[p] = 1'b0;
      snap_trunc[p] = 1'b0;
    end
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

  // Run at SHED_COUNT in this clock
  function automatic bit shed_marked(input int p);
    return cfg.active.shed_count != 0 && shed_run[p] >= int'(cfg.active.shed_count);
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
    mean = floor_div(sum * recip, 64'sd1 << 16);  // 1/256 units

    balance_plan(c);

    add_fire  = 1'b0;
    drop_fire = 1'b0;
    if (!snap_run || !c.auto_phase || snap_add_all || snap_stale) begin
      add_dwell  = 0;
      drop_dwell = 0;
    end else begin
      int dwell;
      dwell = (c.dwell == 0) ? 1 : int'(c.dwell);
      if (floor_div(mean, 256) > longint'($signed(c.add_th))) begin
        add_dwell++;
        if (add_dwell >= dwell) begin
          add_fire  = 1'b1;
          add_dwell = 0;
        end
      end else begin
        add_dwell = 0;
      end
      if (floor_div(mean, 256) < longint'($signed(c.drop_th))) begin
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
    remaining = snap_plan & eligible;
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

  // Mean of the balancing set, gains scaled by Vin and PERIOD, and each
  // phase's error; the integrator and trim follow at their own clocks
  task automatic balance_plan(input cfg_t c);
    longint sum, my, rv, rp, sc, others;
    int n, last;
    n    = 0;
    sum  = 0;
    last = -1;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (snap_mask[p] && snap_ready[p]) begin
        n++;
        sum += snap_newest[p];
        last = p;
      end
    end
    my = floor_div(sum * longint'(count_recip(4'(n))), 64'sd1 << 16);
    rv = (snap_vin == 0) ? 0 : (64'sd1 << 17) / longint'(2 * snap_vin + 1);
    rp = longint'(cfg.period_recip) >> 9;
    sc = (rp * rv) >> 12;
    if (sc > 262143) sc = 262143;
    bal_kp = (longint'(c.bal_gain) * sc) >> 8;
    bal_ki = (longint'(c.bal_ki) * sc) >> 8;
    if (bal_kp > 131071) bal_kp = 131071;
    if (bal_ki > 131071) bal_ki = 131071;
    bal_shift = int'(c.bal_shift);
    bal_wrap = model_clock - 1;
    others = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      longint e;
      bal_step[p] = snap_run && snap_mask[p] && snap_ready[p];
      e = floor_div(my - snap_newest[p], 16);
      if (e > 131071) e = 131071;
      if (e < -131072) e = -131072;
      if (bal_step[p] && p == last) begin
        e = -others;
        if (e > 131071) e = 131071;
        if (e < -131072) e = -131072;
      end else if (bal_step[p]) begin
        others += e;
      end
      bal_error[p] = e;
      bal_integ_error[p] = (snap_trunc[p] && e > 0) ? 0 : e;
    end
  endtask

  // Balance writes and clears of this clock, before the mask moves
  task automatic balance_clock(input bit run);
    for (int p = 0; p < NUM_PHASES; p++) begin
      longint limit;
      if (bal_step[p] && model_clock == bal_wrap + 6 + p) bal_read[p] = m_integ[p];
      if (bal_step[p] && model_clock == bal_wrap + 10 + p) begin
        limit = longint'(cfg.active.trim_max) * 256;
        bal_integ[p] =
            floor_div(256 * bal_read[p] + (bal_integ_error[p] * bal_ki << bal_shift) + 128, 256);
        if (bal_integ[p] > limit) bal_integ[p] = limit;
        if (bal_integ[p] < -limit) bal_integ[p] = -limit;
        if (frame_live) m_integ[p] = bal_integ[p];
      end
      if (bal_step[p] && model_clock == bal_wrap + 12 + p) begin
        longint t;
        limit = longint'(cfg.active.trim_max);
        t = floor_div((bal_error[p] * bal_kp << bal_shift) + 2048, 4096) +
            floor_div(bal_integ[p], 256);
        if (t > limit) t = limit;
        if (t < -limit) t = -limit;
        if (frame_live) m_trim[p] = int'(t);
        bal_step[p] = 1'b0;
        balance_writes++;
      end
      if (!run || !cfg.active.bal_en || !m_mask[p]) begin
        m_integ[p] = 0;
        m_trim[p]  = 0;
      end
    end
    if (pwm.wrap) frame_live = run;
    else if (!run || !cfg.active.bal_en) frame_live = 1'b0;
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
      if (dut.average[p] !== AVG_W'(avg_seen[p]))
        report_error($sformatf("average[%0d] %0d expected %0d", p, dut.average[p], avg_seen[p]));
    end

    // A parked phase keeps the average it had once its last active cycle is through
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (m_mask[p] || leave_clock[p] < 0) continue;
      if (model_clock == leave_clock[p] + PHASE_AVG_LAT) begin
        parked_average[p] = longint'(dut.average[p]);
      end else if (model_clock > leave_clock[p] + PHASE_AVG_LAT) begin
        parked_checks++;
        if (dut.average[p] !== AVG_W'(parked_average[p]))
          report_error(
              $sformatf(
              "parked phase %0d average moved from %0d to %0d", p, parked_average[p], dut.average[p]
              ));
      end
    end
  endtask

  function automatic void report_error(input string text);
    errors++;
    if (errors <= 10) $display("[%0t] %s: %s", $time, test_name, text);
  endfunction

  // N while a phase moves, floor((PERIOD - STEP) / 4) with STEP = floor(PERIOD / 128) + 1
  function automatic int cycle_samples(input int period);
    return (period - (period / 128 + 1)) / 4;
  endfunction

  task automatic model_step();
    bit wrap, run, apply;
    mask_t clear, idle;
    int period;
    wrap  = pwm.wrap;
    run   = seq.run;
    clear = cfg.shed_clear;

    // Starts latch the settings of the cycle they open
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (pwm.start[p]) begin
        int id;
        id = (int'(pwm.cyc[p]) + 1) % 16;
        for (int k = 0; k < 16; k++) start_known[p][k] = (k == start_last[p]);
        start_last[p] = id;
        start_known[p][id] = 1'b1;
        start_target[p][id] = m_move[p] ? cycle_samples(int'(cfg.active.period)) :
            int'(cfg.active.period) / 4;
        start_recip[p][id] = (64'sd1 << 30) / longint'(start_target[p][id]);
        starts_seen[p]++;
      end
    end

    // A phase out of the mask keeps no sum
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!m_mask[p] && sum_live[p]) begin
        parked_voids++;
        shadow_live[p]   = 1'b1;
        shadow_id[p]     = sum_id[p];
        shadow_count[p]  = sum_count[p];
        shadow_target[p] = sum_target[p];
        sum_live[p]      = 1'b0;
      end
    end

    // Cycle sums from the lane samples of this clock
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane.valid[l] || lane.drop[l]) begin
        int p, id;
        longint value;
        p  = int'(lane.phase[l]);
        id = int'(lane.tag[l].cyc);
        if (lane.valid[l]) held[p] = longint'($signed(lane.current[l]));
        value = held[p];
        if (id != sum_id[p]) begin
          sum_id[p]     = id;
          sum_live[p]   = start_known[p][id] && m_mask[p];
          sum_count[p]  = 0;
          sum_value[p]  = 0;
          sum_target[p] = start_target[p][id];
          sum_recip[p]  = start_recip[p][id];
        end
        if (shadow_live[p]) begin
          if (id != shadow_id[p]) begin
            shadow_live[p] = 1'b0;
          end else if (++shadow_count[p] == shadow_target[p]) begin
            shadow_live[p] = 1'b0;
            parked_finishes++;
          end
        end
        if (sum_live[p]) begin
          if (lane.drop[l]) drops_used++;
          sum_count[p]++;
          sum_value[p] += value;
          if (sum_count[p] == sum_target[p]) begin
            sum_live[p]     = 1'b0;
            finish_clock[p] = model_clock;
            finish_mean[p]  = floor_div(sum_value[p] * sum_recip[p], 64'sd1 << 22);
            cycles_done[p]++;
          end
        end
      end
    end

    // Average update with the AVG_SHIFT of its own clock
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (finish_clock[p] >= 0 && model_clock == finish_clock[p] + SHIFT_CLOCK) begin
        // The first average since the ready bit cleared replaces the stale one
        if (seed_next[p]) avg_next[p] = finish_mean[p];
        else
          avg_next[p] = avg_next[p] + floor_div(
              finish_mean[p] - avg_next[p], 64'sd1 << cfg.active.avg_shift
          );
      end
    end

    // Evaluation of the previous wrap clock's snapshot
    if (snap_valid) begin
      evaluate();
      pend_when  = int'(model_clock) + SAT_LAT - 2;
      snap_valid = 1'b0;
    end

    // Truncated reports since the previous frame
    for (int p = 0; p < NUM_PHASES; p++) begin
      bit truncated;
      truncated = pwm.report_valid[p] && pwm.report[p].trunc;
      if (wrap) begin
        snap_trunc[p] = trunc_seen[p] || truncated;
        trunc_seen[p] = 1'b0;
      end else begin
        trunc_seen[p] = trunc_seen[p] || truncated;
      end
    end

    // Snapshot of this wrap clock
    if (wrap) begin
      snap_valid   = 1'b1;
      snap_run     = run;
      snap_mask    = m_mask;
      snap_plan    = m_plan;
      snap_blocked = m_shed | m_plan_shed;
      snap_add_all = run && (add_all_pending || loop.add_all);
      snap_stale   = 1'b0;
      snap_take    = '0;
      snap_vin     = vin_held;
      for (int p = 0; p < NUM_PHASES; p++) begin
        snap_avg[p] = avg_seen[p];
        snap_newest[p] = newest_seen[p];
        snap_ready[p] = ready_seen[p];
        if (m_mask[p] && (!ready_seen[p] || reseed[p])) snap_stale = 1'b1;
        if (run && (shed_mark[p] || shed_marked(p))) snap_take[p] = 1'b1;
      end
    end

    // Shed marks, runs and the fast-add request
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!run || snap_take[p] && wrap) shed_mark[p] = 1'b0;
      else if (shed_marked(p)) shed_mark[p] = 1'b1;
      if (!run || snap_take[p] && wrap || m_shed[p] || m_plan_shed[p]) shed_run[p] = 0;
      else if (pwm.report_valid[p])
        shed_run[p] = pwm.report[p].trunc ? ((shed_run[p] < 255) ? shed_run[p] + 1 : 255) : 0;
    end
    if (!run || wrap) add_all_pending = 1'b0;
    else if (loop.add_all) add_all_pending = 1'b1;

    // Plan follows the idle set while stopped, and an empty set leaves it
    idle = cfg.active.phase_en[NUM_PHASES-1:0] & ~(m_shed | m_plan_shed);
    if (!run && idle != '0) m_plan = idle;

    balance_clock(run);
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (finish_clock[p] >= 0 && model_clock == finish_clock[p] + 4) begin
        seed_next[p] = reseed[p];
        reseed[p] = 1'b0;
      end
      if (wrap && snap_add_all) reseed[p] = 1'b1;
      if (!run || !m_mask[p]) ready_seen[p] = 1'b0;
      else if (finish_clock[p] >= 0 && model_clock == finish_clock[p] + 4) ready_seen[p] = 1'b1;
      if (finish_clock[p] >= 0 && model_clock == finish_clock[p] + 4)
        newest_seen[p] = finish_mean[p];
    end
    if (vin_valid) vin_held = int'(vin_index);

    // Apply on a wrap edge unless a commit is waiting
    period  = cfg.commit_armed ? int'(cfg.next_period) : int'(cfg.active.period);
    apply   = wrap && (!cfg.commit_armed || cfg.activate);
    m_shed  = m_shed & ~clear;
    m_event = '0;
    if (apply) begin
      int rank, step, target;
      bit jump;
      rank = 0;
      step = period / 128 + 1;
      jump = !run || (cfg.activate && period != int'(cfg.active.period)) || (m_plan & ~m_mask) != '0;
      for (int p = 0; p < NUM_PHASES; p++)
      if (m_mask[p] && !m_plan[p]) leave_clock[p] = model_clock;
      m_count = popcount(m_plan);
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (run && m_plan[p] && !m_mask[p]) reseed[p] = 1'b1;
        if (m_plan[p]) begin
          target = int'((longint'(rank) * period * longint'(count_recip(4'(m_count)))) >>> 16);
          if (jump || !m_mask[p]) m_offset[p] = target;
          else if (target > m_offset[p] + step) m_offset[p] = m_offset[p] + step;
          else if (target < m_offset[p] - step) m_offset[p] = m_offset[p] - step;
          else m_offset[p] = target;
          m_move[p] = !jump && m_mask[p] && m_offset[p] != target;
          rank++;
        end else begin
          m_offset[p] = 0;
          m_move[p]   = 1'b0;
        end
      end
      m_mask      = m_plan;
      m_shed      = m_shed | m_plan_shed;
      m_event     = m_plan_shed;
      m_plan_shed = '0;
    end

    // Trims and the saturation fault after PHASE_LAT
    m_sat = 1'b0;
    if (int'(model_clock) == pend_when) begin
      m_sat = pend_sat;
      pend_when = -1;
    end
    if (m_sat) sat_seen++;
    shed_events_seen |= m_event;

    // Averages visible PHASE_AVG_LAT clocks after the finishing sample
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (finish_clock[p] >= 0 && model_clock == finish_clock[p] + PHASE_AVG_LAT - 1) begin
        avg_seen[p] = avg_next[p];
      end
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

  // Per-cycle streams at several periods, shifts, delays and ripples
  task automatic t_ema();
    cfg_t c;
    budget  = 120000;
    seq.run = 1'b1;
    for (int round = 0; round < 8; round++) begin
      c = cfg.active;
      c.avg_shift = 3'(round);
      c.period = (round == 0) ? 11'd112 : (round == 1) ? 11'd1500 : 11'($urandom_range(112, 900));
      do_commit(c);
      for (int p = 0; p < NUM_PHASES; p++)
      level[p] = int'($urandom_range(CUR_HI - CUR_LO)) + CUR_LO;
      noise = (round % 2) ? 40 : 2;
      ripple = int'($urandom_range(CUR_HI / 4));
      ripple_on_pct = int'($urandom_range(5, 95));
      lane_delay = int'($urandom_range(4, 34));
      drop_permille = (round % 4 == 3) ? 4 : 0;
      valid_pct = (round == 5) ? 97 : 100;
      tag_shift = (round == 6) ? 1 : 0;
      frames(int'($urandom_range(4, 8)));
    end
    for (int p = 0; p < NUM_PHASES; p++)
      expect_true(cycles_done[p] > 20, $sformatf("phase %0d averaged %0d cycles", p, cycles_done[p]
                  ));
    expect_true(phases.mask == BUILT, "mask is not every enabled phase");

    // A constant current at PERIOD 115, where N = 28 is not PERIOD / 4: the
    // average must be the true mean, within the floor of the reciprocal
    c = cfg.active;
    c.avg_shift = 3'd0;
    c.period = 11'd115;
    do_commit(c);
    for (int p = 0; p < NUM_PHASES; p++) level[p] = CUR_HI / 2 - 3 * p;
    noise = 0;
    ripple = 0;
    drop_permille = 0;
    valid_pct = 100;
    tag_shift = 0;
    frames(4);
    for (int p = 0; p < NUM_PHASES; p++) begin
      longint truth;
      truth = 256 * longint'(level[p]);
      expect_true(longint'(dut.average[p]) <= truth && longint'(dut.average[p]) >= truth - 2,
                  $sformatf(
                  "phase %0d average %0d at PERIOD 115, true mean %0d", p, dut.average[p], truth));
    end
  endtask

  // Equal phases whose ripple sits at different points at the wrap clock
  task automatic t_ripple();
    cfg_t c;
    int base, bias, trim_bound, naive_spread, avg_spread, worst_trim;
    longint naive[NUM_PHASES];
    budget = 120000;
    base   = CUR_HI / 3;
    for (int p = 0; p < NUM_PHASES; p++) level[p] = base;
    ripple = base / 2;
    ripple_on_pct = 30;
    noise = 0;
    drop_permille = 0;
    plant_trim = 1'b1;
    plant_shift = 1;
    c = cfg.active;
    c.period = 11'd450;
    c.bal_en = 1'b1;
    c.bal_gain = 8'd16;
    c.bal_ki = 8'd64;
    c.avg_shift = 3'd2;
    c.trim_max = 11'd2047;
    do_commit(c);
    set_run(1'b1);
    frames(60);

    // Over one cycle, N samples leave at most three clocks of the period
    // unsampled, which biases a phase by up to 3 * ripple / (4N) and its
    // trim by twice that through the plant.
    bias = (3 * ripple + 4 * (450 / 4) - 1) / (4 * (450 / 4)) + 1;
    trim_bound = 2 * bias + 2;
    worst_trim = 0;
    for (int frame = 0; frame < 40; frame++) begin
      @(posedge clk iff pwm.wrap);
      for (int p = 0; p < NUM_PHASES; p++) begin
        int t;
        t = int'($signed(phases.trim[p]));
        if (t < 0) t = -t;
        if (t > worst_trim) worst_trim = t;
      end
    end
    avg_spread = 0;
    for (int p = 0; p < NUM_PHASES; p++)
      for (int q = 0; q < NUM_PHASES; q++) begin
        int gap;
        gap = int'($signed(stat.avg[p])) - int'($signed(stat.avg[q]));
        if (gap > avg_spread) avg_spread = gap;
      end

    // The same stream through a per-sample average with this AVG_SHIFT,
    // read at the wrap clock, for contrast
    @(posedge clk iff pwm.wrap);
    for (int p = 0; p < NUM_PHASES; p++) naive[p] = 0;
    for (int k = 0; k < 3 * 450; k++) begin
      @(posedge clk);
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane.valid[l]) begin
          int p;
          p = int'(lane.phase[l]);
          naive[p] = naive[p] + floor_div(256 * longint'($signed(lane.current[l])) - naive[p], 4);
        end
      end
      if (pwm.wrap) break;
    end
    naive_spread = 0;
    for (int p = 0; p < NUM_PHASES; p++)
      for (int q = 0; q < NUM_PHASES; q++) begin
        int gap;
        gap = int'(floor_div(naive[p] - naive[q], 256));
        if (gap > naive_spread) naive_spread = gap;
      end
    $display("ripple: trims within %0d (bound %0d), averages spread %0d, per-sample spread %0d",
             worst_trim, trim_bound, avg_spread, naive_spread);
    expect_true(worst_trim <= trim_bound, $sformatf("trim %0d beyond %0d", worst_trim, trim_bound));
    expect_true(avg_spread <= bias + 1, $sformatf("averages spread by %0d", avg_spread));
    if (NUM_PHASES > 2)
      expect_true(naive_spread > 4 * (bias + 1), $sformatf(
                  "stimulus has no ripple bias at the wrap (%0d)", naive_spread));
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
      c.bal_ki = 8'($urandom);
      c.bal_shift = 2'($urandom);
      c.trim_max = 11'($urandom);
      c.period = 11'($urandom_range(112, 700));
      vin_level = (round % 4 == 1) ? 0 : int'($urandom_range(127));
      do_commit(c);
      for (int p = 0; p < NUM_PHASES; p++)
      level[p] = int'($urandom_range(CUR_HI - CUR_LO)) + CUR_LO;
      if (round % 3 == 0)
        for (int p = 0; p < NUM_PHASES; p++) level[p] = (round % 2) ? CUR_HI : CUR_LO;

      // One phase at the opposite end of the range from the rest, first or
      // last, which saturates the balance error on the widest builds
      if (round % 3 == 2) begin
        for (int p = 0; p < NUM_PHASES; p++) level[p] = (round % 2) ? CUR_HI : CUR_LO;
        level[(round%4<2)?0 : NUM_PHASES-1] = (round % 2) ? CUR_LO : CUR_HI;
      end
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
    ripple = base / 4;
    c = cfg.active;
    c.period = 11'd200;
    c.bal_en = 1'b1;
    c.bal_gain = 8'd8;
    c.bal_ki = 8'd32;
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

  // Adds and drops with the balance on: an added phase keeps trim zero until
  // its first cycle average, and a dropped one loses its trim and integrator
  task automatic t_balance_add_drop();
    cfg_t c;
    int   low_count;
    budget = 250000;
    if (NUM_PHASES < 2) return;
    plant_trim = 1'b1;
    plant_shift = 1;
    c = cfg.active;
    c.period = 11'd150;
    c.auto_phase = 1'b1;
    c.dwell = 8'd2;
    c.min_phases = 4'd2;
    c.add_th = 14'd600;
    c.drop_th = 14'd200;
    c.avg_shift = 3'd1;
    c.bal_en = 1'b1;
    c.bal_gain = 8'd8;
    c.bal_ki = 8'd64;
    c.trim_max = 11'd400;
    do_commit(c);
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < NUM_PHASES; p++) level[p] = 100 + 15 * p;
      if (round == 0) set_run(1'b1);
      frames(3 * NUM_PHASES + 8);
      low_count = m_count;
      for (int p = 0; p < NUM_PHASES; p++) level[p] = 900 - 20 * p;
      frames(3 * NUM_PHASES + 8);
      expect_true(low_count == 2 && m_count == NUM_PHASES, $sformatf(
                  "round %0d: %0d phases at low load, %0d at high load", round, low_count, m_count
                  ));
    end
    expect_true(balance_writes > 20 * NUM_PHASES, $sformatf("only %0d balance steps", balance_writes
                ));
  endtask

  // 20,000 frames at 4 MHz and 5 V with noisy currents: the errors of a frame
  // sum to zero, so the trims must not drift together towards a clamp
  task automatic t_balance_drift();
    cfg_t c;
    longint total;
    int worst;
    budget = 2400000;
    for (int p = 0; p < NUM_PHASES; p++) level[p] = CUR_HI / 3;
    plant_trim = 1'b1;
    plant_shift = 8;
    noise = 2;
    vin_level = 31;
    c = cfg.active;
    c.period = 11'd112;
    c.bal_en = 1'b1;
    c.bal_gain = 8'd255;
    c.bal_ki = 8'd200;
    c.trim_max = 11'd1023;
    do_commit(c);
    set_run(1'b1);
    repeat (20000) @(posedge clk iff pwm.wrap);
    total = 0;
    worst = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      int t;
      t = int'($signed(phases.trim[p]));
      total += t;
      if (t < 0) t = -t;
      if (t > worst) worst = t;
    end
    $display("balance_drift: mean trim %0d / %0d, largest %0d after 20000 frames", total,
             NUM_PHASES, worst);
    expect_true(total <= 4 * NUM_PHASES && total >= -4 * NUM_PHASES, $sformatf(
                "trims drifted together: sum %0d over %0d phases", total, NUM_PHASES));
    expect_true(worst < 1023, "a trim sits on TRIM_MAX");
  endtask

  // A phase that truncates every cycle while it runs below the mean: its
  // integrator must not wind up, though its proportional term still acts
  task automatic t_trunc_hold();
    cfg_t   c;
    longint integ_worst;
    budget = 150000;
    if (NUM_PHASES < 2) return;
    base_levels(CUR_HI / 3);
    level[0] = CUR_HI / 3 - CUR_HI / 10;
    plant_trim = 1'b0;
    reports_on = 1'b1;
    report_every = 40;
    for (int p = 0; p < NUM_PHASES; p++) trunc_mode[p] = (p == 0) ? 1 : 0;
    c = cfg.active;
    c.period = 11'd200;
    c.bal_en = 1'b1;
    c.bal_gain = 8'd16;
    c.bal_ki = 8'd64;
    c.trim_max = 11'd1023;
    do_commit(c);
    set_run(1'b1);
    integ_worst = 0;
    repeat (300) begin
      @(posedge clk iff pwm.wrap);
      if (longint'(dut.integ[0]) > integ_worst) integ_worst = longint'(dut.integ[0]);
    end
    $display("trunc_hold: phase 0 trim %0d, integrator at most %0d", $signed(phases.trim[0]),
             integ_worst);
    expect_true(integ_worst <= 0, $sformatf("truncating phase's integrator rose to %0d", integ_worst
                ));
    expect_true($signed(phases.trim[0]) > 0, "no proportional action on the truncating phase");
  endtask

  // A stop and restart a few clocks after a wrap: the frame's writes are
  // dropped, so no trim comes back before new averages
  task automatic t_restart();
    cfg_t c;
    budget = 100000;
    base_levels(CUR_HI / 3);
    level[0] = CUR_HI / 4;
    c = cfg.active;
    c.period = 11'd300;
    c.bal_en = 1'b1;
    c.bal_gain = 8'd64;
    c.bal_ki = 8'd64;
    c.trim_max = 11'd1023;
    do_commit(c);
    set_run(1'b1);
    frames(20);
    expect_true(phases.trim[0] != '0, "no trim before the stop");
    for (int round = 0; round < 4; round++) begin
      @(posedge clk iff pwm.wrap);
      clocks(2 + 2 * round);
      seq.run = 1'b0;
      clocks(1 + round);
      seq.run = 1'b1;
      clocks(30);
      for (int p = 0; p < NUM_PHASES; p++)
      expect_true(phases.trim[p] == '0, $sformatf(
                  "round %0d: phase %0d trim %0d after a restart inside the frame",
                  round,
                  p,
                  $signed(
                      phases.trim[p]
                  )
                  ));
      frames(12);
    end
  endtask

  task automatic base_levels(input int base);
    for (int p = 0; p < NUM_PHASES; p++)
      level[p] = base + (base * (int'($urandom_range(40)) - 20)) / 100;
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

  // Drops at PERIOD 1500 with the offsets watched on every wrap edge: a phase
  // that stays moves by at most PERIOD/128 + 1, a join loads every target, and
  // once the moves end the set is evenly spread again
  task automatic t_offset_move();
    cfg_t  c;
    int    step;
    int    moved_edges;
    int    join_edges;
    mask_t mask_before;
    int    offset_before[NUM_PHASES];
    budget = 900000;
    if (NUM_PHASES < 3) return;
    c = cfg.active;
    c.period = 11'd1500;
    c.auto_phase = 1'b1;
    c.dwell = 8'd2;
    c.min_phases = 4'd2;
    c.add_th = 14'd600;
    c.drop_th = 14'd200;
    c.avg_shift = 3'd1;
    do_commit(c);
    step = 1500 / 128 + 1;
    moved_edges = 0;
    join_edges = 0;
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 100;
    set_run(1'b1);
    for (int frame = 0; frame < 160; frame++) begin
      if (frame == 110) add_all_req = 1'b1;
      @(posedge clk iff pwm.wrap);
      mask_before = phases.mask;
      for (int p = 0; p < NUM_PHASES; p++) offset_before[p] = int'(phases.offset[p]);
      @(negedge clk);
      if ((phases.mask & ~mask_before) != '0) begin
        join_edges++;
        expect_offsets_even("after a join");
        continue;
      end
      for (int p = 0; p < NUM_PHASES; p++) begin
        int change;
        if (!mask_before[p] || !phases.mask[p]) continue;
        change = int'(phases.offset[p]) - offset_before[p];
        if (change != 0) moved_edges++;
        expect_true(change <= step && change >= -step, $sformatf(
                    "phase %0d offset %0d to %0d on one edge", p, offset_before[p], phases.offset[p]
                    ));
      end
      if (frame == 105) expect_offsets_even("after the drops");
    end
    $display("offset_move: %0d phase moves, %0d join edges", moved_edges, join_edges);
    expect_true(moved_edges > 20, $sformatf("only %0d phase moves", moved_edges));
    expect_true(join_edges == 1, $sformatf("%0d join edges", join_edges));
  endtask

  function automatic bit offsets_even();
    int n, rank, period;
    n = popcount(phases.mask);
    rank = 0;
    period = int'(cfg.active.period);
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!phases.mask[p]) continue;
      if (int'(phases.offset[p]) != (rank * period * int'(count_recip(4'(n)))) / 65536) return 1'b0;
      rank++;
    end
    return 1'b1;
  endfunction

  task automatic expect_offsets_even(input string when);
    int n, rank, period;
    n = popcount(phases.mask);
    rank = 0;
    period = int'(cfg.active.period);
    for (int p = 0; p < NUM_PHASES; p++) begin
      int target;
      target = phases.mask[p] ? (rank * period * int'(count_recip(4'(n)))) / 65536 : 0;
      if (phases.mask[p]) rank++;
      expect_true(int'(phases.offset[p]) == target, $sformatf(
                  "%s: phase %0d offset %0d, even spread %0d", when, p, phases.offset[p], target));
    end
  endtask

  // Offsets on every wrap edge while watching is on. A staying phase may move
  // by at most PERIOD/128 + 1 unless a phase joins or the edge brings a new
  // PERIOD, and activating edges are counted apart.
  bit watch_on = 1'b0;
  int watch_moves = 0;
  int watch_commit_moves = 0;
  int watch_commit_drops = 0;

  task automatic watch_offsets();
    mask_t mask_before;
    int    offset_before[NUM_PHASES];
    bit    activating;
    bit    period_kept;
    int    step;
    forever begin
      @(posedge clk iff pwm.wrap);
      activating  = cfg.activate;
      period_kept = !activating || cfg.next_period == cfg.active.period;
      mask_before = phases.mask;
      for (int p = 0; p < NUM_PHASES; p++) offset_before[p] = int'(phases.offset[p]);
      @(negedge clk);
      if (!watch_on || !period_kept || (phases.mask & ~mask_before) != '0) continue;
      if (activating && phases.mask != mask_before) watch_commit_drops++;
      step = int'(cfg.active.period) / 128 + 1;
      for (int p = 0; p < NUM_PHASES; p++) begin
        int change;
        if (!mask_before[p] || !phases.mask[p]) continue;
        change = int'(phases.offset[p]) - offset_before[p];
        if (change != 0) begin
          watch_moves++;
          if (activating) watch_commit_moves++;
        end
        expect_true(change <= step && change >= -step, $sformatf(
                    "phase %0d offset %0d to %0d on one edge%s",
                    p,
                    offset_before[p],
                    phases.offset[p],
                    activating ? " that activates a commit" : ""
                    ));
      end
    end
  endtask

  // Commits that keep PERIOD 1500 while offsets move: the first two frames
  // after a drop, then one every other frame while the drops that wait for
  // them land with the activation. A commit to PERIOD 1000 then loads every
  // target at once.
  task automatic t_offset_commit();
    cfg_t c;
    int   wait_frames;
    budget = 600000;
    if (NUM_PHASES < 3) return;
    c = cfg.active;
    c.period = 11'd1500;
    c.auto_phase = 1'b1;
    c.dwell = 8'd1;
    c.min_phases = 4'(NUM_PHASES - 1);
    c.add_th = 14'h1FFF;
    c.drop_th = 14'd200;
    c.avg_shift = 3'd1;
    do_commit(c);
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 100;
    fork
      watch_offsets();
    join_none
    watch_on = 1'b1;
    set_run(1'b1);

    // One drop, and a reference change two frames into the move
    wait_frames = 0;
    while (phases.mask == BUILT && wait_frames < 20) begin
      @(posedge clk iff pwm.wrap);
      @(negedge clk);
      wait_frames++;
    end
    expect_true(phases.mask != BUILT, "no phase was dropped");
    @(posedge clk iff pwm.wrap);
    c.vref_target = c.vref_target + 1'b1;
    do_commit(c);
    expect_true(watch_commit_moves > 0, "no offset moved on the activating edge");
    expect_true(!offsets_even(), "the move ended on the activating edge");

    // Drops landing on activating edges, down to two phases
    c.min_phases = 4'd2;
    for (int round = 0; round < 12; round++) begin
      c.vref_target = c.vref_target + 1'b1;
      do_commit(c);
    end
    expect_true(watch_commit_drops > 0, "no drop landed on an activating edge");

    // PHASE_EN that removes the lowest active phase, with the same PERIOD
    c.phase_en = 8'(phases.mask & (phases.mask - 1'b1));
    do_commit(c);
    frames(6);

    // A new PERIOD loads every target
    c.period = 11'd1000;
    do_commit(c);
    expect_offsets_even("after the change to PERIOD 1000");
    watch_on = 1'b0;
    $display("offset_commit: %0d phase moves, %0d on activating edges, %0d drops on activations",
             watch_moves, watch_commit_moves, watch_commit_drops);
  endtask

  // A shed of phase 0 at PERIOD 1500 moves every other phase earlier by up to
  // PERIOD/128 + 1 a frame. Each of them must still complete a cycle average
  // every frame, and a reseed taken during the moves must clear.
  task automatic t_avg_move();
    cfg_t c;
    int wait_frames;
    int averages[NUM_PHASES];
    budget = 400000;
    if (NUM_PHASES < 2) return;
    c = cfg.active;
    c.period = 11'd1500;
    c.shed_count = 8'd4;
    c.avg_shift = 3'd2;
    do_commit(c);
    noise = 0;
    ripple = 0;
    drop_permille = 0;
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 120 + 8 * p;
    reports_on   = 1'b1;
    report_every = 60;
    set_run(1'b1);
    frames(4);
    trunc_mode[0] = 1;
    wait_frames   = 0;
    while (!phases.shed[0] && wait_frames < 6) begin
      @(posedge clk iff pwm.wrap);
      @(negedge clk);
      wait_frames++;
    end
    trunc_mode[0] = 0;
    expect_true(phases.shed[0], "phase 0 was not shed");

    // Fourteen frames of moves, with a load-step request after three
    for (int p = 0; p < NUM_PHASES; p++) averages[p] = 0;
    for (int k = 0; k < 14 * 1500; k++) begin
      if (k == 3 * 1500) add_all_req = 1'b1;
      @(negedge clk);
      for (int p = 0; p < NUM_PHASES; p++) if (dut.newest_valid[p]) averages[p]++;
    end
    expect_true(phases.offset[1] != '0, $sformatf(
                "phase 1 reached its target at %0d too early for the test", phases.offset[1]));
    for (int p = 1; p < NUM_PHASES; p++) begin
      int value;
      value = int'($signed(stat.avg[p]));
      expect_true(averages[p] >= 12, $sformatf(
                  "phase %0d completed %0d cycle averages in 14 frames of moves", p, averages[p]));
      expect_true(!dut.reseed[p], $sformatf("phase %0d reseed mark still set", p));
      expect_true(value >= level[p] - 1 && value <= level[p], $sformatf(
                  "phase %0d average %0d, its current %0d", p, value, level[p]));
    end
    $display("avg_move: phase 1 completed %0d cycle averages while moving to offset %0d",
             averages[1], phases.offset[1]);
  endtask

  // After a load step every phase takes its next cycle average whole, and the
  // runs wait for it, so a stale low average cannot drop a phase
  task automatic t_rejoin();
    cfg_t c;
    int   drops_after;
    budget = 300000;
    if (NUM_PHASES < 3) return;
    c = cfg.active;
    c.period = 11'd150;
    c.auto_phase = 1'b1;
    c.dwell = 8'd3;
    c.min_phases = 4'd2;
    c.add_th = 14'h1FFF;
    c.drop_th = 14'd200;
    c.avg_shift = 3'd4;
    do_commit(c);
    noise = 0;
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 20;
    set_run(1'b1);
    frames(6 * NUM_PHASES + 10);
    expect_true(m_count == 2, $sformatf("light load left %0d phases", m_count));
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 230;
    frames(2);
    add_all_req = 1'b1;
    frames(4);
    expect_true(phases.mask == BUILT, $sformatf("mask %b after the fast add", phases.mask));
    for (int p = 0; p < NUM_PHASES; p++)
      expect_true(int'($signed(stat.avg[p])) >= 228 && int'($signed(stat.avg[p])) <= 232, $sformatf(
                  "phase %0d average %0d after the load step, its cycles average 230",
                  p,
                  $signed(
                      stat.avg[p]
                  )
                  ));
    drops_after = 0;
    for (int frame = 0; frame < 12; frame++) begin
      mid_frame();
      if (phases.mask != BUILT) drops_after++;
    end
    expect_true(drops_after == 0, $sformatf("a phase dropped at a mean above DROP_TH"));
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

  // A saturation fault of an empty set, then a restart with every phase enabled
  task automatic t_sat_restart();
    cfg_t c;
    budget = 150000;
    if (NUM_PHASES < 2) return;
    c = cfg.active;
    c.period = 11'd1500;
    c.auto_phase = 1'b1;
    c.shed_count = 8'd1;
    c.add_th = 14'h1FFF;
    c.drop_th = 14'h2000;
    do_commit(c);
    reports_on   = 1'b1;
    report_every = 300;
    set_run(1'b1);

    // Phase 0 is left alone
    for (int p = 1; p < NUM_PHASES; p++) trunc_mode[p] = 1;
    frames(3);
    for (int p = 1; p < NUM_PHASES; p++) trunc_mode[p] = 0;
    expect_true(phases.mask == mask_t'(1) && phases.shed == (BUILT & ~mask_t'(1)), $sformatf(
                "mask %b shed %b before the fault", phases.mask, phases.shed));

    // PHASE_EN without phase 0 empties the set
    sat_seen   = 0;
    c.phase_en = 8'(BUILT & ~mask_t'(1));
    do_commit(c);
    clocks(20);
    expect_true(sat_seen == 1, $sformatf("%0d saturation faults on the empty set", sat_seen));
    seq.run = 1'b0;
    frames(2);

    // Every phase enabled again, active from the first wrap after the restart
    mid_frame();
    c.phase_en = 8'(BUILT);
    commit_cfg = c;
    commit_req = 1'b1;
    clocks(2);
    seq.run = 1'b1;
    @(posedge clk iff cfg.activate);
    frames(3);
    expect_true(sat_seen == 1, $sformatf("%0d saturation faults after the restart", sat_seen));
    expect_true(m_mask == mask_t'(1) && phases.mask == mask_t'(1), $sformatf(
                "mask %b after the restart", phases.mask));
  endtask

  // Held shed marks against clean reports, stops and a SHED_COUNT of zero
  task automatic t_shed_mark();
    cfg_t c;
    budget = 150000;
    if (NUM_PHASES < 2) return;
    c = cfg.active;
    c.period = 11'd1500;
    c.shed_count = 8'd1;
    do_commit(c);
    set_run(1'b1);
    frames(1);

    // A truncated pulse just after a period change, then a clean one in the same frame
    c.period = 11'd450;
    do_commit(c);
    report_once = mask_t'(2);
    report_once_trunc = mask_t'(2);
    clocks(225);
    report_once = mask_t'(2);
    report_once_trunc = '0;
    frames(3);
    expect_true(phases.shed[1] && !phases.mask[1], "mark of phase 1 lost to a clean report");
    clear_req = mask_t'(2);
    frames(2);
    expect_true(!phases.shed[1] && phases.mask[1], "phase 1 did not return");

    // A stop before the wrap clears the mark
    @(posedge clk iff pwm.wrap);
    clocks(100);
    report_once = mask_t'(2);
    report_once_trunc = mask_t'(2);
    clocks(50);
    seq.run = 1'b0;
    clocks(10);
    seq.run = 1'b1;
    frames(3);
    expect_true(!phases.shed[1], "mark of phase 1 survived a stop");

    // The run counts while SHED_COUNT is zero and marks under the new count
    c.shed_count = 8'd0;
    do_commit(c);
    clocks(100);
    report_once = mask_t'(2);
    report_once_trunc = mask_t'(2);
    frames(2);
    expect_true(!phases.shed[1], "shed with SHED_COUNT zero");
    c.shed_count = 8'd1;
    do_commit(c);
    frames(3);
    expect_true(phases.shed[1] && !phases.mask[1], "run kept at SHED_COUNT zero did not mark");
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
    c.bal_ki = 8'd40;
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
      c.bal_ki = 8'($urandom);
      c.bal_shift = 2'($urandom);
      vin_level = int'($urandom_range(127));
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
      ripple = int'($urandom_range(200));
      lane_delay = int'($urandom_range(4, 34));
      drop_permille = int'($urandom_range(0, 3));
      skip_pct = int'($urandom_range(0, 2));
      stray_pct = int'($urandom_range(0, 1));
      if ($urandom_range(3) == 0) add_all_req = 1'b1;
      if ($urandom_range(3) == 0) clear_req = mask_t'($urandom);
      if ($urandom_range(4) == 0) set_run(!seq.run);
      else if (!seq.run) set_run(1'b1);
      frames(int'($urandom_range(1, 4)));
    end
  endtask

  // One percent of the samples dropped over cycles of 375 samples
  task automatic t_avg_drops();
    cfg_t c;
    int   cycles_before[NUM_PHASES];
    int   starts_before[NUM_PHASES];
    int   drops_before;
    budget = 110000;
    c = cfg.active;
    c.period = 11'd1500;
    c.avg_shift = 3'd1;
    do_commit(c);
    noise = 20;
    ripple = CUR_HI / 8;
    drop_permille = 10;
    set_run(1'b1);
    frames(2);

    for (int p = 0; p < NUM_PHASES; p++) begin
      cycles_before[p] = cycles_done[p];
      starts_before[p] = starts_seen[p];
    end
    drops_before = drops_used;

    // Levels well away from zero, so a marker read as zero current would show
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < NUM_PHASES; p++) level[p] = CUR_HI / 2 + int'($urandom_range(CUR_HI / 4));
      frames(10);
    end

    // Every start but the last one or two has finished its average
    for (int p = 0; p < NUM_PHASES; p++) begin
      int averaged, started;
      averaged = cycles_done[p] - cycles_before[p];
      started  = starts_seen[p] - starts_before[p];
      expect_true(started >= 25 && averaged >= started - 2, $sformatf(
                  "phase %0d averaged %0d of %0d cycles", p, averaged, started));
    end
    expect_true(drops_used - drops_before > 30 * NUM_PHASES, $sformatf(
                "only %0d drop markers inside sums", drops_used - drops_before));
    $display("avg_drops: %0d drop markers inside averaged sums", drops_used - drops_before);
  endtask

  // Phases dropped one by one while their samples go to noise, then added back
  task automatic t_avg_parked();
    cfg_t c;
    int   cycles_before[NUM_PHASES];
    budget = 100000;
    if (NUM_PHASES < 2) return;
    c = cfg.active;
    c.period = 11'd400;
    c.auto_phase = 1'b1;
    c.dwell = 8'd1;
    c.min_phases = 4'd1;
    c.drop_th = 14'd200;
    c.add_th = 14'd800;
    c.avg_shift = 3'd1;
    do_commit(c);
    park_current = 1'b1;
    noise = 4;
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 500;
    set_run(1'b1);
    frames(4);

    for (int p = 0; p < NUM_PHASES; p++) level[p] = 100;
    frames(NUM_PHASES + 3);
    expect_true(m_count == 1, $sformatf("low load left %0d phases", m_count));

    for (int p = 0; p < NUM_PHASES; p++) begin
      cycles_before[p] = cycles_done[p];
      level[p] = 900;
    end

    // A returning phase brings its parked average, so the next add waits for it to recover
    frames(6 * NUM_PHASES);
    expect_true(m_count == NUM_PHASES, $sformatf("high load gave %0d phases", m_count));
    for (int p = 0; p < NUM_PHASES; p++)
      expect_true(cycles_done[p] > cycles_before[p], $sformatf(
                  "phase %0d gave no average after it returned", p));

    // Without the void, the parked samples would have finished these sums
    expect_true(parked_voids >= NUM_PHASES - 1 && parked_finishes > 0, $sformatf(
                "%0d sums voided by parking, %0d would have finished", parked_voids, parked_finishes
                ));
    expect_true(parked_checks > 0, "no parked average was checked");
    $display("avg_parked: %0d sums voided, %0d of them finished by parked samples", parked_voids,
             parked_finishes);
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
      cycles_done[p] = 0;
      starts_seen[p] = 0;
      report_timer[p] = int'($urandom_range(report_every));
    end
    sat_seen = 0;
    balance_writes = 0;
    evals_done = 0;
    shed_drop_frames = 0;
    drops_used = 0;
    parked_voids = 0;
    parked_finishes = 0;
    parked_checks = 0;
    shed_events_seen = '0;
    do_reset(4);
    clocks(10);

    case (test_name)
      "ema":              t_ema();
      "ripple":           t_ripple();
      "mean":             t_mean();
      "balance":          t_balance();
      "add_drop":         t_add_drop();
      "balance_add_drop": t_balance_add_drop();
      "balance_drift":    t_balance_drift();
      "trunc_hold":       t_trunc_hold();
      "restart":          t_restart();
      "fast_add":         t_fast_add();
      "shed":             t_shed();
      "shed_sat":         t_shed_sat();
      "shed_drop":        t_shed_drop();
      "shed_clear":       t_shed_clear();
      "shed_mark":        t_shed_mark();
      "sat_restart":      t_sat_restart();
      "commit":           t_commit();
      "offsets":          t_offsets();
      "offset_move":      t_offset_move();
      "offset_commit":    t_offset_commit();
      "avg_move":         t_avg_move();
      "rejoin":           t_rejoin();
      "reset":            t_reset();
      "random":           t_random();
      "rand_init":        t_rand_init();
      "avg_drops":        t_avg_drops();
      "avg_parked":       t_avg_parked();
      default:            report_error($sformatf("unknown test %s", test_name));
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
