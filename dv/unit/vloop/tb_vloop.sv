// Unit testbench of fg_vloop against the clock-level reference model
module tb_vloop;
  import fg_pkg::*;
  import vloop_ref_pkg::*;

  parameter int NUM_PHASES = 6;
  localparam int PERIOD_LO = 112;
  localparam int PERIOD_HI = 1500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic verr_valid;
  logic [VERR_W-1:0] verr_code;
  logic vin_valid;
  logic [VIN_W-1:0] vin_code;

  fg_cfg_if #(.NUM_PHASES(NUM_PHASES)) cfg_bus ();
  fg_pwm_if #(.NUM_PHASES(NUM_PHASES)) pwm_bus ();
  fg_phase_if #(.NUM_PHASES(NUM_PHASES)) phase_bus ();
  fg_seq_if seq_bus ();
  fg_loop_if loop_bus ();
  fg_stat_if #(.NUM_PHASES(NUM_PHASES)) stat_bus ();

  fg_vloop #(
      .NUM_PHASES(NUM_PHASES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .verr_valid(verr_valid),
      .verr_code(verr_code),
      .vin_valid(vin_valid),
      .vin_code(vin_code),
      .cfg(cfg_bus.sink),
      .pwm(pwm_bus.sink),
      .phases(phase_bus.sink),
      .seq(seq_bus.sink),
      .loop(loop_bus.source),
      .stat(stat_bus.vloop)
  );

  always #5 clk = ~clk;

  // Scenario knobs
  string test_name;
  int budget;
  int want_samples;
  int gap_min;
  int gap_max;
  int extra_valid_pct;
  int err_mode;
  int coef_mode;
  int cfg_change_per_10k;
  bit nl_random;
  int report_pct;
  int stop_per_10k;
  int restart_per_10k;
  bit duty_max_random;
  bit scale_random;
  int vin_pct;
  int vref_change_pct;
  int soft_max;
  int reset_per_10k;
  bit hold_check;
  int edge_pct;
  bit nl_mix;
  int lost_max;
  int brake_per_10k;
  int brake_left;
  int start_per_10k;
  bit aw_random;
  bit ff_mode;
  bit lift_mode;
  bit lift_short;
  bit avg_random;
  bit ramp_down;
  bit bound_low;
  bit period_hop;
  bit trim_random;
  int period_gap;
  string dump_name;
  int dump_file;

  localparam int ERR_FULL = 0;
  localparam int ERR_SMALL = 1;
  localparam int ERR_BIASED = 2;
  localparam int ERR_ONE = 3;
  localparam int ERR_KICK = 4;
  localparam int ERR_PRELOAD = 5;

  localparam int COEF_FULL = 0;
  localparam int COEF_MODERATE = 1;
  localparam int COEF_MIXED = 2;
  localparam int COEF_FILTER = 3;
  localparam int COEF_INTEGRATOR = 4;
  localparam int COEF_TYPE3 = 5;
  localparam int COEF_HOLD = 6;

  // Preload outcomes, by how D0 came about
  localparam int HOLD_NO_VIN = 0;
  localparam int HOLD_ZERO_REF = 1;
  localparam int HOLD_ZERO_VIN = 2;
  localparam int HOLD_NOT_ABOVE = 3;
  localparam int HOLD_LIMITED = 4;
  localparam int HOLD_DIVIDED = 5;
  localparam int HOLD_BELOW_LEAD = 6;
  localparam int HOLD_KINDS = 7;

  // One truncation in the type III run: the sample it lands on, and the clocks it lost
  localparam int KICK_ERROR = 100;
  localparam int TRUNC_SAMPLE = 100;
  localparam int TRUNC_CLOCKS = 6;
  localparam int TYPE3_PERIOD = 500;
  localparam int TYPE3_COUNT = 4;

  // Driven state
  cfg_t active;
  int period;
  int gap_left;
  int stop_left;
  int soft_left;
  bit restart_pending;
  seq_state_e stop_state;
  seq_state_e state_last;
  int vin_quiet;
  int errors;
  longint cycles;
  vloop_ref model;
  ref_out_t expected;

  // Same inputs, old shortfall rule
  vloop_ref twin;
  bit truncated;
  longint trunc_sf;
  int seen_commands[$];
  int twin_commands[$];

  // The testbench's own view of the preload, for the first command of each soft start
  bit tb_vin_seen;
  longint tb_vin;
  longint hold_expected;
  int hold_kind;
  bit hold_vin_before;
  bit vin_valid_last;
  longint first_duty_max;
  bit hold_vin_at;
  bit hold_equal;
  int hold_checked[HOLD_KINDS];
  int hold_equal_checked;
  int hold_vin_edges[2];
  int resets;
  bit entering_soft_start;

  // Ready as seen on the port
  bit ready_last;
  longint soft_start_clock;
  longint ready_delay_min;
  longint ready_delay_max;
  int ready_rises_seen;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int per_10k);
    return $urandom_range(9999) < per_10k;
  endfunction

  function automatic logic signed [COEF_W-1:0] random_coef(int bits);
    int value;
    value = pick(-(1 << (bits - 1)), (1 << (bits - 1)) - 1);
    return COEF_W'(value);
  endfunction

  function automatic logic signed [COEF_W-1:0] real_coef(real value, int frac);
    return COEF_W'($rtoi(value * (2.0 ** frac)));
  endfunction

  function automatic coef_set_t make_set(int mode);
    coef_set_t set;
    case (mode)
      COEF_FULL: begin
        set.b0 = random_coef(COEF_W);
        set.b1 = random_coef(COEF_W);
        set.b2 = random_coef(COEF_W);
        set.a1 = random_coef(COEF_W);
        set.a2 = random_coef(COEF_W);
        set.a3 = random_coef(COEF_W);
      end
      COEF_FILTER: begin
        // Poles at 0.95, 0.5 and -0.3, no integrator, so random error keeps u inside the clamps
        set.b0 = 24'sd40000;
        set.b1 = -24'sd30000;
        set.b2 = 24'sd5000;
        set.a1 = real_coef(1.15, A_COEF_FRAC);
        set.a2 = real_coef(-0.04, A_COEF_FRAC);
        set.a3 = real_coef(-0.1425, A_COEF_FRAC);
      end
      COEF_INTEGRATOR: begin
        // PI with a zero near one: one error LSB adds 160 units of 2^-32 per sample
        set.b0 = 24'sd1000;
        set.b1 = -24'sd990;
        set.b2 = '0;
        set.a1 = real_coef(1.0, A_COEF_FRAC);
        set.a2 = '0;
        set.a3 = '0;
      end
      COEF_HOLD: begin
        // The a_k add up to exactly one with random low bits, so with a zero first error the
        // first command is D0
        int x;
        int y;
        x = pick(-(1 << 20), 1 << 20);
        y = pick(-(1 << 20), 1 << 20);
        set.b0 = random_coef(16);
        set.b1 = random_coef(16);
        set.b2 = random_coef(14);
        set.a1 = COEF_W'((1 << A_COEF_FRAC) + x);
        set.a2 = COEF_W'(-y);
        set.a3 = COEF_W'(y - x);
      end
      COEF_TYPE3: begin
        // Poles of the vin12 set (1, 0.79 and 0.18) behind a plain gain, so one kick of
        // KICK_ERROR settles u near half duty without touching a clamp
        set.b0 = 24'sd232000;
        set.b1 = '0;
        set.b2 = '0;
        set.a1 = 24'sd8262779;
        set.a2 = -24'sd4667556;
        set.a3 = 24'sd599081;
      end
      default: begin
        set.b0 = random_coef(18);
        set.b1 = random_coef(18);
        set.b2 = random_coef(16);
        set.a1 = COEF_W'(pick(0, 1 << A_COEF_FRAC));
        set.a2 = random_coef(21);
        set.a3 = random_coef(20);
      end
    endcase
    return set;
  endfunction

  function automatic void new_settings();
    int mode;
    mode = coef_mode;
    if (mode == COEF_MIXED) mode = chance(5000) ? COEF_FULL : COEF_MODERATE;
    active.coef_a   = make_set(mode);
    active.coef_b   = make_set(mode);
    active.duty_max = 16'hE000;
    if (duty_max_random) begin
      case ($urandom_range(
          3
      ))
        0: active.duty_max = '0;
        1: active.duty_max = 16'hFFFF;
        default: active.duty_max = DUTY_W'($urandom);
      endcase
    end
    active.vref_scale = VREF_SCALE_W'('h400);
    if (scale_random) active.vref_scale = VREF_SCALE_W'($urandom);
    active.coef_sel = 1'b0;
    active.nl_en = 1'b0;
    active.nl_use_b = 1'b0;
    active.nl_thresh = 8'd64;
    active.nl_gain = '0;
    if (nl_random) begin
      active.coef_sel = chance(2500);
      active.nl_en = chance(8000);
      active.nl_use_b = chance(5000);
      active.nl_thresh = 8'($urandom_range(chance(2000) ? 255 : 120));
      active.nl_gain = chance(2000) ? 16'hFFFF : NL_GAIN_W'($urandom_range(4000));
    end
    if (nl_mix) begin
      // Small gains keep the engaged commands off the clamps, so the history shows in them
      active.nl_en = chance(9000);
      active.nl_use_b = chance(5000);
      active.nl_thresh = 8'($urandom_range(20));
      active.nl_gain = NL_GAIN_W'($urandom_range(40));
    end
    period = pick(PERIOD_LO, PERIOD_HI);
    if (period_hop) period = chance(5000) ? PERIOD_LO : PERIOD_HI;
    if (test_name == "on_bound") period = PERIOD_LO;
    phase_bus.count = 4'($urandom_range(8));
    phase_bus.mask  = NUM_PHASES'($urandom);
    if (coef_mode == COEF_TYPE3) begin
      period = TYPE3_PERIOD;
      phase_bus.count = 4'(TYPE3_COUNT);
      phase_bus.mask = '1;
    end

    // On-time bound fields, legal as the commit leaves them. Only the bound tests bring the
    // bound below DUTY_MAX, because the offline filter checks know DUTY_MAX alone.
    active.period  = PERIOD_W'(period);
    active.dt_lh   = DT_W'(pick(4, 6));
    active.dt_hl   = DT_W'(4);
    active.min_off = MIN_OFF_W'(1);
    active.max_on  = TON_W'(2047);
    if (bound_low) begin
      active.dt_lh   = DT_W'(pick(4, 20));
      active.dt_hl   = DT_W'(pick(4, 20));
      active.min_off = MIN_OFF_W'(pick(1, 60));
      active.max_on  = TON_W'(chance(lift_short ? 6000 : 2000) ? pick(1, period) : 2047);
    end
    active.aw_shift = '0;
    if (aw_random) active.aw_shift = AW_SHIFT_W'($urandom);
    active.ff_en = ff_mode && chance(8000);
    active.lift_en = lift_mode && (lift_short || chance(8500));
    active.lead_en = chance(7000);
    active.err_avg = avg_random ? 3'($urandom) : 3'd0;
    cfg_bus.active = active;
    cfg_bus.period_recip = RECIP_W'((64'd1 << 32) / 64'(period));
  endfunction

  function automatic int new_error();
    case (err_mode)
      ERR_SMALL: return pick(-20, 20);
      ERR_BIASED: return pick(50, 250);
      ERR_ONE: return 1;
      ERR_KICK: return (model.samples == 0) ? KICK_ERROR : 0;
      ERR_PRELOAD: begin
        // Large errors before the preload would move the first command if they got in
        if (!model.compensating()) return pick(-200, 200);
        if (model.first_due || !model.loaded) return chance(2500) ? pick(-60, 60) : 0;
        return pick(-20, 20);
      end
      default: return chance(1000) ? (chance(5000) ? -256 : 255) : pick(-256, 255);
    endcase
  endfunction

  // Drive the inputs of the coming clock and return them for the model
  function automatic ref_in_t drive();
    ref_in_t in;

    // Error samples
    verr_valid = 1'b0;
    if (gap_left <= 1) begin
      verr_valid = 1'b1;
      gap_left   = pick(gap_min, gap_max);
    end else begin
      gap_left--;
      verr_valid = $urandom_range(99) < extra_valid_pct;
    end
    verr_code = VERR_W'(new_error());

    // Settings, as a commit activation would change them
    if (chance(cfg_change_per_10k)) new_settings();

    // Sequencer, in its own order: a stop, soft start, then run. A restart comes with the first
    // clock of pre-bias.
    seq_bus.restart = 1'b0;
    entering_soft_start = 1'b0;
    if (stop_left == 0 && soft_left == 0) begin
      if (chance(stop_per_10k)) begin
        stop_left = pick(1, 40);
        case ($urandom_range(
            3
        ))
          0: stop_state = SEQ_OFF;
          1: stop_state = SEQ_PREBIAS;
          2: stop_state = SEQ_FAULT_WAIT;
          default: stop_state = SEQ_LATCHED;
        endcase
        restart_pending = stop_state == SEQ_PREBIAS && chance(5000);
      end else if (chance(restart_per_10k)) begin
        stop_left = pick(1, 3);
        stop_state = SEQ_PREBIAS;
        restart_pending = 1'b1;
      end
    end
    seq_bus.kill = KILL_NONE;
    if (stop_left > 0) begin
      seq_bus.state = stop_state;
      if (stop_state == SEQ_FAULT_WAIT || stop_state == SEQ_LATCHED) begin
        seq_bus.kill = (stop_state == SEQ_FAULT_WAIT) ? KILL_LS_TIME : KILL_LS_OFF;
      end
      seq_bus.restart = restart_pending;
      restart_pending = 1'b0;
      stop_left--;
      if (stop_left == 0) begin
        soft_left = pick(1, soft_max);
        entering_soft_start = 1'b1;
      end
    end else if (soft_left > 0) begin
      seq_bus.state = SEQ_SOFT_START;
      soft_left--;
    end else begin
      seq_bus.state = SEQ_RUN;
      // Release brake of the sequencer, a kill in run for a few samples
      // Drawn only when asked for, so the other tests keep their random streams
      if (brake_left == 0 && brake_per_10k > 0 && chance(brake_per_10k)) brake_left = pick(20, 300);
      if (brake_left > 0) begin
        seq_bus.kill = KILL_LS_TIME;
        brake_left--;
      end
    end
    if (seq_bus.state != SEQ_RUN) brake_left = 0;
    if (lift_mode) begin
      // The reference ramps to a target that moves now and then, as the sequencer's does in run
      if (chance(15)) begin
        active.vref_target = chance(1000) ? seq_bus.vref : VREF_W'($urandom);
        if (lift_short) active.vref_target = VREF_W'(int'(seq_bus.vref) + pick(-12, 12));
        cfg_bus.active = active;
      end
      if ($urandom_range(99) < vref_change_pct && seq_bus.vref != active.vref_target) begin
        seq_bus.vref = seq_bus.vref + (seq_bus.vref < active.vref_target ? 1'b1 : -1'b1);
      end
    end else if ($urandom_range(99) < vref_change_pct) begin
      // Ramps move one code at a time; a few jumps check the sign of larger moves
      if (chance(200)) ramp_down = !ramp_down;
      if (ff_mode && !chance(500)) seq_bus.vref = seq_bus.vref + (ramp_down ? -1'b1 : 1'b1);
      else seq_bus.vref = VREF_W'($urandom);
    end

    // Vin telemetry; the code moves in every clock and counts only with its valid
    vin_code  = VIN_W'(chance(300) ? 0 : $urandom);
    vin_valid = 1'b0;
    if (vin_quiet > 0) vin_quiet--;
    else vin_valid = $urandom_range(99) < vin_pct;
    if (entering_soft_start && vin_quiet == 0 && $urandom_range(99) < edge_pct) edge_case();

    // Balance trims move now and then, as at frames
    if (trim_random) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (chance(20)) phase_bus.trim[p] = TRIM_W'($signed(pick(-600, 600)));
      end
    end

    // Starts and pulse reports
    for (int p = 0; p < 8; p++) begin
      in.start[p]  = 1'b0;
      in.report[p] = 1'b0;
      in.lost[p]   = 0;
      in.mask[p]   = 1'b0;
      in.trim[p]   = 0;
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      pwm_bus.start[p] = cycles < 4 || chance(start_per_10k);
      in.start[p] = pwm_bus.start[p];
      in.mask[p] = phase_bus.mask[p];
      in.trim[p] = int'(phase_bus.trim[p]);
      pwm_bus.report_valid[p] = $urandom_range(99) < report_pct;
      pwm_bus.report[p].cyc = CYC_W'($urandom);
      pwm_bus.report[p].trunc = 1'($urandom);
      pwm_bus.report[p].ton_cmd = TON_W'(pick(0, PERIOD_HI));
      pwm_bus.report[p].ton_dlv = chance(500) ? TON_W'(pick(0, PERIOD_HI)) :
          TON_W'(pick(0, int'(pwm_bus.report[p].ton_cmd)));
      if (lost_max > 0) begin
        pwm_bus.report[p].ton_dlv = TON_W'(pick(0, lost_max));
        pwm_bus.report[p].ton_dlv = (pwm_bus.report[p].ton_dlv > pwm_bus.report[p].ton_cmd) ?
            '0 : pwm_bus.report[p].ton_cmd - pwm_bus.report[p].ton_dlv;
      end
      in.report[p] = pwm_bus.report_valid[p] && phase_bus.mask[p];
      if (pwm_bus.report[p].ton_cmd > pwm_bus.report[p].ton_dlv) begin
        in.lost[p] = longint'(pwm_bus.report[p].ton_cmd) - longint'(pwm_bus.report[p].ton_dlv);
      end
    end

    // One truncated pulse of every phase between two samples, so the least loss is the cut
    if (err_mode == ERR_KICK && !truncated && !verr_valid && model.samples == TRUNC_SAMPLE) begin
      truncated = 1'b1;
      for (int p = 0; p < NUM_PHASES; p++) begin
        pwm_bus.report_valid[p] = 1'b1;
        pwm_bus.report[p].trunc = 1'b1;
        pwm_bus.report[p].ton_cmd = TON_W'(200);
        pwm_bus.report[p].ton_dlv = TON_W'(200 - TRUNC_CLOCKS);
        in.report[p] = 1'b1;
        in.lost[p] = TRUNC_CLOCKS;
      end
      trunc_sf = (longint'(NUM_PHASES) * TRUNC_CLOCKS * (((64'd1 << 32) / TYPE3_PERIOD) / 256) *
                  active_recip(TYPE3_COUNT)) / 256;
    end

    in.valid = verr_valid;
    in.code = int'($signed(verr_code));
    in.running = (seq_bus.state == SEQ_SOFT_START || seq_bus.state == SEQ_RUN) && !seq_bus.restart;
    in.braked = seq_bus.kill != KILL_NONE;
    in.state = seq_bus.state;
    in.vref = int'(seq_bus.vref);
    in.vref_scale = int'(active.vref_scale);
    in.vin_valid = vin_valid;
    in.vin_code = int'(vin_code);
    in.coef_a = active.coef_a;
    in.coef_b = active.coef_b;
    in.coef_sel = active.coef_sel;
    in.nl_en = active.nl_en;
    in.nl_use_b = active.nl_use_b;
    in.nl_thresh = int'(active.nl_thresh);
    in.nl_gain = longint'(active.nl_gain);
    in.duty_max = longint'(active.duty_max);
    in.recip = (64'd1 << 32) / 64'(period);
    in.count = int'(phase_bus.count);
    in.period = period;
    in.dt_lh = int'(active.dt_lh);
    in.dt_hl = int'(active.dt_hl);
    in.min_off = int'(active.min_off);
    in.max_on = int'(active.max_on);
    in.aw_shift = int'(active.aw_shift);
    in.ff_en = active.ff_en;
    in.lead_en = active.lead_en;
    in.lift_en = active.lift_en;
    in.vref_target = int'(active.vref_target);
    in.err_avg = int'(active.err_avg);

    if (in.running && in.state == SEQ_SOFT_START && state_last != SEQ_SOFT_START) hold_begin(in);
    state_last = seq_bus.state;
    if (verr_valid && model.quiet >= REF_GAP && model.compensating()
        && (model.first_due || !model.loaded)) begin
      first_duty_max = longint'(active.duty_max);
    end
    if (vin_valid) begin
      tb_vin_seen = 1'b1;
      tb_vin = longint'(vin_code);
    end
    return in;
  endfunction

  // In the clock before soft start, a reference of zero, a Vin of zero, a small reference
  // under full Vin, or a Vin equal to or just above the reference
  function automatic void edge_case();
    longint r;
    r = (longint'(seq_bus.vref) * longint'(active.vref_scale)) >> 10;
    vin_valid = 1'b1;
    case ($urandom_range(
        4
    ))
      0: seq_bus.vref = '0;
      1: vin_code = '0;
      2: begin
        // A quotient at or below the dead-time lead
        seq_bus.vref = VREF_W'(pick(1, 16));
        vin_code = '1;
      end
      default: begin
        if (r + 1 >= (1 << VIN_W)) vin_code = '0;
        else vin_code = VIN_W'(r + longint'($urandom_range(1)));
      end
    endcase
  endfunction

  // D0 worked out here from the inputs of the first soft-start clock
  function automatic void hold_begin(ref_in_t in);
    longint r;
    longint lead;
    r = (longint'(in.vref) * longint'(in.vref_scale)) >> 10;
    lead = in.lead_en ? (longint'(in.dt_lh) * in.recip) >> 16 : 0;
    hold_vin_before = vin_valid_last;
    hold_vin_at = vin_valid;
    hold_equal = tb_vin_seen && r != 0 && tb_vin == r;
    soft_start_clock = cycles;
    if (!tb_vin_seen) begin
      hold_kind = HOLD_NO_VIN;
      hold_expected = 0;
    end else if (r == 0) begin
      hold_kind = HOLD_ZERO_REF;
      hold_expected = 0;
    end else if (tb_vin == 0) begin
      hold_kind = HOLD_ZERO_VIN;
      hold_expected = 0;
    end else if (tb_vin <= r) begin
      hold_kind = HOLD_NOT_ABOVE;
      hold_expected = 0;
    end else begin
      // The lead takes at most half of the quotient
      longint q;
      longint reduced;
      q = (r << 16) / tb_vin;
      reduced = q - lead;
      hold_kind = HOLD_DIVIDED;
      if (2 * reduced < q) begin
        hold_kind = HOLD_BELOW_LEAD;
        reduced   = q >> 1;
      end
      if (reduced > in.duty_max) begin
        hold_kind = HOLD_LIMITED;
        reduced   = in.duty_max;
      end
      hold_expected = reduced;
    end
  endfunction

  always @(posedge clk) vin_valid_last <= rst_n && vin_valid;

  function automatic void mismatch(string what, longint seen, longint want);
    errors++;
    if (errors <= 10) begin
      $display("[%0d] %s: seen %0d, expected %0d", cycles, what, seen, want);
    end
  endfunction

  function automatic void compare();
    if (loop_bus.duty !== DUTY_W'(expected.duty)) mismatch("duty", loop_bus.duty, expected.duty);
    if (loop_bus.duty_update !== expected.duty_update) begin
      mismatch("duty_update", loop_bus.duty_update, expected.duty_update);
    end
    if (loop_bus.nl_active !== expected.nl_active) begin
      mismatch("nl_active", loop_bus.nl_active, expected.nl_active);
    end
    if (loop_bus.add_all !== expected.add_all)
      mismatch("add_all", loop_bus.add_all, expected.add_all);
    if (loop_bus.err_valid !== expected.err_valid) begin
      mismatch("err_valid", loop_bus.err_valid, expected.err_valid);
    end
    if (expected.err_valid && $signed(loop_bus.err) !== VERR_W'(expected.err)) begin
      mismatch("err", $signed(loop_bus.err), expected.err);
    end
    if (stat_bus.verr_early !== expected.verr_early) begin
      mismatch("verr_early", stat_bus.verr_early, expected.verr_early);
    end
    if (dump_file != 0 && expected.from_sample) begin
      $fwrite(dump_file, "%0d %0d %0d\n", expected.sample_err, loop_bus.duty, dut.u_sum);
    end
    if (expected.from_sample) seen_commands.push_back(int'(loop_bus.duty));
    if (hold_check && expected.from_sample && expected.sample_first && expected.sample_err == 0)
    begin
      // The command itself is clamped with the DUTY_MAX of its own sample
      if (loop_bus.duty !== DUTY_W'(clamp(hold_expected, 0, first_duty_max))) begin
        mismatch("first command against D0", loop_bus.duty, clamp(hold_expected, 0, first_duty_max
                 ));
      end
      hold_checked[hold_kind]++;
      if (hold_equal) hold_equal_checked++;
      if (hold_vin_before) hold_vin_edges[0]++;
      if (hold_vin_at) hold_vin_edges[1]++;
    end
  endfunction

  // The port is ready from the first command after a preload, and never while the loop is
  // stopped. Called once the inputs of the clock have settled.
  function automatic void check_ready(bit running);
    if (loop_bus.ready !== (expected.ready && running)) begin
      mismatch("ready", loop_bus.ready, expected.ready && running);
    end
    if (!running && loop_bus.ready !== 1'b0) mismatch("ready while stopped", loop_bus.ready, 0);
    if (loop_bus.ready === 1'b1 && !ready_last) begin
      if (!(expected.from_sample && expected.sample_first && loop_bus.duty_update)) begin
        mismatch("ready rose without the first command of a preload", 1, 0);
      end
      ready_rises_seen++;
      if (cycles - soft_start_clock < ready_delay_min) ready_delay_min = cycles - soft_start_clock;
      if (cycles - soft_start_clock > ready_delay_max) ready_delay_max = cycles - soft_start_clock;
    end
    ready_last = loop_bus.ready === 1'b1;
  endfunction

  function automatic void set_knobs();
    budget = 200_000;
    want_samples = 5000;
    gap_min = 16;
    gap_max = 30;
    extra_valid_pct = 0;
    err_mode = ERR_SMALL;
    coef_mode = COEF_MODERATE;
    cfg_change_per_10k = 0;
    nl_random = 0;
    report_pct = 0;
    stop_per_10k = 0;
    restart_per_10k = 0;
    duty_max_random = 0;
    scale_random = 0;
    vin_pct = 0;
    vref_change_pct = 1;
    soft_max = 50;
    reset_per_10k = 0;
    hold_check = 0;
    edge_pct = 0;
    nl_mix = 0;
    lost_max = 0;
    brake_per_10k = 0;
    brake_left = 0;
    start_per_10k = 50;
    aw_random = 0;
    ff_mode = 0;
    lift_mode = 0;
    lift_short = 0;
    avg_random = 0;
    bound_low = 0;
    period_hop = 0;
    trim_random = 0;
    case (test_name)
      "smoke": begin
        budget = 50_000;
        want_samples = 1000;
        gap_max = 40;
      end
      "random": begin
        want_samples = 6000;
        extra_valid_pct = 3;
        err_mode = ERR_FULL;
        coef_mode = COEF_MIXED;
        cfg_change_per_10k = 20;
        nl_random = 1;
        report_pct = 5;
        stop_per_10k = 10;
        restart_per_10k = 5;
        duty_max_random = 1;
        scale_random = 1;
        vin_pct = 2;
        aw_random = 1;
        bound_low = 1;
        trim_random = 1;
      end
      "period_report": begin
        // Periods hop between 112 and 1500 while reports of older cycles are in flight
        budget = 400_000;
        want_samples = 3000;
        report_pct = 3;
        start_per_10k = 100;
        cfg_change_per_10k = 60;
        period_hop = 1;
        lost_max = 40;
        trim_random = 1;
      end
      "sample_gap": begin
        // Error samples stop for longer than a period while every phase keeps reporting
        budget = 2_000_000;
        want_samples = 1500;
        gap_max = 1200;
        report_pct = 2;
        start_per_10k = 200;
        cfg_change_per_10k = 5;
        lost_max = 30;
      end
      "on_bound": begin
        // 4 MHz with a large MIN_OFF, so the on-time bound is below DUTY_MAX
        want_samples = 3000;
        err_mode = ERR_BIASED;
        coef_mode = COEF_MODERATE;
        cfg_change_per_10k = 20;
        bound_low = 1;
      end
      "err_avg": begin
        // The b terms on the mean of the last 2^ERR_AVG errors, with stops and restarts
        want_samples = 4000;
        err_mode = ERR_FULL;
        avg_random = 1;
        nl_random = 1;
        cfg_change_per_10k = 40;
        stop_per_10k = 10;
        restart_per_10k = 5;
        report_pct = 2;
      end
      "feed_forward": begin
        // Reference ramps with the feed-forward on, Vin moving and sometimes zero
        budget = 600_000;
        want_samples = 3000;
        ff_mode = 1;
        vref_change_pct = 40;
        gap_max = 300;
        duty_max_random = 1;
        err_mode = ERR_BIASED;
        vin_pct = 3;
        cfg_change_per_10k = 20;
        scale_random = 1;
        report_pct = 2;
        lost_max = 20;
        stop_per_10k = 5;
        restart_per_10k = 3;
      end
      "ramp_lift": begin
        // Ramps in run to moving targets with the lift on, stops in the middle of ramps
        budget = 1_500_000;
        want_samples = 8000;
        ff_mode = 1;
        lift_mode = 1;
        vref_change_pct = 8;
        gap_max = 200;
        err_mode = ERR_FULL;
        vin_pct = 3;
        cfg_change_per_10k = 10;
        scale_random = 1;
        report_pct = 2;
        lost_max = 20;
        stop_per_10k = 2;
        restart_per_10k = 1;
      end
      "lift_hold": begin
        // Ramps with the lift on and a low on-time bound, so samples right after a lift or its
        // take-back often hold the history
        budget = 1_500_000;
        want_samples = 8000;
        ff_mode = 1;
        lift_mode = 1;
        lift_short = 1;
        bound_low = 1;
        vref_change_pct = 8;
        gap_max = 200;
        err_mode = ERR_FULL;
        vin_pct = 3;
        cfg_change_per_10k = 300;
        scale_random = 1;
        report_pct = 2;
        lost_max = 20;
        stop_per_10k = 2;
        restart_per_10k = 1;
      end
      "aw_shift": begin
        want_samples = 3000;
        gap_max = 60;
        report_pct = 3;
        lost_max = 40;
        cfg_change_per_10k = 30;
        aw_random = 1;
      end
      "preload": begin
        budget = 400_000;
        want_samples = 4000;
        err_mode = ERR_PRELOAD;
        coef_mode = COEF_HOLD;
        cfg_change_per_10k = 200;
        stop_per_10k = 40;
        restart_per_10k = 10;
        reset_per_10k = 4;
        duty_max_random = 1;
        scale_random = 1;
        vin_pct = 10;
        vref_change_pct = 10;
        report_pct = 2;
        hold_check = 1;
        edge_pct = 40;
        bound_low = 1;
      end
      "nl_shortfall": begin
        budget = 400_000;
        want_samples = 3000;
        gap_max = 60;
        report_pct = 3;
        lost_max = 12;
        cfg_change_per_10k = 30;
        vin_pct = 2;
        nl_mix = 1;
      end
      "nl_path": begin
        want_samples = 4000;
        err_mode = ERR_FULL;
        cfg_change_per_10k = 30;
        nl_random = 1;
      end
      "shortfall": begin
        budget = 400_000;
        want_samples = 3000;
        gap_max = 200;
        report_pct = 25;
        cfg_change_per_10k = 30;
      end
      "brake_shortfall": begin
        // Pulses cut while the sequencer brakes in run, with stops in between
        budget = 400_000;
        want_samples = 3000;
        gap_max = 60;
        report_pct = 3;
        lost_max = 40;
        start_per_10k = 200;
        brake_per_10k = 30;
        stop_per_10k = 5;
        restart_per_10k = 3;
        nl_random = 1;
      end
      "early_valid": begin
        budget = 150_000;
        want_samples = 3000;
        gap_min = 1;
        gap_max = 20;
        extra_valid_pct = 10;
      end
      "state_gate": begin
        budget = 300_000;
        want_samples = 5000;
        stop_per_10k = 100;
        restart_per_10k = 30;
        report_pct = 5;
      end
      "clamp": begin
        want_samples = 4000;
        err_mode = ERR_FULL;
        coef_mode = COEF_FULL;
        cfg_change_per_10k = 40;
        duty_max_random = 1;
      end
      "comp_random": begin
        want_samples = 10_500;
        gap_max = 16;
        err_mode = ERR_BIASED;
        coef_mode = COEF_FILTER;
      end
      "comp_const": begin
        want_samples = 10_500;
        gap_max = 16;
        err_mode = ERR_ONE;
        coef_mode = COEF_INTEGRATOR;
      end
      "sf_type3": begin
        budget = 5000;
        want_samples = 2 * TRUNC_SAMPLE;
        gap_max = 16;
        err_mode = ERR_KICK;
        coef_mode = COEF_TYPE3;
      end
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
  endfunction

  // The settled drop after the truncation, in command LSBs, with the new rule and the old one
  function automatic string type3_result();
    int  last;
    int  settled;
    real sf_lsb;
    int  drop;
    int  twin_drop;
    int  deepest;
    if (trunc_sf == 0) return "no shortfall injected";
    if (seen_commands.size() < want_samples || twin_commands.size() < want_samples) begin
      return "commands missing";
    end
    last = want_samples - 1;
    settled = seen_commands[TRUNC_SAMPLE];
    sf_lsb = real'(trunc_sf) / 65536.0;
    drop = settled - seen_commands[last];
    twin_drop = twin_commands[TRUNC_SAMPLE] - twin_commands[last];
    deepest = settled;
    for (int k = TRUNC_SAMPLE; k <= last; k++) begin
      if (seen_commands[k] < deepest) deepest = seen_commands[k];
    end
    $display("sf_type3: sf %0.1f LSB, command drop %0d, deepest %0d, old rule %0d (%0.2f x sf)",
             sf_lsb, drop, settled - deepest, twin_drop, real'(twin_drop) / sf_lsb);
    if (settled < 16000 || settled > 50000) return $sformatf("command %0d not near half", settled);
    if (real'(drop) < sf_lsb - 2.0 || real'(drop) > sf_lsb + 2.0) begin
      return $sformatf("command fell %0d for sf %0.1f", drop, sf_lsb);
    end
    if (real'(settled - deepest) > sf_lsb + 2.0) return "command undershot sf";
    if (real'(twin_drop) < 4.0 * sf_lsb) return "old rule did not multiply the drop";
    return "";
  endfunction

  // What each scenario must have reached
  function automatic string missing();
    int steps_hit;
    if (model.commands < want_samples) return $sformatf("only %0d commands", model.commands);
    case (test_name)
      "sf_type3": return type3_result();
      "nl_path": begin
        if (model.engaged == 0 || model.engaged == model.samples) return "NL path not both ways";
        if (model.set_b_used == 0 || model.set_b_used == model.samples) return "one set only";
      end
      "shortfall": begin
        if (model.sf_used == 0) return "no shortfall used";
        if (model.sf_limited == 0) return "shortfall never limited";
        if (model.history_limited == 0) return "lowered history never limited";
        if (model.shortfall_same_clock == 0) return "no loss landing in a sample clock";
        if (model.loss_counted == 0) return "no loss counted";
        if (model.loss_uncounted == 0) return "no loss left out for an uncut phase";
      end
      "period_report": begin
        if (model.sf_old_period < 20) begin
          return
              $sformatf("only %0d shortfalls from cycles of an older period", model.sf_old_period);
        end
        if (model.loss_trimmed == 0) return "no loss lowered by its trim";
      end
      "sample_gap": begin
        if (model.loss_replaced < 100) begin
          return
              $sformatf("only %0d pending losses replaced by newer reports", model.loss_replaced);
        end
      end
      "on_bound": begin
        if (model.bound_clamps < 100) begin
          return $sformatf("history held at the on-time bound only %0d times", model.bound_clamps);
        end
        if (model.history_held < 100) return "history never held above the bound";
      end
      "aw_shift": begin
        if (model.aw_shifted < 100 || model.sf_used < 100) return "shifted losses not reached";
      end
      "err_avg": begin
        if (model.averaged < 1000 || model.aborted == 0) return "averaged errors not reached";
      end
      "feed_forward": begin
        if (model.ff_used < 500 || model.ff_no_vin < 5 || model.ff_capped < 5 || model.ff_sat < 5
            || model.ff_clamped < 1) begin
          return $sformatf(
              "feed-forward used by %0d samples, %0d divisions without Vin, %0d capped, %0d sums stopped, %0d raised values stopped",
              model.ff_used,
              model.ff_no_vin,
              model.ff_capped,
              model.ff_sat,
              model.ff_clamped
          );
        end
      end
      "ramp_lift": begin
        if (model.lift_starts < 50 || model.lift_ends < 50 || model.lift_used < 100 ||
            model.lift_zero < 5 || model.lift_capped < 5 || model.lift_between < 5 ||
            model.lift_falling < 20 || model.lift_cancelled < 1) begin
          return $sformatf(
              "lift: %0d starts (%0d falling), %0d ends, %0d used, sizes %0d zero, %0d capped, %0d between, %0d cancelled",
              model.lift_starts,
              model.lift_falling,
              model.lift_ends,
              model.lift_used,
              model.lift_zero,
              model.lift_capped,
              model.lift_between,
              model.lift_cancelled
          );
        end
      end
      "lift_hold": begin
        if (model.lift_starts < 50 || model.lift_ends < 20 || model.lift_deferred < 20 ||
            model.lift_deferred_end < 5 || model.history_held < 100) begin
          return $sformatf(
              "lift: %0d starts, %0d ends, %0d kept over a hold (%0d take-backs), %0d held",
              model.lift_starts,
              model.lift_ends,
              model.lift_deferred,
              model.lift_deferred_end,
              model.history_held
          );
        end
      end
      "nl_shortfall": begin
        if (model.sf_dropped < 100 || model.sf_after_drop < 50 || model.sf_used < 100) begin
          return $sformatf(
              "shortfall dropped %0d times, used %0d times, %0d right after a drop",
              model.sf_dropped,
              model.sf_used,
              model.sf_after_drop
          );
        end
      end
      "brake_shortfall": begin
        if (model.sf_braked < 50 || model.sf_used < 100) begin
          return $sformatf(
              "shortfall dropped under the brake %0d times, used %0d times",
              model.sf_braked,
              model.sf_used
          );
        end
      end
      "early_valid": if (model.early == 0) return "no early valid";
      "preload": begin
        if (resets < 5) return "too few resets";
        if (model.samples_before_preload < 100) return "too few samples during a preload";
        if (hold_checked[HOLD_NO_VIN] < 5 || hold_checked[HOLD_ZERO_REF] < 5
            || hold_checked[HOLD_ZERO_VIN] < 5 || hold_checked[HOLD_NOT_ABOVE] < 20
            || hold_checked[HOLD_LIMITED] < 5 || hold_checked[HOLD_DIVIDED] < 20
            || hold_checked[HOLD_BELOW_LEAD] < 5 || hold_equal_checked < 3) begin
          return $sformatf(
              "first commands checked: %0d without Vin, %0d zero reference, %0d zero Vin, %0d Vin not above (%0d equal), %0d within the lead, %0d limited, %0d divided",
              hold_checked[HOLD_NO_VIN],
              hold_checked[HOLD_ZERO_REF],
              hold_checked[HOLD_ZERO_VIN],
              hold_checked[HOLD_NOT_ABOVE],
              hold_equal_checked,
              hold_checked[HOLD_BELOW_LEAD],
              hold_checked[HOLD_LIMITED],
              hold_checked[HOLD_DIVIDED]
          );
        end
        if (ready_rises_seen < 50) return $sformatf("ready rose only %0d times", ready_rises_seen);
        if (model.first_errors < 50) return "too few first samples with an error";
        if (hold_vin_edges[0] < 5 || hold_vin_edges[1] < 5) return "no Vin valid next to the start";
      end
      "state_gate": begin
        steps_hit = 0;
        for (int k = 1; k <= 17; k++) steps_hit += model.abort_step[k];
        if (model.aborted == 0) return "no sample cut by a stop";
        if (steps_hit < 17) return $sformatf("stops hit %0d of 17 schedule steps", steps_hit);
      end
      "clamp": begin
        if (model.clamp_high == 0 || model.clamp_low == 0) return "command not clamped both ways";
      end
      "random": begin
        if (model.early == 0 || model.engaged == 0 || model.sf_used == 0 || model.aborted == 0) begin
          return "random run missed a feature";
        end
      end
      default: ;
    endcase
    return "";
  endfunction

  // Reset with the sequencer stopped and Vin valids that must be ignored, then start again
  // without Vin for a while, so that soft start meets a loop that has seen none
  task automatic reset_mid_run();
    int hold;
    hold = pick(1, 4);
    rst_n = 1'b0;
    verr_valid = 1'b0;
    seq_bus.state = SEQ_PREBIAS;
    seq_bus.restart = 1'b0;
    seq_bus.kill = KILL_NONE;
    brake_left = 0;
    repeat (hold) begin
      vin_valid = 1'($urandom);
      vin_code  = VIN_W'($urandom);
      cycles++;
      @(negedge clk);
    end
    rst_n = 1'b1;
    vin_valid = 1'b0;
    model.reset();
    twin.reset();
    expected = model.out;
    tb_vin_seen = 1'b0;
    ready_last = 1'b0;
    state_last = SEQ_PREBIAS;
    stop_left = 0;
    soft_left = pick(1, soft_max);
    vin_quiet = chance(5000) ? pick(20, 400) : 0;
    gap_left = pick(1, gap_max);
    resets++;
  endtask

  initial begin
    string reason;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    set_knobs();
    dump_file = 0;
    if ($value$plusargs("DUMP=%s", dump_name)) begin
      dump_file = $fopen(dump_name, "w");
      if (dump_file == 0) begin
        $display("FAIL %s: cannot open %s", test_name, dump_name);
        $fatal(1, "cannot open dump file");
      end
    end

    active = '0;
    stop_left = 0;
    soft_left = pick(1, soft_max);
    restart_pending = 1'b0;
    stop_state = SEQ_OFF;
    state_last = SEQ_PREBIAS;
    vin_quiet = 0;
    tb_vin_seen = 1'b0;
    tb_vin = 0;
    resets = 0;
    ready_last = 1'b0;
    ready_rises_seen = 0;
    ready_delay_min = 1 << 30;
    ready_delay_max = 0;
    soft_start_clock = 0;
    gap_left = 1;
    errors = 0;
    cycles = 0;
    new_settings();
    if (dump_file != 0) begin
      $fwrite(dump_file, "# b0 b1 b2 a1 a2 a3 duty_max\n# %0d %0d %0d %0d %0d %0d %0d\n", coef(
              active.coef_a, 0), coef(active.coef_a, 1), coef(active.coef_a, 2), coef(
              active.coef_a, 3), coef(active.coef_a, 4), coef(active.coef_a, 5), active.duty_max);
    end
    verr_valid = 1'b0;
    verr_code = '0;
    vin_valid = 1'b0;
    vin_code = '0;
    seq_bus.state = SEQ_PREBIAS;
    seq_bus.restart = 1'b0;
    seq_bus.kill = KILL_NONE;
    seq_bus.vref = VREF_W'($urandom);
    pwm_bus.report_valid = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      pwm_bus.report[p] = '0;
      phase_bus.trim[p] = '0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    model = new();
    expected = model.out;
    twin = new();
    twin.newest_only = 1'b1;
    truncated = 1'b0;
    trunc_sf = 0;

    while (model.commands < want_samples && cycles < budget) begin
      ref_in_t  in;
      ref_out_t twin_out;
      compare();
      in = drive();
      #1;
      check_ready(in.running);
      expected = model.step(in);
      twin_out = twin.step(in);
      if (twin_out.from_sample) twin_commands.push_back(twin_out.duty);
      cycles++;
      @(negedge clk);
      if (chance(reset_per_10k)) reset_mid_run();
    end
    compare();

    if (dump_file != 0) $fclose(dump_file);
    $display(
        "%s: %0d clocks, %0d samples, %0d commands, %0d engaged, %0d set B, %0d early, %0d shortfalls (%0d limited), %0d clamped high, %0d low, %0d cut by a stop",
        test_name, cycles, model.samples, model.commands, model.engaged, model.set_b_used,
        model.early, model.sf_used, model.sf_limited, model.clamp_high, model.clamp_low,
        model.aborted);
    $display("%s: ready rose %0d times, %0d to %0d clocks after soft start began", test_name,
             ready_rises_seen, ready_delay_min, ready_delay_max);
    if (test_name == "ramp_lift" || test_name == "lift_hold") begin
      $display(
          "%s: lift of %0d ramps (%0d falling), %0d ends, %0d samples lifted, sizes %0d zero, %0d capped, %0d between, %0d cancelled, %0d kept over a hold (%0d take-backs)",
          test_name, model.lift_starts, model.lift_falling, model.lift_ends, model.lift_used,
          model.lift_zero, model.lift_capped, model.lift_between, model.lift_cancelled,
          model.lift_deferred, model.lift_deferred_end);
    end
    if (test_name == "nl_shortfall" || test_name == "random") begin
      $display("%s: shortfall dropped by %0d engaged samples, used by %0d samples right after",
               test_name, model.sf_dropped, model.sf_after_drop);
    end
    if (hold_check) begin
      $display(
          "%s: %0d preloads, %0d samples during a preload, first commands checked: %0d without Vin, %0d zero reference, %0d zero Vin, %0d Vin not above (%0d equal), %0d limited, %0d divided, %0d with Vin one clock before, %0d with Vin in the start clock, %0d resets",
          test_name, model.preloads, model.samples_before_preload, hold_checked[HOLD_NO_VIN],
          hold_checked[HOLD_ZERO_REF], hold_checked[HOLD_ZERO_VIN], hold_checked[HOLD_NOT_ABOVE],
          hold_equal_checked, hold_checked[HOLD_LIMITED], hold_checked[HOLD_DIVIDED],
          hold_vin_edges[0], hold_vin_edges[1], resets);
    end
    reason = missing();
    if (cycles >= budget) reason = $sformatf("clock budget of %0d used up; %s", budget, reason);
    if (errors != 0) reason = $sformatf("%0d mismatches", errors);
    if (reason != "") begin
      $display("FAIL %s: %s", test_name, reason);
      $fatal(1, "%s failed", test_name);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
