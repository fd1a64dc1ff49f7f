// fg_seq at one build: stimulus, reference model and the tests
module tb_seq_env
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

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [VREF_W-1:0] vref_code;
  logic pgood;

  fg_cfg_if #(.NUM_PHASES(NUM_PHASES)) cfg ();
  fg_stat_if #(.NUM_PHASES(NUM_PHASES)) stat ();
  fg_lane_if #(
      .NUM_LANES(NUM_LANES),
      .CUR_W(CUR_W)
  ) lane ();
  fg_loop_if loop ();
  fg_phase_if #(.NUM_PHASES(NUM_PHASES)) phases ();
  fg_seq_if seq ();

  fg_seq #(
      .NUM_PHASES  (NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .vref_code(vref_code),
      .pgood(pgood),
      .cfg(cfg.sink),
      .loop(loop.sink),
      .lane(lane.sink),
      .phases(phases.sink),
      .seq(seq.source),
      .stat(stat.seq)
  );

  initial begin
    wait (enable);
    forever #1 clk = ~clk;
  end

  // -------------------------------------------------------------------------
  // Test controls
  // -------------------------------------------------------------------------

  string  test_name;
  int     errors = 0;
  longint cycle = 0;
  longint budget = 200000;

  // Output voltage as an error-ADC code: err = vref - vout
  int     vout = 0;
  int     err_noise = 0;
  int     err_gap = 20;  // clocks between error samples
  bit     err_on = 1'b1;
  int     err_force = 0;  // samples left with err_value
  int     err_value = 0;
  int     err_timer = 0;
  bit     track = 1'b0;  // output follows the reference
  int     err_offset = 0;

  // Lane currents
  int     level                                                         [NUM_PHASES];
  int     cur_noise = 4;
  int     valid_pct = 90;
  int     on_pct = 50;
  int     blank_pct = 20;

  int     drop_pct = 0;
  bit     mask_random = 1'b0;

  bit     sat_req = 1'b0;
  int     sat_pct = 0;  // random saturation pulses, per mille per clock

  function automatic cfg_t default_cfg();
    cfg_t c;
    c               = '0;
    c.period        = 11'd450;
    c.phase_en      = '1;
    c.vref_target   = 12'd0;
    c.ss_interval   = 16'd64;
    c.dvfs_interval = 16'd64;
    c.ovp_th        = 8'd64;
    c.uvp_th        = 8'd64;
    c.vdeb          = 4'd4;
    c.ocp_limit     = 14'h1FFF;
    c.ocp_deb       = 4'd4;
    c.hiccup_time   = 16'd1024;
    c.retry_max     = 4'd3;
    c.pg_win        = 8'd16;
    c.pg_deb        = 8'd16;
    return c;
  endfunction

  // -------------------------------------------------------------------------
  // Driver: inputs for the coming clock, set at the falling edge
  // -------------------------------------------------------------------------

  function automatic int clamp(input int value, input int lo, input int hi);
    if (value > hi) return hi;
    if (value < lo) return lo;
    return value;
  endfunction

  always @(negedge clk) begin
    if (enable) begin
      cycle <= cycle + 1;

      loop.err_valid = 1'b0;
      loop.err = VERR_W'($urandom);
      if (err_on && rst_n) begin
        if (err_timer <= 0) begin
          int value;
          err_timer = err_gap;
          if (err_force > 0) begin
            value = err_value;
            err_force--;
          end else begin
            value = err_offset + int'($urandom_range(2 * err_noise)) - err_noise;
            if (!track) value = value + int'(vref_code) - vout;
          end
          loop.err_valid = 1'b1;
          loop.err = VERR_W'(clamp(value, -256, 255));
        end else begin
          err_timer--;
        end
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        int p;
        p = l * LANE_PHASES + int'(cycle % 4);
        lane.valid[l] = 1'b0;
        lane.drop[l] = 1'b0;
        lane.phase[l] = PHASE_IDX_W'(p);
        lane.tag[l] = tag_t'($urandom);
        lane.current[l] = CUR_W'($urandom);
        if (p < NUM_PHASES && rst_n && $urandom_range(99) < valid_pct) begin
          lane.valid[l] = 1'b1;
          lane.tag[l].on = $urandom_range(99) < on_pct;
          lane.tag[l].blanked = lane.tag[l].on && ($urandom_range(99) < blank_pct);
          lane.current[l] = CUR_W
              '(clamp(level[p] + int'($urandom_range(2 * cur_noise)) - cur_noise, CUR_LO, CUR_HI));
        end else if (p < NUM_PHASES && rst_n && $urandom_range(99) < drop_pct) begin
          lane.drop[l] = 1'b1;
          lane.current[l] = CUR_W'(level[p]);
        end
      end

      if (mask_random && $urandom_range(99) == 0) phases.mask = NUM_PHASES'($urandom);
      phases.sat_fault = sat_req || (rst_n && $urandom_range(999) < sat_pct);
      sat_req = 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Reference model
  // -------------------------------------------------------------------------

  seq_state_e m_state;
  kill_e      m_kill;
  bit m_run, m_restart, m_pgood;
  int m_vref, m_ramp, m_wait, m_retry;
  int m_ovp, m_uvp, m_pg;
  int                   m_ocp       [NUM_PHASES];
  bit [FAULT_KINDS-1:0] m_fault;
  int                   m_ocp_phase;
  int                   m_taper;
  bit m_brake, m_armed;
  int m_peak, m_quiet, m_age;

  // What the tests look at
  int fault_count     [FAULT_KINDS];
  int state_visits    [          8];
  int restarts;
  int pgood_rises;
  int brakes;
  int brake_releases;
  int brake_timeouts;
  int ends_by_time;
  int ends_by_current;
  int ends_by_stop;
  int m_discharge_age;

  function automatic int debounce(input int count);
    return (count == 0) ? 1 : count;
  endfunction

  function automatic bit ramp_state(input seq_state_e s);
    return s == SEQ_PREBIAS || s == SEQ_SOFT_START || s == SEQ_RUN;
  endfunction

  task automatic model_reset();
    m_state = SEQ_OFF;
    m_kill = KILL_NONE;
    m_run = 1'b0;
    m_restart = 1'b0;
    m_pgood = 1'b0;
    m_vref = 0;
    m_ramp = 0;
    m_wait = 0;
    m_retry = 0;
    m_ovp = 0;
    m_uvp = 0;
    m_pg = 0;
    for (int p = 0; p < NUM_PHASES; p++) m_ocp[p] = 0;
    m_fault = '0;
    m_ocp_phase = 0;
    m_taper = 0;
    m_brake = 1'b0;
    m_armed = 1'b0;
    m_quiet = 0;
    m_age = 0;
    m_discharge_age = 0;
  endtask

  // Taper exponent of a distance from the target, in codes
  function automatic int taper_of(input int distance);
    if (distance <= 16) return 4;
    if (distance <= 32) return 3;
    if (distance <= 64) return 2;
    if (distance <= 128) return 1;
    return 0;
  endfunction

  function automatic void report_error(input string text);
    errors++;
    if (errors <= 10) $display("[%0t] %s: %s", $time, test_name, text);
  endfunction

  task automatic check_outputs();
    if (seq.state !== m_state)
      report_error($sformatf("state %0d expected %0d", seq.state, m_state));
    if (seq.kill !== m_kill) report_error($sformatf("kill %0d expected %0d", seq.kill, m_kill));
    if (seq.run !== m_run) report_error($sformatf("run %0d expected %0d", seq.run, m_run));
    if (seq.restart !== m_restart)
      report_error($sformatf("restart %0d expected %0d", seq.restart, m_restart));
    if (seq.vref !== VREF_W'(m_vref) || vref_code !== VREF_W'(m_vref))
      report_error($sformatf("vref %0d expected %0d", vref_code, m_vref));
    if (pgood !== m_pgood || stat.pgood !== m_pgood)
      report_error($sformatf("pgood %0d expected %0d", pgood, m_pgood));
    if (stat.fault !== m_fault)
      report_error($sformatf("fault %b expected %b", stat.fault, m_fault));
    if (stat.retry_count !== RETRY_W'(m_retry))
      report_error($sformatf("retries %0d expected %0d", stat.retry_count, m_retry));
    if (m_fault[FAULT_OCP] && stat.ocp_phase !== PHASE_IDX_W'(m_ocp_phase))
      report_error($sformatf("ocp phase %0d expected %0d", stat.ocp_phase, m_ocp_phase));
    if (stat.brake !== m_brake)
      report_error($sformatf("brake %0d expected %0d", stat.brake, m_brake));
  endtask

  task automatic model_step();
    cfg_t c;
    bit en, protect, in_run, err_valid, ovp_hit, uvp_hit, in_window, start_ok, wait_done;
    bit release_hit, brake_next, end_by_time, end_by_current, was_stopped;
    int taper_next, prebias_top, aim;
    bit [FAULT_KINDS-1:0] faults;
    bit ocp_trip[NUM_PHASES];
    bit ocp_seen[NUM_PHASES];
    bit ocp_over[NUM_PHASES];
    int err, first_ocp;
    seq_state_e next;

    c = cfg.active;
    en = cfg.enable;
    protect = (m_state == SEQ_SOFT_START) || (m_state == SEQ_RUN);
    in_run = m_state == SEQ_RUN;
    err_valid = loop.err_valid;
    err = int'($signed(loop.err));
    ovp_hit = err <= -int'(c.ovp_th);
    uvp_hit = err >= int'(c.uvp_th);
    in_window = (err <= int'(c.pg_win)) && (err >= -int'(c.pg_win));

    // Faults of this clock
    faults = '0;
    faults[FAULT_OVP] = protect && err_valid && ovp_hit && (m_ovp + 1 >= debounce(int'(c.vdeb)));
    faults[FAULT_UVP] = in_run && err_valid && uvp_hit && (m_uvp + 1 >= debounce(int'(c.vdeb)));
    first_ocp = -1;
    for (int p = 0; p < NUM_PHASES; p++) begin
      int l;
      l = p / LANE_PHASES;
      ocp_seen[p] = lane.valid[l] && int'(lane.phase[l]) == p && lane.tag[l].on && !lane.tag[l].blanked;
      ocp_over[p] = int'($signed(lane.current[l])) >= int'($signed(c.ocp_limit));
      ocp_trip[p] = protect && ocp_seen[p] && ocp_over[p] &&
          (m_ocp[p] + 1 >= debounce(int'(c.ocp_deb)));
      if (ocp_trip[p] && first_ocp < 0) first_ocp = p;
    end
    faults[FAULT_OCP] = first_ocp >= 0;
    faults[FAULT_SAT] = protect && phases.sat_fault;

    // Pre-bias climbs to its own top, past the target with PRE_TRACK
    prebias_top = int'(c.vref_target);
    if (c.pre_track) prebias_top = clamp(int'(c.vref_target) + 4 * int'(c.ovp_th), 0, 4095);
    aim = (m_state == SEQ_PREBIAS) ? prebias_top : int'(c.vref_target);

    // Next state
    start_ok = (m_vref == prebias_top) || (err_valid && err >= 0);
    wait_done = m_wait + 1 >= int'(c.hiccup_time) * 256;
    next = m_state;
    if (!en) next = SEQ_OFF;
    else begin
      case (m_state)
        SEQ_OFF: next = SEQ_PREBIAS;
        SEQ_PREBIAS: if (start_ok) next = SEQ_SOFT_START;
        SEQ_SOFT_START, SEQ_RUN: begin
          if (faults != '0) next = (m_retry < int'(c.retry_max)) ? SEQ_FAULT_WAIT : SEQ_LATCHED;
          else if (m_vref == int'(c.vref_target)) next = SEQ_RUN;
        end
        SEQ_FAULT_WAIT: if (wait_done) next = SEQ_PREBIAS;
        default: next = m_state;
      endcase
    end

    // Debounce runs
    if (!protect) m_ovp = 0;
    else if (err_valid) m_ovp = ovp_hit ? ((m_ovp < 15) ? m_ovp + 1 : 15) : 0;
    if (!in_run) m_uvp = 0;
    else if (err_valid) m_uvp = uvp_hit ? ((m_uvp < 15) ? m_uvp + 1 : 15) : 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!protect) m_ocp[p] = 0;
      else if (ocp_seen[p]) m_ocp[p] = ocp_over[p] ? ((m_ocp[p] < 15) ? m_ocp[p] + 1 : 15) : 0;
    end

    // Release brake: armed by a sample inside the pgood window in run, engaged
    // by a later one at or below the threshold, released two codes past the
    // lowest error; the releasing sample was taken while engaged and arms nothing
    release_hit = (c.release_th != 0) && (err <= -int'(c.release_th));
    brake_next  = m_brake;
    if (next != SEQ_RUN) brake_next = 1'b0;
    else if (m_brake)
      brake_next = !((!err_valid && m_quiet == 31) || m_age == 2047 || (err_valid && err >= m_peak + 2));
    else if (err_valid) brake_next = m_armed && release_hit;
    if (brake_next && !m_brake) brakes++;
    if (!brake_next && m_brake && next == SEQ_RUN) brake_releases++;
    if (m_brake && !brake_next && next == SEQ_RUN && !(err_valid && err >= m_peak + 2))
      brake_timeouts++;
    if (next != SEQ_RUN || brake_next) m_armed = 1'b0;
    else if (err_valid && in_run && in_window && !m_brake) m_armed = 1'b1;
    if (!m_brake) begin
      m_quiet = 0;
      m_age   = 0;
    end else begin
      m_quiet = err_valid ? 0 : m_quiet + 1;
      m_age++;
    end
    if (err_valid && (!m_brake || err < m_peak)) m_peak = err;

    // End of an OVP discharge: a current sample of an active phase at or below NEG_LIMIT, or
    // 512 clocks after the clock in which the fault acted
    was_stopped = m_state == SEQ_FAULT_WAIT || m_state == SEQ_LATCHED;
    end_by_time = was_stopped && m_kill == KILL_LS_TIME && m_discharge_age >= 512;
    end_by_current = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      int l;
      l = p / LANE_PHASES;
      if (lane.valid[l] && !lane.drop[l] && int'(lane.phase[l]) == p && phases.mask[p] &&
          int'($signed(
              lane.current[l]
          )) <= int'($signed(
              c.neg_limit
          )))
        end_by_current = 1'b1;
    end

    // Kill, retries and hiccup timer
    if (next != SEQ_FAULT_WAIT && next != SEQ_LATCHED) begin
      if (was_stopped && m_kill == KILL_LS_TIME) begin
        m_kill = KILL_LS_OFF;
        ends_by_stop++;
      end else begin
        m_kill = brake_next ? KILL_LS_TIME : KILL_NONE;
      end
    end else if (!was_stopped) begin
      m_kill = faults[FAULT_OVP] ? KILL_LS_TIME : KILL_LS_OFF;
      m_discharge_age = 0;
    end else if (m_kill == KILL_LS_TIME && (end_by_time || end_by_current)) begin
      m_kill = KILL_LS_OFF;
      if (end_by_time) ends_by_time++;
      if (end_by_current) ends_by_current++;
    end
    m_discharge_age++;
    m_brake = brake_next;
    if (next == SEQ_OFF) m_retry = 0;
    else if (next == SEQ_FAULT_WAIT && m_state != SEQ_FAULT_WAIT) m_retry++;
    m_wait  = (m_state == SEQ_FAULT_WAIT) ? m_wait + 1 : 0;
    m_fault = en ? faults : '0;
    if (en && first_ocp >= 0) m_ocp_phase = first_ocp;
    for (int k = 0; k < FAULT_KINDS; k++) fault_count[k] += int'(m_fault[k]);

    // Reference ramp, with the taper of the previous clock
    begin
      int distance;
      distance = int'(c.vref_target) - m_vref;
      if (distance < 0) distance = -distance;
      taper_next = c.ss_taper ? taper_of(distance) : 0;
    end
    if (!(ramp_state(m_state) && ramp_state(next))) begin
      m_vref = 0;
      m_ramp = 0;
    end else if (m_vref == aim) begin
      m_ramp = 0;
    end else begin
      int interval;
      if (in_run) interval = int'(c.dvfs_interval);
      else if (m_state == SEQ_SOFT_START) interval = int'(c.ss_interval) << m_taper;
      else interval = int'(c.ss_interval);
      if (m_ramp + 1 >= interval) begin
        m_ramp = 0;
        m_vref = (m_vref < aim) ? m_vref + 1 : m_vref - 1;
      end else begin
        m_ramp++;
      end
    end

    // Power good
    if (!in_run || next != SEQ_RUN) begin
      m_pg = 0;
      m_pgood = 1'b0;
    end else if (err_valid) begin
      if (!in_window) begin
        m_pg = 0;
        m_pgood = 1'b0;
      end else begin
        if (m_pg + 1 >= int'(c.pg_deb) && !m_pgood) begin
          m_pgood = 1'b1;
          pgood_rises++;
        end
        m_pg = (m_pg < 255) ? m_pg + 1 : 255;
      end
    end

    m_taper   = taper_next;
    m_restart = (next == SEQ_PREBIAS) && (m_state != SEQ_PREBIAS);
    if (m_restart) restarts++;
    m_run = (next == SEQ_SOFT_START) || (next == SEQ_RUN);
    if (next != m_state) state_visits[int'(next)]++;
    m_state = next;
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
  // Helpers
  // -------------------------------------------------------------------------

  task automatic clocks(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_state(input seq_state_e s, input int limit);
    int n;
    n = 0;
    while (m_state != s && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (m_state != s) report_error($sformatf("state %0d not reached, still %0d", s, m_state));
  endtask

  task automatic expect_true(input bit condition, input string text);
    if (!condition) report_error(text);
  endtask

  task automatic set_cfg(input cfg_t c);
    @(negedge clk);
    cfg.active = c;
  endtask

  // Start up to run at a target with the output tracking the reference
  task automatic start_up(input int target);
    cfg_t c;
    c = cfg.active;
    c.vref_target = 12'(target);
    set_cfg(c);
    vout = 0;
    cfg.enable = 1'b1;
    wait_state(SEQ_RUN, 20 * (target + 512) * (int'(c.ss_interval) + 1) + 100);
  endtask

  task automatic do_reset(input int length);
    rst_n = 1'b0;
    clocks(length);
    rst_n = 1'b1;
  endtask

  // -------------------------------------------------------------------------
  // Tests
  // -------------------------------------------------------------------------

  task automatic t_transitions();
    cfg_t c;
    budget = 120000;
    c = cfg.active;
    c.ss_interval = 16'd3;
    c.hiccup_time = 16'd2;
    c.retry_max = 4'd1;
    set_cfg(c);
    err_on = 1'b0;
    // OFF to pre-bias to soft start by the ramp, then run
    start_up(40);
    expect_true(state_visits[SEQ_PREBIAS] == 1 && state_visits[SEQ_SOFT_START] == 1, "start path");
    // Run to fault wait by OVP, back through pre-bias
    err_on = 1'b1;
    err_force = 4;
    err_value = -100;
    wait_state(SEQ_FAULT_WAIT, 200);
    expect_true(seq.kill == KILL_LS_TIME || m_kill == KILL_LS_TIME, "OVP kill kind");
    err_on = 1'b0;
    wait_state(SEQ_PREBIAS, 600);
    wait_state(SEQ_RUN, 1000);
    // Second fault latches
    err_on = 1'b1;
    err_force = 4;
    err_value = 100;
    wait_state(SEQ_LATCHED, 200);
    expect_true(m_kill == KILL_LS_OFF, "UVP kill kind");
    clocks(300);
    expect_true(m_state == SEQ_LATCHED, "latched did not hold");
    cfg.enable = 1'b0;
    wait_state(SEQ_OFF, 3);
    expect_true(m_retry == 0, "retries not reset in OFF");
    // Pre-bias left by a non-negative error sample
    err_on = 1'b1;
    err_force = 0;
    vout = 0;
    err_gap = 30;
    cfg.enable = 1'b1;
    wait_state(SEQ_SOFT_START, 100);
    expect_true(m_vref < 40, "soft start came from the ramp, not the sample");
    // EN cleared in soft start, run, pre-bias and fault wait
    cfg.enable = 1'b0;
    wait_state(SEQ_OFF, 3);
    vout = 500;
    cfg.enable = 1'b1;
    wait_state(SEQ_PREBIAS, 3);
    clocks(20);
    cfg.enable = 1'b0;
    wait_state(SEQ_OFF, 3);
    vout   = 0;
    err_on = 1'b0;
    start_up(40);
    cfg.enable = 1'b0;
    wait_state(SEQ_OFF, 3);
    cfg.enable = 1'b1;
    wait_state(SEQ_RUN, 1000);
    sat_req = 1'b1;
    wait_state(SEQ_FAULT_WAIT, 5);
    clocks(100);
    cfg.enable = 1'b0;
    wait_state(SEQ_OFF, 3);
    for (int s = 1; s <= 5; s++)
      expect_true(state_visits[s] > 0, $sformatf("state %0d never visited", s));
  endtask

  task automatic t_prebias();
    cfg_t c;
    budget = 200000;
    c = cfg.active;
    c.ss_interval = 16'd8;
    c.ovp_th = 8'd20;
    c.vdeb = 4'd1;
    set_cfg(c);
    for (int round = 0; round < 4; round++) begin
      int charge;
      charge = 200 + 150 * round;
      c.vref_target = 12'(charge + 300);
      set_cfg(c);
      vout = charge;
      err_noise = 1;
      err_gap = 17;
      cfg.enable = 1'b1;
      wait_state(SEQ_SOFT_START, 20 * (charge + 300) * 9);
      expect_true(m_vref >= charge - 3 && m_vref <= charge + 3, $sformatf(
                  "soft start at reference %0d for a charge of %0d", m_vref, charge));
      track = 1'b1;
      wait_state(SEQ_RUN, 20000);
      expect_true(fault_count[FAULT_OVP] == 0, "OVP during a precharged start");
      cfg.enable = 1'b0;
      track = 1'b0;
      clocks(5);
    end
  endtask

  task automatic t_faults();
    cfg_t c;
    budget = 600000;
    c = cfg.active;
    c.ss_interval = 16'd4;
    c.hiccup_time = 16'd1;
    c.retry_max = 4'd15;
    c.vdeb = 4'd2;
    c.ocp_deb = 4'd3;
    c.ocp_limit = 14'(CUR_HI / 2);
    c.vref_target = 12'd200;
    set_cfg(c);
    err_gap = 16;
    track   = 1'b1;
    for (int round = 0; round < 40; round++) begin
      int kind;
      kind = int'($urandom_range(3));
      for (int p = 0; p < NUM_PHASES; p++) level[p] = CUR_HI / 4;
      err_offset = 0;
      err_noise  = 2;
      cfg.enable = 1'b1;
      if ($urandom_range(1) && m_state != SEQ_RUN) wait_state(SEQ_SOFT_START, 5000);
      else wait_state(SEQ_RUN, 5000);
      clocks(int'($urandom_range(200)));
      case (kind)
        0: err_offset = -300;
        1: err_offset = 300;
        2: level[$urandom_range(NUM_PHASES-1)] = CUR_HI;
        default: sat_req = 1'b1;
      endcase
      if (round % 5 == 4) begin
        level[0] = CUR_HI;
        err_offset = -300;
        sat_req = 1'b1;
      end
      clocks(300);
      err_offset = 0;
      for (int p = 0; p < NUM_PHASES; p++) level[p] = CUR_HI / 4;
      if (round % 8 == 7) begin
        cfg.enable = 1'b0;
        clocks(3);
      end
      clocks(int'($urandom_range(300)));
    end
    for (int k = 0; k < FAULT_KINDS; k++)
      expect_true(fault_count[k] > 0, $sformatf("fault kind %0d never raised", k));
  endtask

  task automatic t_debounce();
    cfg_t c;
    budget = 400000;
    c = cfg.active;
    c.ss_interval = 16'd2;
    c.hiccup_time = 16'd0;
    c.retry_max = 4'd15;
    c.ocp_limit = 14'(CUR_HI / 2);
    set_cfg(c);
    err_gap = 16;
    for (int round = 0; round < 48; round++) begin
      c.vdeb = 4'($urandom_range(0, 6));
      c.ocp_deb = 4'($urandom_range(0, 6));
      c.ovp_th = 8'($urandom_range(1, 40));
      c.uvp_th = 8'($urandom_range(1, 40));
      set_cfg(c);
      for (int p = 0; p < NUM_PHASES; p++) level[p] = CUR_HI / 2 + int'($urandom_range(6)) - 4;
      cur_noise = 3;
      on_pct = int'($urandom_range(20, 90));
      blank_pct = int'($urandom_range(0, 60));
      track = 1'b1;
      err_offset = int'($urandom_range(0, 60)) - 30;
      err_noise = int'($urandom_range(0, 45));
      cfg.enable = 1'b1;
      clocks(int'($urandom_range(200, 2000)));
      if (round % 6 == 5) begin
        cfg.enable = 1'b0;
        clocks(2);
      end
    end
  endtask

  task automatic t_hiccup();
    cfg_t c;
    budget = 600000;
    c = cfg.active;
    c.ss_interval = 16'd1;
    c.vdeb = 4'd1;
    set_cfg(c);
    err_gap = 16;
    for (int round = 0; round < 6; round++) begin
      int start;
      int length;
      c.hiccup_time = 16'(round % 3);
      c.retry_max   = 4'(round);
      set_cfg(c);
      vout = 0;
      cfg.enable = 1'b1;
      for (int attempt = 0; attempt <= round; attempt++) begin
        wait_state(SEQ_RUN, 5000);
        vout = 300;
        wait_state((attempt < round) ? SEQ_FAULT_WAIT : SEQ_LATCHED, 200);
        expect_true(m_retry == ((attempt < round) ? attempt + 1 : round), "retry count");
        vout = 0;
        if (attempt < round) begin
          start = int'(cycle);
          wait_state(SEQ_PREBIAS, 1000);
          length = int'(cycle) - start;
          expect_true(length == ((c.hiccup_time == 0) ? 1 : 256 * int'(c.hiccup_time)), $sformatf(
                      "fault wait of %0d clocks", length));
        end
      end
      clocks(500);
      expect_true(m_state == SEQ_LATCHED, "not latched after the retries");
      cfg.enable = 1'b0;
      clocks(3);
    end
  endtask

  task automatic t_dvfs();
    cfg_t c;
    budget = 400000;
    c = cfg.active;
    c.ss_interval = 16'd2;
    c.ovp_th = 8'd255;
    c.uvp_th = 8'd255;
    set_cfg(c);
    err_on = 1'b0;
    start_up(100);
    for (int round = 0; round < 12; round++) begin
      int target;
      int start;
      target = (round % 2) ? int'($urandom_range(0, 300)) : int'($urandom_range(300, 800));
      if (round == 4) target = 4095;
      c.dvfs_interval = (round < 2 || round == 4) ? 16'(round % 2) : 16'($urandom_range(2, 12));
      c.vref_target   = 12'(target);
      set_cfg(c);
      start = int'(cycle);
      while (m_vref != target) @(negedge clk);
      expect_true(m_state == SEQ_RUN, "left run during a ramp");
      clocks(int'($urandom_range(100)));
    end
    // Target moved back while ramping
    c.dvfs_interval = 16'd5;
    c.vref_target   = 12'd1000;
    set_cfg(c);
    clocks(200);
    c.vref_target = 12'd100;
    set_cfg(c);
    while (m_vref != 100) @(negedge clk);
  endtask

  task automatic t_pgood();
    cfg_t c;
    budget = 300000;
    c = cfg.active;
    c.ss_interval = 16'd2;
    c.ovp_th = 8'd200;
    c.uvp_th = 8'd200;
    set_cfg(c);
    err_gap = 16;
    for (int round = 0; round < 16; round++) begin
      c.pg_win = 8'($urandom_range(0, 30));
      c.pg_deb = (round < 2) ? 8'(round) : 8'($urandom_range(2, 30));
      set_cfg(c);
      err_noise = int'($urandom_range(0, 40));
      track = 1'b1;
      start_up(50 + round);
      clocks(int'($urandom_range(500, 3000)));
      if (round % 4 == 3) begin
        err_offset = -150;
        clocks(400);
        err_offset = 0;
      end
      cfg.enable = 1'b0;
      clocks(3);
    end
    expect_true(pgood_rises > 0, "pgood never rose");
  endtask

  // More in-window samples than the 8-bit run count holds
  task automatic t_pgood_hold();
    cfg_t c;
    budget = 60000;
    c = cfg.active;
    c.ss_interval = 16'd2;
    c.ovp_th = 8'd200;
    c.uvp_th = 8'd200;
    c.pg_win = 8'd30;
    c.pg_deb = 8'd5;
    set_cfg(c);
    err_gap = 16;
    err_noise = 10;
    track = 1'b1;
    start_up(50);
    clocks(300 * 17);
    expect_true(pgood_rises == 1 && pgood === 1'b1, "pgood did not hold over 300 samples");
    err_offset = -100;
    clocks(40);
    expect_true(pgood === 1'b0, "pgood held outside the window");
    err_offset = 0;
    cfg.enable = 1'b0;
    clocks(3);
  endtask

  task automatic t_reset();
    cfg_t c;
    budget = 300000;
    c = cfg.active;
    c.ss_interval = 16'd3;
    c.hiccup_time = 16'd1;
    c.ocp_limit = 14'(CUR_HI / 2);
    set_cfg(c);
    err_noise = 30;
    err_gap = 16;
    track = 1'b1;
    for (int round = 0; round < 10; round++) begin
      for (int p = 0; p < NUM_PHASES; p++) level[p] = CUR_HI / 2 + int'($urandom_range(6)) - 4;
      sat_pct = 1;
      cfg.enable = 1'b1;
      clocks(int'($urandom_range(10, 3000)));
      do_reset(int'($urandom_range(1, 5)));
      expect_true(seq.state == SEQ_OFF && vref_code == '0 && !pgood && seq.kill == KILL_NONE,
                  "reset values");
      clocks(int'($urandom_range(1, 50)));
    end
  endtask

  // One error sample of the given value, then a few clocks
  task automatic send_error(input int value);
    err_value = value;
    err_force = 1;
    while (err_force > 0) @(negedge clk);
    clocks(2);
  endtask

  // Brake engaged by a crossing, held to the turn, never by an output that
  // enters run above the threshold, and handed over to faults and stops
  task automatic t_brake();
    cfg_t c;
    int   engaged;
    budget = 200000;
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 50;
    c = cfg.active;
    c.ss_interval = 16'd2;
    c.release_th = 8'd20;
    c.ovp_th = 8'd60;
    c.vdeb = 4'd2;
    c.hiccup_time = 16'd1;
    c.retry_max = 4'd8;
    set_cfg(c);
    err_gap = 16;
    err_noise = 0;
    track = 1'b1;
    start_up(200);

    // Crossing, deeper, turn by two
    send_error(-5);
    send_error(-20);
    expect_true(seq.kill == KILL_LS_TIME && m_brake, "brake not engaged at the threshold");
    send_error(-30);
    send_error(-35);
    send_error(-34);
    expect_true(m_brake, "brake released one code past the peak");
    send_error(-33);
    expect_true(!m_brake && seq.kill == KILL_NONE, "brake held two codes past the peak");
    // Below the threshold after a release: not armed again until above it
    send_error(-40);
    expect_true(!m_brake, "brake engaged without a crossing");
    send_error(-10);
    send_error(-21);
    expect_true(m_brake, "brake not engaged after re-arming");
    send_error(0);
    expect_true(!m_brake, "brake held after the error came back");

    // A release inside the pgood window leaves the brake disarmed, as on a slow ramp
    // down that keeps the error near the threshold
    send_error(-2);
    send_error(-21);
    expect_true(m_brake, "brake not engaged before the release in the window");
    send_error(-16);
    expect_true(!m_brake, "brake held past the turn in the window");
    send_error(-21);
    expect_true(!m_brake && seq.kill == KILL_NONE, "brake armed by its own releasing sample");
    send_error(-21);
    expect_true(!m_brake, "brake engaged without a sample in the window");

    // OVP while braked takes the kill over
    send_error(-1);
    send_error(-25);
    engaged = brakes;
    send_error(-60);
    send_error(-62);
    expect_true(m_state == SEQ_FAULT_WAIT && m_kill == KILL_LS_TIME && !m_brake,
                "OVP did not take over from the brake");
    wait_state(SEQ_RUN, 20000);

    // An output above the threshold at run does not brake
    cfg.enable = 1'b0;
    clocks(3);
    err_offset = -30;
    start_up(200);
    clocks(200);
    expect_true(!m_brake && m_state == SEQ_RUN,
                "brake engaged on entering run above the threshold");
    err_offset = 0;

    // EN low while braked
    send_error(-5);
    send_error(-22);
    expect_true(m_brake, "brake not engaged before the stop");
    cfg.enable = 1'b0;
    clocks(3);
    expect_true(!m_brake && seq.kill == KILL_NONE, "brake held after EN fell");

    // Error samples stop while braked, then a brake that never turns
    c.ovp_th = 8'd200;
    set_cfg(c);
    start_up(200);
    send_error(-5);
    send_error(-24);
    expect_true(m_brake, "brake not engaged before the gap");
    err_on = 1'b0;
    clocks(40);
    expect_true(!m_brake && seq.kill == KILL_NONE, "brake held through a gap in the samples");
    err_on = 1'b1;
    send_error(-24);
    expect_true(!m_brake, "brake engaged after a gap without re-arming");
    send_error(-3);
    send_error(-24);
    expect_true(m_brake, "brake not engaged for the long hold");
    for (int k = 0; k < 140 && m_brake; k++) send_error(-24 - k % 2);
    expect_true(!m_brake && brake_timeouts >= 2, "brake held past its longest hold");
    send_error(0);

    // Zero threshold never brakes
    c.release_th = 8'd0;
    set_cfg(c);
    start_up(200);
    send_error(-5);
    send_error(-50);
    expect_true(!m_brake, "brake with RELEASE_TH zero");
    expect_true(brakes >= 4 && brake_releases >= 2, "brake cases not reached");
  endtask

  // The taper adds exactly 512 intervals to a soft start of more than 128 codes
  task automatic t_taper();
    cfg_t c;
    longint plain, tapered, begin_clock;
    budget = 200000;
    err_gap = 16;
    track = 1'b1;
    c = cfg.active;
    c.ss_interval = 16'd5;
    set_cfg(c);
    begin_clock = cycle;
    start_up(300);
    plain = cycle - begin_clock;
    cfg.enable = 1'b0;
    clocks(3);
    c.ss_taper = 1'b1;
    set_cfg(c);
    begin_clock = cycle;
    start_up(300);
    tapered = cycle - begin_clock;
    expect_true(tapered - plain == 512 * 5, $sformatf(
                "taper added %0d clocks, expected %0d", tapered - plain, 512 * 5));
    // Down from above the target, and short ramps inside the taper
    c.dvfs_interval = 16'd1;
    c.vref_target   = 12'd600;
    set_cfg(c);
    clocks(400);
    cfg.enable = 1'b0;
    clocks(3);
    for (int round = 0; round < 6; round++) begin
      c.vref_target = 12'($urandom_range(1, 140));
      c.ss_interval = 16'($urandom_range(0, 3));
      set_cfg(c);
      start_up(int'(c.vref_target));
      cfg.enable = 1'b0;
      clocks(3);
    end
  endtask

  // Pre-bias follows an output above the target, and soft start ramps it down
  task automatic t_pretrack();
    cfg_t c;
    int   highest;
    budget = 200000;
    c = cfg.active;
    c.ss_interval = 16'd2;
    c.ovp_th = 8'd30;
    c.pre_track = 1'b1;
    c.ss_taper = 1'b1;
    c.retry_max = 4'd0;
    set_cfg(c);
    err_gap = 16;
    for (int round = 0; round < 3; round++) begin
      // Above the target, below the top, and above the top
      c.vref_target = 12'd300;
      set_cfg(c);
      track = 1'b0;
      cfg.enable = 1'b1;
      vout = (round == 2) ? 300 + 4 * 30 + 50 : 300 + 40 + 20 * round;
      highest = 0;
      while (m_state != SEQ_RUN && m_state != SEQ_LATCHED && cycle < budget) begin
        @(negedge clk);
        if (m_vref > highest) highest = m_vref;
        if (m_state == SEQ_SOFT_START && round < 2) vout = m_vref;
      end
      if (round < 2) begin
        expect_true(m_state == SEQ_RUN && highest >= 340 + 20 * round, $sformatf(
                    "pre-bias stopped at %0d below the output", highest));
      end else begin
        expect_true(m_state == SEQ_LATCHED && fault_count[FAULT_OVP] > 0 && highest == 420,
                    $sformatf("top %0d or no OVP above the top", highest));
      end
      cfg.enable = 1'b0;
      clocks(3);
    end

    // A target whose top would pass the last DAC code stops at 4095
    c.vref_target = 12'd4050;
    c.ss_taper = 1'b0;
    set_cfg(c);
    vout = 4080;
    cfg.enable = 1'b1;
    highest = 0;
    while (m_state != SEQ_RUN && cycle < budget) begin
      @(negedge clk);
      if (m_vref > highest) highest = m_vref;
      if (m_state == SEQ_SOFT_START) vout = m_vref;
    end
    expect_true(m_state == SEQ_RUN && highest >= 4080, $sformatf(
                "pre-bias near the last code stopped at %0d", highest));
    cfg.enable = 1'b0;
    clocks(3);
  endtask

  task automatic t_random_rounds(input int rounds);
    cfg_t c;
    for (int round = 0; round < rounds; round++) begin
      c = cfg.active;
      c.vref_target = 12'($urandom_range(0, 400));
      c.ss_interval = 16'($urandom_range(0, 6));
      c.dvfs_interval = 16'($urandom_range(0, 6));
      c.ovp_th = 8'($urandom_range(0, 80));
      c.uvp_th = 8'($urandom_range(0, 80));
      c.vdeb = 4'($urandom);
      c.ocp_limit = 14'($urandom_range(0, CUR_HI));
      c.ocp_deb = 4'($urandom);
      c.hiccup_time = 16'($urandom_range(0, 2));
      c.retry_max = 4'($urandom);
      c.pg_win = 8'($urandom_range(0, 60));
      c.pg_deb = 8'($urandom_range(0, 20));
      c.release_th = ($urandom_range(3) == 0) ? 8'd0 : 8'($urandom_range(1, 60));
      c.ss_taper = 1'($urandom);
      c.pre_track = 1'($urandom);
      c.neg_limit = 14'(int'($urandom_range(0, 2 * CUR_HI)) - CUR_HI);
      set_cfg(c);
      for (int p = 0; p < NUM_PHASES; p++) begin
        level[p] = ($urandom_range(3) == 0) ? -int'($urandom_range(0, CUR_HI)) :
            int'($urandom_range(0, CUR_HI));
      end
      drop_pct = int'($urandom_range(0, 10));
      mask_random = 1'($urandom);
      if (!mask_random) phases.mask = '1;
      vout = int'($urandom_range(0, 400));
      track = 1'($urandom);
      err_offset = int'($urandom_range(0, 40)) - 20;
      err_noise = int'($urandom_range(0, 60));
      err_gap = int'($urandom_range(0, 30));
      sat_pct = int'($urandom_range(0, 2));
      cfg.enable = $urandom_range(7) != 0;
      clocks(int'($urandom_range(50, 3000)));
    end
  endtask

  task automatic t_random();
    budget = 400000;
    t_random_rounds(100);
    expect_true(fault_count[FAULT_OVP] + fault_count[FAULT_UVP] + fault_count[FAULT_OCP] > 0,
                "no fault raised");
    expect_true(ends_by_time + ends_by_current + ends_by_stop > 0, "no OVP discharge ended");
  endtask

  // Force an OVP from run and wait for the discharge
  task automatic ovp_from_run(input seq_state_e stop);
    track = 1'b1;
    err_offset = 0;
    err_noise = 0;
    err_force = 2;
    err_value = -100;
    wait_state(stop, 200);
    expect_true(m_kill == KILL_LS_TIME, "OVP did not start a discharge");
    vout  = 1000;
    track = 1'b0;
  endtask

  // The OVP discharge ends on a current sample of an active phase at NEG_LIMIT, after 512
  // clocks, or with the stop, and never on an error sample
  task automatic t_discharge();
    cfg_t c;
    int   first_phase;
    int   held;
    budget = 400000;
    err_gap = 16;
    first_phase = NUM_PHASES - 1;
    c = cfg.active;
    c.ss_interval = 16'd1;
    c.vdeb = 4'd2;
    c.hiccup_time = 16'd4;
    c.retry_max = 4'd2;
    c.neg_limit = 14'(-100);
    c.vref_target = 12'd300;
    set_cfg(c);
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 50;

    // Error samples at and below the target hold it, the time bound ends it
    track = 1'b1;
    start_up(300);
    ovp_from_run(SEQ_FAULT_WAIT);
    track = 1'b0;
    vout  = 0;
    held  = 0;
    while (m_kill == KILL_LS_TIME && held < 600) begin
      clocks(1);
      held++;
    end
    expect_true(held >= 500 && ends_by_time == 1 && ends_by_current == 0, $sformatf(
                "discharge of %0d clocks not ended by time", held));
    cfg.enable = 1'b0;
    clocks(3);

    // Not ended, it is cut on the edge that leaves FAULT_WAIT, with and without a wait
    for (int wait_units = 0; wait_units < 2; wait_units++) begin
      c.hiccup_time = 16'(wait_units);
      set_cfg(c);
      track = 1'b1;
      start_up(300);
      ovp_from_run(SEQ_FAULT_WAIT);
      wait_state(SEQ_PREBIAS, 300);
      expect_true(m_kill == KILL_LS_OFF && ends_by_stop == wait_units + 1,
                  "discharge not cut at the restart");
      clocks(1);
      expect_true(m_kill == KILL_NONE, "kill held into pre-bias");
      cfg.enable = 1'b0;
      clocks(3);
    end
    c.hiccup_time = 16'd4;
    set_cfg(c);

    // Clearing EN cuts it the same way
    track = 1'b1;
    start_up(300);
    ovp_from_run(SEQ_FAULT_WAIT);
    clocks(50);
    cfg.enable = 1'b0;
    clocks(1);
    expect_true(m_state == SEQ_OFF && m_kill == KILL_LS_OFF && ends_by_stop == 3,
                "discharge not cut in OFF");
    clocks(3);

    // Current samples: out of the mask and drop markers do not count, an active phase does
    track = 1'b1;
    start_up(300);
    ovp_from_run(SEQ_FAULT_WAIT);
    track = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) level[p] = -300;
    valid_pct = 0;
    drop_pct  = 100;
    clocks(100);
    expect_true(m_kill == KILL_LS_TIME && ends_by_current == 0, "ended by a drop marker");
    valid_pct = 90;
    drop_pct = 0;
    phases.mask = '0;
    clocks(100);
    expect_true(m_kill == KILL_LS_TIME && ends_by_current == 0, "ended by an inactive phase");
    phases.mask[first_phase] = 1'b1;
    clocks(20);
    expect_true(m_kill == KILL_LS_OFF && ends_by_current == 1, "held past NEG_LIMIT");
    phases.mask = '1;
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 50;
    cfg.enable = 1'b0;
    clocks(3);

    // The limit is signed and inclusive
    c.neg_limit = 14'(40);
    set_cfg(c);
    track = 1'b1;
    start_up(300);
    ovp_from_run(SEQ_FAULT_WAIT);
    track = 1'b0;
    cur_noise = 0;
    level[0] = 41;
    clocks(100);
    expect_true(m_kill == KILL_LS_TIME, "ended above a positive limit");
    level[0] = 40;
    clocks(20);
    expect_true(m_kill == KILL_LS_OFF && ends_by_current == 2, "held at a positive limit");
    level[0]   = 50;
    cur_noise  = 4;
    cfg.enable = 1'b0;
    clocks(3);

    // LATCHED ends the same way
    c.retry_max = 4'd0;
    c.neg_limit = 14'(-100);
    set_cfg(c);
    track = 1'b1;
    start_up(300);
    ovp_from_run(SEQ_LATCHED);
    track = 1'b0;
    vout  = 10;
    clocks(100);
    expect_true(m_kill == KILL_LS_TIME, "latched discharge ended on an error sample");
    for (int p = 0; p < NUM_PHASES; p++) level[p] = -300;
    clocks(20);
    expect_true(m_kill == KILL_LS_OFF && ends_by_current == 3, "latched discharge held");
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 50;
    cfg.enable = 1'b0;
    clocks(3);

    // The brake keeps its kill past both conditions
    c.retry_max  = 4'd2;
    c.release_th = 8'd20;
    set_cfg(c);
    track = 1'b1;
    start_up(300);
    for (int p = 0; p < NUM_PHASES; p++) level[p] = -300;
    send_error(-5);
    send_error(-30);
    expect_true(m_brake && m_kill == KILL_LS_TIME, "brake not engaged");
    send_error(-30);
    expect_true(m_brake && m_kill == KILL_LS_TIME, "brake ended by a discharge condition");
    send_error(0);
    expect_true(!m_brake && m_kill == KILL_NONE, "brake not released");
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 50;
  endtask

  // Clocks of FAULT_WAIT from a HICCUP_TIME that changes once, after the wait has lasted
  // change_at clocks: the first clock k in which k >= 256 * HICCUP_TIME of that clock
  function automatic int wait_length(input int units_from, input int units_to, input int change_at);
    for (int k = 1; k < 1 << 25; k++) begin
      int hiccup;
      hiccup = (k <= change_at) ? units_from : units_to;
      if (k >= 256 * hiccup) return k;
    end
    return -1;
  endfunction

  // HICCUP_TIME changed in mid-wait, lowered below the clocks already waited, lowered and
  // raised ahead of them, and cleared
  task automatic t_hiccup_change();
    cfg_t c;
    int   cases[][3];
    budget = 200000;
    cases = '{
        '{4, 1, 600},
        '{4, 1, 256},
        '{4, 1, 255},
        '{4, 2, 300},
        '{4, 2, 700},
        '{1, 4, 100},
        '{2, 0, 1},
        '{3, 0, 500}
    };
    c = cfg.active;
    c.ss_interval = 16'd1;
    c.vdeb = 4'd1;
    c.retry_max = 4'd3;
    set_cfg(c);
    err_gap = 16;
    foreach (cases[k]) begin
      int units_from, units_to, change_at, expected, length;
      units_from = cases[k][0];
      units_to = cases[k][1];
      change_at = cases[k][2];
      expected = wait_length(units_from, units_to, change_at);
      c.hiccup_time = 16'(units_from);
      set_cfg(c);
      vout = 0;
      cfg.enable = 1'b1;
      wait_state(SEQ_RUN, 5000);
      vout = 300;
      while (seq.state != SEQ_FAULT_WAIT && m_state != SEQ_LATCHED) @(negedge clk);
      vout   = 0;
      length = 1;
      // Inputs set at the falling edge of wait clock n act in clock n, so the new value is
      // set one clock later to be active from clock change_at + 1
      while (seq.state == SEQ_FAULT_WAIT && length < expected + 2000) begin
        if (length == change_at + 1) begin
          c.hiccup_time = 16'(units_to);
          cfg.active = c;
        end
        @(negedge clk);
        length++;
      end
      expect_true(seq.state == SEQ_PREBIAS && length == expected + 1, $sformatf(
                  "HICCUP_TIME %0d to %0d at %0d: state %0d after %0d clocks, expected %0d",
                  units_from,
                  units_to,
                  change_at,
                  seq.state,
                  length,
                  expected
                  ));
      cfg.enable = 1'b0;
      clocks(3);
    end
  endtask

  // Starts from whatever the flops hold; every output must be known after reset
  task automatic t_rand_init();
    budget = 100000;
    if ($isunknown(
            {seq.state, seq.run, seq.kill, seq.vref, seq.restart, vref_code, pgood}
        ) || $isunknown(
            {stat.fault, stat.ocp_phase, stat.pgood, stat.retry_count, stat.brake}
        ))
      report_error("outputs unknown after reset");
    t_random_rounds(10);
  endtask

  // -------------------------------------------------------------------------
  // Main
  // -------------------------------------------------------------------------

  initial begin
    wait (enable);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "transitions";
    cfg.active = default_cfg();
    cfg.commit_armed = 1'b0;
    cfg.next_period = '0;
    cfg.activate = 1'b0;
    cfg.enable = 1'b0;
    cfg.shed_clear = '0;
    cfg.knee_load = '0;
    cfg.period_recip = '0;
    loop.add_all = 1'b0;
    loop.duty = '0;
    loop.duty_update = 1'b0;
    loop.err_valid = 1'b0;
    loop.err = '0;
    loop.nl_active = 1'b0;
    phases.sat_fault = 1'b0;
    phases.count = 4'(NUM_PHASES);
    phases.mask = '1;
    phases.shed = '0;
    for (int p = 0; p < NUM_PHASES; p++) level[p] = 0;
    for (int k = 0; k < FAULT_KINDS; k++) fault_count[k] = 0;
    for (int s = 0; s < 8; s++) state_visits[s] = 0;
    restarts = 0;
    pgood_rises = 0;
    brakes = 0;
    brake_releases = 0;
    brake_timeouts = 0;
    ends_by_time = 0;
    ends_by_current = 0;
    ends_by_stop = 0;
    do_reset(4);
    clocks(5);

    case (test_name)
      "transitions":   t_transitions();
      "prebias":       t_prebias();
      "faults":        t_faults();
      "debounce":      t_debounce();
      "hiccup":        t_hiccup();
      "hiccup_change": t_hiccup_change();
      "dvfs":          t_dvfs();
      "pgood":         t_pgood();
      "pgood_hold":    t_pgood_hold();
      "reset":         t_reset();
      "random":        t_random();
      "brake":         t_brake();
      "taper":         t_taper();
      "pretrack":      t_pretrack();
      "discharge":     t_discharge();
      "rand_init":     t_rand_init();
      default:         report_error($sformatf("unknown test %s", test_name));
    endcase
    clocks(20);

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1);
    end
  end

endmodule
