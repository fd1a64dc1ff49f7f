// One build of the saturation detector with its stimulus, reference model and checks
module tb_satdet_env
  import fg_pkg::*;
#(
    parameter int    NUM_PHASES = 6,
    parameter int    SAMPLE_WIDTH = 10,
    parameter int    WINDOW = 6,
    parameter string NAME = "b0"
) (
    input logic clk_free
);

  localparam int NUM_LANES = num_lanes(NUM_PHASES);
  localparam int CUR_W = SAMPLE_WIDTH + 2;
  localparam int CUR_MAX = (1 << (CUR_W - 1)) - 1;
  localparam int CUR_MIN = -(1 << (CUR_W - 1));
  localparam int NEVER = 32'h7fff_ffff;
  localparam int KNEE_RESET = 'h1FFF;
  localparam int ERR_CEILING = (1 << (VERR_W - 1)) - 1;

  // Build selection: only the selected build gets a clock
  string build_name;
  bit selected;


  logic clk;
  assign clk = clk_free && selected;

  // Device under test
  logic rst_n;
  logic verr_valid;
  logic [VERR_W-1:0] verr_code;
  logic vin_valid;
  logic [VIN_W-1:0] vin_code;

  fg_cfg_if #(.NUM_PHASES(NUM_PHASES)) cfg_bus ();
  fg_stat_if #(.NUM_PHASES(NUM_PHASES)) stat_bus ();
  fg_lane_if #(
      .NUM_LANES(NUM_LANES),
      .CUR_W(CUR_W)
  ) lane_bus ();
  fg_pwm_if #(.NUM_PHASES(NUM_PHASES)) pwm_bus ();
  fg_trunc_if #(.NUM_PHASES(NUM_PHASES)) trunc_bus ();
  fg_seq_if seq_bus ();

  fg_satdet #(
      .NUM_PHASES(NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .WINDOW(WINDOW)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .vin_valid(vin_valid),
      .vin_code(vin_code),
      .verr_valid(verr_valid),
      .verr_code(verr_code),
      .cfg(cfg_bus.sink),
      .lane(lane_bus.sink),
      .pwm(pwm_bus.sink),
      .seq(seq_bus.sink),
      .trunc(trunc_bus.source),
      .stat(stat_bus.satdet)
  );

  // ---------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------
  string test_name;
  string scenario;
  int budget;  // simulated clocks
  int run_clocks;  // clocks of traffic
  int period;
  int dt_lh;
  int blank;
  int adc_lat;
  int ratio;
  int curv_min;
  int slope_margin;
  int fit;
  int fit_every;
  int capped_decisions;
  int persist;
  int backstop;
  int knee_shift;
  int base_shift;
  int base_bound;
  int knee_margin;
  int vref_scale;
  int knee_init_value;
  int inv_l_value;
  int base_q4;
  int vin_value;
  int vref_start;
  int vref_end;
  int vref_step_clocks;
  int diode;
  int err_scale;
  int sag_percent;
  int ceil_percent;
  bit m_near_ref;
  int m_err;
  bit m_err_seen;
  bit m_rule;
  bit m_sagged;
  bit m_at_ceiling;
  int pre_sagged;
  int pre_at_ceiling;
  int ceiling_held;
  cfg_t cfg_now;
  int stale_every;
  int gap_percent;
  int ton_min;
  int ton_max;
  int tv_min;
  int tv_max;
  int sat_percent;
  int knee_sweep;
  real knee_ratio_min;
  real knee_ratio_max;
  int knee_pos_min;
  int drop_per_mille;
  real slope_mismatch;
  int valley_min;
  int valley_max;
  int reset_count;
  int reset_length;
  int reset_reloads;
  int load_on_learn;
  int vin_delay;
  int exact_older;
  int noise_amp;
  int vin_jitter;
  int steep_percent;
  int steep_from;
  int short_block;
  int drop_block;
  int first_drop_percent;
  int learn_from;
  string dump_name;
  int dump_fd;
  int debug_level;

  function automatic void set_defaults();
    budget = 200_000;
    run_clocks = 100_000;
    period = 400;
    dt_lh = 8;
    blank = 12;
    adc_lat = 4;
    ratio = 'h18;
    curv_min = 'h04;
    slope_margin = 'h18;
    fit = 0;
    fit_every = 0;
    persist = 2;
    backstop = 0;
    knee_shift = 2;
    base_shift = 3;
    base_bound = 'h0100;
    knee_margin = 0;
    vref_scale = 'h400;
    knee_init_value = CUR_MAX;
    inv_l_value = 0;
    base_q4 = (CUR_W >= 12) ? 256 : 96;
    vin_value = 3000;
    vref_start = 500;
    vref_end = 500;
    vref_step_clocks = 64;
    diode = 0;
    err_scale = 0;
    sag_percent = 0;
    ceil_percent = 0;
    stale_every = 0;
    gap_percent = 0;
    ton_min = 40;
    ton_max = 300;
    tv_min = 3;
    tv_max = 3;
    sat_percent = 50;
    knee_sweep = 0;
    knee_ratio_min = 1.6;
    knee_ratio_max = 2.5;
    knee_pos_min = 0;
    drop_per_mille = 0;
    slope_mismatch = 0.0;
    valley_min = -200;
    valley_max = 200;
    reset_count = 0;
    reset_length = 0;
    reset_reloads = NEVER;
    load_on_learn = 0;
    vin_delay = 20;
    exact_older = 0;
    noise_amp = 2;
    vin_jitter = 1;
    steep_percent = 0;
    steep_from = 0;
    short_block = 0;
    drop_block = 0;
    first_drop_percent = 0;
    learn_from = NEVER;
  endfunction

  // Expected slope for a pre-knee slope of 16 LSB per sample at the default Vin and Vref
  function automatic int inv_l_for(int slope_q4, int vin, int vref, int scale);
    int head;
    head = vin - ((vref * scale) >> 10);
    return (slope_q4 * 4096 + head - 1) / head;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the detector
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    int cyc;
    bit armed;
    bit slope;
    bit peak;
    bit req;
    bit teach;
    int limit;
    int expected;
    int rise_fine;
    bit rise_up;
    int rise;
    int off_slope;
    int dead_fall;
    int fall_clocks;
    bit settled;
    bit in_window;
    bit ceiling;
    int base;
    int ratio;
    int margin;
    int fit;
    int curv_min;
    int persist;
    bit backstop;
    int knee_shift;
    int base_shift;
    int base_bound;
    int early;
  } record_t;

  typedef struct {
    bit   valid;
    bit   drop;
    int   phase;
    int   current;
    tag_t tag;
    int   pb_index;
    int   serial;
  } lane_event_t;

  typedef struct {
    int vin;
    bit seen;
    int vref;
    int scale;
    int diode;
    int dt_lh;
    int inv_l[NUM_PHASES];
  } intake_t;

  // What the error rule takes six clocks before the start
  typedef struct {
    int err;
    bit seen;
    bit low;
    int err_scale;
    int vref;
    int vref_scale;
  } err_intake_t;

  // Model state
  record_t rec[NUM_PHASES][2];
  bit w_open[NUM_PHASES];
  int w_cyc[NUM_PHASES];
  int w_x[NUM_PHASES][$];
  bit w_ratio[NUM_PHASES][$];
  bit w_curv[NUM_PHASES][$];
  bit w_seen[NUM_PHASES];
  int w_seen_cyc[NUM_PHASES];
  bit w_first[NUM_PHASES];
  int m_knee[NUM_PHASES];
  int m_floor[NUM_PHASES];
  int m_ceiling[NUM_PHASES];
  int m_corr[NUM_PHASES];
  longint m_corr_fine[NUM_PHASES];  // in 1/128 of Q.4; m_corr is it rounded to Q.4
  int m_off[NUM_PHASES];
  int m_off_clock[NUM_PHASES];
  int m_off_cyc[NUM_PHASES];
  bit m_off_ok[NUM_PHASES];
  bit m_moved[NUM_PHASES];
  bit m_hs_prev[NUM_PHASES];
  int m_fall_clock[NUM_PHASES];
  int m_snap_fall[NUM_PHASES];
  int m_snap[NUM_PHASES];
  int m_snap_clock[NUM_PHASES];
  int m_snap_cyc[NUM_PHASES];
  bit m_snap_ok[NUM_PHASES];
  int m_off_slope[NUM_PHASES];
  int m_dead_fall[NUM_PHASES];
  int m_rise_fine[NUM_PHASES];
  bit m_rise_up[NUM_PHASES];
  int pre_after_commit;
  int pre_withheld_sample;
  int pre_negative;
  int pre_slope_due;
  int pre_slope_held;
  bit seen_rise_clamp;
  bit seen_off_clamp;
  bit seen_off_slope;
  bit seen_rise_floor;
  int m_ton[NUM_PHASES];
  int m_pre_fire_at[NUM_PHASES];
  int m_pre_allowed[NUM_PHASES];
  int m_start_clock[NUM_PHASES];
  bit m_eligible[NUM_PHASES];
  int m_dt_lh[NUM_PHASES];
  int m_blank[NUM_PHASES];
  int m_adc_lat[NUM_PHASES];
  int m_persist_start[NUM_PHASES];
  int m_start_slot[NUM_PHASES];
  bit m_learn[NUM_PHASES];
  int m_learn_x[NUM_PHASES];
  int m_learn_shift[NUM_PHASES];
  intake_t m_intake;
  bit m_learn_due_flag[NUM_PHASES];
  int m_learn_x_due[NUM_PHASES];
  int m_learn_shift_due[NUM_PHASES];
  int knee_at_start[NUM_PHASES];
  intake_t m_line[4];
  err_intake_t m_err_line[5];
  int m_expected[NUM_PHASES];
  bit m_armed;
  int older_exact_hits;

  // Learning statistics from learn_from on: taught cycles, their mismatch F - E_cycle
  // and the correction they ran with, and steep cycles kept from teaching
  int taught[NUM_PHASES];
  longint taught_mismatch[NUM_PHASES];
  longint taught_corr[NUM_PHASES];
  int steep_kept[NUM_PHASES];
  int corr_worst[NUM_PHASES];
  int cycles_after[NUM_PHASES];
  int reuse_taught;
  int reuse_drops;
  int knee_low[NUM_PHASES];
  int knee_high[NUM_PHASES];
  int capped_learns;

  // Expected outputs for the next clock
  bit exp_valid;
  bit exp_req[NUM_PHASES];
  int exp_req_cyc[NUM_PHASES];
  bit exp_confirm[NUM_PHASES];
  int exp_knee[NUM_PHASES];
  int exp_corr[NUM_PHASES];
  bit exp_peak_mode[NUM_PHASES];
  bit exp_vin_seen;
  int exp_e[NUM_PHASES];
  int exp_rise[NUM_PHASES];
  int exp_off[NUM_PHASES];
  bit exp_count_fall;
  bit exp_fire_sample[NUM_PHASES];
  int exp_fire_index[NUM_PHASES];
  bit exp_fire_slope[NUM_PHASES];
  bit exp_fire_pre[NUM_PHASES];

  // Weights, written out from the least-squares fit
  function automatic int quad_weight(int m, int k);
    int q4[4] = '{1, -1, -1, 1};
    int q5[5] = '{2, -1, -2, -1, 2};
    int q6[6] = '{5, -1, -4, -4, -1, 5};
    int q7[7] = '{5, 0, -3, -4, -3, 0, 5};
    int q8[8] = '{7, 1, -3, -5, -5, -3, 1, 7};
    case (m)
      4: return q4[k];
      5: return q5[k];
      6: return q6[k];
      7: return q7[k];
      default: return q8[k];
    endcase
  endfunction

  // Fit length M of the cycle, the whole window without a record
  function automatic int fit_length(int p, int idx);
    if (idx < 0 || rec[p][idx].fit < 4 || rec[p][idx].fit >= WINDOW) return WINDOW;
    return rec[p][idx].fit;
  endfunction

  // Margin weight D_m of the specification
  function automatic int window_margin(int m);
    int table_d[9] = '{0, 0, 0, 0, 16, 11, 9, 7, 6};
    return table_d[m];
  endfunction

  function automatic int quad_norm(int m);
    int table_nq[9] = '{0, 0, 0, 0, 4, 14, 56, 84, 168};
    return table_nq[m];
  endfunction

  function automatic longint readout_recip(int m);
    longint table_r[9] = '{0, 0, 0, 0, 104858, 52429, 29959, 18725, 12483};
    return table_r[m];
  endfunction

  // floor(a / 2^s) for signed a
  function automatic longint floor_shift(longint a, int s);
    return a >>> s;
  endfunction

  // Lowest knee that learning may reach from a seed
  function automatic int knee_floor(int seed);
    return seed - int'(floor_shift(seed, 2));
  endfunction

  function automatic int q4_readout(longint s, int m);
    return int'(floor_shift(s * readout_recip(m) + 32768, 16));
  endfunction

  // The expected slope takes the sample's own Vout at the code ceiling too,
  // where the pre-check takes zero
  function automatic int expected_of(intake_t entry, err_intake_t late, int p);
    longint head;
    longint value;
    head = entry.vin - (sagged(late) ? lowered_vout(late) : pre_vout(entry, late));
    if (head < 0) head = 0;
    value = (head * entry.inv_l[p]) >>> 12;
    if (value > 32767) value = 32767;
    return int'(value);
  endfunction

  // Vout of the pre-check in Vin codes: the reference, or under the error rule with
  // a low sample the reference lowered by the error, or zero at the code ceiling
  function automatic bit sagged(err_intake_t late);
    return late.seen && late.err_scale != 0 && late.low;
  endfunction

  function automatic longint lowered_vout(err_intake_t late);
    longint lowered;
    lowered = 16 * longint'(late.vref) - longint'(late.err) * late.err_scale;
    if (lowered < 0) lowered = 0;
    return (lowered * late.vref_scale) >>> 14;
  endfunction

  function automatic longint pre_vout(intake_t entry, err_intake_t late);
    if (!sagged(late)) return (longint'(entry.vref) * entry.scale) >>> 10;
    if (late.err == ERR_CEILING) return 0;
    return lowered_vout(late);
  endfunction

  // Pre-check slopes in 1/256 LSB per clock: the rise floored with its rounding
  // bit, the off-time fall and the dead-time fall
  function automatic longint rise_product(intake_t entry, err_intake_t late, int p);
    longint head;
    head = entry.vin - pre_vout(entry, late);
    if (head < 0) head = 0;
    return head * entry.inv_l[p];
  endfunction

  function automatic int rise_fine_of(intake_t entry, err_intake_t late, int p);
    longint product = rise_product(entry, late, p);
    if (product >= (longint'(1) << 27)) return 131071;
    return int'(product >>> 10);
  endfunction

  function automatic bit rise_up_of(intake_t entry, err_intake_t late, int p);
    longint product = rise_product(entry, late, p);
    return product < (longint'(1) << 27) && product % 1024 != 0 && (product >>> 10) != 131071;
  endfunction

  function automatic int off_slope_of(intake_t entry, err_intake_t late, int p);
    longint value;
    value = (pre_vout(entry, late) * entry.inv_l[p]) >>> 10;
    if (value > 131071) value = 131071;
    return int'(value);
  endfunction

  function automatic int dead_fall_of(intake_t entry, int p);
    return int'((longint'(entry.diode) * entry.dt_lh * entry.inv_l[p]) >>> 10);
  endfunction

  function automatic int sext(int value, int width);
    int shift;
    shift = 32 - width;
    return (value <<< shift) >>> shift;
  endfunction

  // Count the useful post-blanking strobes of a cycle by walking its on-time
  function automatic int useful_strobes(int p, int r, int ton, int blank_l, int lat, int slot_r);
    int count;
    count = 0;
    for (int t = r; t < r + ton; t++) begin
      int slot_t;
      slot_t = (slot_r + (t - r)) % 4;
      if (slot_t == ((p - lat) % 4 + 4) % 4 && t - r >= blank_l && t + lat + 5 < r + ton) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int i = 0; i < 2; i++) begin
        rec[p][i] = '{default: 0};
      end
      w_open[p] = 0;
      w_cyc[p]  = 0;
      w_x[p].delete();
      w_ratio[p].delete();
      w_curv[p].delete();
      w_seen[p] = 0;
      w_seen_cyc[p] = 0;
      w_first[p] = 0;
      m_knee[p] = KNEE_RESET;
      m_floor[p] = knee_floor(m_knee[p]);
      m_ceiling[p] = KNEE_RESET;
      m_corr[p] = 0;
      m_corr_fine[p] = 0;
      m_off[p] = 0;
      m_off_clock[p] = -1000;
      m_off_cyc[p] = 0;
      m_off_ok[p] = 0;
      m_moved[p] = 1;
      m_hs_prev[p] = 0;
      m_fall_clock[p] = -1000;
      m_snap_fall[p] = -1000;
      m_snap[p] = 0;
      m_snap_clock[p] = -1000;
      m_snap_cyc[p] = 0;
      m_snap_ok[p] = 0;
      m_off_slope[p] = 0;
      m_rise_fine[p] = 0;
      m_rise_up[p] = 0;
      m_dead_fall[p] = 0;
      m_ton[p] = 0;
      m_start_clock[p] = -100;
      m_pre_fire_at[p] = NEVER;
      m_eligible[p] = 0;
      m_learn[p] = 0;
      m_expected[p] = 0;
      exp_req[p] = 0;
      exp_req_cyc[p] = -1;
      exp_confirm[p] = 0;
      exp_knee[p] = m_knee[p];
      exp_corr[p] = 0;
      exp_peak_mode[p] = 1;
      exp_e[p] = 0;
      exp_rise[p] = 0;
      exp_off[p] = 0;
    end
    m_intake = '{default: 0};
    for (int i = 0; i < 4; i++) begin
      m_line[i] = '{default: 0};
    end
    for (int i = 0; i < 5; i++) begin
      m_err_line[i] = '{default: 0};
    end
    m_near_ref = 0;
    m_err = 0;
    m_err_seen = 0;
    m_rule = 0;
    m_sagged = 0;
    m_at_ceiling = 0;
    m_armed = 0;
    exp_vin_seen = 0;
    exp_count_fall = 0;
  endfunction

  function automatic int find_record(int p, int cyc);
    if (rec[p][0].valid && rec[p][0].cyc == cyc) return 0;
    if (rec[p][1].valid && rec[p][1].cyc == cyc) return 1;
    return -1;
  endfunction

  // One lane sample of phase p
  function automatic void model_sample(int p, lane_event_t ev, int now_clock);
    int idx;
    int n;
    int m;
    longint s;
    longint q;
    bit reach;
    bit ratio_ok;
    bit curv_ok;
    bit slope_ok;
    bit peak_ok;
    bit fire;
    bit run_ok;
    bit curv_seen;
    int x;

    if (ev.drop) begin
      w_open[p]  = 0;
      w_first[p] = 0;

      // A lost post-blanking sample is a restart before the first four arrived, so no later
      // window of its cycle may teach
      if (ev.tag.on && !ev.tag.blanked) begin
        w_seen[p] = 1;
        w_seen_cyc[p] = ev.tag.cyc;
      end
      return;
    end
    x = ev.current;
    if (!ev.tag.on) begin
      m_off[p]   = x;
      m_off_clock[p] = now_clock;
      m_off_cyc[p] = ev.tag.cyc;
      m_off_ok[p] = 1;
      w_open[p]  = 0;
      w_first[p] = 0;
      w_seen[p]  = 0;
      return;
    end
    m_off_ok[p] = 0;
    if (ev.tag.blanked) begin
      w_open[p]  = 0;
      w_first[p] = 0;
      return;
    end

    // Window of this post-blanking sample
    idx = find_record(p, int'(ev.tag.cyc));
    if (!(w_open[p] && w_cyc[p] == int'(ev.tag.cyc))) begin
      w_x[p].delete();
      w_ratio[p].delete();
      w_curv[p].delete();
      w_first[p] = !(w_seen[p] && w_seen_cyc[p] == int'(ev.tag.cyc));
      w_seen[p] = 1;
      w_seen_cyc[p] = ev.tag.cyc;
      w_open[p] = 1;
      w_cyc[p] = ev.tag.cyc;
    end
    w_x[p].push_back(x);
    n = w_x[p].size() - 1;
    reach = idx >= 0 && x >= rec[p][idx].limit;

    ratio_ok = 0;
    curv_ok = 0;
    slope_ok = 0;
    if (n >= 3) begin
      m = (n + 1 < fit_length(p, idx)) ? n + 1 : fit_length(p, idx);
      if (m < n + 1 && m < WINDOW) capped_decisions++;
      s = 0;
      q = 0;
      for (int k = 0; k < m; k++) begin
        s += longint'(2 * k - (m - 1)) * w_x[p][n+1-m+k];
        q += longint'(quad_weight(m, k)) * w_x[p][n+1-m+k];
      end
      if (idx >= 0) begin
        ratio_ok = 256 * s >= (longint'(rec[p][idx].ratio) * rec[p][idx].base
            + rec[p][idx].margin * window_margin(m)) * (m * (m * m - 1) / 6);
        curv_ok = 16 * q >= longint'(rec[p][idx].curv_min) * quad_norm(m);
      end
      w_ratio[p].push_back(ratio_ok);
      w_curv[p].push_back(curv_ok);
      if (idx >= 0) begin
        int persist_c;
        int decisions;
        persist_c = rec[p][idx].persist;
        decisions = w_ratio[p].size();
        run_ok = decisions >= persist_c;
        for (int i = 0; i < persist_c && i < decisions; i++) begin
          if (!w_ratio[p][decisions-1-i]) run_ok = 0;
        end
        curv_seen = 0;
        for (int i = 0; i < persist_c + WINDOW - 1 && i < decisions; i++) begin
          if (w_curv[p][decisions-1-i]) curv_seen = 1;
        end
        slope_ok = rec[p][idx].slope && rec[p][idx].armed && run_ok && curv_seen;
      end
      dump_window(p, m, n, s, now_clock);
    end

    // Early slope for the correction, inside a quarter of the baseline either way. Neither
    // the knee, the request nor the ratio test takes part.
    if (idx >= 0 && n == 3 && w_first[p] && !curv_ok) begin
      int early;
      int base;
      early = q4_readout(s, 4);
      base  = rec[p][idx].base;
      if (early >= base - base / 4 && early <= base + base / 4) begin
        rec[p][idx].teach = 1;
        rec[p][idx].early = early;
        if (ratio_ok && now_clock >= learn_from) steep_kept[p]++;
        if (short_block != 0 && ph_serial_of_cyc[p][ev.tag.cyc] % 32 == 15) reuse_taught++;
        if (drop_block != 0 && ph_serial_of_cyc[p][ev.tag.cyc] % 32 == 16
            && ph_serial_of_cyc[p][ev.tag.cyc] > 32) reuse_taught++;
      end
    end

    peak_ok = idx >= 0 && rec[p][idx].peak && reach;
    fire = idx >= 0 && !rec[p][idx].req && (peak_ok || slope_ok);
    if (fire) begin
      if (peak_ok && idx == 1 && x == rec[p][idx].limit) older_exact_hits++;
      rec[p][idx].req = 1;
      exp_req[p] = 1;
      exp_req_cyc[p] = ev.tag.cyc;
      exp_fire_sample[p] = 1;
      exp_fire_index[p] = ev.pb_index;
      exp_fire_slope[p] = slope_ok;
      if (slope_ok) begin
        exp_confirm[p] = 1;
        m_learn[p] = 1;
        m_learn_x[p] = x;
        m_learn_shift[p] = rec[p][idx].knee_shift;
      end
    end
  endfunction

  // Readout check and dump of one decision sample
  int dump_pending_phase[$];
  int dump_pending_clock[$];
  int dump_pending_value[$];
  string dump_pending_text[$];

  function automatic void dump_window(int p, int m, int n, longint s, int now_clock);
    string text;
    text = $sformatf("%0d %0d", p, m);
    for (int k = 0; k < m; k++) begin
      text = {text, $sformatf(" %0d", w_x[p][n+1-m+k])};
    end
    dump_pending_phase.push_back(p);
    dump_pending_clock.push_back(now_clock + 3);
    dump_pending_value.push_back(q4_readout(s, m));
    dump_pending_text.push_back(text);
  endfunction

  // Model of the edge that ends clock 'now'
  function automatic void model_step(int now_clock, int slot_now, lane_event_t events[NUM_LANES],
                                     bit event_valid[NUM_LANES]);
    bit pre_fire[NUM_PHASES];
    err_intake_t err_now;

    for (int p = 0; p < NUM_PHASES; p++) begin
      if (m_hs_prev[p] && !pwm_bus.hs[p]) m_fall_clock[p] = now_clock;
      m_hs_prev[p] = pwm_bus.hs[p];
    end

    for (int p = 0; p < NUM_PHASES; p++) begin
      exp_req[p] = 0;
      exp_confirm[p] = 0;
      exp_fire_sample[p] = 0;
      exp_fire_pre[p] = 0;
      pre_fire[p] = 0;
    end

    // Pre-check on the state before this clock's samples. Five clocks after the start
    // everything is known: the gap G at the rise from the sample of clock s + 2, the
    // on-time J the prediction allows, the request clock c and whether c shortens the
    // pulse. A slope-mode cycle requests only when the on-time left would have fewer
    // than 3 + PERSIST useful strobes. The phase raises it in clock c unless the cycle
    // already requested.
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (now_clock == m_start_clock[p] + 5) begin
        longint gap;
        longint rise;
        int fall_clocks;
        int allowed;
        int r;
        int c;
        bit usable;
        bit short_on;
        m_pre_fire_at[p] = NEVER;
        // In 1/256 LSB, with the sample half an LSB high. Out of the power-good
        // window the sample is the current at the rise.
        fall_clocks = m_start_clock[p] + 2 - m_snap_clock[p] + rec[p][0].fall_clocks;
        rise = rec[p][0].rise;
        gap = 256 * (longint'(rec[p][0].limit) - m_snap[p]) - 128;
        if (rec[p][0].in_window && rec[p][0].settled)
          gap += longint'(rec[p][0].off_slope) * fall_clocks + rec[p][0].dead_fall;
        // The sample's strobe must come after the last fall of hs_on
        usable = m_snap_ok[p] && m_snap_clock[p] >= m_start_clock[p] - 60
            && (m_snap_cyc[p] + 1) % 16 == rec[p][0].cyc
            && m_snap_clock[p] - 3 - m_adc_lat[p] >= m_snap_fall[p];
        if (debug_level > 2 && p == 0)
          $display("[%0d] pre-check phase 0: usable %0b window %0b x %0d gap %0d rise %0d ton %0d slope %0b",
                   now_clock, usable, rec[p][0].in_window, m_snap[p], gap, rise, m_ton[p], rec[p][0].slope);
        if (usable && !rec[p][0].slope && m_snap[p] < 0) pre_negative++;
        if (gap <= 0) allowed = 0;
        else if (rise == 0) allowed = NEVER;
        else allowed = int'((gap - 1) / rise);
        r = m_start_clock[p] + 1 + m_dt_lh[p];
        if (allowed != NEVER) begin
          c = r - 1 + allowed;
          if (c < m_start_clock[p] + PRECHECK_LAT) c = m_start_clock[p] + PRECHECK_LAT;
          short_on = useful_strobes(p, r, c + 1 - r, m_blank[p], m_adc_lat[p],
                                    (m_start_slot[p] + 1 + m_dt_lh[p]) % 4) < 3 + m_persist_start[p];
          if (usable && c <= r + m_ton[p] - 2 && rec[p][0].slope) begin
            if (short_on) pre_slope_due++;
            else pre_slope_held++;
          end
          if (c <= r + m_ton[p] - 2 && (!rec[p][0].slope || short_on)) begin
            if (!usable) pre_withheld_sample++;
            else begin
              if (!rec[p][0].settled) pre_after_commit++;
              m_pre_fire_at[p] = c - 1;
              m_pre_allowed[p] = allowed;
            end
          end
        end
      end
      if (now_clock == m_pre_fire_at[p]) begin
        m_pre_fire_at[p] = NEVER;
        if (!rec[p][0].req) pre_fire[p] = 1;
      end
    end

    // Correction snapshot at a start uses the state before this clock's samples
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (pwm_bus.start[p]) begin
        bit taught;
        taught = rec[p][0].valid && rec[p][0].armed && rec[p][0].teach;
        m_eligible[p] = taught && !rec[p][0].ceiling;
        if (taught && rec[p][0].ceiling) ceiling_held++;
      end
    end

    // Lane samples
    for (int l = 0; l < NUM_LANES; l++) begin
      if (event_valid[l]) begin
        model_sample(events[l].phase, events[l], now_clock);
      end
    end

    for (int p = 0; p < NUM_PHASES; p++) begin
      if (pre_fire[p]) begin
        rec[p][0].req = 1;
        exp_req[p] = 1;
        exp_req_cyc[p] = rec[p][0].cyc;
        exp_fire_pre[p] = 1;
      end
    end

    // On-time capture, and the off-time sample two clocks after the start
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (pwm_bus.ton_valid[p]) begin
        m_ton[p] = pwm_bus.ton[p];
      end
      if (now_clock == m_start_clock[p] + 2) begin
        m_snap_fall[p] = m_fall_clock[p];
        m_snap[p] = m_off[p];
        m_snap_clock[p] = m_off_clock[p];
        m_snap_cyc[p] = m_off_cyc[p];
        m_snap_ok[p] = m_off_ok[p];
      end
    end

    // Correction update and baseline, three clocks after the start
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (now_clock == m_start_clock[p] + 3) begin
        if (m_eligible[p]) begin
          longint step;
          longint bound;
          longint value;
          int mismatch;
          int half;
          bound = rec[p][1].base_bound;
          mismatch = rec[p][1].early - rec[p][1].expected;
          half = (rec[p][1].base_shift == 0) ? 0 : 1 << (rec[p][1].base_shift - 1);
          if (now_clock >= learn_from) begin
            taught[p]++;
            taught_mismatch[p] += mismatch;
            taught_corr[p] += m_corr[p];
          end
          step = floor_shift(128 * longint'(mismatch) - m_corr_fine[p] + half,
                             rec[p][1].base_shift);
          value = m_corr_fine[p] + step;
          if (value > 128 * bound) value = 128 * bound;
          if (value < -128 * bound) value = -128 * bound;
          m_corr_fine[p] = value;
          m_corr[p] = int'(floor_shift(value + 64, 7));
        end
        rec[p][0].base = rec[p][0].expected + m_corr[p];
        if (rec[p][0].base < 0) rec[p][0].base = 0;
        rec[p][0].rise = rec[p][0].rise_fine + rec[p][0].rise_up + 4 * m_corr[p];
        if (rec[p][0].rise < 0) begin
          rec[p][0].rise = 0;
          seen_rise_floor = 1;
        end
      end
    end

    // Mode, four clocks after the start
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (now_clock == m_start_clock[p] + 4) begin
        int r;
        int useful;
        r = m_start_clock[p] + 1 + m_dt_lh[p];
        useful = useful_strobes(p, r, m_ton[p], m_blank[p], m_adc_lat[p],
                                (m_start_slot[p] + 1 + m_dt_lh[p]) % 4);
        rec[p][0].slope = useful >= 3 + m_persist_start[p];
        rec[p][0].peak = !rec[p][0].slope || rec[p][0].backstop;
      end
    end

    // Knee: a load wins over a learning update
    for (int p = 0; p < NUM_PHASES; p++) begin
      int knee_before;
      knee_before = m_knee[p];
      if (cfg_bus.knee_load[p]) begin
        m_knee[p]  = sext(int'(cfg_bus.phase[p].knee_init), CUR_MAX_W);
        m_floor[p] = knee_floor(m_knee[p]);
        m_ceiling[p] = m_knee[p];
      end else if (m_learn_due_flag[p] && m_learn_x_due[p] >= m_floor[p]) begin
        int aim;
        aim = m_learn_x_due[p] < m_ceiling[p] ? m_learn_x_due[p] : m_ceiling[p];
        if (m_learn_x_due[p] > m_ceiling[p]) capped_learns++;
        m_knee[p] = knee_before +
            int'(floor_shift(longint'(aim) - knee_before, m_learn_shift_due[p]));
      end
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      m_learn_due_flag[p] = m_learn[p];
      m_learn_x_due[p] = m_learn_x[p];
      m_learn_shift_due[p] = m_learn_shift[p];
      m_learn[p] = 0;
    end

    // Starts: keep the finished cycle, open a new record
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (pwm_bus.start[p]) begin
        record_t fresh;
        fresh = '{default: 0};
        fresh.valid = 1;
        fresh.cyc = (int'(pwm_bus.cyc[p]) + 1) % 16;
        fresh.armed = m_armed;
        fresh.expected = m_expected[p];
        fresh.off_slope = m_off_slope[p];
        fresh.rise_fine = m_rise_fine[p];
        fresh.rise_up = m_rise_up[p];
        fresh.in_window = m_near_ref || m_rule;
        fresh.ceiling = m_at_ceiling;
        if (m_sagged) pre_sagged++;
        if (m_at_ceiling) pre_at_ceiling++;
        fresh.dead_fall = m_dead_fall[p];
        fresh.fall_clocks = 1 + cfg_bus.active.dt_lh + cfg_bus.active.adc_lat;
        fresh.settled = !m_moved[p];
        m_moved[p] = cfg_bus.activate;
        fresh.limit = knee_at_start[p] - sext(int'(cfg_bus.active.knee_margin), CUR_MAX_W);
        fresh.ratio = cfg_bus.active.ratio;
        fresh.margin = cfg_bus.active.slope_margin;
        fresh.fit = cfg_bus.active.fit;
        fresh.curv_min = cfg_bus.active.curv_min;
        fresh.persist = cfg_bus.active.persist;
        fresh.backstop = cfg_bus.active.peak_backstop;
        fresh.knee_shift = cfg_bus.active.knee_shift;
        fresh.base_shift = cfg_bus.active.base_shift;
        fresh.base_bound = (cfg_bus.active.base_bound > 32767) ? 32767 : cfg_bus.active.base_bound;
        rec[p][1] = rec[p][0];
        rec[p][0] = fresh;
        m_start_clock[p] = now_clock;
        m_pre_fire_at[p] = NEVER;
        m_ton[p] = 0;
        m_dt_lh[p] = cfg_bus.active.dt_lh;
        m_blank[p] = cfg_bus.active.blank;
        m_adc_lat[p] = cfg_bus.active.adc_lat;
        m_persist_start[p] = cfg_bus.active.persist;
        m_start_slot[p] = slot_now;
      end
    end

    // Error rule intake, from the error samples of earlier clocks
    err_now.err = m_err;
    err_now.seen = m_err_seen;
    err_now.low = !m_near_ref;
    err_now.err_scale = cfg_bus.active.err_scale;
    err_now.vref = seq_bus.vref;
    err_now.vref_scale = cfg_bus.active.vref_scale;

    // Error sample against the window, seen by starts from the next clock
    if (verr_valid) begin
      m_near_ref = $signed(verr_code) <= int'(cfg_bus.active.pg_win);
      m_err = $signed(verr_code);
      m_err_seen = 1;
    end

    // Expected slope intake
    if (vin_valid) begin
      m_intake.vin  = vin_code;
      m_intake.seen = 1;
    end
    m_intake.vref  = seq_bus.vref;
    m_intake.scale = cfg_bus.active.vref_scale;
    m_intake.diode = cfg_bus.active.diode;
    m_intake.dt_lh = cfg_bus.active.dt_lh;
    for (int p = 0; p < NUM_PHASES; p++) begin
      m_intake.inv_l[p] = cfg_bus.phase[p].inv_l;
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      m_expected[p] = expected_of(m_line[2], m_err_line[4], p);
      m_off_slope[p] = off_slope_of(m_line[2], m_err_line[4], p);
      m_rise_fine[p] = rise_fine_of(m_line[2], m_err_line[4], p);
      m_rise_up[p] = rise_up_of(m_line[2], m_err_line[4], p);
      if (m_rise_fine[p] == 131071) seen_rise_clamp = 1;
      if (m_off_slope[p] == 131071) seen_off_clamp = 1;
      if (m_off_slope[p] != 0) seen_off_slope = 1;
      m_dead_fall[p] = dead_fall_of(m_line[2], p);
      if (!pwm_bus.start[p] && cfg_bus.activate) m_moved[p] = 1;
    end
    m_armed   = m_line[2].seen;
    m_rule    = m_err_line[4].seen && m_err_line[4].err_scale != 0;
    m_sagged  = sagged(m_err_line[4]);
    m_at_ceiling = m_sagged && m_err_line[4].err == ERR_CEILING;
    for (int i = 4; i > 0; i--) begin
      m_err_line[i] = m_err_line[i-1];
    end
    m_err_line[0] = err_now;
    m_line[3] = m_line[2];
    m_line[2] = m_line[1];
    m_line[1] = m_line[0];
    m_line[0] = m_intake;

    // Outputs of the next clock
    for (int p = 0; p < NUM_PHASES; p++) begin
      exp_knee[p] = m_knee[p];
      exp_corr[p] = m_corr[p];
      exp_peak_mode[p] = !rec[p][0].slope;
      exp_e[p] = m_expected[p];
      exp_rise[p] = m_rise_fine[p] + m_rise_up[p];
      exp_off[p] = m_off_slope[p];
    end
    exp_count_fall = m_near_ref || m_rule;
    exp_vin_seen = m_intake.seen;
  endfunction


  // ---------------------------------------------------------------------------
  // Stimulus: PWM and sense stand-ins
  // ---------------------------------------------------------------------------
  int now;
  int slot_now;
  int errors;
  int checked_clocks;

  int ph_next_start[NUM_PHASES];
  int ph_cyc[NUM_PHASES];
  int ph_cyc_shown[NUM_PHASES];
  int ph_s[NUM_PHASES];
  int ph_r[NUM_PHASES];
  int ph_ton[NUM_PHASES];
  int ph_tv[NUM_PHASES];
  int ph_trunc_at[NUM_PHASES];
  int ph_blank[NUM_PHASES];
  int ph_serial[NUM_PHASES];
  int ph_t0[NUM_PHASES];
  int ph_knee_time[NUM_PHASES];
  int ph_knee_pos[NUM_PHASES];
  real ph_s1[NUM_PHASES];
  real ph_s2[NUM_PHASES];
  real ph_valley[NUM_PHASES];
  real ph_peak[NUM_PHASES];
  int ph_end[NUM_PHASES];
  int ph_npb[NUM_PHASES];
  int ph_serial_of_cyc[NUM_PHASES][16];
  int ph_sweep[NUM_PHASES];
  bit ph_exact_placed[NUM_PHASES];
  bit ph_first_drop[NUM_PHASES];
  bit ph_gap[NUM_PHASES];
  bit ph_sagging;
  int first_drops;
  lane_event_t lane_q[NUM_LANES][int];
  lane_event_t lane_now[NUM_LANES];
  bit lane_now_valid[NUM_LANES];

  // Per-cycle results, keyed by serial * 8 + phase
  typedef struct {
    int  phase;
    bit  sat;
    int  knee_pos;
    int  npb;
    int  ton;
    bit  slope_mode;
    bit  armed;
    int  fire_index;
    bit  fire_slope;
    bit  fire_pre;
    int  pre_allowed;
    int  pre_clock;
    int  pre_delivered;
    int  pre_useful;
    bit  late;
    int  confirms;
    int  knee_changes;
    real knee_ratio;
  } cycle_stat_t;
  cycle_stat_t stats[int];

  function automatic int cur_slot(int t);
    return (slot_now + (t - now)) % 4;
  endfunction

  function automatic int strobe_slot(int p);
    return ((p - adc_lat) % 4 + 4) % 4;
  endfunction

  function automatic bit hs_at(int p, int t);
    return ph_ton[p] > 0 && t >= ph_r[p] && t < ph_r[p] + ph_ton[p] && t < ph_trunc_at[p];
  endfunction

  function automatic int clip_current(real value);
    int v;
    v = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    if (v > CUR_MAX) v = CUR_MAX;
    if (v < CUR_MIN) v = CUR_MIN;
    return v;
  endfunction

  // Inductor current of phase p at a strobe in clock t, without noise
  function automatic real current_at(int p, int t);
    real value;
    if (hs_at(p, t)) begin
      if (ph_knee_time[p] != NEVER && t > ph_knee_time[p]) begin
        value = ph_valley[p] + ph_s1[p] / 4.0 * (ph_knee_time[p] - ph_r[p])
            + ph_s2[p] / 4.0 * (t - ph_knee_time[p]);
      end else begin
        value = ph_valley[p] + ph_s1[p] / 4.0 * (t - ph_r[p]);
      end
      ph_peak[p] = value;
      ph_end[p]  = t;
      return value;
    end
    if (t < ph_r[p] || ph_ton[p] == 0) begin
      return ph_valley[p];
    end
    value = ph_peak[p] - ph_s1[p] / 2.0 * (t - ph_end[p]);
    return (value < ph_valley[p]) ? ph_valley[p] : value;
  endfunction

  function automatic real urand(real low, real high);
    return low + (high - low) * ($urandom_range(0, 1_000_000) / 1_000_000.0);
  endfunction

  // New switching cycle of phase p in clock t
  function automatic void begin_cycle(int p, int t);
    int  key;
    int  pb_first;
    real mismatch;
    ph_serial[p]++;
    ph_s[p]   = t;
    ph_r[p]   = t + 1 + dt_lh;
    ph_ton[p] = $urandom_range(ton_min, ton_max);

    // Fifteen pulses inside blanking, so the next cycle reuses the id of the last one sampled
    if (short_block != 0 && ph_serial[p] % 32 < 15) ph_ton[p] = 2;

    // Cycle 0 of a block loses a post-blanking sample, cycles 1 to 15 are cancelled and
    // leave only off-time samples, and cycle 16 comes back with the id of cycle 0
    if (drop_block != 0 && ph_serial[p] % 32 >= 1 && ph_serial[p] % 32 <= 15) ph_ton[p] = 0;
    ph_tv[p] = t + $urandom_range(tv_min, tv_max);
    ph_trunc_at[p] = NEVER;
    ph_blank[p] = blank;
    pb_first = ph_r[p] + blank;
    while (cur_slot(pb_first) != strobe_slot(p)) pb_first++;
    ph_t0[p] = pb_first;
    ph_npb[p] = (ph_r[p] + ph_ton[p] - 1 >= pb_first) ? (ph_r[p] + ph_ton[p] - 1 - pb_first) / 4 + 1 : 0;
    mismatch = 1.0 + slope_mismatch * ((p % 2 == 0) ? 1.0 : -1.0);
    ph_s1[p] = real'(exp_e[p] > 0 ? exp_e[p] : base_q4) / 16.0 * mismatch;
    ph_valley[p] = int'($urandom_range(0, valley_max - valley_min)) + valley_min;
    ph_peak[p] = ph_valley[p];
    ph_end[p] = ph_r[p];
    ph_knee_time[p] = NEVER;
    ph_knee_pos[p] = -1;
    ph_exact_placed[p] = 0;
    ph_s2[p] = ph_s1[p];
    ph_first_drop[p] = first_drop_percent != 0 && $urandom_range(0, 99) < first_drop_percent;
    ph_gap[p] = gap_percent != 0 && $urandom_range(0, 99) < gap_percent;
    if (ph_first_drop[p]) begin
      // Steep from the start and missing its first post-blanking sample. Taught from the
      // samples after the gap, it would pull the correction far up.
      ph_knee_pos[p] = 0;
      ph_knee_time[p] = pb_first - 4;
      ph_s2[p] = ph_s1[p] * urand(knee_ratio_min, knee_ratio_max);
    end else if (steep_percent != 0 && t >= steep_from && $urandom_range(
            0, 99
        ) < steep_percent) begin
      // Steep from one sample before the first post-blanking sample
      ph_knee_pos[p] = 0;
      ph_knee_time[p] = pb_first - 4;
      ph_s2[p] = ph_s1[p] * urand(knee_ratio_min, knee_ratio_max);
    end else if (knee_sweep != 0 || $urandom_range(0, 99) < sat_percent) begin
      int span;
      span = ph_npb[p] > 0 ? ph_npb[p] : 1;
      if (knee_sweep != 0) begin
        ph_knee_pos[p] = ph_sweep[p] % span;
        ph_sweep[p]++;
      end else begin
        ph_knee_pos[p] = (span > knee_pos_min) ? $urandom_range(knee_pos_min, span - 1) : span - 1;
      end
      ph_knee_time[p] = pb_first + 4 * ph_knee_pos[p] - 4;
      ph_s2[p] = ph_s1[p] * urand(knee_ratio_min, knee_ratio_max);
    end
    key = ph_serial[p] * 8 + p;
    if (debug_level > 0 && p == 0 && ph_serial[p] < 6) begin
      $display("[%0d] phase %0d cycle %0d ton %0d npb %0d knee %0d s1 %f s2 %f valley %f e %0d", t,
               p, ph_serial[p], ph_ton[p], ph_npb[p], ph_knee_pos[p], ph_s1[p], ph_s2[p],
               ph_valley[p], exp_e[p]);
    end
    stats[key] = '{
        phase: p,
        sat: ph_knee_pos[p] >= 0,
        knee_pos: ph_knee_pos[p],
        npb: ph_npb[p],
        ton: ph_ton[p],
        slope_mode: 0,
        armed: 0,
        fire_index: -1,
        fire_slope: 0,
        fire_pre: 0,
        pre_allowed: -1,
        pre_clock: -1,
        pre_delivered: -1,
        pre_useful: -1,
        late: 0,
        confirms: 0,
        knee_changes: 0,
        knee_ratio: ph_s2[p] / ph_s1[p]
    };
  endfunction

  // Drive every input for clock t
  task automatic drive_clock(int t, bit reset_now);
    lane_event_t ev;
    int vref_now;

    for (int p = 0; p < NUM_PHASES; p++) begin
      bit start_now;
      start_now = !reset_now && t == ph_next_start[p];
      ph_cyc_shown[p] = ph_cyc[p];
      if (start_now) begin
        begin_cycle(p, t);
        ph_serial_of_cyc[p][(ph_cyc[p]+1)%16] = ph_serial[p];
        ph_cyc[p] = (ph_cyc[p] + 1) % 16;
      end
      if (t == ph_next_start[p]) begin
        ph_next_start[p] += period;
      end
      pwm_bus.start[p] <= start_now;
      pwm_bus.cyc[p] <= CYC_W'(ph_cyc_shown[p]);
      pwm_bus.hs[p] <= hs_at(p, t);
      pwm_bus.hs_rise[p] <= hs_at(p, t) && t == ph_r[p];
      pwm_bus.ton_valid[p] <= t == ph_tv[p];
      pwm_bus.ton[p] <= (t == ph_tv[p]) ? TON_W'(ph_ton[p]) : TON_W'($urandom);
      pwm_bus.report_valid[p] <= 1'b0;
      pwm_bus.report[p] <= '0;
    end
    pwm_bus.master <= '0;
    pwm_bus.wrap   <= 1'b0;

    // Strobes of clock t become lane events ADC_LAT + 3 clocks later
    if (!reset_now) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (cur_slot(t) == strobe_slot(p)) begin
          lane_event_t sample;
          int noise;
          sample.phase = p;
          sample.tag.cyc = CYC_W'(ph_cyc_shown[p]);
          sample.tag.on = hs_at(p, t);
          sample.tag.blanked = sample.tag.on && t - ph_r[p] < ph_blank[p];
          sample.tag.idx = sample.tag.on ? IDX_W'(((t - ph_r[p]) / 4 > 31) ? 31 : (t - ph_r[p]) / 4) : '0;
          sample.pb_index = (sample.tag.on && !sample.tag.blanked) ? (t - ph_t0[p]) / 4 : -1;
          sample.serial = ph_serial[p];
          noise = int'($urandom_range(0, 2 * noise_amp)) - noise_amp;
          sample.current = clip_current(current_at(p, t) + noise);
          sample.drop = $urandom_range(0, 999) < drop_per_mille;
          if (ph_first_drop[p] && sample.pb_index == 0) begin
            sample.drop = 1;
            first_drops++;
          end
          if (drop_block != 0 && ph_serial[p] % 32 == 0 && sample.pb_index == 1) begin
            sample.drop = 1;
            reuse_drops++;
          end
          // No sample reaches the lane in the last 70 clocks before the next start
          if (ph_gap[p] && t + adc_lat + 3 >= ph_next_start[p] - 70) sample.drop = 1;
          sample.valid = !sample.drop;

          // The first post-blanking sample that reaches the lane after the next start is
          // put exactly on the limit, so the older record of the two decides the request.
          if (exact_older != 0 && sample.pb_index >= 0 && !ph_exact_placed[p]
              && t + adc_lat + 3 > ph_next_start[p] && rec[p][0].cyc == ph_cyc_shown[p]) begin
            sample.current = rec[p][0].limit;
            ph_exact_placed[p] = 1;
          end
          lane_q[p/4][t+adc_lat+3] = sample;
          if (debug_level > 1 && p == 0 && ph_serial[p] < 4) begin
            $display("[%0d] strobe phase 0 on %0b blanked %0b x %0d", t, sample.tag.on,
                     sample.tag.blanked, sample.current);
          end
        end
      end
    end

    for (int l = 0; l < NUM_LANES; l++) begin
      if (lane_q[l].exists(t)) begin
        ev = lane_q[l][t];
        lane_q[l].delete(t);
        lane_bus.valid[l] <= ev.valid;
        lane_bus.drop[l] <= ev.drop;
        lane_bus.phase[l] <= PHASE_IDX_W'(ev.phase);
        lane_bus.current[l] <= CUR_W'(ev.current);
        lane_bus.tag[l] <= ev.tag;
        lane_now[l] <= ev;
        lane_now_valid[l] <= 1'b1;
      end else begin
        lane_bus.valid[l] <= 1'b0;
        lane_bus.drop[l] <= 1'b0;
        lane_bus.phase[l] <= PHASE_IDX_W'($urandom);
        lane_bus.current[l] <= CUR_W'($urandom);
        lane_bus.tag[l] <= tag_t'($urandom);
        lane_now_valid[l] <= 1'b0;
      end
    end

    // Vin telemetry and reference
    vin_valid <= (t % 97 == 5) && t >= vin_delay;
    vin_code  <= VIN_W'(vin_value + int'($urandom_range(0, 2 * vin_jitter)) - vin_jitter);
    vref_now = vref_start;
    if (vref_end != vref_start) begin
      int steps;
      steps = t / vref_step_clocks;
      if (vref_end > vref_start)
        vref_now = (vref_start + steps > vref_end) ? vref_end : vref_start + steps;
      else vref_now = (vref_start - steps < vref_end) ? vref_end : vref_start - steps;
    end
    seq_bus.vref <= VREF_W'(vref_now);

    // Power good low for whole stretches of 200 clocks
    // Error samples every 16 clocks: Vout near the reference, or sagging by more
    // than PG_WIN for whole stretches of 200 clocks, with the window's edges
    if (t % 200 == 0) ph_sagging = $urandom_range(0, 99) < sag_percent;
    verr_valid <= t % 16 == 3;
    if (ph_sagging && $urandom_range(0, 99) < ceil_percent) verr_code <= VERR_W'(ERR_CEILING);
    else if (ph_sagging) verr_code <= VERR_W'($urandom_range(16, 255));
    else verr_code <= VERR_W'(int'($urandom_range(0, 36)) - 20);

    // FIT moved at random, taken by each cycle at its start
    if (fit_every != 0 && !reset_now && t % fit_every == fit_every / 2) begin
      cfg_now.fit = FIT_W'($urandom_range(0, 15));
      cfg_bus.active <= cfg_now;
    end

    // Commit activations that move KNEE_MARGIN and DIODE, active from the next clock
    cfg_bus.activate <= 1'b0;
    if (stale_every != 0 && !reset_now) begin
      if (t % stale_every == stale_every / 2) cfg_bus.activate <= 1'b1;
      if (t % stale_every == stale_every / 2 + 1) begin
        cfg_now.knee_margin = CUR_MAX_W'((cfg_now.knee_margin == CUR_MAX_W'(knee_margin)) ?
                                         knee_margin + 12 : knee_margin);
        cfg_now.diode = VIN_W'($urandom_range(0, 200));
        if (err_scale != 0) cfg_now.err_scale = (cfg_now.err_scale == '0) ? ERR_SCALE_W'(err_scale) : '0;
        cfg_bus.active <= cfg_now;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  task automatic apply_settings();
    cfg_t c;
    c = cfg_reset(NUM_PHASES);
    c.period = PERIOD_W'(period);
    c.dt_lh = DT_W'(dt_lh);
    c.blank = BLANK_W'(blank);
    c.adc_lat = ADC_LAT_W'(adc_lat);
    c.ratio = RATIO_W'(ratio);
    c.curv_min = CURV_W'(curv_min);
    c.slope_margin = MARGIN_W'(slope_margin);
    c.fit = FIT_W'(fit);
    c.persist = PERSIST_W'(persist);
    c.peak_backstop = backstop[0];
    c.knee_shift = SHIFT_W'(knee_shift);
    c.base_shift = SHIFT_W'(base_shift);
    c.base_bound = BASE_W'(base_bound);
    c.knee_margin = CUR_MAX_W'(knee_margin);
    c.vref_scale = VREF_SCALE_W'(vref_scale);
    c.diode = VIN_W'(diode);
    c.err_scale = ERR_SCALE_W'(err_scale);
    cfg_now = c;
    cfg_bus.active <= c;
    for (int p = 0; p < NUM_PHASES; p++) begin
      phase_cfg_t pc;
      pc = phase_cfg_reset();
      pc.inv_l = INV_L_W'(inv_l_value);
      pc.knee_init = CUR_MAX_W'(knee_init_value);
      cfg_bus.phase[p] <= pc;
      cfg_bus.ofs_term[p] <= '0;
    end
    cfg_bus.period_recip <= '0;
    cfg_bus.commit_armed <= 1'b0;
    cfg_bus.next_period <= '0;
    cfg_bus.activate <= 1'b0;
    cfg_bus.enable <= 1'b1;
    cfg_bus.shed_clear <= '0;
    seq_bus.state <= SEQ_RUN;
    seq_bus.run <= 1'b1;
    seq_bus.kill <= KILL_NONE;
    seq_bus.restart <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one clock
  // ---------------------------------------------------------------------------
  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] %s %s", now, NAME, what);
    end
  endfunction

  function automatic void compare_outputs();
    if (!exp_valid) return;
    checked_clocks++;
    if ($isunknown(
            trunc_bus.req
        ) || $isunknown(
            trunc_bus.confirm
        ) || $isunknown(
            trunc_bus.peak_mode
        ) || $isunknown(
            stat_bus.vin_seen
        )) begin
      fail("unknown value on an output");
      return;
    end
    if (stat_bus.vin_seen !== exp_vin_seen)
      fail($sformatf("vin_seen %0b, model %0b", stat_bus.vin_seen, exp_vin_seen));
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (trunc_bus.req[p] !== exp_req[p]) begin
        fail($sformatf("phase %0d req %0b, model %0b", p, trunc_bus.req[p], exp_req[p]));
      end else if (exp_req[p] && int'(trunc_bus.req_cyc[p]) != exp_req_cyc[p]) begin
        fail($sformatf("phase %0d req_cyc %0d, model %0d", p, trunc_bus.req_cyc[p], exp_req_cyc[p]
             ));
      end
      if (trunc_bus.confirm[p] !== exp_confirm[p]) begin
        fail($sformatf("phase %0d confirm %0b, model %0b", p, trunc_bus.confirm[p], exp_confirm[p]
             ));
      end
      if (int'(trunc_bus.knee[p]) != exp_knee[p]) begin
        fail($sformatf("phase %0d knee %0d, model %0d", p, trunc_bus.knee[p], exp_knee[p]));
      end
      if (int'(stat_bus.base_corr[p]) != exp_corr[p]) begin
        fail($sformatf("phase %0d correction %0d, model %0d", p, stat_bus.base_corr[p], exp_corr[p]
             ));
      end
      if (trunc_bus.peak_mode[p] !== exp_peak_mode[p]) begin
        fail($sformatf(
             "phase %0d peak_mode %0b, model %0b", p, trunc_bus.peak_mode[p], exp_peak_mode[p]));
      end
      if (int'(u_dut.expected[p]) != exp_e[p]) begin
        fail($sformatf("phase %0d expected slope %0d, model %0d", p, u_dut.expected[p], exp_e[p]));
      end
      if (int'(u_dut.rise_fine[p]) + int'(u_dut.rise_up[p]) != exp_rise[p]) begin
        fail($sformatf("phase %0d pre-check rise %0d, model %0d", p,
                       int'(u_dut.rise_fine[p]) + int'(u_dut.rise_up[p]), exp_rise[p]));
      end
      if (int'(u_dut.off_slope[p]) != exp_off[p]) begin
        fail($sformatf("phase %0d off-time fall %0d, model %0d", p, u_dut.off_slope[p], exp_off[p]));
      end
    end
    if (u_dut.count_fall !== exp_count_fall) begin
      fail($sformatf("fall counted %0b, model %0b", u_dut.count_fall, exp_count_fall));
    end
  endfunction

  logic lane1_valid;
  int   lane1_slot;
  int   lane1_value;

  // Fixed-point slope readout of the lanes against the model, and the dump
  function automatic void check_readout();
    for (int l = 0; l < NUM_LANES; l++) begin
      bit valid_l;
      int slot_l;
      int value_l;
      case (l)
        0: begin
          valid_l = u_dut.g_lane[0].u_lane.slope_valid;
          slot_l  = u_dut.g_lane[0].u_lane.slope_slot;
          value_l = u_dut.g_lane[0].u_lane.slope_q4;
        end
        default: begin
          valid_l = lane_readout_valid(l);
          slot_l  = lane_readout_slot(l);
          value_l = lane_readout_value(l);
        end
      endcase
      if (valid_l) begin
        int p;
        p = l * 4 + slot_l;
        if (dump_pending_phase.size() == 0 || dump_pending_clock[0] != now
            || dump_pending_phase[0] != p) begin
          fail($sformatf("lane %0d slope readout for phase %0d without a model decision", l, p));
        end else begin
          if (dump_pending_value[0] != value_l) begin
            fail($sformatf(
                 "phase %0d slope readout %0d, model %0d", p, value_l, dump_pending_value[0]));
          end
          if (dump_fd != 0) begin
            $fdisplay(dump_fd, "%s %0d", dump_pending_text[0], value_l);
          end
          void'(dump_pending_phase.pop_front());
          void'(dump_pending_clock.pop_front());
          void'(dump_pending_value.pop_front());
          void'(dump_pending_text.pop_front());
        end
      end
    end
    while (dump_pending_clock.size() > 0 && dump_pending_clock[0] < now) begin
      fail($sformatf("model decision of phase %0d has no slope readout", dump_pending_phase[0]));
      void'(dump_pending_phase.pop_front());
      void'(dump_pending_clock.pop_front());
      void'(dump_pending_value.pop_front());
      void'(dump_pending_text.pop_front());
    end
  endfunction

  // Lanes past the first exist only in wider builds
  function automatic bit lane_readout_valid(int l);
    bit value;
    value = 0;
    if (NUM_LANES > 1 && l == 1) value = lane1_valid;
    return value;
  endfunction

  function automatic int lane_readout_slot(int l);
    return (NUM_LANES > 1 && l == 1) ? lane1_slot : 0;
  endfunction

  function automatic int lane_readout_value(int l);
    return (NUM_LANES > 1 && l == 1) ? lane1_value : 0;
  endfunction

  if (NUM_LANES > 1) begin : g_second_lane
    assign lane1_valid = u_dut.g_lane[1].u_lane.slope_valid;
    assign lane1_slot  = int'(u_dut.g_lane[1].u_lane.slope_slot);
    assign lane1_value = int'(u_dut.g_lane[1].u_lane.slope_q4);
  end else begin : g_one_lane
    assign lane1_valid = 1'b0;
    assign lane1_slot  = 0;
    assign lane1_value = 0;
  end

  // Correction that matches the stimulus slope error of phase p
  function automatic int mismatch_target(int p);
    return $rtoi(real'(m_expected[p]) * slope_mismatch) * ((p % 2 == 0) ? 1 : -1);
  endfunction

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  bit knee_loaded_prev[NUM_PHASES];
  int first_e;
  int last_confirm_cyc[NUM_PHASES];
  int reset_at[$];
  int reset_left;
  int knee_prev[NUM_PHASES];

  task automatic record_outputs();
    for (int p = 0; p < NUM_PHASES; p++) begin
      int serial;
      int key;
      serial = ph_serial_of_cyc[p][trunc_bus.req_cyc[p]];
      key = serial * 8 + p;
      if (trunc_bus.req[p] && stats.exists(key)) begin
        if (stats[key].fire_index < 0 && exp_fire_sample[p]) begin
          stats[key].fire_index = exp_fire_index[p];
          stats[key].fire_slope = exp_fire_slope[p];
        end
        if (exp_fire_pre[p]) begin
          int delivered;
          delivered = now + 1 - ph_r[p];
          if (delivered < 0) delivered = 0;
          if (delivered > ph_ton[p]) delivered = ph_ton[p];
          stats[key].fire_pre = 1;
          stats[key].pre_allowed = m_pre_allowed[p];
          stats[key].pre_clock = now - ph_s[p];
          stats[key].pre_delivered = delivered;
          stats[key].pre_useful = useful_strobes(p, ph_r[p], delivered, ph_blank[p], adc_lat,
                                                 ((slot_now + ph_r[p] - now) % 4 + 4) % 4);
        end
        if (trunc_bus.req_cyc[p] == CYC_W'(ph_cyc[p]) && !hs_at(p, now) && now >= ph_r[p]) begin
          stats[key].late = 1;
        end
        // The stand-in PWM ends the pulse from the next clock
        if (trunc_bus.req_cyc[p] == CYC_W'(ph_cyc[p]) && ph_trunc_at[p] == NEVER) begin
          ph_trunc_at[p] = now + 1;
        end
      end
      if (trunc_bus.confirm[p]) begin
        key = ph_serial_of_cyc[p][trunc_bus.req_cyc[p]] * 8 + p;
        if (stats.exists(key)) stats[key].confirms++;
      end
      if (int'(trunc_bus.knee[p]) != knee_prev[p] && !knee_loaded_prev[p]) begin
        key = ph_serial_of_cyc[p][last_confirm_cyc[p]] * 8 + p;
        if (stats.exists(key)) stats[key].knee_changes++;
      end
      if (trunc_bus.confirm[p]) last_confirm_cyc[p] = trunc_bus.req_cyc[p];
      knee_prev[p] = trunc_bus.knee[p];
      if (now == ph_s[p] + 5) begin
        key = ph_serial[p] * 8 + p;
        if (stats.exists(key)) begin
          stats[key].slope_mode = !trunc_bus.peak_mode[p];
          stats[key].armed = rec[p][0].armed;
        end
      end
    end
  endtask


  initial begin
    set_defaults();
    errors = 0;
    older_exact_hits = 0;
    reuse_taught = 0;
    reuse_drops = 0;
    first_drops = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      ph_first_drop[p] = 0;
      taught[p] = 0;
      taught_mismatch[p] = 0;
      taught_corr[p] = 0;
      steep_kept[p] = 0;
      corr_worst[p] = 0;
      cycles_after[p] = 0;
      knee_low[p] = NEVER;
      knee_high[p] = -NEVER;
    end
    capped_learns = 0;
    checked_clocks = 0;
    pre_after_commit = 0;
    capped_decisions = 0;
    pre_sagged = 0;
    pre_at_ceiling = 0;
    ceiling_held = 0;
    pre_withheld_sample = 0;
    pre_negative = 0;
    pre_slope_due = 0;
    pre_slope_held = 0;
    seen_rise_clamp = 0;
    seen_off_clamp = 0;
    seen_off_slope = 0;
    seen_rise_floor = 0;
    exp_valid = 0;
    dump_fd = 0;
    if (!$value$plusargs("BUILD=%s", build_name)) begin
      build_name = "b0";
    end
    selected = build_name == NAME;
    if (selected) begin
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "knee_sweep";
      if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = test_name;
      configure_test();
      void'($value$plusargs("BASE_Q4=%d", base_q4));
      void'($value$plusargs("RATIO=%h", ratio));
      void'($value$plusargs("CURV_MIN=%h", curv_min));
      void'($value$plusargs("SLOPE_MARGIN=%h", slope_margin));
      void'($value$plusargs("FIT=%d", fit));
      void'($value$plusargs("FIT_EVERY=%d", fit_every));
      void'($value$plusargs("PERSIST=%d", persist));
      if (!$value$plusargs("DEBUG=%d", debug_level)) debug_level = 0;
      if ($value$plusargs("DUMP=%s", dump_name)) begin
        dump_fd = $fopen(dump_name, "w");
      end
      if (inv_l_value == 0) inv_l_value = inv_l_for(base_q4, vin_value, vref_start, vref_scale);
      for (int p = 0; p < NUM_PHASES; p++) begin
        ph_next_start[p] = 40 + p * period / NUM_PHASES;
        ph_cyc[p] = 0;
        ph_serial[p] = 0;
        ph_sweep[p] = 0;
        ph_ton[p] = 0;
        ph_r[p] = 0;
        ph_s[p] = -100;
        ph_tv[p] = -1;
        ph_trunc_at[p] = NEVER;
        knee_prev[p] = 0;
        last_confirm_cyc[p] = 0;
        for (int i = 0; i < 16; i++) ph_serial_of_cyc[p][i] = 0;
      end
      for (int i = 0; i < reset_count; i++) begin
        reset_at.push_back(run_clocks / (reset_count + 1) * (i + 1) + $urandom_range(0, 50));
      end
      $display("%s: build %s NUM_PHASES=%0d SAMPLE_WIDTH=%0d WINDOW=%0d, budget %0d clocks",
               test_name, NAME, NUM_PHASES, SAMPLE_WIDTH, WINDOW, budget);
      rst_n = 1'b0;
      vin_valid = 1'b0;
      vin_code = '0;
      apply_settings();
      now = 0;
      slot_now = 0;
      reset_left = (reset_length > 0) ? reset_length : 4;
      drive_clock(0, 1'b1);
    end
  end

  always @(posedge clk) begin
    lane_event_t events[NUM_LANES];
    bit event_valid[NUM_LANES];
    bit reset_now;
    bit reset_next;
    bit reload;

    // Outputs of this clock against the model
    compare_outputs();
    if (exp_valid && rst_n) begin
      check_readout();
    end
    record_outputs();

    // Model of this clock's closing edge
    for (int l = 0; l < NUM_LANES; l++) begin
      events[l] = lane_now[l];
      event_valid[l] = lane_now_valid[l] && (lane_bus.valid[l] || lane_bus.drop[l]);
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      knee_at_start[p] = m_knee[p];
      knee_loaded_prev[p] = cfg_bus.knee_load[p];
    end
    reset_now = !rst_n;
    if (reset_now) begin
      model_reset();
      for (int p = 0; p < NUM_PHASES; p++) begin
        m_learn_due_flag[p] = 0;
        exp_fire_sample[p] = 0;
        exp_fire_pre[p] = 0;
      end
      dump_pending_phase.delete();
      dump_pending_clock.delete();
      dump_pending_value.delete();
      dump_pending_text.delete();
      exp_valid = 1;
    end else if (exp_valid) begin
      model_step(now, slot_now, events, event_valid);
    end

    // Next clock
    if (reset_now) slot_now = 0;
    else slot_now = (slot_now + 1) % 4;
    now++;

    if (reset_left > 0) reset_left--;
    if (reset_at.size() > 0 && now == reset_at[0]) begin
      void'(reset_at.pop_front());
      reset_left = (reset_length > 0) ? reset_length : $urandom_range(1, 5);
      $display("[%0d] reset for %0d clocks", now, reset_left);
    end
    reset_next = reset_left > 0;
    if (reset_next) begin
      for (int l = 0; l < NUM_LANES; l++) lane_q[l].delete();
    end
    // Reset moves just after the edge, as from a flop, so the checkers see the edge that ends a
    // reset clock as still in reset
    rst_n <= #1 !reset_next;

    // A reset leaves the knee at the reset value of KNEE_INIT, so the scenario's own seed is
    // loaded in the first clock after it, as a commit would do
    reload = reset_now && !reset_next && reset_reloads > 0;
    if (reload) reset_reloads--;

    // Knee loads, some of them in the clock of a learning update
    for (int p = 0; p < NUM_PHASES; p++) begin
      bit load;
      load = reload;
      if (load_on_learn != 0 && exp_confirm[p] && $urandom_range(0, 1) == 0) load = 1;
      if (load_on_learn != 0 && $urandom_range(0, 4999) == 0) load = 1;
      cfg_bus.knee_load[p] <= load;
    end
    drive_clock(now, reset_next);

    if (now == 1000) first_e = m_expected[0];
    if (now >= learn_from) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        int distance;
        distance = m_corr[p] - mismatch_target(p);
        if (distance < 0) distance = -distance;
        if (distance > corr_worst[p]) corr_worst[p] = distance;
        if (m_knee[p] < knee_low[p]) knee_low[p] = m_knee[p];
        if (m_knee[p] > knee_high[p]) knee_high[p] = m_knee[p];
        if (pwm_bus.start[p]) cycles_after[p]++;
      end
    end
    if (now >= run_clocks) finish_test();
    if (now >= budget) begin
      fail($sformatf("clock budget of %0d exceeded", budget));
      finish_test();
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic configure_test();
    case (scenario)
      "knee_sweep": begin
        // Knee at every post-blanking position, from 1 to 22 samples per pulse
        period = 420;
        ton_min = 24;
        ton_max = 120;
        knee_sweep = 1;
        knee_ratio_min = 3.0;
        knee_ratio_max = 3.0;
        knee_init_value = 900;
        run_clocks = 240_000;
        budget = 250_000;
      end
      "four_samples": begin
        // Exactly four post-blanking samples per pulse
        period = 300;
        ton_min = 28;
        ton_max = 28;
        knee_sweep = 1;
        knee_ratio_min = 3.0;
        knee_ratio_max = 3.0;
        knee_init_value = 300;
        persist = 1;
        adc_lat = 1;
        blank = 12;
        run_clocks = 60_000;
        budget = 70_000;
      end
      "long_adc": begin
        period = 1200;
        adc_lat = 31;
        persist = 1;
        ton_min = 300;
        ton_max = 900;
        sat_percent = 80;
        knee_pos_min = 3;
        knee_shift = 1;
        run_clocks = 240_000;
        budget = 250_000;
      end
      "mode_lat1", "mode_lat31": begin
        period = 112;
        dt_lh = 4;
        blank = 4;
        adc_lat = (scenario == "mode_lat1") ? 1 : 31;
        ton_min = 3;
        ton_max = (scenario == "mode_lat1") ? 60 : 40;
        tv_min = 1;
        tv_max = 4;
        vin_value = 4000;
        vref_start = 180;
        vref_end = 180;
        knee_init_value = 250;
        knee_margin = 20;
        sat_percent = 40;
        valley_min = 0;
        valley_max = 200;
        run_clocks = 120_000;
        budget = 130_000;
      end
      "precheck_clamp": begin
        // Slopes at their clamps: full 1/L and a reference ramped past Vin, with
        // a learned correction below the expected slope
        period = 112;
        dt_lh = 8;
        blank = 4;
        adc_lat = 1;
        ton_min = 3;
        ton_max = 90;
        vin_value = 4000;
        vin_jitter = 0;
        inv_l_value = 65535;
        vref_scale = 'hFFF;
        vref_start = 0;
        vref_end = 1400;
        vref_step_clocks = 40;
        diode = 60;
        slope_mismatch = 0.2;
        base_shift = 0;
        knee_init_value = 250;
        knee_margin = 20;
        sat_percent = 0;
        valley_min = 0;
        valley_max = 260;
        run_clocks = 60_000;
        budget = 70_000;
      end
      "vref_ramp": begin
        period = 450;
        vin_value = 1700;
        vref_start = 180;
        vref_end = 900;
        vref_step_clocks = 96;
        vref_scale = 'h500;
        sat_percent = 0;
        ton_min = 60;
        ton_max = 260;
        run_clocks = 80_000;
        budget = 90_000;
      end
      "persist4": begin
        period = 600;
        persist = 4;
        ton_min = 150;
        ton_max = 300;
        sat_percent = 70;
        knee_pos_min = 3;
        knee_ratio_min = 2.0;
        knee_ratio_max = 3.0;
        run_clocks = 150_000;
        budget = 160_000;
      end
      "detect", "fit": begin
        // RATIO by the specification's rule for the build's window
        period = 240;
        ratio = 16 + (48 * (3 * WINDOW - 5)) / (10 * (WINDOW * (WINDOW * WINDOW - 1) / 6));
        persist = 1;
        ton_min = 60;
        ton_max = 200;
        sat_percent = 50;
        knee_pos_min = 2;
        slope_mismatch = 0.03;
        run_clocks = (NUM_PHASES == 1) ? 700_000 : (NUM_PHASES == 2) ? 400_000 : 160_000;
        budget = run_clocks + 10_000;
      end
      "learn", "learn_ceiling": begin
        // The ceiling variant sags the rail often, half the time to the code
        // ceiling, whose cycles must not teach
        if (scenario == "learn_ceiling") begin
          err_scale = 'h40;
          sag_percent = 60;
          ceil_percent = 50;
        end
        period = 360;
        base_shift = 2;
        base_bound = 'h0200;
        slope_mismatch = 0.12;
        sat_percent = 40;
        knee_pos_min = 3;
        load_on_learn = 1;
        knee_init_value = 1500;
        run_clocks = 120_000;
        budget = 130_000;
      end
      "learn_round": begin
        // Dithered early slopes and a correction that averages them, no knees
        period  = 160;
        ton_min = 40;
        ton_max = 120;
        if (!$value$plusargs("BASE_SHIFT=%d", base_shift)) base_shift = 4;
        noise_amp = 4;
        curv_min = 'h80;
        sat_percent = 0;
        slope_mismatch = 0.12;
        learn_from = 60_000;
        run_clocks = 260_000;
        budget = 270_000;
      end
      "learn_steep": begin
        // Cycles steep from their first sample fall outside the teaching window
        period = 300;
        ton_min = 40;
        ton_max = 140;
        noise_amp = 0;
        vin_jitter = 0;
        curv_min = 'h80;
        sat_percent = 0;
        steep_percent = 35;
        knee_ratio_min = 2.0;
        knee_ratio_max = 2.5;
        slope_mismatch = 0.06;
        learn_from = 40_000;
        run_clocks = 150_000;
        budget = 160_000;
      end
      "steep_run": begin
        // Healthy cycles, then a long run of cycles saturated from their first sample
        period = 300;
        ton_min = 40;
        ton_max = 140;
        sat_percent = 0;
        steep_percent = 100;
        steep_from = 40_000;
        knee_ratio_min = 1.6;
        knee_ratio_max = 2.5;
        slope_mismatch = 0.06;
        learn_from = 40_000;
        run_clocks = 200_000;
        budget = 210_000;
      end
      "id_reuse": begin
        // Blocks of pulses shorter than blanking between normal ones
        period = 300;
        ton_min = 40;
        ton_max = 140;
        sat_percent = 0;
        short_block = 1;
        slope_mismatch = 0.06;
        learn_from = 40_000;
        run_clocks = 200_000;
        budget = 210_000;
      end
      "reuse_drop": begin
        // A cycle id that comes back after a cycle with a drop marker and fifteen cancelled
        // pulses. BLANK 0 keeps blanked samples out, so only the off-time samples end the
        // window, and the raised CURV_MIN lets every clean reused cycle teach.
        period = 300;
        blank = 0;
        ton_min = 40;
        ton_max = 140;
        curv_min = 'h80;
        sat_percent = 0;
        drop_block = 1;
        slope_mismatch = 0.06;
        run_clocks = 120_000;
        budget = 130_000;
      end
      "lock_in": begin
        // Early knees confirm at low currents, with a seed inside the ramps
        period = 360;
        ratio = 'h13;
        persist = 1;
        ton_min = 60;
        ton_max = 240;
        sat_percent = 15;
        knee_pos_min = 2;
        knee_init_value = 600;
        slope_mismatch = 0.06;
        learn_from = 40_000;
        run_clocks = 300_000;
        budget = 310_000;
      end
      "knee_cap": begin
        // Knees on both sides of a seed inside the ramps, so that many
        // confirmations lie above the loaded value and must not lift the knee
        period = 360;
        ratio = 'h13;
        persist = 1;
        ton_min = 60;
        ton_max = 240;
        sat_percent = 40;
        knee_pos_min = 2;
        knee_init_value = 600;
        slope_mismatch = 0.06;
        learn_from = 2_000;
        run_clocks = 150_000;
        budget = 160_000;
        void'($value$plusargs("VALLEY_MIN=%d", valley_min));
        void'($value$plusargs("VALLEY_MAX=%d", valley_max));
        void'($value$plusargs("KNEE=%d", knee_init_value));
      end
      "first_drop": begin
        // Steep cycles whose first post-blanking sample is lost must not teach
        period = 300;
        ton_min = 40;
        ton_max = 140;
        curv_min = 'h80;
        sat_percent = 0;
        first_drop_percent = 30;
        knee_ratio_min = 2.0;
        knee_ratio_max = 2.5;
        slope_mismatch = 0.06;
        run_clocks = 60_000;
        budget = 70_000;
      end
      "drops": begin
        period = 300;
        drop_per_mille = 60;
        persist = 1;
        ratio = 'h14;
        sat_percent = 60;
        knee_pos_min = 2;
        run_clocks = 100_000;
        budget = 110_000;
      end
      "reset_mid": begin
        period = 300;
        sat_percent = 50;
        drop_per_mille = 10;
        reset_count = 3;
        backstop = 1;
        knee_init_value = 900;
        run_clocks = 100_000;
        budget = 110_000;
      end
      "limit_older": begin
        // Peak mode only, and the last samples of a pulse arrive after the next start
        period = 80;
        adc_lat = 31;
        ton_min = 44;
        ton_max = 52;
        knee_init_value = 640;
        knee_margin = 40;
        sat_percent = 0;
        exact_older = 1;
        run_clocks = 24_000;
        budget = 26_000;
      end
      "precheck_cut", "precheck_lead", "precheck_stale", "precheck_sample", "precheck_light",
          "precheck_slope": begin
        // Mostly peak mode, with off-time samples below and above the limit so that
        // the pre-check cancels, cuts before the crossing and leaves pulses alone.
        // The stale variant activates a commit every 1000 clocks, and the sample
        // variant runs long pulses and gaps in the samples before some starts.
        period = 112;
        dt_lh = (scenario == "precheck_lead") ? 2 : 8;
        void'($value$plusargs("DT_LH=%d", dt_lh));
        if (scenario == "precheck_stale") stale_every = 1000;
        if (scenario == "precheck_sample") gap_percent = 10;
        void'($value$plusargs("SAG=%d", sag_percent));
        void'($value$plusargs("CEIL=%d", ceil_percent));
        blank = 4;
        adc_lat = 31;
        ton_min = 3;
        ton_max = 60;
        tv_min = 1;
        tv_max = 4;
        vin_value = 4000;
        vref_start = 180;
        vref_end = 180;
        knee_init_value = 250;
        knee_margin = 20;
        sat_percent = 0;
        valley_min = 0;
        valley_max = 260;
        run_clocks = 60_000;
        budget = 70_000;
        void'($value$plusargs("ADC_LAT=%d", adc_lat));
        void'($value$plusargs("PERIOD=%d", period));
        void'($value$plusargs("VREF=%d", vref_start));
        void'($value$plusargs("DIODE=%d", diode));
        void'($value$plusargs("ERR_SCALE=%h", err_scale));
        vref_end = vref_start;
        void'($value$plusargs("VREF_END=%d", vref_end));
        void'($value$plusargs("VREF_STEP=%d", vref_step_clocks));
        run_clocks = run_clocks / 112 * period;
        budget = run_clocks + 10_000;
        if (scenario == "precheck_sample") ton_max = 90;
        void'($value$plusargs("VALLEY_MIN=%d", valley_min));
        void'($value$plusargs("VALLEY_MAX=%d", valley_max));
        void'($value$plusargs("KNEE=%d", knee_init_value));
        if (scenario == "precheck_slope") begin
          // 4 MHz pulses of 20 to 60 clocks at ADC_LAT 1, mostly in slope mode. Valleys
          // near the limit must be cut by the pre-check before slope mode could confirm,
          // and low ones are left to the slope tests.
          dt_lh = 4;
          adc_lat = 1;
          ton_min = 20;
          ton_max = 60;
          valley_max = 240;
          sat_percent = 20;
        end
        if (scenario == "precheck_light") begin
          // Light load in a DVFS ramp down at 12 V: MIN_ON pulses from a negative
          // off-time current, far below the knee, so no request is due
          vin_value = 2400;
          vref_start = 1800;
          vref_end = 1100;
          ton_min = 4;
          ton_max = 6;
          valley_min = -200;
          valley_max = -1;
          knee_init_value = 2047;
          diode = 140;
        end
      end
      "knee_reset": begin
        // One-clock resets, each after a loaded seed, and no load after the last
        period = 300;
        sat_percent = 50;
        reset_count = 3;
        reset_length = 1;
        reset_reloads = 3;
        knee_init_value = 900;
        run_clocks = 60_000;
        budget = 70_000;
      end
      "random_init": begin
        period = 200;
        sat_percent = 50;
        run_clocks = 30_000;
        budget = 40_000;
      end
      default: begin
        $display("FAIL %s: unknown scenario %s", test_name, scenario);
        $fatal(1);
      end
    endcase
  endtask

  // Scenario checks and the verdict
  task automatic finish_test();
    int saturated;
    int detected;
    int population;
    int clean_cycles;
    int false_cycles;
    int slope_cycles;
    int peak_cycles;
    int confirms;
    int pre_requests;
    int multi_updates;
    int late;
    int swept;
    int swept_found;
    int not_four;
    int peak_requests;
    int pre_cancels;
    int pre_cuts;
    int pre_early;
    int pre_wrong;
    int slope_cuts;
    int slope_cuts_long;
    real rate;
    string reason;

    saturated = 0;
    detected = 0;
    population = 0;
    clean_cycles = 0;
    false_cycles = 0;
    slope_cycles = 0;
    peak_cycles = 0;
    confirms = 0;
    pre_requests = 0;
    multi_updates = 0;
    late = 0;
    swept = 0;
    swept_found = 0;
    not_four = 0;
    peak_requests = 0;
    pre_cancels = 0;
    pre_cuts = 0;
    pre_early = 0;
    pre_wrong = 0;
    slope_cuts = 0;
    slope_cuts_long = 0;
    foreach (stats[key]) begin
      cycle_stat_t c;
      c = stats[key];
      if (c.ton == 0 || !c.armed) continue;
      if (c.slope_mode) slope_cycles++;
      else peak_cycles++;
      if (c.confirms > 0) confirms++;
      if (c.fire_pre) begin
        int due;
        pre_requests++;
        // Request at max(PRECHECK_LAT, DT_LH + J) after the start, leaving J clocks
        // when that is not earlier than the pre-check can act
        due = dt_lh + c.pre_allowed;
        if (due < PRECHECK_LAT) due = PRECHECK_LAT;
        if (c.pre_clock != due || c.pre_delivered >= c.ton) pre_wrong++;
        else if (c.pre_delivered == 0) pre_cancels++;
        else if (c.pre_delivered == c.pre_allowed) pre_cuts++;
        else pre_early++;
        if (c.slope_mode) begin
          slope_cuts++;
          if (c.pre_useful >= 3 + persist) slope_cuts_long++;
        end
      end
      if (c.fire_index >= 0 && !c.fire_slope) peak_requests++;
      if (c.late) late++;
      if (c.knee_changes > 1 || c.confirms > 1) multi_updates++;
      if (c.sat) saturated++;
      if (c.sat && c.slope_mode && c.npb >= 4 && c.npb >= c.knee_pos + 3 && c.knee_pos >= 2
          && c.knee_ratio >= 1.6) begin
        population++;
        if (c.fire_index >= c.knee_pos && c.fire_index <= c.knee_pos + 2) detected++;
        else if (debug_level > 0) begin
          $display("missed: phase %0d knee %0d of %0d ratio %.2f fired at %0d slope %0b late %0b",
                   c.phase, c.knee_pos, c.npb, c.knee_ratio, c.fire_index, c.fire_slope, c.late);
        end
      end
      if (c.npb != 4) not_four++;
      if (c.sat && c.slope_mode && c.knee_pos >= 2 && c.npb >= c.knee_pos + 6) begin
        swept++;
        if (c.fire_index >= c.knee_pos && c.fire_index <= c.knee_pos + 4) swept_found++;
      end
      if (!c.sat && c.slope_mode) begin
        clean_cycles++;
        if (c.fire_index >= 0) false_cycles++;
      end
    end
    $display(
        "%s: %0d clocks checked, %0d slope-mode and %0d peak-mode cycles, %0d confirmed, %0d pre-checks, %0d late",
        test_name, checked_clocks, slope_cycles, peak_cycles, confirms, pre_requests, late);

    reason = "";
    if (checked_clocks < run_clocks / 2) reason = "too few clocks checked";
    case (scenario)
      "detect", "drops": begin
        rate = population > 0 ? real'(detected) / population : 0.0;
        $display(
            "%s: detected %0d of %0d knees within 2 samples (%.2f %%), %0d false of %0d clean cycles",
            test_name, detected, population, 100.0 * rate, false_cycles, clean_cycles);
        if (population < 200) reason = "too few saturating cycles";
        else if (scenario == "detect" && rate < 0.98) reason = "detection rate below 98 %";
        else if (clean_cycles < 200) reason = "too few clean cycles";
        else if (false_cycles * 1000 > clean_cycles) reason = "false truncations above 0.1 %";
      end
      "fit": begin
        $display("%s: %0d decisions on a fit shorter than their window", test_name,
                 capped_decisions);
        if (confirms < 20) reason = "too few confirmed knees";
        else if (capped_decisions < 1000) reason = "too few decisions on a capped fit";
      end
      "long_adc": begin
        if (confirms < 20) reason = "too few confirmed knees";
        else if (multi_updates != 0)
          reason = $sformatf("%0d cycles updated the knee more than once", multi_updates);
      end
      "persist4": begin
        if (confirms < 20) reason = "PERSIST 4 confirmed too few knees";
      end
      "mode_lat1": begin
        if (slope_cycles < 20 || peak_cycles < 20) reason = "both modes must occur";
        else if (pre_requests < 5) reason = "too few pre-check requests";
      end
      "mode_lat31": begin
        if (slope_cycles != 0) reason = "slope mode with ADC latency 31 at 4 MHz";
        else if (pre_requests < 5) reason = "too few pre-check requests";
      end
      "precheck_cut", "precheck_lead", "precheck_stale", "precheck_sample": begin
        $display(
            "%s: pre-check %0d cancels, %0d cuts at the allowed on-time, %0d cuts past it, %0d wrong",
            test_name, pre_cancels, pre_cuts, pre_early, pre_wrong);
        $display("%s: off slope %0d, dead-time fall %0d; %0d after a commit, %0d withheld for the sample",
                 test_name, m_off_slope[0], m_dead_fall[0], pre_after_commit, pre_withheld_sample);
        $display("%s: %0d cycles under the error rule with a low sample, %0d of them at the code ceiling",
                 test_name, pre_sagged, pre_at_ceiling);
        if (pre_wrong != 0) reason = $sformatf("%0d pre-check requests off the rule", pre_wrong);
        else if (pre_cuts < 100) reason = "too few cuts at the allowed on-time";
        else if (scenario == "precheck_cut" && pre_cancels < 20) reason = "too few cancels";
        else if (scenario == "precheck_stale" && pre_after_commit < 20)
          reason = "too few pre-checks without the fall after an activation";
        else if (scenario == "precheck_sample" && pre_withheld_sample < 20)
          reason = "too few pre-checks withheld for an old or on-time sample";
        else if (!seen_off_slope) reason = "no off-time slope";
        else if (diode != 0 && m_dead_fall[0] == 0) reason = "no dead-time fall";
        else if (scenario == "precheck_lead" && pre_early < 20)
          reason = "too few allowed on-times shorter than the earliest request leaves";
        else if (err_scale != 0 && sag_percent != 0 && pre_sagged < 100)
          reason = $sformatf("only %0d cycles under the error rule with a low sample", pre_sagged);
        else if (ceil_percent != 0 && pre_at_ceiling < 100)
          reason = $sformatf("only %0d cycles under the error rule at the code ceiling", pre_at_ceiling);
      end
      "precheck_slope": begin
        $display("%s: %0d slope-mode cycles due a pre-check cut, %0d left to the slope tests",
                 test_name, pre_slope_due, pre_slope_held);
        $display("%s: %0d slope-mode pre-check requests, %0d of them leaving 3 + PERSIST useful strobes",
                 test_name, slope_cuts, slope_cuts_long);
        if (pre_wrong != 0) reason = $sformatf("%0d pre-check requests off the rule", pre_wrong);
        else if (pre_slope_due < 100) reason = "too few slope-mode cycles due a pre-check cut";
        else if (pre_slope_held < 100) reason = "too few slope-mode cycles left to the slope tests";
        else if (slope_cuts < 100) reason = "too few slope-mode pre-check requests";
        else if (slope_cuts_long != 0)
          reason = $sformatf("%0d slope-mode pre-check requests left enough useful strobes", slope_cuts_long);
        else if (peak_cycles < 20) reason = "too few peak-mode cycles";
      end
      "precheck_light": begin
        $display("%s: %0d peak-mode pre-checks from a negative sample, %0d requests, %0d peak requests",
                 test_name, pre_negative, pre_requests, peak_requests);
        if (pre_negative < 1000) reason = "too few pre-checks from a negative sample";
        else if (pre_requests != 0) reason = $sformatf("%0d pre-check requests at light load", pre_requests);
        else if (peak_requests != 0) reason = $sformatf("%0d peak requests at light load", peak_requests);
        else if (m_off_slope[0] == 0) reason = "no off-time slope";
        else if (m_dead_fall[0] == 0) reason = "no dead-time fall";
      end
      "precheck_clamp": begin
        $display("%s: rise clamp %0b, off-time clamp %0b, rise floored at zero %0b, %0d pre-checks, withheld %0d, %0d",
                 test_name, seen_rise_clamp, seen_off_clamp, seen_rise_floor, pre_requests,
                 pre_after_commit, pre_withheld_sample);
        if (!seen_rise_clamp || !seen_off_clamp || !seen_rise_floor) reason = "a clamp was not reached";
        else if (pre_requests < 20) reason = "too few pre-check requests";
      end
      "vref_ramp": begin
        $display("%s: expected slope of phase 0 moved from %0d to %0d", test_name, first_e,
                 m_expected[0]);
        if (m_expected[0] * 2 > first_e) reason = "the ramp did not move the expected slope";
        else if (false_cycles != 0)
          reason = $sformatf("%0d false truncations during the ramp", false_cycles);
        else if (clean_cycles < 100) reason = "too few cycles";
      end
      "knee_sweep": begin
        $display("%s: %0d of %0d visible knees requested within 4 samples", test_name, swept_found,
                 swept);
        if (swept < 100 || swept_found * 100 < swept * 95) reason = "visible knees missed";
      end
      "four_samples": begin
        if (not_four != 0) reason = $sformatf("%0d cycles without exactly four samples", not_four);
        else if (slope_cycles != 0) reason = "slope mode with four samples";
        else if (peak_requests < 50) reason = "too few peak requests";
      end
      "learn", "learn_ceiling": begin
        if (scenario == "learn_ceiling") begin
          $display("%s: %0d cycles held from teaching at the code ceiling", test_name,
                   ceiling_held);
          if (ceiling_held < 20) reason = "too few cycles at the code ceiling";
        end
        for (int p = 0; p < NUM_PHASES; p++) begin
          int target;
          target = mismatch_target(p);
          $display("%s: phase %0d correction %0d, expected slope %0d, mismatch target %0d",
                   test_name, p, m_corr[p], m_expected[p], target);
          if (m_corr[p] - target > 16 || target - m_corr[p] > 16)
            reason = "correction did not converge";
        end
      end
      "learn_round": begin
        real offset;
        real pooled;
        pooled = 0.0;
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (taught[p] < 500) begin
            reason = $sformatf("phase %0d taught only %0d cycles", p, taught[p]);
            continue;
          end
          offset = real'(taught_corr[p] - taught_mismatch[p]) / taught[p];
          pooled += offset / NUM_PHASES;
          $display(
              "%s: phase %0d over %0d taught cycles, mismatch %.2f, correction %.2f, offset %.2f",
              test_name, p, taught[p], real'(taught_mismatch[p]) / taught[p],
              real'(taught_corr[p]) / taught[p], offset);
          if (offset > 2.0 || offset < -2.0) reason = $sformatf("phase %0d correction biased", p);
        end
        $display("%s: BASE_SHIFT %0d, mean offset of the correction %.2f Q.4 LSB", test_name,
                 base_shift, pooled);
        if (reason == "" && (pooled > 1.0 || pooled < -1.0)) reason = "correction biased";
      end
      "learn_steep", "steep_run": begin
        int kept;
        kept = 0;
        for (int p = 0; p < NUM_PHASES; p++) begin
          kept += steep_kept[p];
          $display(
              "%s: phase %0d taught %0d, %0d steep cycles taught, correction %0d, target %0d, worst distance %0d",
              test_name, p, taught[p], steep_kept[p], m_corr[p], mismatch_target(p), corr_worst[p]);
          if (scenario == "learn_steep" && taught[p] < 50)
            reason = $sformatf("phase %0d taught too few cycles", p);
          else if (corr_worst[p] > 16)
            reason = $sformatf("phase %0d correction left the healthy slope by more than 1 LSB", p);
        end
        if (reason == "" && scenario == "learn_steep" && kept != 0)
          reason = $sformatf("%0d steep cycles taught", kept);
        if (reason == "" && saturated < 300) reason = "too few steep cycles";
      end
      "id_reuse": begin
        $display("%s: %0d cycles after a block of short pulses taught", test_name, reuse_taught);
        for (int p = 0; p < NUM_PHASES; p++) begin
          $display("%s: phase %0d correction %0d, target %0d, worst distance %0d", test_name, p,
                   m_corr[p], mismatch_target(p), corr_worst[p]);
          if (corr_worst[p] > 16)
            reason = $sformatf("phase %0d correction left the healthy slope by more than 1 LSB", p);
        end
        if (reason == "" && reuse_taught < 20) reason = "too few cycles with a reused id taught";
      end
      "reuse_drop": begin
        $display("%s: %0d drop markers in cycles whose id comes back, %0d reused cycles taught",
                 test_name, reuse_drops, reuse_taught);
        for (int p = 0; p < NUM_PHASES; p++) begin
          $display("%s: phase %0d correction %0d, target %0d", test_name, p, m_corr[p],
                   mismatch_target(p));
        end
        if (reuse_drops < 20) reason = "too few drop markers before a reused id";
        else if (reuse_taught < 20) reason = "too few cycles with a reused id taught";
      end
      "knee_cap": begin
        $display("%s: %0d confirmations above the loaded knee %0d", test_name, capped_learns,
                 knee_init_value);
        for (int p = 0; p < NUM_PHASES; p++) begin
          $display("%s: phase %0d knee %0d, highest %0d, lowest %0d", test_name, p, m_knee[p],
                   knee_high[p], knee_low[p]);
          if (knee_high[p] > knee_init_value)
            reason = $sformatf("phase %0d knee rose to %0d above %0d", p, knee_high[p],
                               knee_init_value);
        end
        if (reason == "" && capped_learns < 20)
          reason = $sformatf("only %0d confirmations above the loaded knee", capped_learns);
      end
      "lock_in": begin
        int floor_value;
        floor_value = knee_floor(knee_init_value);
        $display("%s: %0d confirmed, %0d false of %0d clean cycles", test_name, confirms,
                 false_cycles, clean_cycles);
        for (int p = 0; p < NUM_PHASES; p++) begin
          $display(
              "%s: phase %0d taught %0d of %0d cycles, correction %0d, target %0d, knee %0d, lowest %0d, floor %0d",
              test_name, p, taught[p], cycles_after[p], m_corr[p], mismatch_target(p), m_knee[p],
              knee_low[p], floor_value);
          if (knee_low[p] < floor_value) reason = $sformatf("phase %0d knee below its floor", p);
          else if (taught[p] * 10 < cycles_after[p] * 3)
            reason = $sformatf("phase %0d stopped teaching", p);
          else if (corr_worst[p] > 16)
            reason = $sformatf("phase %0d correction left the healthy slope by more than 1 LSB", p);
        end
        if (reason != "");
        else if (confirms < 200) reason = "too few confirmed knees";
        else if (clean_cycles < 1000) reason = "too few clean cycles";
        else if (false_cycles * 1000 > clean_cycles) reason = "false truncations above 0.1 %";
      end
      "first_drop": begin
        $display("%s: %0d cycles lost their first post-blanking sample", test_name, first_drops);
        for (int p = 0; p < NUM_PHASES; p++) begin
          $display("%s: phase %0d correction %0d, mismatch target %0d", test_name, p, m_corr[p],
                   mismatch_target(p));
          if (m_corr[p] - mismatch_target(p) > 16 || mismatch_target(p) - m_corr[p] > 16)
            reason = "correction did not converge";
        end
        if (first_drops < 100) reason = "too few cycles lost their first sample";
      end
      "reset_mid": begin
        if (confirms == 0) reason = "no knee was confirmed";
      end
      "knee_reset": check_knee_reset(confirms, reason);
      "limit_older": begin
        $display("%s: %0d requests from a sample on the limit of the older record", test_name,
                 older_exact_hits);
        if (older_exact_hits < 200) reason = "too few samples on the limit of the older record";
        else if (slope_cycles != 0) reason = "slope mode with ADC latency 31";
      end
      default: ;
    endcase
    if (errors != 0) reason = $sformatf("%0d mismatches against the model", errors);
    if (dump_fd != 0) $fclose(dump_fd);
    if (reason == "") begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, reason);
      $fatal(1);
    end
  endtask

  // After the last one-clock reset no seed was loaded, so every knee must read the reset value
  // of KNEE_INIT, and its floor of 0x1800 keeps every confirmation from teaching it
  task automatic check_knee_reset(input int confirms, inout string reason);
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (trunc_bus.knee[p] !== CUR_MAX_W'(KNEE_RESET)) begin
        reason = $sformatf("phase %0d knee 0x%04h after a one-clock reset", p, trunc_bus.knee[p]);
      end
    end
    if (knee_floor(KNEE_RESET) != 'h1800) reason = "floor of the reset knee";
    if (confirms == 0) reason = "no knee was confirmed";
    if (reset_reloads != 0 || reset_at.size() != 0) reason = "resets not all reached";
  endtask

endmodule
