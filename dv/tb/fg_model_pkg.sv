// Transaction-level reference model of fg_top and the scoreboard that checks it
package fg_model_pkg;
  import fg_pkg::*;

  `include "fg_port_snap.svh"

  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int LANE_LAT = 3;
  localparam int VERR_CEILING = 255;

  // Integer helpers
  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  function automatic longint clamp(longint a, longint lo, longint hi);
    if (a < lo) return lo;
    if (a > hi) return hi;
    return a;
  endfunction

  function automatic longint sext(longint value, int width);
    longint m;
    m = longint'(1) << (width - 1);
    value = value & ((longint'(1) << width) - 1);
    return (value ^ m) - m;
  endfunction

  function automatic int popcount8(int mask);
    int n;
    n = 0;
    for (int i = 0; i < 8; i++) n += (mask >> i) & 1;
    return n;
  endfunction

  function automatic longint count_recip_int(int n);
    return longint'(count_recip(4'(n)));
  endfunction

  // Slope and quadratic sums over the newest m samples, oldest first
  function automatic longint slope_sum(longint x[$], int m);
    longint s;
    int base;
    s = 0;
    base = x.size() - m;
    for (int k = 0; k < m; k++) s += longint'(slope_weight(m, k)) * x[base+k];
    return s;
  endfunction

  function automatic longint curv_sum(longint x[$], int m);
    longint s;
    int base;
    s = 0;
    base = x.size() - m;
    for (int k = 0; k < m; k++) s += longint'(curv_weight(m, k)) * x[base+k];
    return s;
  endfunction

  // Weight of SLOPE_MARGIN in the ratio test, D_m
  function automatic longint margin_weight(int m);
    case (m)
      4: return 16;
      5: return 11;
      6: return 9;
      7: return 7;
      default: return 6;
    endcase
  endfunction

  function automatic longint slope_readout(longint s, int m);
    return floor_div(s * slope_recip(m) + 32768, 65536);
  endfunction

  // ---------------------------------------------------------------------------
  // One register set, decoded into plain integers
  class fg_model_set;
    int period = 450;
    int dt_lh = 8;
    int dt_hl = 8;
    int min_on = 4;
    int min_off = 8;
    int max_on = 1500;
    int blank = 12;
    int adc_lat = 4;
    int phase_en = 8'hFF;
    int min_phases = 1;
    bit auto_phase = 0;
    bit bal_en = 0;
    int ratio = 'h18;
    int curv_min = 'h04;
    int persist = 2;
    bit peak_backstop = 0;
    int knee_shift = 2;
    int base_shift = 3;
    int knee_margin = 0;
    int base_bound = 'h100;
    int slope_margin = 'h18;
    int fit = 0;
    int diode = 0;
    int err_scale = 0;
    int vref_scale = 'h400;
    bit coef_sel = 0;
    bit nl_en = 0;
    bit nl_use_b = 0;
    int nl_thresh = 64;
    int nl_gain = 0;
    int duty_max = 'hE000;
    int aw_shift = 3;
    bit ff_en = 0;
    bit lead_en = 0;
    bit lift_en = 0;
    int err_avg = 0;
    longint coef[2][6];
    int add_th = 'h1FFF;
    int drop_th = 0;
    int bal_gain = 0;
    int bal_ki = 0;
    int bal_shift = 0;
    int avg_shift = 4;
    int trim_max = 256;
    int dwell = 8;
    int shed_count = 0;
    int vref_target = 0;
    int ss_interval = 64;
    int dvfs_interval = 64;
    int ovp_th = 64;
    int uvp_th = 64;
    int vdeb = 4;
    int release_th = 0;
    bit ss_taper = 0;
    bit pre_track = 0;
    int ocp_limit = 'h1FFF;
    int ocp_deb = 4;
    int neg_limit = 0;
    int hiccup_time = 1024;
    int retry_max = 3;
    int pg_win = 16;
    int pg_deb = 16;
    int gain[8];
    int offset[8];
    int inv_l[8];
    int knee_init[8];

    function new();
      for (int p = 0; p < 8; p++) begin
        gain[p] = 'h800;
        offset[p] = 0;
        inv_l[p] = 0;
        knee_init[p] = 'h1FFF;
      end
      foreach (coef[i, j]) coef[i][j] = 0;
    endfunction

    function fg_model_set copy();
      fg_model_set c;
      c = new();
      c.period = period;
      c.dt_lh = dt_lh;
      c.dt_hl = dt_hl;
      c.min_on = min_on;
      c.min_off = min_off;
      c.max_on = max_on;
      c.blank = blank;
      c.adc_lat = adc_lat;
      c.phase_en = phase_en;
      c.min_phases = min_phases;
      c.auto_phase = auto_phase;
      c.bal_en = bal_en;
      c.ratio = ratio;
      c.curv_min = curv_min;
      c.persist = persist;
      c.peak_backstop = peak_backstop;
      c.knee_shift = knee_shift;
      c.base_shift = base_shift;
      c.knee_margin = knee_margin;
      c.base_bound = base_bound;
      c.slope_margin = slope_margin;
      c.fit = fit;
      c.diode = diode;
      c.err_scale = err_scale;
      c.vref_scale = vref_scale;
      c.coef_sel = coef_sel;
      c.nl_en = nl_en;
      c.nl_use_b = nl_use_b;
      c.nl_thresh = nl_thresh;
      c.nl_gain = nl_gain;
      c.duty_max = duty_max;
      c.aw_shift = aw_shift;
      c.ff_en = ff_en;
      c.lead_en = lead_en;
      c.lift_en = lift_en;
      c.err_avg = err_avg;
      c.coef = coef;
      c.add_th = add_th;
      c.drop_th = drop_th;
      c.bal_gain = bal_gain;
      c.bal_ki = bal_ki;
      c.bal_shift = bal_shift;
      c.avg_shift = avg_shift;
      c.trim_max = trim_max;
      c.dwell = dwell;
      c.shed_count = shed_count;
      c.vref_target = vref_target;
      c.ss_interval = ss_interval;
      c.dvfs_interval = dvfs_interval;
      c.ovp_th = ovp_th;
      c.uvp_th = uvp_th;
      c.vdeb = vdeb;
      c.release_th = release_th;
      c.ss_taper = ss_taper;
      c.pre_track = pre_track;
      c.ocp_limit = ocp_limit;
      c.ocp_deb = ocp_deb;
      c.neg_limit = neg_limit;
      c.hiccup_time = hiccup_time;
      c.retry_max = retry_max;
      c.pg_win = pg_win;
      c.pg_deb = pg_deb;
      c.gain = gain;
      c.offset = offset;
      c.inv_l = inv_l;
      c.knee_init = knee_init;
      return c;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Programmed set as raw words, with the decode and clamps of the commit copy
  class fg_reg_file;
    int num_phases;
    bit [31:0] word[int];

    function new(int num_phases);
      this.num_phases = num_phases;
      reset();
    endfunction

    function void reset();
      word.delete();
      word[ADDR_PERIOD] = 450;
      word[ADDR_DEADTIME] = 32'h0808;
      word[ADDR_ON_LIMITS] = 32'h0804;
      word[ADDR_MAX_ON] = 1500;
      word[ADDR_SENSE] = 32'h040C;
      word[ADDR_PHASE_CFG] = ((1 << num_phases) - 1) | (1 << 8);
      word[ADDR_SAT_CFG] = 32'h0322_0418;
      word[ADDR_KNEE_MARGIN] = 0;
      word[ADDR_BASE_BOUND] = 'h100;
      word[ADDR_VREF_SCALE] = 'h400;
      word[ADDR_VLOOP_CFG] = (3 << 16) | (64 << 8);
      word[ADDR_NL_GAIN] = 0;
      word[ADDR_DUTY_MAX] = 'hE000;
      word[ADDR_ADD_TH] = 'h1FFF;
      word[ADDR_DROP_TH] = 0;
      word[ADDR_BALANCE] = (256 << 16) | (4 << 8);
      word[ADDR_BAL_KI] = 0;
      word[ADDR_PHASE_TIMING] = 8;
      word[ADDR_VREF_TARGET] = 0;
      word[ADDR_SLEW] = (64 << 16) | 64;
      word[ADDR_VPROT] = (4 << 16) | (64 << 8) | 64;
      word[ADDR_OCP] = (4 << 16) | 'h1FFF;
      word[ADDR_HICCUP] = (3 << 16) | 1024;
      word[ADDR_PGOOD] = (16 << 8) | 16;
      word[ADDR_SAT_MARGIN] = 'h18;
      word[ADDR_DISCHARGE] = 0;
      word[ADDR_PRECHECK] = 0;
      for (int i = 0; i < 6; i++) begin
        word[ADDR_COEF_A+4*i] = 0;
        word[ADDR_COEF_B+4*i] = 0;
      end
      for (int p = 0; p < num_phases; p++) begin
        word[ADDR_PHASE_BASE+PHASE_STRIDE*p+PH_GAIN] = 'h800;
        word[ADDR_PHASE_BASE+PHASE_STRIDE*p+PH_OFFSET] = 0;
        word[ADDR_PHASE_BASE+PHASE_STRIDE*p+PH_INV_L] = 0;
        word[ADDR_PHASE_BASE+PHASE_STRIDE*p+PH_KNEE_INIT] = 'h1FFF;
      end
    endfunction

    // Writable bits of a shadowed word, zero when the address is not a setting
    function bit [31:0] field_mask(int addr);
      if (addr >= ADDR_PHASE_BASE) begin
        int p, off;
        p   = (addr - ADDR_PHASE_BASE) / PHASE_STRIDE;
        off = (addr - ADDR_PHASE_BASE) % PHASE_STRIDE;
        if (p >= num_phases) return 0;
        case (off)
          PH_GAIN: return 32'h0FFF;
          PH_OFFSET: return 32'h1FFF;
          PH_INV_L: return 32'hFFFF;
          PH_KNEE_INIT: return 32'h3FFF;
          default: return 0;
        endcase
      end
      if (addr >= ADDR_COEF_A && addr < ADDR_COEF_A + 24) return 32'hFF_FFFF;
      if (addr >= ADDR_COEF_B && addr < ADDR_COEF_B + 24) return 32'hFF_FFFF;
      case (addr)
        ADDR_PERIOD: return 32'h07FF;
        ADDR_DEADTIME: return 32'h3F3F;
        ADDR_ON_LIMITS: return 32'hFFFF;
        ADDR_MAX_ON: return 32'h07FF;
        ADDR_SENSE: return 32'h1F7F;
        ADDR_PHASE_CFG: return 32'h3FFF;
        ADDR_SAT_CFG: return 32'h077F_FFFF;
        ADDR_KNEE_MARGIN: return 32'h3FFF;
        ADDR_BASE_BOUND: return 32'hFFFF;
        ADDR_VREF_SCALE: return 32'h0FFF;
        ADDR_VLOOP_CFG: return 32'h0107_FFFF;
        ADDR_NL_GAIN: return 32'hFFFF;
        ADDR_DUTY_MAX: return 32'hFFFF;
        ADDR_ADD_TH: return 32'h3FFF;
        ADDR_DROP_TH: return 32'h3FFF;
        ADDR_BALANCE: return 32'h07FF_1FFF;
        ADDR_BAL_KI: return 32'h0000_00FF;
        ADDR_PHASE_TIMING: return 32'hFFFF;
        ADDR_VREF_TARGET: return 32'h0FFF;
        ADDR_SLEW: return 32'hFFFF_FFFF;
        ADDR_VPROT: return 32'h3FFF_FFFF;
        ADDR_OCP: return 32'h000F_3FFF;
        ADDR_HICCUP: return 32'h000F_FFFF;
        ADDR_PGOOD: return 32'hFFFF;
        ADDR_SAT_MARGIN: return 32'h0FFF;
        ADDR_DISCHARGE: return 32'h3FFF;
        ADDR_PRECHECK: return 32'h00FF_0FFF;
        default: return 0;
      endcase
    endfunction

    function bit is_setting(int addr);
      return field_mask(addr) != 0;
    endfunction

    function bit [31:0] get(int addr);
      if (word.exists(addr)) return word[addr];
      return 0;
    endfunction

    // Decode with the copy clamps; clamped is set when any clamp acted
    function fg_model_set decode(output bit clamped);
      fg_model_set s;
      bit [31:0] w;
      s = new();
      clamped = 0;

      s.period = get(ADDR_PERIOD) & 'h7FF;
      if (s.period < PERIOD_MIN) begin
        s.period = PERIOD_MIN;
        clamped  = 1;
      end
      if (s.period > PERIOD_MAX) begin
        s.period = PERIOD_MAX;
        clamped  = 1;
      end

      w = get(ADDR_DEADTIME);
      s.dt_lh = w[5:0];
      s.dt_hl = w[13:8];
      if (s.dt_lh < DT_MIN) begin
        s.dt_lh = DT_MIN;
        clamped = 1;
      end
      if (s.dt_hl < DT_MIN) begin
        s.dt_hl = DT_MIN;
        clamped = 1;
      end

      w = get(ADDR_ON_LIMITS);
      s.min_on = w[7:0];
      s.min_off = w[15:8];
      if (s.min_on == 0) begin
        s.min_on = 1;
        clamped  = 1;
      end
      if (s.min_off == 0) begin
        s.min_off = 1;
        clamped   = 1;
      end

      if (s.period - s.dt_lh - s.dt_hl - s.min_off < s.min_on) begin
        s.dt_lh   = 8;
        s.dt_hl   = 8;
        s.min_off = 8;
        s.min_on  = 4;
        clamped   = 1;
      end

      s.max_on = get(ADDR_MAX_ON) & 'h7FF;
      if (s.max_on < s.min_on) begin
        s.max_on = s.min_on;
        clamped  = 1;
      end

      w = get(ADDR_SENSE);
      s.blank = w[6:0];
      s.adc_lat = w[12:8];
      if (s.adc_lat == 0) begin
        s.adc_lat = 1;
        clamped   = 1;
      end

      w = get(ADDR_PHASE_CFG);
      s.phase_en = w[7:0] & ((1 << num_phases) - 1);
      if (s.phase_en != w[7:0]) clamped = 1;
      if (s.phase_en == 0) begin
        s.phase_en = 1;
        clamped = 1;
      end
      s.min_phases = w[11:8];
      if (s.min_phases < 1) begin
        s.min_phases = 1;
        clamped = 1;
      end
      if (s.min_phases > num_phases) begin
        s.min_phases = num_phases;
        clamped = 1;
      end
      s.auto_phase = w[12];
      s.bal_en = w[13];

      w = get(ADDR_SAT_CFG);
      s.ratio = w[7:0];
      s.curv_min = w[15:8];
      s.persist = w[18:16];
      if (s.persist < 1) begin
        s.persist = 1;
        clamped   = 1;
      end
      if (s.persist > 4) begin
        s.persist = 4;
        clamped   = 1;
      end
      s.peak_backstop = w[19];
      s.knee_shift = w[22:20];
      s.base_shift = w[26:24];

      s.knee_margin = int'(sext(get(ADDR_KNEE_MARGIN), 14));
      s.base_bound = get(ADDR_BASE_BOUND) & 'hFFFF;
      s.vref_scale = get(ADDR_VREF_SCALE) & 'hFFF;

      w = get(ADDR_VLOOP_CFG);
      s.coef_sel = w[0];
      s.nl_en = w[1];
      s.nl_use_b = w[2];
      s.nl_thresh = w[15:8];
      s.aw_shift = w[18:16];
      s.ff_en = w[3];
      s.lead_en = w[4];
      s.lift_en = w[24];
      s.err_avg = w[7:5];
      s.nl_gain = get(ADDR_NL_GAIN) & 'hFFFF;
      s.duty_max = get(ADDR_DUTY_MAX) & 'hFFFF;
      for (int i = 0; i < 6; i++) begin
        s.coef[0][i] = sext(get(ADDR_COEF_A + 4 * i), 24);
        s.coef[1][i] = sext(get(ADDR_COEF_B + 4 * i), 24);
      end

      s.add_th = int'(sext(get(ADDR_ADD_TH), 14));
      s.drop_th = int'(sext(get(ADDR_DROP_TH), 14));
      w = get(ADDR_BALANCE);
      s.bal_gain = w[7:0];
      s.avg_shift = w[10:8];
      s.bal_shift = w[12:11];
      s.trim_max = w[26:16];
      s.bal_ki = get(ADDR_BAL_KI) & 'hFF;
      w = get(ADDR_PHASE_TIMING);
      s.dwell = w[7:0];
      s.shed_count = w[15:8];

      s.vref_target = get(ADDR_VREF_TARGET) & 'hFFF;
      w = get(ADDR_SLEW);
      s.ss_interval = w[15:0];
      s.dvfs_interval = w[31:16];
      w = get(ADDR_VPROT);
      s.ovp_th = w[7:0];
      s.uvp_th = w[15:8];
      s.vdeb = w[19:16];
      s.release_th = w[27:20];
      s.ss_taper = w[28];
      s.pre_track = w[29];
      w = get(ADDR_OCP);
      s.ocp_limit = int'(sext(w[13:0], 14));
      s.ocp_deb = w[19:16];
      w = get(ADDR_HICCUP);
      s.hiccup_time = w[15:0];
      s.retry_max = w[19:16];
      w = get(ADDR_PGOOD);
      s.pg_win = w[7:0];
      s.pg_deb = w[15:8];
      w = get(ADDR_SAT_MARGIN);
      s.slope_margin = w[7:0];
      s.fit = w[11:8];
      w = get(ADDR_PRECHECK);
      s.diode = w[11:0];
      s.err_scale = w[23:16];
      s.neg_limit = int'(sext(get(ADDR_DISCHARGE) & 'h3FFF, 14));

      for (int p = 0; p < num_phases; p++) begin
        int base;
        base = ADDR_PHASE_BASE + PHASE_STRIDE * p;
        s.gain[p] = get(base + PH_GAIN) & 'hFFF;
        s.offset[p] = int'(sext(get(base + PH_OFFSET), 13));
        s.inv_l[p] = get(base + PH_INV_L) & 'hFFFF;
        s.knee_init[p] = int'(sext(get(base + PH_KNEE_INIT), 14));
      end
      return s;
    endfunction
  endclass

  // Predicted truncation, for latency and detection-rate measurements
  class fg_trunc_rec;
    int phase;
    int cyc;
    longint cycle_serial;
    longint start;
    string kind;
    int sample_cyc;
    int sample_idx;
    longint valid_clock;
    longint request_clock;
    longint predicted_fall;
    longint observed_fall = -1;
    bit cancelled;
  endclass

  // ---------------------------------------------------------------------------
  // One switching cycle of one phase, as the model predicts it
  class fg_cycle;
    int phase;
    int cyc;
    longint serial;
    longint start;
    longint rise;
    int ton;
    bit skipped;
    longint fall;
    longint ls_rise;
    longint ls_off;
    longint hold_from = NEVER;
    longint hold_check = -1;
    bit truncated;
    bit cancelled;
    bit killed;
    bit late_request;
    longint request_clock = -1;
    int delivered;
    bit reported;
    longint report_clock = -1;

    // Latched settings
    int period;
    int dt_lh;
    int dt_hl;
    int min_off;
    int blank;
    int adc_lat;
    int duty;
    int trim;
    int y;

    // Detector context
    bit slope_mode;
    int useful;
    bit armed;
    longint expected;
    longint baseline;
    int knee;
    int knee_limit;
    int ratio;
    int curv_min;
    int persist;
    bit peak_backstop;
    int knee_shift;
    int base_shift;
    int base_bound;
    int slope_margin;
    int fit_len;

    // Pre-check context in 1/256 LSB: rise R, off-time fall F, dead-time fall
    // D, whether Vout was in its window at the start, the phase's previous
    // start and whether a commit activated since it
    longint rise_slope;
    longint off_slope;
    longint diode_term;
    bit in_window;
    bit err_rule;
    bit err_low;
    bit err_ceiling;
    longint prev_start = -1;
    bit after_activation;

    // First request of the cycle
    bit raised;
    longint precheck_clock = -1;
    string trig_kind = "";
    int trig_idx = -1;
    int trig_sample_cyc = -1;
    longint trig_valid_clock = -1;
    longint trig_lane_clock = -1;
    longint trig_x;

    // Correction learning
    int first_count;
    bit first_broken;
    longint early_slope;
    bit curv3_failed;

    // Scoreboard bookkeeping
    fg_trunc_rec trunc;
    bit gate_bad;
    bit hs_seen;
    longint observed_fall = -1;
  endclass

  // Sample on the lane, or a drop marker
  class fg_lane_item;
    int phase;
    bit drop;
    longint x;
    int code;
    int cyc;
    bit on;
    bit blanked;
    int idx;
    longint strobe_clock;
    longint valid_clock;
    longint lane_clock;
  endclass

  // Due conversion of one phase
  typedef struct {
    longint due;
    longint strobe;
    int cyc;
    bit on;
    bit blanked;
    int idx;
  } fg_due_t;

  // Loss of one report on its way to the pending loss: the report clock, the
  // phase, the loss in 2^-24 duty and, for the new-period probe, the clocks
  // lost and the trim
  typedef struct {
    longint report;
    int phase;
    longint value;
    longint clocks;
    longint trim;
  } fg_loss_t;

  // Shed event
  typedef struct {
    int phase;
    longint clock;
  } fg_shed_t;

  // Frame evaluated while running: the mask in force after its edge, the
  // marks it took, and whether its drop run reached DWELL and whether an add
  // or a nonlinear-path request came in the same frame
  typedef struct {
    longint wrap;
    int mask;
    int sheds;
    bit drop;
    bit add;
  } fg_frame_t;

  // One step of a balance update in flight: the integrator read (BAL_READ),
  // the integrator write (BAL_INTEG) or the trim write (BAL_TRIM)
  typedef enum int {
    BAL_READ,
    BAL_INTEG,
    BAL_TRIM
  } fg_bal_kind_e;

  typedef struct {
    longint clock;
    fg_bal_kind_e kind;
    int phase;
    longint e;
    longint ei;
    longint kp;
    longint ki;
    int shift;
    longint limit;
    longint value;
  } fg_bal_step_t;

  // Inputs and outcome of one balance frame, written out for the independent check
  typedef struct {
    longint wrap;
    bit run;
    bit in_soft_start;
    bit clear;
    int mask;
    int next_mask;
    int ready;
    int trunc;
    longint vin;
    int period;
    int gain;
    int ki;
    int shift;
    int trim_max;
    longint y[8];
    longint integ_before[8];
    int trim_before[8];
  } fg_bal_dump_t;

  // ---------------------------------------------------------------------------
  // Clock-by-clock model of the whole block
  class fg_model;
    int num_phases;
    int sample_width;
    int window;
    int cur_w;

    // Latencies of the interface; a plusarg may override one for a trial
    int vloop_lat = VLOOP_LAT;
    int bal_lat = 13;
    bit bal_trunc[8];
    bit frame_trunc[8];
    bit bal_live;
    int phase_avg_lat = 7;
    int precheck_lat = PRECHECK_LAT;
    int prot_lat = 2;
    int sat_fault_lat = 10;
    int mask_load_lead = 4;
    int preload_lat = 20;
    bit shed_at_report = 1;

    // Event trace for debugging
    bit trace;

    // Time
    longint now;
    longint first_clock;
    bit in_reset = 1;
    bit keep_cycles = 1;

    // Registers
    fg_reg_file prog;
    fg_model_set act;
    fg_model_set pend;
    fg_model_set act_hist[$];
    longint act_from[$];
    bit commit_busy;
    longint copy_clock;
    bit knee_mark[8];
    bit knee_mark_pend[8];
    bit knee_load[8];
    longint knee_load_at;
    bit ctrl_en;
    int irq_en;
    int status;
    int shed_bits;
    longint counters[6];
    int count_trunc[8];
    int count_drop[8];

    // Master counter and phase mask
    int master;
    int mask;
    int offset[8];
    bit mask_pending;
    int mask_next;
    int shed_next;
    bit idle_load;
    int idle_mask;
    longint idle_last_clock;
    int idle_last_mask;
    longint idle_mask_clock;
    longint frame_run_clock;

    // PWM
    fg_cycle cur[8];
    // The last cycle of a parked phase, which still teaches at its next start
    fg_cycle parked[8];
    fg_cycle by_id[8][16];
    int cyc_id[8];
    int dither[8];
    longint low_duty[8];
    bit defer_pending[8];
    bit idle_pending[8];
    bit idle[8];
    bit idle_before[8];
    bit first_pulse[8];
    longint cycle_serial;
    int on_strobes[8];
    longint precheck_at[8];
    fg_cycle precheck_cycle[8];
    int precheck_sample_lat = 2;
    longint verr_seen_at[2];
    longint verr_seen_e[2];
    int verr_seen_win[2];
    longint err_rule_at[$];
    longint err_rule_e[$];
    int err_rule_win[$];
    longint last_start[8];
    longint last_fall[8];
    bit hs_before[8];
    bit activated[8];
    bit lane_seen[8];
    longint lane_x[8];
    bit lane_on[8];
    int lane_cyc[8];
    longint lane_at[8];
    bit hs_now[8];
    bit ls_now[8];
    int cyc_now[8];

    int pwm_event_next[5];

    // Sense
    fg_due_t due_q[8][$];
    fg_lane_item lane_q[$];
    bit strobe_now[8];
    int strobe_lat[8];
    longint last_strobe[8];
    longint sample_err_at[$];

    // Detector state per phase
    longint win_x[8][$];
    int win_cyc[8];
    bit win_open[8];
    int win_n[8];
    int ratio_run[8];
    int curv_last[8];
    int dec_count[8];
    int knee[8];
    longint knee_floor[8];
    longint knee_ceiling[8];
    bit knee_taught[8];
    // Correction in 1/128 of Q.4, and rounded to Q.4 as the baseline uses it.
    // The design's register takes a new correction three clocks after the
    // start, so BASE reads the one before until corr_from.
    longint corr_fine[8];
    longint corr[8];
    longint corr_before[8];
    longint corr_from[8];
    longint last_off_x[8];
    longint vin_first = -1;
    longint vin_at[$];
    int vin_val[$];
    int vref_hist[$];
    longint req_clock_q[$];
    int req_phase_q[$];
    int req_cyc_q[$];

    // Voltage loop
    longint last_accept = -1;
    longint e_hist[3];
    longint v_hist[3];
    longint coef_prev[2][6];
    int duty;
    longint duty_at_q[$];
    int duty_val_q[$];
    longint loss[8];
    longint newest_loss[8];
    longint newest_clocks[8];
    longint newest_trim[8];
    fg_loss_t loss_write_q[$];
    fg_loss_t loss_least_q[$];
    fg_loss_t loss_take_q[$];
    longint nl_req_q[$];
    longint ff_sum;
    longint ff_step;
    longint ff_step_at_q[$];
    longint ff_step_val_q[$];
    int seq_before_clock;
    bit nl_request;
    bit loop_ready;

    // Ramp lift: the ramp flag H, the lift in force K and the pending lift
    // P, and the update of the newest sample that acts on them
    bit lift_ramp;
    longint lift_kept;
    longint lift_pending;
    bit lift_due;
    longint lift_sample;
    bit lift_ramping;
    longint lift_size;
    bit lift_decided;
    longint lift_taken_at;

    // Loop events counted for the tests
    longint nl_samples;
    longint nl_discards;
    longint sf_samples;
    longint sf_largest;
    longint sf_last;
    longint sf_last_clock = -1;
    longint ff_samples;
    longint bound_samples;
    longint last_stop = -1;
    bit nl_keep_shortfall;

    // A frame resolved while running whose wrap edge finds the sequencer
    // stopped: set means its sheds still land there, clear means the idle
    // reload discards them

    // Superseded loop rules, for showing that a test tells them apart
    bit probe_new_period;
    bit probe_sum_losses;
    bit probe_duty_max_bound;
    longint loss_clocks[8];
    longint loss_trim[8];

    // Soft-start preload
    int seq_last;
    bit preload_pending;
    longint preload_at;
    longint gate_until;
    int preload_duty;
    longint preload_coef[2][6];
    bit first_after_preload;
    bit history_held;
    longint e_win[$];
    longint held_part[2];

    // Phase management
    longint avg[8];
    bit acc_open[8];
    int acc_cyc[8];
    longint acc_sum[8];
    int acc_count[8];
    int acc_n[8];
    longint acc_rn[8];
    bit acc_broken[8];
    int newest_id[8][2];
    int newest_period[8][2];
    int newest_count[8];
    longint last_lane_x[8];
    longint avg_at_q[$];
    int avg_phase_q[$];
    longint avg_y_q[$];
    bit avg_seed_q[8][$];
    bit reseed[8];
    bit frame_reseed[8];
    bit moving[8];
    int newest_n[8][2];

    // Phase management of the previous revision, for runs against it:
    // offsets loaded at once, PERIOD / 4 samples per average, no reseeded
    // average and no run holds
    bit old_phase;
    longint frame_avg[8];
    int frame_mask;
    int frame_shed;
    int frame_pending;
    int frame_run[8];
    bit frame_running;
    longint frame_y[8];
    bit frame_ready[8];

    // Balance: newest cycle averages, ready bits, trims and integrators, with
    // the updates that land on later edges
    longint cycle_y[8];
    bit ready[8];
    int trim[8];
    longint integ[8];
    longint yset_at[$];
    int yset_phase[$];
    longint yset_val[$];
    fg_bal_step_t bal_steps[$];
    int bal_dump;
    longint dump_vin;
    bit dump_soft;
    fg_bal_dump_t dump_frames[$];
    int add_run;
    int drop_run;
    int shed_run[8];
    bit shed_flag[8];
    fg_shed_t sheds[$];
    fg_frame_t frames[$];

    // Sequencer
    int seq;
    int vref;
    int ramp_count;
    int taper;
    bit brake;
    bit brake_armed;
    longint brake_low;
    bit brake_pending;
    longint brake_e;
    longint brake_samples;
    int brake_quiet;
    int brake_age;
    longint hiccup_count;
    int retries;
    int ovp_count;
    int uvp_count;
    int ocp_count[8];
    bit pgood_q;
    int pg_count;
    int kill_kind;
    bit seq_to_soft;
    bit pgood_set;
    bit pgood_clear;
    bit seq_e_pending;
    bit seq_e_delayed;
    longint seq_e;
    longint seq_e_d;
    bit en_before;
    bit run_clock;
    bit neg_seen;
    longint discharge_ends;
    longint discharge_from;
    bit kill_after_stop;

    // Sequencer and PWM of the previous revision, for runs against it: no
    // shaped first and second pulse, no held cycle, and an OVP discharge
    // held to the end of the kill
    bit old_seq;
    longint fault_at_q[$];
    int fault_kind_q[$];

    // Predictions kept for the scoreboard
    fg_cycle done_cycles[$];
    fg_cycle finished[$];
    fg_trunc_rec truncs[$];
    int prechecks;
    int prechecks_err_low;
    int prechecks_fall;

    function new(int num_phases, int sample_width, int window);
      this.num_phases = num_phases;
      this.sample_width = sample_width;
      this.window = window;
      cur_w = sample_width + 2;
      prog = new(num_phases);
      hard_reset();
    endfunction

    // Reset of every flop
    function void hard_reset();
      bit unused;
      prog.reset();
      act = prog.decode(unused);
      act_hist.delete();
      act_from.delete();
      act_hist.push_back(act);
      act_from.push_back(0);
      pend = null;
      commit_busy = 0;
      ctrl_en = 0;
      irq_en = 0;
      status = 0;
      shed_bits = 0;
      foreach (counters[i]) counters[i] = 0;
      master = 0;
      mask = (1 << num_phases) - 1;
      mask_pending = 0;
      shed_next = 0;
      idle_load = 0;
      idle_mask = mask;
      idle_last_clock = -1;
      idle_last_mask = mask;
      idle_mask_clock = -1;
      frame_run_clock = -1;
      compute_offsets();
      cycle_serial = 0;
      knee_load_at = -1;
      foreach (pwm_event_next[i]) pwm_event_next[i] = 0;
      sample_err_at.delete();
      avg_at_q.delete();
      avg_phase_q.delete();
      avg_y_q.delete();
      foreach (avg_seed_q[p]) avg_seed_q[p].delete();
      foreach (reseed[p]) reseed[p] = 0;
      foreach (moving[p]) moving[p] = 0;
      for (int p = 0; p < 8; p++) begin
        knee_mark[p] = 0;
        knee_mark_pend[p] = 0;
        knee_load[p] = 0;
        last_strobe[p] = -100;
        acc_open[p] = 0;
        acc_broken[p] = 0;
        acc_sum[p] = 0;
        acc_count[p] = 0;
        newest_count[p] = 0;
        last_lane_x[p] = 0;
        count_trunc[p] = 0;
        count_drop[p] = 0;
        cur[p] = null;
        parked[p] = null;
        for (int k = 0; k < 16; k++) by_id[p][k] = null;
        cyc_id[p] = 0;
        dither[p] = 0;
        low_duty[p] = 0;
        defer_pending[p] = 0;
        idle_pending[p] = 0;
        idle[p] = 1;
        first_pulse[p] = 0;
        on_strobes[p] = 0;
        precheck_at[p] = -1;
        precheck_cycle[p] = null;
        last_start[p] = -1;
        last_fall[p] = -1;
        hs_before[p] = 0;
        activated[p] = 0;
        lane_seen[p] = 0;
        lane_x[p] = 0;
        lane_on[p] = 0;
        lane_cyc[p] = 0;
        lane_at[p] = -1;
        due_q[p].delete();
        win_x[p].delete();
        win_open[p] = 0;
        win_n[p] = 0;
        ratio_run[p] = 0;
        curv_last[p] = -100;
        dec_count[p] = 0;
        knee[p] = act.knee_init[p];
        knee_floor[p] = knee_floor_of(act.knee_init[p]);
        knee_ceiling[p] = act.knee_init[p];
        knee_taught[p] = 0;
        corr_fine[p] = 0;
        corr[p] = 0;
        corr_before[p] = 0;
        corr_from[p] = 0;
        last_off_x[p] = 0;
        avg[p] = 0;
        trim[p] = 0;
        integ[p] = 0;
        cycle_y[p] = 0;
        ready[p] = 0;
        bal_trunc[p] = 0;
        frame_trunc[p] = 0;
        shed_run[p] = 0;
        shed_flag[p] = 0;
        ocp_count[p] = 0;
        hs_now[p] = 0;
        ls_now[p] = 0;
      end
      lane_q.delete();
      vin_first = -1;
      vin_at.delete();
      dump_vin = 0;
      dump_frames.delete();
      vin_val.delete();
      vref_hist.delete();
      req_clock_q.delete();
      req_phase_q.delete();
      req_cyc_q.delete();
      last_accept = -1;
      coef_prev = act.coef;
      seq_last = SEQ_OFF;
      gate_until = -1;
      preload_at = -1;
      preload_duty = 0;
      clear_loop();
      loss_write_q.delete();
      loss_least_q.delete();
      loss_take_q.delete();
      foreach (verr_seen_at[i]) begin
        verr_seen_at[i] = -1;
        verr_seen_e[i] = 0;
        verr_seen_win[i] = 0;
      end
      err_rule_at.delete();
      err_rule_e.delete();
      err_rule_win.delete();
      foreach (newest_loss[p]) begin
        newest_loss[p] = 0;
        newest_clocks[p] = 0;
        newest_trim[p] = 0;
      end
      last_stop = -1;
      nl_req_q.delete();
      ff_step = 0;
      ff_step_at_q.delete();
      ff_step_val_q.delete();
      seq_before_clock = SEQ_OFF;
      nl_request = 0;
      lift_ramp = 0;
      lift_kept = 0;
      lift_pending = 0;
      lift_due = 0;
      lift_taken_at = -1;
      yset_at.delete();
      yset_phase.delete();
      yset_val.delete();
      bal_steps.delete();
      bal_live = 0;
      add_run = 0;
      drop_run = 0;
      seq = SEQ_OFF;
      vref = 0;
      ramp_count = 0;
      taper = 0;
      brake = 0;
      brake_armed = 0;
      brake_low = 0;
      brake_pending = 0;
      brake_quiet = 0;
      brake_age = 0;
      hiccup_count = 0;
      retries = 0;
      ovp_count = 0;
      uvp_count = 0;
      pgood_q = 0;
      pg_count = 0;
      kill_kind = KILL_NONE;
      kill_after_stop = 0;
      discharge_from = 0;
      fault_at_q.delete();
      fault_kind_q.delete();
      seq_e_pending = 0;
      seq_e_delayed = 0;
      seq_to_soft = 0;
      pgood_set = 0;
      pgood_clear = 0;
      neg_seen = 0;
    endfunction

    function void clear_loop();
      foreach (e_hist[i]) e_hist[i] = 0;
      foreach (v_hist[i]) v_hist[i] = 0;
      duty = 0;
      duty_at_q.delete();
      duty_val_q.delete();
      foreach (loss[p]) loss[p] = 0;
      foreach (loss_clocks[p]) loss_clocks[p] = 0;
      foreach (loss_trim[p]) loss_trim[p] = 0;
      ff_sum = 0;
      preload_pending = 0;
      first_after_preload = 0;
      history_held = 0;
      e_win.delete();
      loop_ready = 0;
    endfunction

    function void clear_pm_runs();
      add_run  = 0;
      drop_run = 0;
    endfunction

    function fg_model_set active_at(longint clock);
      for (int i = act_hist.size() - 1; i >= 0; i--) if (act_from[i] <= clock) return act_hist[i];
      return act_hist[0];
    endfunction

    // Target offsets of the mask in force, with the active PERIOD
    function void offset_targets(output int target[8]);
      int rank;
      longint cr;
      rank = 0;
      cr   = count_recip_int(popcount8(mask));
      for (int p = 0; p < 8; p++) begin
        target[p] = 0;
        if (p < num_phases && mask[p]) begin
          target[p] = int'((longint'(rank) * act.period * cr) >>> 16);
          rank++;
        end
      end
    endfunction

    function void compute_offsets();
      int target[8];
      offset_targets(target);
      offset = target;
    endfunction

    // Offsets on a wrap edge where the mask may change. While the sequencer
    // runs, PERIOD stays and phases only leave, each offset moves by at most
    // PERIOD / 128 + 1 towards its target, and every other case loads it.
    function void move_offsets(int mask_before, bit reload);
      int target[8];
      int step;
      bit joins;
      offset_targets(target);
      step  = act.period / 128 + 1;
      joins = (mask & ~mask_before) != 0;
      for (int p = 0; p < 8; p++) begin
        moving[p] = 0;
        if (!mask[p]) offset[p] = 0;
        else if (reload || !run_clock || joins || old_phase) offset[p] = target[p];
        else begin
          offset[p] += int'(clamp(target[p] - offset[p], -step, step));
          moving[p] = offset[p] != target[p];
        end
      end
    endfunction

    function bit running();
      return seq == SEQ_SOFT_START || seq == SEQ_RUN;
    endfunction

    function bit kill_on();
      return seq == SEQ_FAULT_WAIT || seq == SEQ_LATCHED || brake || kill_after_stop;
    endfunction

    function void bump(int which);
      if (counters[which] < 16'hFFFF) counters[which]++;
    endfunction

    function int slot(longint clock);
      return int'((clock - first_clock) & 3);
    endfunction

    function int strobe_slot(int p, int adc_lat);
      return ((p - adc_lat) % 4 + 4) % 4;
    endfunction

    // Newest Vin code whose valid came in clock last or earlier, none before any
    function longint newest_vin(longint last, longint none);
      for (int i = vin_at.size() - 1; i >= 0; i--) if (vin_at[i] <= last) return vin_val[i];
      return none;
    endfunction

    // Expected slope of phase p as seen in clock c, from the Vout of the error
    // rule when it takes one
    function longint expected_slope(int p, longint c);
      fg_model_set s;
      longint vin, vout, diff, e;
      s    = active_at(c - EXP_SLOPE_LAT);
      vin  = newest_vin(c - EXP_SLOPE_LAT, 0);
      vout = err_vout(c, 1);
      diff = vin - ((vout >= 0) ? vout : ref_codes(s));
      if (diff < 0) diff = 0;
      e = (diff * s.inv_l[p]) >>> 12;
      if (e > 32767) e = 32767;
      return e;
    endfunction

    function longint trim_sample(int p, int code, longint valid_clock);
      fg_model_set s;
      longint x, lim;
      s   = active_at(valid_clock + 1);
      x   = floor_div(longint'(code) * s.gain[p] - longint'(s.offset[p]) * s.gain[p] + 1024, 2048);
      lim = longint'(1) << (cur_w - 1);
      return clamp(x, -lim, lim - 1);
    endfunction

    // -------------------------------------------------------------------------
    // Outputs in the current clock, from the state held at its start
    function void eval_outputs();
      for (int p = 0; p < 8; p++) begin
        hs_now[p] = 0;
        ls_now[p] = 0;
        strobe_now[p] = 0;
        cyc_now[p] = cyc_id[p];
        if (p >= num_phases) continue;
        if (cur[p] != null) begin
          fg_cycle c;
          c = cur[p];
          hs_now[p] = !c.skipped && now >= c.rise && now < c.fall;
          ls_now[p] = (now >= c.ls_rise || now >= c.hold_from) && now < c.ls_off;
        end

        // The slot follows the ADC_LAT of the clock before, and a slot move
        // that would bring two strobes closer than four clocks skips one.
        strobe_lat[p] = active_at(now - 1).adc_lat;
        strobe_now[p] = (now != first_clock) && slot(now) == strobe_slot(p, strobe_lat[p]) &&
            now - last_strobe[p] >= 4;
        if (strobe_now[p]) last_strobe[p] = now;
      end
    endfunction

    // -------------------------------------------------------------------------
    // APB: response in this clock and the write or read effect at its end
    function bit apb_error(bit [11:0] addr, bit write, bit [3:0] strb, bit [31:0] wdata);
      int a;
      a = addr;
      if (write && strb == 0) return 0;
      if (a[1:0] != 0) return 1;
      if (!mapped(a)) return 1;
      if (!write) return 0;
      if (read_only(a)) return 1;
      if (a == ADDR_COMMIT && strb[0] && wdata[0] && commit_busy) return 1;
      return 0;
    endfunction

    function bit mapped(int a);
      if (a >= ADDR_PHASE_BASE) return a < ADDR_PHASE_BASE + PHASE_STRIDE * num_phases;
      if (a <= ADDR_DUTY) return 1;
      if (a >= ADDR_PERIOD && a <= ADDR_PGOOD) return 1;
      if (a == ADDR_SAT_MARGIN) return 1;
      if (a == ADDR_DISCHARGE) return 1;
      if (a == ADDR_PRECHECK) return 1;
      if (a >= ADDR_CNT_SAMPLE_ERR && a <= ADDR_CNT_VERR_EARLY) return 1;
      if (a >= ADDR_COEF_A && a < ADDR_COEF_A + 24) return 1;
      if (a >= ADDR_COEF_B && a < ADDR_COEF_B + 24) return 1;
      if (a == ADDR_BAL_KI) return 1;
      return 0;
    endfunction

    function bit read_only(int a);
      if (a >= ADDR_PHASE_BASE) begin
        int off;
        off = (a - ADDR_PHASE_BASE) % PHASE_STRIDE;
        return off == PH_KNEE || off == PH_BASE || off == PH_AVG_TRIM;
      end
      return a == ADDR_ID || a == ADDR_STATE || a == ADDR_LOG_STATUS || a == ADDR_DUTY
          || a == ADDR_FAULT_LOG;
    endfunction

    // Read value of a register and the bits the model predicts
    function bit [31:0] read_value(int a, output bit [31:0] value);
      bit known;
      value = 0;
      if (a == ADDR_STATE) begin
        value[2:0] = 3'(seq);
        value[3] = brake;
        value[15:8] = 8'(mask);
        value[23:16] = 8'(shed_bits);
        value[27:24] = 4'(retries);
        value[28] = pgood_q;
        value[30] = vin_first >= 0;
        value[31] = commit_busy;
        return 32'hDFFF_FF0F;
      end
      known = read_known(a, value);
      return known ? 32'hFFFF_FFFF : 32'h0;
    endfunction

    function bit read_known(int a, output bit [31:0] value);
      value = 0;
      if (prog.is_setting(a)) begin
        int off;
        off   = (a >= ADDR_PHASE_BASE) ? (a - ADDR_PHASE_BASE) % PHASE_STRIDE : -1;
        value = prog.get(a) & prog.field_mask(a);
        return 1;
      end
      if (a >= ADDR_PHASE_BASE) begin
        int p, off;
        p   = (a - ADDR_PHASE_BASE) / PHASE_STRIDE;
        off = (a - ADDR_PHASE_BASE) % PHASE_STRIDE;
        case (off)
          PH_BASE: begin
            value = 32'(now >= corr_from[p] ? corr[p] : corr_before[p]) & 32'hFFFF;
            return 1;
          end

          // A taught knee may land at any clock up to the phase's next start
          PH_KNEE: begin
            value[13:0] = 14'(knee[p]);
            return !knee_taught[p];
          end
          PH_COUNT: begin
            value = (count_drop[p] << 16) | count_trunc[p];
            return 1;
          end
          PH_AVG_TRIM: begin
            value[13:0]  = 14'(avg[p] >>> 8);
            value[27:16] = 12'(trim[p]);
            return 1;
          end
          default: return 0;
        endcase
      end
      case (a)
        ADDR_ID: begin
          value = {ID_VERSION, 4'h0, 4'(window), 4'(sample_width), 4'(num_phases), ID_CODE};
          return 1;
        end
        ADDR_CTRL: begin
          value = ctrl_en;
          return 1;
        end
        ADDR_COMMIT: begin
          value = commit_busy;
          return 1;
        end
        ADDR_IRQ_EN: begin
          value = irq_en;
          return 1;
        end
        ADDR_SHED: begin
          value = shed_bits;
          return 1;
        end
        ADDR_DUTY: begin
          value = duty_now();
          return 1;
        end
        default: ;
      endcase
      if (a >= ADDR_CNT_SAMPLE_ERR && a <= ADDR_CNT_VERR_EARLY) begin
        value = 32'(counters[(a-ADDR_CNT_SAMPLE_ERR)/4]);
        return 1;
      end
      return 0;
    endfunction

    function int duty_now();
      return running() ? duty : 0;
    endfunction

    function void apb_effect(ref fg_port_snap_t s);
      int a;
      bit [31:0] bytes, w;
      a = s.paddr;
      if (!(s.psel && s.penable)) return;
      if (apb_error(s.paddr, s.pwrite, s.pstrb, s.pwdata)) return;
      if (!s.pwrite) return;
      if (s.pstrb == 0) return;
      note($sformatf("APB write 0x%03h data %08h strb %b", s.paddr, s.pwdata, s.pstrb));
      for (int b = 0; b < 4; b++) bytes[8*b+:8] = s.pstrb[b] ? 8'hFF : 8'h00;

      if (prog.is_setting(a)) begin
        w = prog.get(a);
        w = (w & ~bytes) | (s.pwdata & bytes);

        // A current field is cut to CUR_W bits only when byte 0 or 1 was
        // written, so a reset value of 0x1FFF survives a high-byte write
        if (current_field(a) && s.pstrb[1:0] != 0) w[13:0] = 14'(sext(w, cur_w));
        prog.word[a] = w & prog.field_mask(a);
        if (a >= ADDR_PHASE_BASE && (a - ADDR_PHASE_BASE) % PHASE_STRIDE == PH_KNEE_INIT)
          knee_mark[(a-ADDR_PHASE_BASE)/PHASE_STRIDE] = 1;
        return;
      end
      if (a >= ADDR_CNT_SAMPLE_ERR && a <= ADDR_CNT_VERR_EARLY) begin
        if (s.pstrb[1:0] != 0) counters[(a-ADDR_CNT_SAMPLE_ERR)/4] = 0;
        return;
      end
      if (a >= ADDR_PHASE_BASE) begin
        int p;
        p = (a - ADDR_PHASE_BASE) / PHASE_STRIDE;
        if ((a - ADDR_PHASE_BASE) % PHASE_STRIDE == PH_COUNT) begin
          if (s.pstrb[1:0] != 0) count_trunc[p] = 0;
          if (s.pstrb[2]) count_drop[p] = 0;
        end
        return;
      end
      case (a)
        ADDR_CTRL: if (s.pstrb[0]) ctrl_en = s.pwdata[0];
        ADDR_IRQ_EN: begin
          w = (32'(irq_en) & ~bytes) | (s.pwdata & bytes);
          irq_en = w[15:0];
        end
        ADDR_STATUS: status = status & ~(s.pwdata & bytes);
        ADDR_SHED: shed_bits = shed_bits & ~(s.pwdata & bytes);
        ADDR_COMMIT: if (s.pstrb[0] && s.pwdata[0]) commit_copy();
        default: ;
      endcase
    endfunction

    function bit current_field(int a);
      if (a >= ADDR_PHASE_BASE) return (a - ADDR_PHASE_BASE) % PHASE_STRIDE == PH_KNEE_INIT;
      return a == ADDR_KNEE_MARGIN || a == ADDR_ADD_TH || a == ADDR_DROP_TH || a == ADDR_OCP ||
          a == ADDR_DISCHARGE;
    endfunction

    function void commit_copy();
      bit clamped;
      pend = prog.decode(clamped);
      if (clamped) status |= (1 << ST_CFG_ERR);
      commit_busy = 1;
      copy_clock = now;
      knee_mark_pend = knee_mark;
      foreach (knee_mark[p]) knee_mark[p] = 0;
    endfunction

    // PWM stale, defer, dropped-start and late events reach the counters one
    // clock after the event
    function void pwm_events();
      for (int i = 1; i <= 4; i++) begin
        for (int k = 0; k < pwm_event_next[i]; k++) bump(i);
        if (pwm_event_next[i] > 0) status |= (1 << status_of_counter(i));
        pwm_event_next[i] = 0;
      end
    endfunction

    function int status_of_counter(int i);
      case (i)
        1: return ST_STALE;
        2: return ST_DEFER;
        3: return ST_START_DROP;
        default: return ST_LATE;
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Sense: strobes, due samples, valids and the lane
    function void sense_step(ref fg_port_snap_t s);
      for (int p = 0; p < num_phases; p++) begin
        if (strobe_now[p]) begin
          fg_due_t d;
          fg_cycle c;
          c = cur[p];
          d.due = now + strobe_lat[p];
          d.strobe = now;
          d.cyc = cyc_now[p];
          d.on = hs_now[p];
          d.blanked = 0;
          d.idx = 0;
          if (hs_now[p]) begin
            d.blanked = (now - c.rise) < c.blank;
            d.idx = on_strobes[p] > 31 ? 31 : on_strobes[p];
          end
          push_due(p, d);
        end
        if (hs_now[p]) begin
          if (strobe_now[p]) on_strobes[p]++;
        end else begin
          on_strobes[p] = 0;
        end
      end

      for (int p = 0; p < num_phases; p++) begin
        bit due_found;
        fg_due_t d;
        due_found = 0;
        while (due_q[p].size() > 0 && due_q[p][0].due < now) void'(due_q[p].pop_front());
        if (due_q[p].size() > 0 && due_q[p][0].due == now) begin
          d = due_q[p].pop_front();
          due_found = 1;
        end
        if (due_found) begin
          fg_lane_item it;
          it = new();
          it.phase = p;
          it.cyc = d.cyc;
          it.on = d.on;
          it.blanked = d.blanked;
          it.idx = d.idx;
          it.strobe_clock = d.strobe;
          it.valid_clock = now;
          it.lane_clock = now + LANE_LAT;
          if (s.isense_valid[p]) begin
            it.drop = 0;
            it.code = s.isense_code[p] & ((1 << sample_width) - 1);
            // An on-time conversion at the converter's floor counts as blanked
            if (it.on && it.code == 0) it.blanked = 1;
          end else begin
            it.drop = 1;
          end
          lane_q.push_back(it);
        end else if (s.isense_valid[p]) begin
          sample_err_at.push_back(now + LANE_LAT);
        end
      end
    endfunction

    // Two conversions due in one clock count as one, with the newer tag
    function void push_due(int p, fg_due_t d);
      for (int i = 0; i < due_q[p].size(); i++) begin
        if (due_q[p][i].due == d.due) begin
          due_q[p][i] = d;
          return;
        end
      end
      due_q[p].push_back(d);
      due_q[p].sort() with (item.due);
    endfunction

    // Lane items of this clock: averages, OCP and the detector
    function void lane_step();
      while (sample_err_at.size() > 0 && sample_err_at[0] <= now) begin
        void'(sample_err_at.pop_front());
        bump(0);
        status |= (1 << ST_SAMPLE_ERR);
      end
      while (lane_q.size() > 0 && lane_q[0].lane_clock <= now) begin
        fg_lane_item it;
        it = lane_q.pop_front();
        if (!it.drop) it.x = trim_sample(it.phase, it.code, it.valid_clock);
        lane_item(it);
      end
    endfunction

    function void lane_item(fg_lane_item it);
      int p;
      bit post;
      p = it.phase;
      post = it.on && !it.blanked;

      average_item(it);
      if (!it.drop && !it.on) last_off_x[p] = it.x;
      if (!it.drop) begin
        lane_seen[p] = 1;
        lane_x[p] = it.x;
        lane_on[p] = it.on;
        lane_cyc[p] = it.cyc;
        lane_at[p] = it.lane_clock;
      end

      // Overcurrent
      if (!running()) ocp_count[p] = 0;
      else if (!it.drop && post) begin
        if (it.x >= act.ocp_limit) begin
          ocp_count[p]++;
          if (ocp_count[p] >= (act.ocp_deb == 0 ? 1 : act.ocp_deb)) raise_fault(FAULT_OCP);
        end else begin
          ocp_count[p] = 0;
        end
      end
      discharge_sample(it);

      if (it.drop) begin
        status |= (1 << ST_SAMPLE_DROP);
        if (count_drop[p] != 8'hFF) count_drop[p]++;
        note($sformatf(
             "phase %0d drop marker, due %0d, tag cyc %0d on %0d blanked %0d",
             p,
             it.valid_clock,
             it.cyc,
             it.on,
             it.blanked
             ));
        if (win_open[p] && win_n[p] > 0) begin
          fg_cycle wc;
          wc = by_id[p][win_cyc[p]];
          if (wc != null) wc.first_broken = 1;
        end
        if (post) begin
          fg_cycle dc;
          dc = by_id[p][it.cyc];
          if (dc != null) dc.first_broken = 1;
        end
        restart_window(p);
        return;
      end
      if (!post) begin
        win_open[p] = 0;
        return;
      end
      detect(it);
    endfunction

    function longint knee_floor_of(longint seed);
      return seed - floor_div(seed, 4);
    endfunction

    // Whole-cycle average: the first N samples tagged with one cycle id. A drop
    // marker stands in as a repeat of the phase's previous real sample.
    function void average_item(fg_lane_item it);
      int p, which;
      longint x;
      p = it.phase;
      x = it.drop ? last_lane_x[p] : it.x;
      last_lane_x[p] = x;

      // A phase out of the mask keeps no sum
      if (!mask[p]) begin
        acc_broken[p] = 1;
        return;
      end

      if (!acc_open[p] || acc_cyc[p] != it.cyc) begin
        which = -1;
        for (int k = 0; k < newest_count[p]; k++) if (newest_id[p][k] == it.cyc) which = k;
        if (which < 0) begin
          if (acc_open[p] && !acc_broken[p])
            note($sformatf("phase %0d average of cycle %0d voided by a sample of cycle %0d", p,
                           acc_cyc[p], it.cyc));
          acc_broken[p] = 1;
          return;
        end
        acc_open[p] = 1;
        acc_cyc[p] = it.cyc;
        acc_sum[p] = 0;
        acc_count[p] = 0;
        acc_broken[p] = 0;
        acc_n[p] = newest_n[p][which];
        acc_rn[p] = (longint'(1) << 30) / acc_n[p];
      end
      if (acc_broken[p] || acc_count[p] >= acc_n[p]) return;

      acc_sum[p] += x;
      acc_count[p]++;
      if (acc_count[p] == acc_n[p]) begin
        longint y = (acc_sum[p] * acc_rn[p]) >>> 22;
        avg_at_q.push_back(it.lane_clock + phase_avg_lat);
        avg_phase_q.push_back(p);
        avg_y_q.push_back(y);
        yset_at.push_back(it.lane_clock + 5);
        yset_phase.push_back(p);
        yset_val.push_back(y);
      end
    endfunction

    // A phase that leaves the mask voids its running sum
    function void void_averages(int old_mask, int new_mask);
      for (int p = 0; p < num_phases; p++) if (old_mask[p] && !new_mask[p]) acc_broken[p] = 1;
    endfunction

    // The average takes its new value in clock lane + PHASE_AVG_LAT. With
    // the reseed mark set it takes the cycle average itself.
    function void average_step();
      while (avg_at_q.size() > 0 && avg_at_q[0] <= now + 1) begin
        int p;
        longint y;
        longint at;
        bit seed;
        at = avg_at_q.pop_front();
        p = avg_phase_q.pop_front();
        y = avg_y_q.pop_front();
        seed = avg_seed_q[p].size() > 0 ? avg_seed_q[p].pop_front() : 0;
        if (seed && !old_phase) avg[p] = y;
        else avg[p] = avg[p] + ((y - avg[p]) >>> active_at(at - phase_avg_lat + 5).avg_shift);
      end
    endfunction

    function void restart_window(int p);
      win_x[p].delete();
      win_n[p] = 0;
      ratio_run[p] = 0;
      curv_last[p] = -100;
      dec_count[p] = 0;
    endfunction

    // Window, tests, persistence, peak test and learning for one sample
    function void detect(fg_lane_item it);
      int p, n, m;
      fg_cycle c;
      longint sum_s, sum_q;
      bit ratio_ok, curv_ok, confirm, peak, blocked;
      p = it.phase;
      if (!win_open[p] || win_cyc[p] != it.cyc) begin
        restart_window(p);
        win_open[p] = 1;
        win_cyc[p]  = it.cyc;
      end
      win_x[p].push_back(it.x);
      if (win_x[p].size() > window) void'(win_x[p].pop_front());
      n = win_n[p];
      win_n[p]++;
      c = by_id[p][it.cyc];
      if (c == null) return;

      ratio_ok = 0;
      curv_ok  = 0;
      if (n >= 3) begin
        m = (n + 1 < c.fit_len) ? n + 1 : c.fit_len;
        sum_s = slope_sum(win_x[p], m);
        sum_q = curv_sum(win_x[p], m);
        ratio_ok = 256 * sum_s >=
            (longint'(c.ratio) * c.baseline + longint'(c.slope_margin) * margin_weight(m)) *
            slope_norm(m);
        curv_ok = 16 * sum_q >= longint'(c.curv_min) * curv_norm(m);
        dec_count[p]++;
        if (ratio_ok) ratio_run[p]++;
        else ratio_run[p] = 0;
        if (curv_ok) curv_last[p] = dec_count[p];
      end

      // Learning record of the first run
      if (!c.first_broken && c.first_count < 4) begin
        c.first_count++;
        if (c.first_count == 4 && n == 3) begin
          c.early_slope  = slope_readout(sum_s, 4);
          c.curv3_failed = !curv_ok;
        end
      end

      if (trace)
        note($sformatf(
             "phase %0d sample cyc %0d n %0d x %0d valid %0d ratio %0d curv %0d run %0d curv_last %0d dec %0d",
             p,
             it.cyc,
             n,
             it.x,
             it.valid_clock,
             ratio_ok,
             curv_ok,
             ratio_run[p],
             curv_last[p],
             dec_count[p]
             ));
      // A pending pre-check counts as raised from its own request clock on. A
      // sample on the lane in the clock before it still confirms and teaches,
      // while a peak hit whose request would share that clock raises nothing.
      blocked = c.raised || (c.precheck_clock >= 0 && c.precheck_clock <= now);
      confirm = 0;
      if (n >= 3 && c.slope_mode && c.armed && !blocked && ratio_ok &&
          ratio_run[p] >= c.persist && dec_count[p] - curv_last[p] < c.persist + window - 1)
        confirm = 1;
      if (c.precheck_clock == now + 1) blocked = 1;
      peak = (it.x >= c.knee_limit) && (!c.slope_mode || c.peak_backstop) && !blocked;

      if (confirm || peak) begin
        if (c.precheck_clock >= 0) begin
          drop_request(p, c.cyc, c.precheck_clock);
          c.precheck_clock = -1;
        end
        note($sformatf(
             "phase %0d %s request for cycle %0d, sample x %0d idx %0d valid %0d",
             p,
             confirm ? "slope" : "peak",
             it.cyc,
             it.x,
             it.idx,
             it.valid_clock
             ));
        c.raised = 1;
        c.trig_kind = confirm ? "slope" : "peak";
        c.trig_idx = it.idx;
        c.trig_sample_cyc = it.cyc;
        c.trig_valid_clock = it.valid_clock;
        c.trig_lane_clock = it.lane_clock;
        c.trig_x = it.x;
        push_request(p, it.cyc, now + 1);
        // The knee moves towards the sample, capped at the loaded KNEE_INIT
        if (confirm && it.x >= knee_floor[p]) begin
          knee[p] = knee[p] + int'(floor_div((it.x < knee_ceiling[p] ? it.x : knee_ceiling[p]) - knee[p],
                                             1 << c.knee_shift));
          knee_taught[p] = 1;
        end
      end
    endfunction

    function void drop_request(int p, int cyc, longint clock);
      foreach (req_clock_q[i])
      if (req_clock_q[i] == clock && req_phase_q[i] == p && req_cyc_q[i] == cyc) begin
        req_clock_q.delete(i);
        req_phase_q.delete(i);
        req_cyc_q.delete(i);
        return;
      end
    endfunction

    function void push_request(int p, int cyc, longint clock);
      int i;
      i = 0;
      while (i < req_clock_q.size() && req_clock_q[i] <= clock) i++;
      req_clock_q.insert(i, clock);
      req_phase_q.insert(i, p);
      req_cyc_q.insert(i, cyc);
    endfunction

    // -------------------------------------------------------------------------
    // PWM: requests, kill, reports, starts
    function void request_step();
      while (req_clock_q.size() > 0 && req_clock_q[0] <= now) begin
        int p, cyc;
        fg_cycle c;
        void'(req_clock_q.pop_front());
        p   = req_phase_q.pop_front();
        cyc = req_cyc_q.pop_front();
        c   = cur[p];
        if (cyc != cyc_id[p]) begin
          pwm_event_next[1]++;
          continue;
        end

        // A skipped pulse is cancelled like any other before its rise
        if (c == null || (c.skipped && now >= c.rise) || (!c.skipped && now >= c.fall)) begin
          pwm_event_next[4]++;
          if (c != null) begin
            c.late_request = 1;
            note($sformatf(
                 "phase %0d late request, cycle start %0d fall %0d skipped %0d",
                 p,
                 c.start,
                 c.fall,
                 c.skipped
                 ));
          end
          continue;
        end
        c.truncated = 1;
        c.request_clock = now;
        if (now + 1 <= c.rise) c.cancelled = 1;
        c.fall = now + 1;
        c.ls_rise = now + 1 + c.dt_hl;
        log_trunc(c);
      end
    endfunction

    // A skipped cycle whose DT_LH time runs into s + 3 with no kill is held
    // from s + 4
    function void hold_step();
      for (int p = 0; p < num_phases; p++) begin
        fg_cycle c;
        c = cur[p];
        if (c == null || c.hold_check != now) continue;
        if (!c.truncated && !c.killed && !kill_on()) c.hold_from = now + 1;
      end
    endfunction

    function void log_trunc(fg_cycle c);
      fg_trunc_rec t;
      t = new();
      t.phase = c.phase;
      t.cyc = c.cyc;
      t.cycle_serial = c.serial;
      t.start = c.start;
      t.kind = c.trig_kind;
      t.sample_cyc = c.trig_sample_cyc;
      t.sample_idx = c.trig_idx;
      t.valid_clock = c.trig_valid_clock;
      t.request_clock = c.request_clock;
      t.predicted_fall = c.fall;
      t.cancelled = c.cancelled;
      c.trunc = t;
      truncs.push_back(t);
    endfunction

    // Kill: every high side off from the next clock. OVP lets an active phase
    // finish its DT_HL time and then holds its low side on, while a phase out
    // of the mask drops both enables.
    function void kill_step();
      if (!kill_on()) return;
      for (int p = 0; p < num_phases; p++) begin
        fg_cycle c;
        bit discharge;
        c = cur[p];
        if (c == null) continue;
        discharge = kill_kind == KILL_LS_TIME && mask[p];
        if (now + 1 < c.fall) begin
          if (now + 1 <= c.rise) c.cancelled = 1;
          c.fall = now + 1;
          c.killed = 1;
          c.ls_rise = discharge ? c.fall + c.dt_hl : NEVER;
        end
        if (!discharge && c.ls_off > now + 1) c.ls_off = now + 1;
        if (!discharge && c.ls_rise > now) c.ls_rise = NEVER;
        if (!discharge) idle[p] = 1;
        c.killed = 1;
      end
    endfunction

    function longint report_clock(fg_cycle c);
      if (c.cancelled) return (c.fall > c.start + 3) ? c.fall : c.start + 3;
      if (c.skipped) return c.rise;
      return c.fall;
    endfunction

    function void report_step();
      for (int p = 0; p < num_phases; p++) begin
        fg_cycle c;
        c = cur[p];
        if (c == null || c.reported) continue;
        if (now != report_clock(c)) continue;
        c.reported = 1;
        c.report_clock = now;
        c.delivered = (c.fall <= c.rise) ? 0 : int'(c.fall - c.rise);
        // The part of the on-time that a positive trim asked for is not the
        // loop's loss
        if (mask[p]) begin
          fg_loss_t r;
          r.report = now;
          r.phase = p;
          r.clocks = longint'(c.ton > c.delivered ? c.ton - c.delivered : 0);
          r.trim = c.trim > 0 ? c.trim : 0;
          r.value = r.clocks * (((longint'(1) << 32) / c.period) >>> 8) - 256 * r.trim;
          if (r.value < 0) r.value = 0;
          loss_write_q.push_back(r);
          loss_least_q.push_back(r);
        end
        if (c.ton != c.delivered)
          note($sformatf("phase %0d report, shortfall %0d", p, c.ton - c.delivered));
        if (c.truncated) begin
          status |= (1 << ST_TRUNC);
          if (count_trunc[p] != 16'hFFFF) count_trunc[p]++;
        end
        if (c.truncated) bal_trunc[p] = 1;

        // A shed phase, or one whose shed waits for its wrap edge, counts nothing
        if (!running()) shed_run[p] = 0;
        else if (!shed_bits[p] && !(mask_pending && shed_next[p]))
          shed_run[p] = c.truncated ? shed_run[p] + 1 : 0;
      end
    endfunction

    // Shed marks of this clock, from the runs and the SHED_COUNT of the clock.
    // A mark holds until a frame takes it or the sequencer stops.
    function void mark_step();
      if (act.shed_count == 0) return;
      for (int p = 0; p < num_phases; p++)
        if (shed_run[p] >= act.shed_count && !shed_flag[p]) begin
          note($sformatf("phase %0d marked for shedding, run %0d", p, shed_run[p]));
          shed_flag[p] = 1;
        end
    endfunction

    function bit cycle_done(int p);
      fg_cycle c;
      c = cur[p];
      if (c == null) return 1;

      // A cutting kill leaves the phase idle, so it may start again as soon as
      // the kill is released, even when no would-be start parked it first
      if (c.killed && idle[p] && now >= c.fall) return 1;
      if (c.ls_rise >= NEVER) return 0;
      return now >= c.ls_rise + c.min_off - 1;
    endfunction

    function bit ovp_discharge(int p);
      return kill_on() && kill_kind == KILL_LS_TIME && mask[p];
    endfunction

    function bit parked_done(int p);
      return cycle_done(p) || (cur[p].killed && now >= cur[p].fall && cur[p].ls_rise >= NEVER);
    endfunction

    function void start_step();
      idle_before = idle;
      for (int p = 0; p < num_phases; p++) begin
        bit match, go;
        match = mask[p] && master == offset[p];
        go = running() && loop_ready && !kill_on();

        // A deferred start is cleared by a kill and needs the phase still active
        if (defer_pending[p] && kill_on()) defer_pending[p] = 0;
        if (defer_pending[p] && cycle_done(p)) begin
          defer_pending[p] = 0;
          if (go && mask[p]) begin
            start_cycle(p);
            continue;
          end
          idle_pending[p] = 1;
        end

        // Parking at the would-be start, or as soon as the cycle is done
        if (idle_pending[p] && cur[p] != null && parked_done(p)) begin
          idle_pending[p] = 0;
          go_idle(p);
        end
        if (idle_pending[p] && cur[p] == null) idle_pending[p] = 0;

        if (!mask[p] && master == 0) begin
          if (cur[p] != null && !defer_pending[p]) begin
            if (parked_done(p)) go_idle(p);
            else idle_pending[p] = 1;
          end
          continue;
        end
        if (!match) continue;

        if (go) begin
          if (idle_pending[p] || defer_pending[p]) pwm_event_next[3]++;
          else if (cycle_done(p)) start_cycle(p);
          else begin
            defer_pending[p] = 1;
            pwm_event_next[2]++;
          end
        end else if (cur[p] != null && !defer_pending[p] && !ovp_discharge(p)) begin
          if (parked_done(p)) go_idle(p);
          else idle_pending[p] = 1;
        end
      end
    endfunction

    function void go_idle(int p);
      if (cur[p] != null) begin
        retire(cur[p]);
        parked[p] = cur[p];
      end
      cur[p] = null;
      idle[p] = 1;
    endfunction

    function void retire(fg_cycle c);
      if (!c.reported) begin
        c.reported  = 1;
        c.delivered = (c.skipped || c.fall <= c.rise) ? 0 : int'(c.fall - c.rise);
      end
      finished.push_back(c);
    endfunction

    // A start in this clock: latch settings, on-time and detector context
    function void start_cycle(int p);
      fg_cycle c, prev;
      longint x, y, ub, scale;
      bit first, second;
      int acc;
      prev = cur[p];
      if (prev != null) begin
        learn_correction(p, prev);
        retire(prev);
      end else if (parked[p] != null) begin
        learn_correction(p, parked[p]);
      end
      parked[p] = null;

      c = new();
      c.phase = p;
      c.serial = cycle_serial++;
      c.cyc = (cyc_id[p] + 1) % 16;
      c.start = now;
      c.period = act.period;
      c.dt_lh = act.dt_lh;
      c.dt_hl = act.dt_hl;
      c.min_off = act.min_off;
      c.blank = act.blank;
      c.adc_lat = act.adc_lat;
      c.rise = now + 1 + act.dt_lh;
      c.duty = duty_now();
      c.trim = trim[p];
      c.ls_off = NEVER;

      // An idle phase starts from zero current, so in soft start its first
      // pulse is a little under half and its second an eighth over
      first = seq == SEQ_SOFT_START && idle_before[p] && !old_seq;
      second = first_pulse[p] && !idle_before[p];
      first_pulse[p] = first;
      scale = act.period;
      if (first) scale = act.period / 2 - act.period / 32;
      if (second) scale = act.period + act.period / 8;
      if (first || second)
        note($sformatf("phase %0d %s pulse, period %0d", p, first ? "first" : "second", scale));

      x = longint'(c.duty) + c.trim;
      if (x <= 0) begin
        c.skipped = 1;
        c.ton = 0;
        c.y = 0;
      end else begin
        y  = (x * scale) >>> 12;
        ub = act.max_on;
        if (act.period - act.dt_lh - act.dt_hl - act.min_off < ub)
          ub = act.period - act.dt_lh - act.dt_hl - act.min_off;
        c.y = int'(y);
        if (y >= 16 * ub || act.min_on > ub) c.ton = int'(ub);
        else if (y < 16 * act.min_on) begin
          // Below MIN_ON the pulses come at the density of the command
          low_duty[p] += y;
          if (low_duty[p] >= 16 * act.min_on) begin
            c.ton = act.min_on;
            low_duty[p] -= 16 * act.min_on;
          end else begin
            c.skipped = 1;
            c.ton = 0;
          end
        end else begin
          acc = dither[p] + int'(y % 16);
          c.ton = int'(y / 16) + (acc >= 16 ? 1 : 0);
          dither[p] = acc % 16;
        end
      end
      idle[p] = 0;
      c.fall = c.skipped ? c.rise : c.rise + c.ton;
      c.ls_rise = c.fall + c.dt_hl;

      // A skipped cycle that starts from the low-side time keeps the low side
      // on, from the start when the command is not positive, and otherwise
      // from s + 4 if the DT_LH time is still running in s + 3
      if (ls_now[p] && !old_seq) begin
        if (x <= 0) c.hold_from = now + 1;
        else if (c.ton == 0) c.hold_check = now + 3;
      end

      // Detector context
      c.expected = expected_slope(p, now);
      c.baseline = c.expected + corr[p];
      if (c.baseline < 0) c.baseline = 0;
      c.armed = vin_first >= 0 && vin_first <= now - EXP_SLOPE_LAT;
      c.knee = knee[p];
      c.knee_limit = knee[p] - act.knee_margin;
      knee_taught[p] = 0;
      c.ratio = act.ratio;
      c.curv_min = act.curv_min;
      c.persist = act.persist;
      c.peak_backstop = act.peak_backstop;
      c.knee_shift = act.knee_shift;
      c.base_shift = act.base_shift;
      c.base_bound = act.base_bound;
      c.slope_margin = act.slope_margin;
      c.fit_len = (act.fit >= 4 && act.fit < window) ? act.fit : window;
      c.useful = useful_strobes(p, c);
      c.slope_mode = c.useful >= 3 + c.persist;
      c.rise_slope = rise_slope(p, now) + 4 * corr[p];
      if (c.rise_slope < 0) c.rise_slope = 0;
      c.off_slope = off_slope(p, now);
      c.diode_term = diode_term(p, now);
      c.in_window = in_window();
      c.err_rule = err_rule_on(now);
      c.err_low = err_vout(now) >= 0;
      c.err_ceiling = err_at_ceiling(now);
      c.prev_start = last_start[p];
      c.after_activation = activated[p];
      last_start[p] = now;
      activated[p] = 0;

      if (!c.skipped) begin
        precheck_at[p] = now + precheck_sample_lat;
        precheck_cycle[p] = c;
      end

      note($sformatf(
           "phase %0d start cycle %0d ton %0d duty %0d trim %0d mode %s useful %0d base %0d knee %0d",
           p,
           c.cyc,
           c.ton,
           c.duty,
           c.trim,
           c.slope_mode ? "slope" : "peak",
           c.useful,
           c.baseline,
           c.knee_limit
           ));
      cur[p] = c;
      by_id[p][c.cyc] = c;
      cyc_id[p] = c.cyc;
      newest_id[p][1] = newest_id[p][0];
      newest_period[p][1] = newest_period[p][0];
      newest_n[p][1] = newest_n[p][0];
      newest_id[p][0] = c.cyc;
      newest_period[p][0] = c.period;

      // A cycle shortened by an offset move still holds N samples
      newest_n[p][0] = c.period / 4;
      if (moving[p]) newest_n[p][0] = (c.period - c.period / 128 - 1) / 4;
      if (newest_count[p] < 2) newest_count[p]++;
      if (keep_cycles) done_cycles.push_back(c);
    endfunction

    // Rise R_p, off-time fall F_p and dead-time fall D_p of phase p as seen
    // in clock c, in 1/256 LSB, from the Vin code, reference and settings of
    // clock c - EXP_SLOPE_LAT
    function longint ref_codes(fg_model_set s);
      longint vr;
      int idx;
      idx = vref_hist.size() - 1 - EXP_SLOPE_LAT;
      vr  = (idx >= 0) ? vref_hist[idx] : 0;
      return (vr * s.vref_scale) >>> 10;
    endfunction

    // Error rule in clock c: on when the ERR_SCALE of clock c - 6 is set and an
    // error valid came by clock c - 7. With the newest such sample more than
    // PG_WIN low, Vout in Vin codes is taken from it, and -1 stands for the
    // reference. A sample at the code ceiling gives no bound on Vout, so it is
    // taken as zero, which can only cut early.
    function bit err_rule_on(longint c);
      return active_at(c - 6).err_scale != 0 && err_rule_at.size() > 0 && err_rule_at[0] <= c - 7;
    endfunction

    // Index of the error sample that the rule takes in clock c, or -1 while the
    // rule is off
    function int err_rule_index(longint c);
      int i;
      if (!err_rule_on(c)) return -1;
      i = err_rule_at.size() - 1;
      while (err_rule_at[i] > c - 7) i--;
      return i;
    endfunction

    // A low sample at the code ceiling under the error rule in clock c
    function bit err_at_ceiling(longint c);
      int i = err_rule_index(c);
      return i >= 0 && err_rule_e[i] > err_rule_win[i] && err_rule_e[i] == VERR_CEILING;
    endfunction

    // With own set, a sample at the ceiling gives the formula's Vout, which the
    // expected slope takes, instead of zero
    function longint err_vout(longint c, bit own = 0);
      fg_model_set s;
      longint e, v;
      int i, idx;
      i = err_rule_index(c);
      if (i < 0) return -1;
      e = err_rule_e[i];
      if (e <= err_rule_win[i]) return -1;
      if (e == VERR_CEILING && !own) return 0;
      s   = active_at(c - 6);
      idx = vref_hist.size() - 7;
      v   = 16 * longint'((idx >= 0) ? vref_hist[idx] : 0) - e * s.err_scale;
      if (v < 0) v = 0;
      return (v * s.vref_scale) >>> 14;
    endfunction

    function longint rise_slope(int p, longint c);
      fg_model_set s;
      longint vin, vout, diff, product;
      s    = active_at(c - EXP_SLOPE_LAT);
      vin  = newest_vin(c - EXP_SLOPE_LAT, 0);
      vout = err_vout(c);
      diff = vin - ((vout >= 0) ? vout : ref_codes(s));
      if (diff < 0) diff = 0;
      product = (diff * s.inv_l[p] + 1023) >>> 10;
      return (product > 131071) ? 131071 : product;
    endfunction

    function longint off_slope(int p, longint c);
      fg_model_set s;
      longint vout, f;
      s    = active_at(c - EXP_SLOPE_LAT);
      vout = err_vout(c);
      f    = (((vout >= 0) ? vout : ref_codes(s)) * s.inv_l[p]) >>> 10;
      return (f > 131071) ? 131071 : f;
    endfunction

    function longint diode_term(int p, longint c);
      fg_model_set s;
      s = active_at(c - EXP_SLOPE_LAT);
      return (longint'(s.diode) * s.dt_lh * s.inv_l[p]) >>> 10;
    endfunction

    // Every error valid, accepted or not, with the PG_WIN of its clock
    function void window_sample(ref fg_port_snap_t s);
      if (!s.verr_valid) return;
      verr_seen_at[1] = verr_seen_at[0];
      verr_seen_e[1] = verr_seen_e[0];
      verr_seen_win[1] = verr_seen_win[0];
      verr_seen_at[0] = now;
      verr_seen_e[0] = sext(s.verr_code, 9);
      verr_seen_win[0] = act.pg_win;
      err_rule_at.push_back(now);
      err_rule_e.push_back(sext(s.verr_code, 9));
      err_rule_win.push_back(act.pg_win);
      if (err_rule_at.size() > 16) begin
        void'(err_rule_at.pop_front());
        void'(err_rule_e.pop_front());
        void'(err_rule_win.pop_front());
      end
    endfunction

    // Newest clock in which each hs_on fell
    function void track_falls();
      for (int p = 0; p < 8; p++) begin
        if (hs_before[p] && !hs_now[p]) last_fall[p] = now;
        hs_before[p] = hs_now[p];
      end
    endfunction

    // Vout at most PG_WIN below the reference by the newest error valid before
    // this clock
    function bit in_window();
      int i;
      i = (verr_seen_at[0] >= 0 && verr_seen_at[0] < now) ? 0 : 1;
      if (verr_seen_at[i] < 0 || verr_seen_at[i] >= now) return 0;
      return verr_seen_e[i] <= verr_seen_win[i];
    endfunction

    // Pre-check in clock s + 2 on the newest sample of the phase on
    // its lane. The sample must be an off-time sample of the previous cycle,
    // at most 60 clocks old and taken after the last pulse. In the window or
    // under the error rule, and with no activation since the previous start,
    // it is moved down to the rise by the off-time fall, and the pulse keeps
    // the clocks whose predicted current stays below the limit.
    function void precheck_step();
      for (int p = 0; p < num_phases; p++) begin
        fg_cycle c;
        longint x, k, gap, run, clock;
        bit fall;
        if (precheck_at[p] != now) continue;
        precheck_at[p] = -1;
        c = precheck_cycle[p];
        if (c == null || c.raised || c.ton <= 0) continue;

        // Stale samples: an on-time sample, one of an older cycle, one over 60
        // clocks old, or one strobed before the phase's last fall of hs_on
        if (!lane_seen[p] || lane_on[p]) continue;
        if (lane_cyc[p] != (c.cyc + 15) % 16) continue;
        if (lane_at[p] < c.start - 60) continue;
        if (last_fall[p] >= 0 && lane_at[p] - 3 - c.adc_lat < last_fall[p]) continue;

        // Gap at the rise in 1/256 LSB, with the sample half an LSB high, and
        // the fall counted only in a settled cycle in the window or under the
        // error rule; then the largest run with R j < G
        x    = lane_x[p];
        k    = (c.start + 2 - lane_at[p]) + 1 + c.dt_lh + c.adc_lat;
        gap  = 256 * (longint'(c.knee_limit) - x) - 128;
        fall = (c.in_window || c.err_rule) && c.prev_start >= 0 && !c.after_activation;
        if (fall) gap += c.off_slope * k + c.diode_term;
        if (gap <= 0) run = 0;
        else if (c.rise_slope <= 0) continue;
        else run = (gap - 1) / c.rise_slope;

        clock = c.rise - 1 + run;
        if (clock < c.start + precheck_lat) clock = c.start + precheck_lat;
        if (clock > c.rise + c.ton - 2) continue;

        // A slope-mode cycle acts only when the pulse it leaves is in peak mode
        if (c.slope_mode && useful_in(p, c, clock + 1 - c.rise) >= 3 + c.persist) continue;

        note($sformatf(
             "phase %0d pre-check request in %0d, x %0d from %0d, k %0d, R %0d, F %0d, D %0d, window %0d, error rule %0d, limit %0d, run %0d",
             p,
             clock,
             x,
             lane_at[p],
             k,
             c.rise_slope,
             c.off_slope,
             c.diode_term,
             c.in_window,
             c.err_rule,
             c.knee_limit,
             run
             ));
        prechecks++;
        if (c.err_low) prechecks_err_low++;
        if (fall) prechecks_fall++;
        c.trig_kind = "precheck";
        c.trig_x = x;
        c.precheck_clock = clock;
        push_request(p, c.cyc, clock);
      end
    endfunction

    function int useful_strobes(int p, fg_cycle c);
      if (c.skipped) return 0;
      return useful_in(p, c, c.ton);
    endfunction

    // Useful strobes of an on-time of ton clocks from the cycle's rise
    function int useful_in(int p, fg_cycle c, longint ton);
      int count, sl;
      count = 0;
      sl = strobe_slot(p, c.adc_lat);
      for (longint t = c.rise + c.blank; t < c.rise + ton; t++) begin
        if (slot(t) != sl) continue;
        if (t + c.adc_lat + 5 < c.rise + ton) count++;
      end
      return count;
    endfunction

    function void learn_correction(int p, fg_cycle c);
      longint delta, bound;
      longint half, spread;
      if (!c.armed || c.first_count < 4 || !c.curv3_failed || c.err_ceiling) return;

      // Early slope within a quarter of the cycle's baseline
      spread = c.baseline >>> 2;
      if (c.early_slope < c.baseline - spread || c.early_slope > c.baseline + spread) return;

      // In 1/128 of Q.4, rounded to nearest, with the finished cycle's settings
      half = (c.base_shift == 0) ? 0 : longint'(1) << (c.base_shift - 1);
      delta = floor_div(128 * (c.early_slope - c.expected) - corr_fine[p] + half,
                        longint'(1) << c.base_shift);
      bound = c.base_bound > 32767 ? 32767 : c.base_bound;
      corr_before[p] = corr[p];
      corr_from[p] = now + 4;
      corr_fine[p] = clamp(corr_fine[p] + delta, -128 * bound, 128 * bound);
      corr[p] = floor_div(corr_fine[p] + 64, 128);
      note($sformatf(
           "phase %0d learns from cycle %0d: early slope %0d expected %0d correction %0d",
           p,
           c.cyc,
           c.early_slope,
           c.expected,
           corr[p]
           ));
    endfunction

    // -------------------------------------------------------------------------
    // Voltage loop
    // Error intake and the compensator. The history part of u[n] uses the
    // coefficients of the previous accepted sample's clock.
    function void verr_step(ref fg_port_snap_t s);
      longint e, u, g, d, v, sf, recip, cr, mag, losses, ub, dh;
      longint low, high, older[2], lift, ideal, room;
      longint part[2];
      longint e_kept[3];
      longint m;
      int shift;
      int set;
      bit engaged, lossy, hold;
      if (!s.verr_valid) return;
      if (last_accept >= 0 && now - last_accept < 16) begin
        bump(5);
        status |= (1 << ST_VERR_EARLY);
        return;
      end
      last_accept = now;
      e = sext(s.verr_code, 9);
      if (trace && seq == SEQ_RUN && e >= act.uvp_th)
        note($sformatf("error sample %0d at or above UVP_TH, count %0d", e, uvp_count + 1));
      seq_e_pending = 1;
      seq_e = e;

      if (preload_pending && preload_at <= now) preload_apply();
      if (running() && now >= gate_until) begin
        // Mean of the newest errors for the b terms; the first sample after
        // a preload stands in for the older ones
        e_kept = e_hist;
        e_win.push_front(e);
        if (e_win.size() > 16) void'(e_win.pop_back());
        shift = act.err_avg > 4 ? 4 : act.err_avg;
        m = 0;
        for (int j = 0; j < (1 << shift) && j < e_win.size(); j++) m += e_win[j];
        m = m * (16 >>> shift);
        if (first_after_preload) begin
          e_hist[0] = m;
          e_hist[1] = m;
        end
        mag = e < 0 ? -e : e;
        engaged = act.nl_en && mag > act.nl_thresh;
        set = (act.coef_sel || (engaged && act.nl_use_b)) ? 1 : 0;

        // History part of both sets, or the one a held sample left
        for (int c = 0; c < 2; c++) begin
          part[c] = coef_prev[c][1] * e_hist[0] + coef_prev[c][2] * e_hist[1];
          for (int k = 0; k < 3; k++) part[c] += (coef_prev[c][3+k] * v_hist[k]) >>> 22;
        end
        if (history_held) part = held_part;
        u = act.coef[set][0] * m + part[set];
        g = 0;
        if (engaged) begin
          g = longint'(act.nl_gain) * (mag - act.nl_thresh) * 65536;
          if (e < 0) g = -g;
          nl_req_q.push_back(now + vloop_lat);
        end
        d = clamp((u + g + 32768) >>> 16, 0, act.duty_max);

        // Pending losses of every phase, taken and cleared
        losses = 0;
        for (int p = 0; p < 8; p++) begin
          if (probe_new_period && loss[p] > 0) begin
            longint value;
            value = loss_clocks[p] * (((longint'(1) << 32) / act.period) >>> 8) - 256 * loss_trim[p];
            if (value > 0) losses += value >>> act.aw_shift;
          end else losses += loss[p] >>> act.aw_shift;
          if (loss[p] > 0) lossy = 1;
          loss[p] = 0;
          loss_clocks[p] = 0;
          loss_trim[p] = 0;
        end
        cr = count_recip_int(popcount8(mask));
        sf = (losses * cr) >>> 8;
        if (sf > (longint'(1) << 32)) sf = longint'(1) << 32;

        // The nonlinear term lies outside the history, so a pulse cut back
        // towards the linear command is no shortfall of the loop
        if (engaged) begin
          nl_samples++;
          if (lossy) nl_discards++;
          if (!nl_keep_shortfall) sf = 0;
        end

        // The brake cuts pulses on purpose, so its samples drop the losses too
        if (kill_on()) sf = 0;

        // History bound: the highest duty the PWM can deliver
        recip = (longint'(1) << 32) / act.period;
        ub = act.max_on;
        if (act.period - act.dt_lh - act.dt_hl - act.min_off < ub)
          ub = act.period - act.dt_lh - act.dt_hl - act.min_off;
        dh = (ub * recip) >>> 16;
        if (dh > act.duty_max || probe_duty_max_bound) dh = act.duty_max;
        hold = u > 65536 * dh;
        note($sformatf(
             "loop sample e %0d u %0d g %0d duty %0d losses %0d sf %0d bound %0d",
             e,
             u,
             g,
             d,
             losses,
             sf,
             dh
             ));
        // Every sample that reaches the compensator takes the pending lift,
        // and one that does not hold the history clears it in t + 6
        lift = lift_pending;

        // A sample above the bound holds the whole history and drops what it
        // took; a held first sample leaves the next one as the first
        if (hold) begin
          bound_samples++;
          e_hist = e_kept;
          held_part = part;
          history_held = 1;
          ff_sum = 0;
        end else begin
          first_after_preload = 0;
          history_held = 0;
          low  = -(longint'(1) << 32);
          high = (longint'(1) << 32) - 1;
          e_hist[1] = e_hist[0];
          e_hist[0] = m;

          // Reference feed-forward and the ramp lift raise and the shortfall
          // lowers the whole history, not only the newest value
          lift_taken_at = now + 6;
          older[0] = clamp(v_hist[0] + ff_sum + lift, low, high);
          older[1] = clamp(v_hist[1] + ff_sum + lift, low, high);
          v = (u > 0 ? u : 0) + ff_sum + lift - sf;

          // Size of a lift: the gap from the newest history value up to the
          // ideal duty of the reference, at most the duty of DT_LH
          if (act.lift_en) begin
            ideal = longint'(vref) * ff_step;
            room = longint'(act.dt_lh) * ((longint'(1) << 32) / act.period);
            lift_size = ideal - older[0];
            if (lift_size < 0) lift_size = 0;
            if (lift_size > room) lift_size = room;
            if (lift_size > (longint'(1) << 31) - 1) lift_size = (longint'(1) << 31) - 1;
            if (vref >= act.vref_target) lift_size = -lift_size;
            lift_due = 1;
            lift_decided = 0;
            lift_sample = now;
            lift_ramping = seq == SEQ_RUN && vref != act.vref_target;
          end
          v_hist[2] = older[1] - sf;
          v_hist[1] = older[0] - sf;
          v_hist[0] = v;
          foreach (v_hist[k]) if (v_hist[k] < low) v_hist[k] = low;
          if (ff_sum != 0) ff_samples++;
          ff_sum = 0;
          if (sf > sf_largest) sf_largest = sf;
          if (sf > 0) begin
            sf_samples++;
            sf_last = sf;
            sf_last_clock = now;
          end
        end
        duty_at_q.push_back(now + vloop_lat);
        duty_val_q.push_back(int'(d));
      end
      coef_prev = act.coef;
    endfunction

    // A report in clock F writes its phase's newest loss N_p on the edge that
    // ends F + 2, takes the least N over the phases active in F + 3, and sets
    // its pending loss to it for the samples from F + 6 on, if the loop ran
    // in all of F to F + 6
    function void loss_step();
      bit written[8];
      if (!run_clock) last_stop = now;

      // Least newest loss over the active phases, as held in this clock
      while (loss_least_q.size() > 0 && loss_least_q[0].report + 3 <= now) begin
        fg_loss_t r;
        bit any;
        r = loss_least_q.pop_front();
        any = 0;
        for (int q = 0; q < num_phases; q++) begin
          if (!mask[q]) continue;
          if (!any || newest_loss[q] < r.value) begin
            r.value  = newest_loss[q];
            r.clocks = newest_clocks[q];
            r.trim   = newest_trim[q];
          end
          any = 1;
        end
        if (!any) r.value = 0;
        loss_take_q.push_back(r);
      end

      while (loss_take_q.size() > 0 && loss_take_q[0].report + 6 <= now) begin
        fg_loss_t r;
        r = loss_take_q.pop_front();
        if (last_stop >= r.report) continue;
        if (probe_sum_losses) begin
          loss[r.phase] += r.value;
          loss_clocks[r.phase] += r.clocks;
        end else begin
          loss[r.phase] = r.value;
          loss_clocks[r.phase] = r.clocks;
          loss_trim[r.phase] = r.trim;
        end
      end

      // Edge of this clock: new losses, and clears while the loop stops or
      // the phase is out of the mask
      foreach (written[p]) written[p] = 0;
      while (loss_write_q.size() > 0 && loss_write_q[0].report + 2 <= now) begin
        fg_loss_t r;
        r = loss_write_q.pop_front();
        newest_loss[r.phase] = r.value;
        newest_clocks[r.phase] = r.clocks;
        newest_trim[r.phase] = r.trim;
        written[r.phase] = 1;
      end
      for (int p = 0; p < 8; p++) begin
        if (written[p] || (run_clock && mask[p])) continue;
        newest_loss[p] = 0;
        newest_clocks[p] = 0;
        newest_trim[p] = 0;
      end
    endfunction

    // Nonlinear-path requests are raised with the command and count for the
    // next frame if the sequencer runs when they are raised
    function void nl_request_step();
      while (nl_req_q.size() > 0 && nl_req_q[0] <= now) begin
        void'(nl_req_q.pop_front());
        if (run_clock) nl_request = 1;
      end
    endfunction

    // Feed-forward step per reference code, worked out every 32 clocks, and
    // the reference steps of this clock
    function void ff_step_update();
      longint vin = -1;
      while (ff_step_at_q.size() > 0 && ff_step_at_q[0] <= now) begin
        void'(ff_step_at_q.pop_front());
        ff_step = ff_step_val_q.pop_front();
      end
      if ((now - first_clock) % 32 == 0) begin
        longint value = 0;
        vin = newest_vin(now - 1, -1);
        if (vin > 0) begin
          value = (longint'(act.vref_scale) * 65536) / vin;
          if (value > (1 << 20) - 1) value = (1 << 20) - 1;
          value = 64 * value;
        end
        ff_step_at_q.push_back(now + 33);
        ff_step_val_q.push_back(value);
      end
    endfunction

    // Ramp lift: a sample acts on H in clock t + 6 and on K and P in clock
    // t + 9, unless a clock from t + 6 to t + 9 clears all three
    function void lift_step();
      bit clear;
      clear = !act.lift_en || !run_clock || seq != SEQ_RUN;
      if (lift_taken_at == now) lift_pending = 0;
      if (lift_due && clear && now >= lift_sample + 6) lift_due = 0;
      if (lift_due && now == lift_sample + 6) begin
        if (!lift_ramp && lift_ramping) begin
          lift_ramp = 1;
          lift_decided = 1;
        end else if (lift_ramp && !lift_ramping) begin
          lift_ramp = 0;
          lift_decided = 1;
        end else lift_due = 0;
      end
      if (lift_due && lift_decided && now == lift_sample + 9) begin
        lift_due = 0;
        if (lift_ramp) begin
          lift_kept = lift_size;
          lift_pending = lift_size;
        end else begin
          lift_pending = -lift_kept;
          lift_kept = 0;
        end
        note($sformatf("ramp lift, kept %0d pending %0d", lift_kept, lift_pending));
      end
      if (clear) begin
        lift_ramp = 0;
        lift_kept = 0;
        lift_pending = 0;
      end
    endfunction

    function void ff_accumulate();
      int size = vref_hist.size();
      bit first_soft = seq == SEQ_SOFT_START && seq_before_clock != SEQ_SOFT_START;
      if (run_clock && act.ff_en && !first_soft && size >= 2 && vref_hist[size-1] != vref_hist[size-2]) begin
        if (vref_hist[size-1] > vref_hist[size-2]) ff_sum += ff_step;
        else ff_sum -= ff_step;
        ff_sum = clamp(ff_sum, -(longint'(1) << 31), (longint'(1) << 31) - 1);
      end
      seq_before_clock = seq;
    endfunction

    // The duty that holds the reference, from the state of the first soft-start
    // clock. Vin valids of that clock itself are too late for it. A reference
    // that the input cannot hold, or no Vin at all, gives a zero preload.
    function void preload_take();
      longint vin, r, d0, q, lead;
      if (seq == SEQ_SOFT_START && seq_last != SEQ_SOFT_START) begin
        vin = newest_vin(now - 1, -1);
        r = (longint'(vref) * act.vref_scale) >>> 10;
        if (vin < 0 || r == 0 || vin <= r) d0 = 0;
        else begin
          // The dead-time lead comes off, but never more than half
          q = (65536 * r) / vin;
          lead = 0;
          if (act.lead_en) lead = (longint'(act.dt_lh) * ((longint'(1) << 32) / act.period)) >>> 16;
          d0 = q - lead;
          if (d0 < q / 2) d0 = q / 2;
          if (d0 > act.duty_max) d0 = act.duty_max;
        end
        preload_pending = 1;
        preload_at = now + preload_lat;
        gate_until = preload_at;
        preload_duty = int'(d0);
        preload_coef = act.coef;
        note($sformatf(
             "soft start, vref %0d vin %0d preload duty %0d from clock %0d",
             vref,
             vin,
             d0,
             preload_at
             ));
      end
      seq_last = seq;
    endfunction

    function void preload_apply();
      foreach (v_hist[k]) v_hist[k] = 65536 * longint'(preload_duty);
      foreach (e_hist[k]) e_hist[k] = 0;
      coef_prev = preload_coef;
      preload_pending = 0;
      first_after_preload = 1;
    endfunction

    function void duty_step();
      while (duty_at_q.size() > 0 && duty_at_q[0] <= now) begin
        void'(duty_at_q.pop_front());
        duty = duty_val_q.pop_front();
        if (!loop_ready) note($sformatf("loop ready, first command %0d", duty));
        loop_ready = 1;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Sequencer
    function void seq_sample(longint e);
      if (seq == SEQ_PREBIAS && e >= 0) seq_to_soft = 1;
      brake_pending = seq == SEQ_RUN;
      brake_e = e;
      if (running()) begin
        if (e <= -act.ovp_th) ovp_count++;
        else ovp_count = 0;
        if (ovp_count >= (act.vdeb == 0 ? 1 : act.vdeb)) raise_fault(FAULT_OVP);
      end else ovp_count = 0;
      if (seq == SEQ_RUN) begin
        if (e >= act.uvp_th) uvp_count++;
        else uvp_count = 0;
        if (uvp_count >= (act.vdeb == 0 ? 1 : act.vdeb)) raise_fault(FAULT_UVP);
        if ((e < 0 ? -e : e) <= act.pg_win) begin
          if (pg_count < 255) pg_count++;
          if (pg_count >= (act.pg_deb == 0 ? 1 : act.pg_deb)) pgood_set = 1;
        end else begin
          pg_count = 0;
          pgood_clear = 1;
        end
      end else uvp_count = 0;
    endfunction

    function void note(string text);
      if (trace) $display("MODEL [%0d] %s", now, text);
    endfunction

    function void raise_fault(int kind);
      queue_fault(kind, now + prot_lat - 2);
    endfunction

    function void queue_fault(int kind, longint clock);
      int i;
      note($sformatf("fault %0d raised, state changes after clock %0d", kind, clock));
      i = 0;
      while (i < fault_at_q.size() && fault_at_q[i] <= clock) i++;
      fault_at_q.insert(i, clock);
      fault_kind_q.insert(i, kind);
    endfunction

    // Any current sample of an active phase at or below NEG_LIMIT, for the
    // end of an OVP discharge
    function void discharge_sample(fg_lane_item it);
      if (!it.drop && mask[it.phase] && it.x <= act.neg_limit) neg_seen = 1;
    endfunction

    // An OVP discharge in FAULT_WAIT or LATCHED ends on the edge of a clock
    // with a current sample at or below NEG_LIMIT, of its 512th clock, or on
    // which the state leaves the stop. The kill is of the cutting kind from
    // the next clock.
    function void discharge_end(int state_before, int kind_before);
      bit at_limit;
      bit timed_out;
      bit leaving;
      at_limit = neg_seen;
      neg_seen = 0;
      if (!(state_before == SEQ_FAULT_WAIT || state_before == SEQ_LATCHED) || old_seq) return;
      if (kind_before != KILL_LS_TIME) return;
      timed_out = now == discharge_from + 512;
      leaving = !(seq == SEQ_FAULT_WAIT || seq == SEQ_LATCHED);
      if (!at_limit && !timed_out && !leaving) return;
      note($sformatf("OVP discharge ends, current at the limit %0d, 512 clocks %0d, state %0d",
                     at_limit, timed_out, seq));
      discharge_ends++;
      kill_kind = KILL_LS_OFF;

      // Leaving the stop, the cut is held for the first clock of the new state only
      kill_after_stop = leaving;
    endfunction

    function void seq_step();
      int state_before;
      int kind_before;
      int taper_next;
      longint distance;
      state_before = seq;
      if (kill_after_stop) begin
        kill_after_stop = 0;
        kill_kind = KILL_NONE;
      end
      kind_before = kill_kind;

      // Taper of this clock, used for the interval of the next one
      distance = act.vref_target - vref;
      if (distance < 0) distance = -distance;
      taper_next = !act.ss_taper ? 0 : distance <= 16 ? 4 : distance <= 32 ? 3 :
          distance <= 64 ? 2 : distance <= 128 ? 1 : 0;
      brake_pending = 0;
      seq_update();
      discharge_end(state_before, kind_before);
      taper = taper_next;
      brake_step(state_before);
      if (seq != state_before)
        note($sformatf("sequencer %0d -> %0d, vref %0d", state_before, seq, vref));
    endfunction

    // Release brake: a sample acts on it only if the state is RUN in the clock
    // it acts in and in the next one, and any other state clears it. An
    // engaged brake also lets go after 32 clocks without a sample or after
    // 2048 clocks, counted from its first engaged clock.
    function void brake_step(int state_before);
      bit acted;
      bit let_go;
      if (seq != SEQ_RUN || state_before != SEQ_RUN) begin
        if (brake) kill_kind = (seq == SEQ_FAULT_WAIT || seq == SEQ_LATCHED) ? kill_kind : KILL_NONE;
        brake = 0;
        brake_armed = 0;
        brake_quiet = 0;
        brake_age = 0;
        return;
      end
      acted = brake_pending;
      if (brake) begin
        brake_armed = 0;
        let_go = 0;
        if (acted) begin
          if (brake_e >= brake_low + 2) let_go = 1;
          else if (brake_e < brake_low) brake_low = brake_e;
        end
        if ((!acted && brake_quiet == 31) || brake_age == 2047) let_go = 1;
        if (let_go) begin
          note($sformatf("release brake off, e %0d, quiet %0d, age %0d", brake_e, brake_quiet,
                         brake_age));
          brake = 0;
          kill_kind = KILL_NONE;
          brake_quiet = 0;
          brake_age = 0;
        end else begin
          brake_quiet = acted ? 0 : brake_quiet + 1;
          brake_age++;
        end
      end else if (acted) begin
        if (act.release_th != 0 && brake_e <= -act.release_th && brake_armed) begin
          brake = 1;
          brake_armed = 0;
          brake_low = brake_e;
          brake_quiet = 0;
          brake_age = 0;
          brake_samples++;
          kill_kind = KILL_LS_TIME;
          note($sformatf("release brake on at e %0d", brake_e));
        end else if ((brake_e < 0 ? -brake_e : brake_e) <= act.pg_win) brake_armed = 1;
      end
    endfunction

    function void seq_update();
      bit any;
      int first;
      bit f[4];
      int ss;
      int top;

      // The sequencer acts on an accepted error sample one clock after its valid
      if (seq_e_delayed) seq_sample(seq_e_d);
      seq_e_delayed = seq_e_pending;
      seq_e_d = seq_e;
      seq_e_pending = 0;

      // Faults due in this clock
      foreach (f[k]) f[k] = 0;
      any = 0;
      while (fault_at_q.size() > 0 && fault_at_q[0] <= now) begin
        int k;
        void'(fault_at_q.pop_front());
        k = fault_kind_q.pop_front();
        f[k] = 1;
        any = 1;
      end

      if (pgood_set) pgood_q = 1;
      if (pgood_clear) pgood_q = 0;
      pgood_set   = 0;
      pgood_clear = 0;

      if (!en_before) begin
        seq = SEQ_OFF;
        vref = 0;
        retries = 0;
        seq_to_soft = 0;
        pgood_q = 0;
        pg_count = 0;
        return;
      end

      if (any && running()) begin
        first = f[FAULT_OVP] ? FAULT_OVP : f[FAULT_UVP] ? FAULT_UVP : f[FAULT_OCP] ? FAULT_OCP : FAULT_SAT;
        kill_kind = (first == FAULT_OVP) ? KILL_LS_TIME : KILL_LS_OFF;
        discharge_from = now;
        for (int k = 0; k < 4; k++) if (f[k]) status |= (1 << (ST_OVP + k));
        if (retries < act.retry_max) begin
          retries++;
          seq = SEQ_FAULT_WAIT;
          hiccup_count = 0;
        end else begin
          seq = SEQ_LATCHED;
        end
        vref = 0;
        pgood_q = 0;
        pg_count = 0;
        seq_to_soft = 0;
        return;
      end

      ss = act.ss_interval << taper;
      if (ss == 0) ss = 1;
      top = act.pre_track ? act.vref_target + 4 * act.ovp_th : act.vref_target;
      if (top > 4095) top = 4095;
      case (seq)
        SEQ_OFF: begin
          seq = SEQ_PREBIAS;
          vref = 0;
          ramp_count = 0;
          seq_to_soft = 0;
        end
        SEQ_PREBIAS: begin
          if (seq_to_soft || vref == top) begin
            seq = SEQ_SOFT_START;
            seq_to_soft = 0;
          end
          ramp_to(top, act.ss_interval == 0 ? 1 : act.ss_interval);
        end
        SEQ_SOFT_START: begin
          if (vref == act.vref_target) seq = SEQ_RUN;
          else ramp_to(act.vref_target, ss);
        end
        SEQ_RUN: ramp(act.dvfs_interval == 0 ? 1 : act.dvfs_interval);
        SEQ_FAULT_WAIT: begin
          hiccup_count++;
          if (hiccup_count >= longint'(act.hiccup_time) * 256) begin
            seq = SEQ_PREBIAS;
            vref = 0;
            ramp_count = 0;
            kill_kind = KILL_NONE;
          end
        end
        default: ;
      endcase
      if (seq != SEQ_RUN) begin
        pgood_q  = 0;
        pg_count = 0;
      end
    endfunction

    function void ramp(int interval);
      ramp_to(act.vref_target, interval);
    endfunction

    function void ramp_to(int aim, int interval);
      if (vref == aim) begin
        ramp_count = 0;
        return;
      end
      ramp_count++;
      if (ramp_count >= interval) begin
        ramp_count = 0;
        vref += (aim > vref) ? 1 : -1;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Current balance

    // Newest Vin code whose valid came before this clock, zero before any
    function longint balance_vin();
      return newest_vin(now - 1, 0);
    endfunction

    // Frame at W over the balancing set: phases in the mask with a cycle
    // average since they last joined. The highest-index phase takes minus the
    // sum of the other errors. Phase p reads its integrator in clock W + 6 + p,
    // writes it on the edge that ends W + 10 + p and writes its trim on the
    // edge that ends W + BAL_LAT - 1 + p. A stop or a BAL_EN clear after W
    // drops the frame's later writes.
    function void balance_frame();
      longint sum, my, v, rv, rp, sc, kp, ki, others;
      int n, last;
      sum  = 0;
      n    = 0;
      last = -1;
      for (int p = 0; p < num_phases; p++)
      if (frame_mask[p] && frame_ready[p]) begin
        sum += frame_y[p];
        n++;
        last = p;
      end
      bal_live = 1;
      if (n == 0) return;
      my = (sum * count_recip_int(n)) >>> 16;

      v  = balance_vin();
      rv = (v < 32) ? 0 : (longint'(1) << 17) / (2 * (v / 32) + 1);
      rp = ((longint'(1) << 32) / act.period) >>> 9;
      sc = clamp((rp * rv) >>> 12, 0, (1 << 18) - 1);
      kp = clamp((longint'(act.bal_gain) * sc) >>> 8, 0, (1 << 17) - 1);
      ki = clamp((longint'(act.bal_ki) * sc) >>> 8, 0, (1 << 17) - 1);

      others = 0;
      for (int p = 0; p < num_phases; p++) begin
        fg_bal_step_t step;
        if (!(frame_mask[p] && frame_ready[p])) continue;
        step.clock = now + 6 + p;
        step.kind = BAL_READ;
        step.phase = p;
        step.e = clamp((my - frame_y[p]) >>> 4, -(1 << 17), (1 << 17) - 1);
        if (p == last) step.e = clamp(-others, -(1 << 17), (1 << 17) - 1);
        else others += step.e;
        step.ei = (frame_trunc[p] && step.e > 0) ? 0 : step.e;
        step.kp = kp;
        step.ki = ki;
        step.shift = int'(act.bal_shift);
        step.limit = act.trim_max;
        step.value = 0;
        bal_steps.push_back(step);
        if (trace)
          note($sformatf("balance phase %0d: Y %0d MY %0d E %0d EI %0d KP %0d KI %0d", p, frame_y[p],
                         my, step.e, step.ei, kp, ki));
      end
    endfunction

    // Edge at the end of this clock: new cycle averages and ready bits, the
    // steps of the balance updates, then the clears, which win over both
    function void balance_edge();
      bit clear_ready[8];
      bit clear_trim[8];
      fg_bal_step_t later[$];
      for (int p = 0; p < 8; p++) begin
        clear_ready[p] = !mask[p] || !run_clock;
        clear_trim[p]  = clear_ready[p] || !act.bal_en;
      end

      while (yset_at.size() > 0 && yset_at[0] <= now + 1) begin
        int p;
        void'(yset_at.pop_front());
        p = yset_phase.pop_front();
        cycle_y[p] = yset_val.pop_front();
        avg_seed_q[p].push_back(reseed[p]);
        reseed[p] = 0;
        ready[p] = 1;
      end

      foreach (bal_steps[k]) begin
        fg_bal_step_t step = bal_steps[k];
        int p = step.phase;
        if (step.clock > now) begin
          later.push_back(step);
          continue;
        end
        case (step.kind)
          BAL_READ: begin
            longint i_new, t_new;
            i_new = clamp((256 * integ[p] + ((step.ei * step.ki) << step.shift) + 128) >>> 8,
                          -256 * step.limit, 256 * step.limit);
            t_new = clamp(((((step.e * step.kp) << step.shift) + 2048) >>> 12) + (i_new >>> 8),
                          -step.limit, step.limit);
            step.kind = BAL_INTEG;
            step.clock = now + 4;
            step.value = i_new;
            later.push_back(step);
            step.kind = BAL_TRIM;
            step.clock = now + bal_lat - 1 - 6;
            step.value = t_new;
            later.push_back(step);
          end
          BAL_INTEG: if (!clear_trim[p] && bal_live) integ[p] = step.value;
          default: if (!clear_trim[p] && bal_live) trim[p] = int'(step.value);
        endcase
      end
      bal_steps = later;
      if (!run_clock || !act.bal_en) bal_live = 0;

      for (int p = 0; p < 8; p++) begin
        if (clear_ready[p]) ready[p] = 0;
        if (clear_trim[p]) begin
          trim[p]  = 0;
          integ[p] = 0;
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Balance frame dump

    // The frame's own view of its inputs. Vin is the newest code whose valid
    // came before W, kept apart from the model's Vin history on purpose.
    function void dump_frame_open();
      fg_bal_dump_t frame;
      frame.wrap = now;
      frame.run = frame_running;
      frame.in_soft_start = dump_soft;
      frame.clear = 0;
      frame.mask = frame_mask;
      frame.next_mask = frame_mask;
      frame.ready = 0;
      frame.trunc = 0;
      frame.vin = dump_vin;
      for (int p = 0; p < 8; p++) begin
        frame.ready[p] = frame_ready[p];
        frame.trunc[p] = frame_trunc[p];
        frame.y[p] = frame_y[p];
        frame.integ_before[p] = 0;
        frame.trim_before[p] = 0;
      end
      dump_frames.push_back(frame);
    endfunction

    // Settings and mask of clock W + 1, and the clear conditions of W + 1 to W + 20
    function void dump_frame_clock();
      dump_soft = seq == SEQ_SOFT_START;
      foreach (dump_frames[k]) begin
        longint offset = now - dump_frames[k].wrap;
        if (offset == 1) begin
          dump_frames[k].period = act.period;
          dump_frames[k].gain = act.bal_gain;
          dump_frames[k].ki = act.bal_ki;
          dump_frames[k].shift = act.bal_shift;
          dump_frames[k].trim_max = act.trim_max;
          dump_frames[k].next_mask = mask;
        end
        if (offset >= 1 && (!(seq == SEQ_SOFT_START || seq == SEQ_RUN) || !act.bal_en))
          dump_frames[k].clear = 1;
      end
    endfunction

    // Integrator and trim of phase p as they stand in clock W + 6 + p
    function void dump_frame_before_edge();
      foreach (dump_frames[k]) begin
        longint p = now - dump_frames[k].wrap - 6;
        if (p >= 0 && p < num_phases) begin
          dump_frames[k].integ_before[p] = integ[p];
          dump_frames[k].trim_before[p] = trim[p];
        end
      end
    endfunction

    // The model's integrators and trims after the edge that ends W + 20
    function void dump_frame_close();
      string line;
      string lists[5];
      fg_bal_dump_t frame;
      if (dump_frames.size() == 0 || now - dump_frames[0].wrap < 20) return;
      frame = dump_frames.pop_front();
      for (int p = 0; p < num_phases; p++) begin
        string sep = p == 0 ? "" : ",";
        lists[0] = {lists[0], sep, $sformatf("%0d", frame.y[p])};
        lists[1] = {lists[1], sep, $sformatf("%0d", frame.integ_before[p])};
        lists[2] = {lists[2], sep, $sformatf("%0d", frame.trim_before[p])};
        lists[3] = {lists[3], sep, $sformatf("%0d", integ[p])};
        lists[4] = {lists[4], sep, $sformatf("%0d", trim[p])};
      end
      line = $sformatf("W=%0d run=%0d soft=%0d clear=%0d phases=%0d", frame.wrap, frame.run,
                       frame.in_soft_start, frame.clear, num_phases);
      line = {line, $sformatf(" mask=%0d next_mask=%0d ready=%0d trunc=%0d", frame.mask,
                              frame.next_mask, frame.ready, frame.trunc)};
      line = {line, $sformatf(" vin=%0d period=%0d gain=%0d ki=%0d shift=%0d trim_max=%0d",
                              frame.vin, frame.period, frame.gain, frame.ki, frame.shift,
                              frame.trim_max)};
      line = {line, " y=", lists[0], " i_prev=", lists[1], " t_prev=", lists[2], " i_new=",
              lists[3], " t_new=", lists[4]};
      $fdisplay(bal_dump, "%s", line);
      $fflush(bal_dump);
    endfunction

    // -------------------------------------------------------------------------
    // Frame evaluation: inputs of the wrap clock W, settings after its edge
    function void frame_snapshot();
      for (int p = 0; p < 8; p++) begin
        frame_avg[p]  = avg[p];
        frame_run[p]  = shed_at_report ? (shed_flag[p] ? 255 : 0) : shed_run[p];
        frame_y[p] = cycle_y[p];
        frame_ready[p] = ready[p];
        frame_reseed[p] = reseed[p];
      end
      frame_mask = mask;
      frame_shed = shed_bits;
      // Sheds that wait for their wrap edge count as shed for the adds
      frame_pending = mask_pending ? shed_next : 0;
      frame_running = running();
    endfunction

    function void frame_eval();
      longint sum, m8, m, cr;
      int base, new_mask, shed_set, dwell, added;
      bit do_add, do_drop, fresh;
      fg_frame_t record;

      sum = 0;
      for (int p = 0; p < num_phases; p++) if (frame_mask[p]) sum += frame_avg[p];
      cr = count_recip_int(popcount8(frame_mask));
      m8 = (sum * cr) >>> 16;
      m  = m8 >>> 8;

      // Truncated reports since the previous wrap, taken at every wrap
      for (int p = 0; p < 8; p++) begin
        frame_trunc[p] = bal_trunc[p];
        bal_trunc[p] = 0;
      end
      if (frame_running) balance_frame();
      if (bal_dump != 0) dump_frame_open();

      // Sheds of this frame. A mark was made with the SHED_COUNT of its report
      // clock, so a new count activated at this edge does not void it.
      shed_set = 0;
      if (frame_running && (shed_at_report || act.shed_count != 0))
        for (int p = 0; p < num_phases; p++)
        if (shed_at_report ? frame_run[p] != 0 : frame_run[p] >= act.shed_count) begin
          shed_set[p]  = 1;
          shed_run[p]  = 0;
          shed_flag[p] = 0;
        end

      // Resolution on the mask that the wrap edge leaves in place, less the
      // phases that PHASE_EN no longer enables
      if (frame_running) frame_run_clock = now;
      base = (mask_pending ? mask_next : mask) & act.phase_en & ~shed_set;
      record.wrap = now;
      record.mask = mask_pending ? mask_next : mask;
      record.sheds = shed_set;
      record.drop = 0;
      record.add = 0;
      if (act.auto_phase && frame_running) begin
        dwell = act.dwell == 0 ? 1 : act.dwell;

        // Runs count only on a mean in which every active phase is fresh
        fresh = 1;
        for (int p = 0; p < num_phases; p++)
          if (frame_mask[p] && (!frame_ready[p] || frame_reseed[p]) && !old_phase) fresh = 0;
        add_run = (fresh && m > act.add_th) ? add_run + 1 : 0;
        drop_run = (fresh && m < act.drop_th) ? drop_run + 1 : 0;
        note($sformatf("frame mean %0d fresh %0d add run %0d drop run %0d nl %0d", m, fresh, add_run,
                       drop_run, nl_request));
        do_add = add_run >= dwell;
        do_drop = drop_run >= dwell;
        if (do_add) add_run = 0;
        if (do_drop) drop_run = 0;
        record.drop = do_drop;
        record.add = do_add || nl_request;
        new_mask = base;
        if (nl_request) new_mask |= act.phase_en & ~frame_shed & ~frame_pending & ~shed_set;
        else if (do_add) begin
          for (int p = 0; p < num_phases; p++) begin
            if (act.phase_en[p] && !frame_shed[p] && !frame_pending[p] && !shed_set[p] && !new_mask[p]) begin
              new_mask[p] = 1;
              break;
            end
          end
        end
        added = new_mask & ~base;
        // A nonlinear-path request cancels a drop even when it finds nothing to add
        if (do_drop && added == 0 && !nl_request) begin
          for (int p = num_phases - 1; p >= 0; p--) begin
            if (new_mask[p]) begin
              if (popcount8(new_mask) - 1 >= act.min_phases) new_mask[p] = 0;
              break;
            end
          end
        end
        // A load step makes every average stale
        if (nl_request && !old_phase) begin
          clear_pm_runs();
          foreach (reseed[p]) reseed[p] = 1;
        end
      end else begin
        clear_pm_runs();
        new_mask = act.phase_en & ~frame_shed & ~frame_pending & ~shed_set;
      end
      nl_request = 0;
      new_mask &= (1 << num_phases) - 1;
      if (frame_running) frames.push_back(record);

      if (new_mask == 0) begin
        note($sformatf("frame would empty the mask, sheds %b discarded", shed_set[7:0]));
        if (frame_running) queue_fault(FAULT_SAT, now + sat_fault_lat - 1);
      end else if (frame_running) begin
        mask_pending = 1;
        mask_next = new_mask;
        shed_next |= shed_set;
        note($sformatf("frame resolves mask %b, sheds %b", new_mask[7:0], shed_set[7:0]));
      end
    endfunction

    // Wrap edge: activation, and the mask of the previous frame, or PHASE_EN
    // and not SHED of a later stopped clock up to W - 4. An empty set leaves
    // the mask as it is.
    function void wrap_edge();
      bit activate;
      bit may_change;
      int mask_before;
      int period_before;
      activate = commit_busy && (now - copy_clock >= PREP_CLOCKS);
      may_change = activate || !commit_busy;
      mask_before = mask;

      // The stopped value wins when it is newer than the last frame evaluated
      // while the sequencer ran
      idle_load = idle_mask_clock >= 0 && idle_mask_clock > frame_run_clock;
      period_before = act.period;
      if (activate) begin
        note($sformatf(
             "activation: period %0d adc_lat %0d blank %0d", pend.period, pend.adc_lat, pend.blank
             ));
        act = pend;
        act_hist.push_back(act);
        act_from.push_back(now + 1);
        if (act_hist.size() > 4) begin
          void'(act_hist.pop_front());
          void'(act_from.pop_front());
        end
        commit_busy = 0;
        foreach (activated[p]) activated[p] = 1;
        for (int p = 0; p < num_phases; p++) begin
          knee_load[p] = knee_mark_pend[p];
          knee_mark_pend[p] = 0;
        end
        knee_load_at = now + 1;
      end

      if (idle_load) begin
        // A shed resolved while running still lands after a stop
        if (mask_pending && shed_next != 0) begin
          shed_bits |= shed_next;
          status |= (1 << ST_SHED);
          for (int p = 0; p < num_phases; p++)
          if (shed_next[p]) begin
            fg_shed_t e;
            e.phase = p;
            e.clock = now;
            sheds.push_back(e);
          end
          idle_mask &= ~shed_next;
        end
        mask_pending = 0;
        shed_next = 0;
        if (idle_mask != 0) set_mask(idle_mask);
      end else if (mask_pending && (activate || !commit_busy)) begin
        shed_bits |= shed_next;
        if (shed_next != 0) status |= (1 << ST_SHED);
        for (int p = 0; p < num_phases; p++)
        if (shed_next[p]) begin
          fg_shed_t e;
          e.phase = p;
          e.clock = now;
          sheds.push_back(e);
        end
        shed_next = 0;
        mask_pending = 0;
        set_mask(mask_next & ~shed_bits);
      end

      // Offsets hold, like the mask, while a commit waits. A phase that joins
      // while the sequencer runs takes a fresh average.
      if (may_change) move_offsets(mask_before, activate && act.period != period_before);
      if (run_clock && !old_phase)
        for (int p = 0; p < 8; p++) if (mask[p] && !mask_before[p]) reseed[p] = 1;
    endfunction

    function void set_mask(int new_mask);
      void_averages(mask, new_mask);
      mask = new_mask;
    endfunction

    // -------------------------------------------------------------------------
    // One clock, in two halves: outputs of the clock, then its edge
    function void reset_clock(ref fg_port_snap_t s);
      now = s.cycle;
      hard_reset();
      in_reset = 1;
      eval_outputs_reset();
    endfunction

    function void begin_clock(ref fg_port_snap_t s);
      now = s.cycle;
      if (in_reset) first_clock = now;
      in_reset = 0;
      duty_step();
      preload_take();
      eval_outputs();
      track_falls();
      vref_hist.push_back(vref);
      if (vref_hist.size() > 8) void'(vref_hist.pop_front());
    endfunction

    function void end_clock(ref fg_port_snap_t s);
      bit wrap;
      wrap = master == act.period - 1;
      en_before = ctrl_en;
      run_clock = running();
      if (bal_dump != 0) dump_frame_clock();
      mark_step();
      if (wrap) frame_snapshot();

      // PHASE_EN and not SHED of the newest stopped clock up to W - 4
      if (!running()) begin
        idle_last_clock = now;
        idle_last_mask  = act.phase_en & ~shed_bits & ((1 << num_phases) - 1);
      end
      if (master == act.period - 1 - mask_load_lead) begin
        idle_mask_clock = idle_last_clock;
        idle_mask = idle_last_mask;
      end
      apb_effect(s);
      pwm_events();
      hold_step();
      request_step();
      kill_step();
      loss_step();
      ff_step_update();
      window_sample(s);
      verr_step(s);
      lift_step();
      ff_accumulate();
      nl_request_step();
      report_step();
      start_step();
      sense_step(s);
      lane_step();
      precheck_step();
      average_step();
      if (s.vin_valid) begin
        note($sformatf("vin valid, code %0d", s.vin_code));
        if (vin_first < 0) vin_first = now;
        vin_at.push_back(now);
        vin_val.push_back(s.vin_code);
        if (vin_at.size() > 8) begin
          void'(vin_at.pop_front());
          void'(vin_val.pop_front());
        end
      end
      if (knee_load_at == now) begin
        for (int p = 0; p < num_phases; p++)
          if (knee_load[p]) begin
            knee[p] = act.knee_init[p];
            knee_floor[p] = knee_floor_of(act.knee_init[p]);
            knee_ceiling[p] = act.knee_init[p];
            knee_taught[p] = 0;
          end
        knee_load_at = -1;
      end
      seq_step();

      // A held nonlinear-path request is dropped when the sequencer stops
      if (!run_clock) begin
        nl_request = 0;
        clear_loop();
        clear_pm_runs();
        foreach (shed_run[p]) begin
          shed_run[p]  = 0;
          shed_flag[p] = 0;
        end
      end
      if (preload_pending && preload_at <= now + 1) preload_apply();
      if (bal_dump != 0) dump_frame_before_edge();
      balance_edge();
      if (bal_dump != 0) dump_frame_close();
      if (wrap) begin
        wrap_edge();
        frame_eval();
        master = 0;
      end else begin
        master++;
      end
      if (s.vin_valid) dump_vin = s.vin_code;
    endfunction

    function void step(ref fg_port_snap_t s);
      if (!s.rst_n) begin
        reset_clock(s);
        return;
      end
      begin_clock(s);
      end_clock(s);
    endfunction

    function void eval_outputs_reset();
      for (int p = 0; p < 8; p++) begin
        hs_now[p] = 0;
        ls_now[p] = 0;
        strobe_now[p] = 0;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard: runs the model on every snapshot and compares the ports
  class fg_scoreboard;
    fg_model model;
    int num_phases;
    int max_shown = 10;
    bit verbose;

    // Results the tests may read
    longint clocks;
    longint cycles_checked[8];
    longint cycles_bad[8];
    longint trunc_predicted[8];
    longint trunc_observed[8];
    longint trunc_matched[8];
    longint slope_cycles[8];
    longint peak_cycles[8];
    fg_trunc_rec truncs[$];
    fg_cycle cycles[$];
    int mismatches;
    int kind_count[string];
    string shown[$];

    // Scoreboard state per phase
    bit gate_in_error[8];
    bit prev_hs[8];
    int trunc_seen_index;

    int trace_phase;
    bit prev_ls[8];
    bit prev_hs_model[8];
    bit prev_ls_model[8];
    bit prev_pgood;
    bit prev_pgood_model;
    bit in_reset_before;
    int prev_vref;
    bit strobe_in_error;
    bit vref_in_error;
    bit pgood_in_error;

    function new(int num_phases, int sample_width, int window);
      int value;
      string dump_path;
      this.num_phases = num_phases;
      model = new(num_phases, sample_width, window);
      if ($value$plusargs("FG_VLOOP_LAT=%d", value)) model.vloop_lat = value;
      if ($value$plusargs("FG_BAL_LAT=%d", value)) model.bal_lat = value;
      if ($value$plusargs("FG_PHASE_AVG_LAT=%d", value)) model.phase_avg_lat = value;
      if ($value$plusargs("FG_PRECHECK_LAT=%d", value)) model.precheck_lat = value;
      if ($value$plusargs("FG_PROT_LAT=%d", value)) model.prot_lat = value;
      if ($value$plusargs("FG_SHED_AT_REPORT=%d", value)) model.shed_at_report = value;
      if ($value$plusargs("FG_PRECHECK_SAMPLE_LAT=%d", value)) model.precheck_sample_lat = value;
      if ($value$plusargs("FG_PRELOAD_LAT=%d", value)) model.preload_lat = value;
      verbose = $test$plusargs("FG_SB_VERBOSE");
      model.trace = $test$plusargs("FG_SB_TRACE");
      model.old_seq = $test$plusargs("FG_OLD_SEQ");
      model.nl_keep_shortfall = $test$plusargs("FG_NL_KEEP_SHORTFALL");
      model.probe_new_period = $test$plusargs("FG_LOSS_NEW_PERIOD");
      model.probe_sum_losses = $test$plusargs("FG_LOSS_SUM");
      model.probe_duty_max_bound = $test$plusargs("FG_BOUND_DUTY_MAX");
      model.old_phase = $test$plusargs("FG_OLD_PHASE");
      if (!$value$plusargs("FG_SB_TRACE_PHASE=%d", trace_phase)) trace_phase = -1;
      if ($value$plusargs("BAL_DUMP=%s", dump_path)) begin
        model.bal_dump = $fopen(dump_path, "w");
        if (model.bal_dump == 0) $display("FAIL balance dump: cannot open %s", dump_path);
      end
    endfunction

    function void mismatch(string kind, string text);
      mismatches++;
      if (kind_count.exists(kind)) kind_count[kind]++;
      else kind_count[kind] = 1;
      if (shown.size() < max_shown)
        shown.push_back($sformatf("[%0d] %s: %s", model.now, kind, text));
      if (verbose) $display("SB mismatch [%0d] %s: %s", model.now, kind, text);
    endfunction

    function void sample (fg_port_snap_t s);
      clocks++;
      if (!s.rst_n) begin
        model.reset_clock(s);
        check_reset(s);
        gate_in_error = '{default: 0};
        prev_hs = '{default: 0};
        return;
      end
      model.begin_clock(s);
      in_reset_before = 0;
      prepare_apb(s);
      check_gates(s);
      check_misc(s);
      check_apb(s);
      model.end_clock(s);
      collect();
    endfunction

    function void check_reset(fg_port_snap_t s);
      bit first;
      first = !in_reset_before;
      in_reset_before = 1;
      if (model.trace && first) $display("SB trace [%0d] reset asserted", s.cycle);
      if (!first && (s.hs_on != 0 || s.ls_on != 0 || s.isense_strobe != 0 || s.vref_code != 0 || s.irq || s.pgood))
        mismatch("reset", $sformatf(
                 "an output is high in reset: hs %b ls %b strobe %b vref %0d irq %0d pgood %0d",
                 s.hs_on,
                 s.ls_on,
                 s.isense_strobe,
                 s.vref_code,
                 s.irq,
                 s.pgood
                 ));
      if (s.pready || s.prdata != 0 || s.pslverr) mismatch("reset", "APB response in reset");
    endfunction

    function string gate_kind(int p, bit hs_pred, bit hs_obs, bit ls_pred, bit ls_obs);
      fg_cycle c;
      c = model.cur[p];
      if (hs_pred != hs_obs) begin
        if (c == null) return "hs_idle";
        if (model.now == c.rise && !hs_obs) return "hs_rise";
        if (model.now < c.rise) return "hs_rise";
        if (hs_pred && !hs_obs) return c.truncated ? "trunc_early" : "false_trunc";
        if (c.truncated && model.now == c.fall) return "missed_trunc";
        if (model.now == c.fall) return "ton";
        return "hs";
      end
      return "ls";
    endfunction

    function void check_gates(fg_port_snap_t s);
      for (int p = 0; p < num_phases; p++) begin
        bit hp, lp, ho, lo, bad;
        fg_cycle c;
        hp  = model.hs_now[p];
        lp  = model.ls_now[p];
        ho  = s.hs_on[p];
        lo  = s.ls_on[p];
        c   = model.cur[p];
        bad = (hp != ho) || (lp != lo);
        if (bad && !gate_in_error[p]) begin
          string k;
          k = gate_kind(p, hp, ho, lp, lo);
          mismatch(k, $sformatf(
                   "phase %0d hs %0d/%0d ls %0d/%0d (predicted/seen)%s",
                   p,
                   hp,
                   ho,
                   lp,
                   lo,
                   c == null ? " no cycle" : $sformatf(
                       ", cycle start %0d rise %0d ton %0d fall %0d trunc %0d",
                       c.start,
                       c.rise,
                       c.ton,
                       c.fall,
                       c.truncated
                   )
                   ));
        end
        gate_in_error[p] = bad;
        if (bad && c != null) c.gate_bad = 1;
        if (ho && c != null) c.hs_seen = 1;

        if (p == trace_phase && (ho != prev_hs[p] || lo != prev_ls[p] || hp != prev_hs_model[p] || lp != prev_ls_model[p]))
          $display(
              "SB trace [%0d] phase %0d hs %0d/%0d ls %0d/%0d (predicted/seen)",
              model.now,
              p,
              hp,
              ho,
              lp,
              lo
          );
        prev_ls[p] = lo;
        prev_hs_model[p] = hp;
        prev_ls_model[p] = lp;

        // Observed end of the pulse, for truncation accounting
        if (prev_hs[p] && !ho && c != null && c.observed_fall < 0) begin
          c.observed_fall = model.now;
          if (model.now < c.rise + c.ton) trunc_observed[p]++;
          if (c.trunc != null) begin
            c.trunc.observed_fall = model.now;
            if (model.now == c.trunc.predicted_fall) trunc_matched[p]++;
          end
        end
        prev_hs[p] = ho;
      end
      if (s.hs_on & s.ls_on)
        mismatch("shoot_through", $sformatf("hs_on %b ls_on %b", s.hs_on, s.ls_on));
    endfunction

    function void check_misc(fg_port_snap_t s);
      bit [7:0] strobe;
      bit bad;
      for (int p = 0; p < 8; p++) strobe[p] = model.strobe_now[p];
      bad = strobe != s.isense_strobe;
      if (bad && !strobe_in_error)
        mismatch("strobe", $sformatf("predicted %b seen %b", strobe, s.isense_strobe));
      if (verbose && bad)
        $display("SB strobe [%0d] predicted %b seen %b", model.now, strobe, s.isense_strobe);
      strobe_in_error = bad;
      if (model.trace && s.vref_code != prev_vref)
        $display("SB trace [%0d] vref seen %0d", model.now, s.vref_code);
      prev_vref = s.vref_code;
      bad = model.vref_hist[$] != s.vref_code;
      if (bad && !vref_in_error)
        mismatch("vref", $sformatf(
                 "predicted %0d seen %0d, state %0d", model.vref_hist[$], s.vref_code, model.seq));
      vref_in_error = bad;
      if (verbose && (s.pgood != prev_pgood || model.pgood_q != prev_pgood_model))
        $display(
            "SB trace [%0d] pgood predicted %0d seen %0d, state %0d pg_count %0d",
            model.now,
            model.pgood_q,
            s.pgood,
            model.seq,
            model.pg_count
        );
      prev_pgood = s.pgood;
      prev_pgood_model = model.pgood_q;
      bad = model.pgood_q != s.pgood;
      if (bad && !pgood_in_error)
        mismatch("pgood", $sformatf("predicted %0d seen %0d", model.pgood_q, s.pgood));
      pgood_in_error = bad;
    endfunction

    // APB response of this clock, against the registers as they were before its edge
    bit [31:0] read_expect;
    bit [31:0] read_mask;
    bit err_expect;

    function void check_apb(fg_port_snap_t s);
      bit access;
      access = s.psel && s.penable;
      if (s.pready != access)
        mismatch("apb", $sformatf(
                 "pready %0d with psel %0d penable %0d", s.pready, s.psel, s.penable));
      if (!access) begin
        if (s.prdata != 0) mismatch("apb", "prdata not zero outside a read");
        if (s.pslverr) mismatch("apb", "pslverr outside an access");
        return;
      end
      if (s.pslverr != err_expect)
        mismatch("pslverr", $sformatf(
                 "%s 0x%03h strb %b: predicted %0d seen %0d",
                 s.pwrite ? "write" : "read",
                 s.paddr,
                 s.pstrb,
                 err_expect,
                 s.pslverr
                 ));
      if (!s.pwrite) begin
        if (err_expect && s.prdata != 0)
          mismatch("prdata", $sformatf("read 0x%03h with pslverr returns %h", s.paddr, s.prdata));
        else if (!err_expect && ((s.prdata ^ read_expect) & read_mask) != 0)
          mismatch("prdata", $sformatf(
                   "read 0x%03h predicted %08h seen %08h (compared bits %08h)",
                   s.paddr,
                   read_expect,
                   s.prdata,
                   read_mask
                   ));
      end else if (s.prdata != 0) mismatch("prdata", "prdata not zero in a write");
    endfunction

    function void collect();
      while (model.finished.size() > 0) begin
        fg_cycle c;
        c = model.finished.pop_front();
        if (c.gate_bad) cycles_bad[c.phase]++;
        else cycles_checked[c.phase]++;
        if (c.ton > 0 && !c.hs_seen) begin
          trunc_observed[c.phase]++;
          if (c.trunc != null && c.cancelled) trunc_matched[c.phase]++;
        end
        if (c.slope_mode) slope_cycles[c.phase]++;
        else peak_cycles[c.phase]++;
      end
      while (trunc_seen_index < model.truncs.size()) begin
        trunc_predicted[model.truncs[trunc_seen_index].phase]++;
        truncs.push_back(model.truncs[trunc_seen_index]);
        trunc_seen_index++;
      end
      while (model.done_cycles.size() > 0) cycles.push_back(model.done_cycles.pop_front());
    endfunction

    // Read data and error of this clock, from the registers before its edge
    function void prepare_apb(fg_port_snap_t s);
      err_expect  = 0;
      read_mask   = 0;
      read_expect = 0;
      if (!(s.psel && s.penable)) return;
      err_expect = model.apb_error(s.paddr, s.pwrite, s.pstrb, s.pwdata);
      if (!s.pwrite && !err_expect) read_mask = model.read_value(s.paddr, read_expect);
    endfunction

    function int report();
      longint total_predicted, total_seen, total_ok, total_bad;
      collect();
      $display("Scoreboard summary after %0d clocks", clocks);
      $display(
          "  phase  cycles ok  cycles bad  slope  peak  trunc predicted  trunc seen  trunc on time");
      for (int p = 0; p < num_phases; p++) begin
        $display("  %5d  %9d  %10d  %5d  %4d  %15d  %10d  %13d", p, cycles_checked[p],
                 cycles_bad[p], slope_cycles[p], peak_cycles[p], trunc_predicted[p],
                 trunc_observed[p], trunc_matched[p]);
        total_predicted += trunc_predicted[p];
        total_seen += trunc_observed[p];
        total_ok += cycles_checked[p];
        total_bad += cycles_bad[p];
      end
      $display("  all    %9d  %10d  %11s  %15d  %10d", total_ok, total_bad, "", total_predicted,
               total_seen);
      $display(
          "  counters predicted: sample_err %0d stale %0d defer %0d start_drop %0d late %0d verr_early %0d",
          model.counters[0], model.counters[1], model.counters[2], model.counters[3],
          model.counters[4], model.counters[5]);
      $display("  sheds predicted: %0d", model.sheds.size());
      $display(
          "  pre-check requests predicted: %0d, %0d counting the fall, %0d from an error sample",
          model.prechecks, model.prechecks_fall, model.prechecks_err_low);
      $display(
          "  compared every clock: hs_on, ls_on, isense_strobe, vref_code, pgood, pready, pslverr, prdata");
      $display(
          "  not compared: irq, the reads of STATUS, FAULT_LOG, LOG_STATUS, STATE[29], and of KNEE between a");
      $display("  learning update and the phase's next start");
      $display(
          "  not modelled: the fault log, and the timing of STATUS bits other than the counters' events");
      $display("  latencies as modelled: PHASE_AVG_LAT %0d, pre-check sample by start+%0d,",
               model.phase_avg_lat, model.precheck_sample_lat);
      $display(
          "  OCP fault state 1 clock after the sample is on the lane, mask reload %0d clocks before the wrap",
          model.mask_load_lead + 1);
      $display("  soft-start preload in the loop history from S+%0d", model.preload_lat);
      $display(
          "  fixed latencies: VLOOP_LAT %0d, BAL_LAT %0d, PRECHECK_LAT %0d, saturation kill W+%0d",
          model.vloop_lat, model.bal_lat, model.precheck_lat, model.sat_fault_lat);
      if (mismatches == 0) $display("  mismatches: none");
      else begin
        $display("  mismatches: %0d", mismatches);
        foreach (kind_count[k]) $display("    %s %0d", k, kind_count[k]);
        foreach (shown[i]) $display("    %s", shown[i]);
      end
      return mismatches;
    endfunction
  endclass

endpackage
