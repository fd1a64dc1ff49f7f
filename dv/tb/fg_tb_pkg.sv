// Testbench classes for the Forging-VRC top level
`timescale 1ps / 1ps

interface fg_tb_if (
    input logic clk
);
  logic        rst_n;
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic [ 7:0] isense_strobe;
  logic [ 7:0] isense_valid;
  logic [11:0] isense_code   [8];
  logic        verr_valid;
  logic [ 8:0] verr_code;
  logic        vin_valid;
  logic [11:0] vin_code;
  logic [11:0] vref_code;
  logic [ 7:0] hs_on;
  logic [ 7:0] ls_on;
  logic        irq;
  logic        pgood;
endinterface

package fg_tb_pkg;
  import fg_pkg::*;
  import fg_model_pkg::*;

  // Converter scales
  localparam real TCLK = 2.222e-9;
  localparam real DAC_LSB = 0.5e-3;
  localparam real VERR_LSB = 2.0e-3;
  localparam real VIN_LSB = 5.0e-3;
  localparam int SAMPLE_SPACING = 4;
  localparam int VERR_MAX = 255;
  localparam int VERR_MIN = -256;
  localparam int LATENCY_LIMIT = 6;
  localparam int HISTORY = 8192;

  // The scoreboard numbers clocks from the first snapshot, one behind the
  // environment's count
  localparam int MODEL_CLOCK_OFFSET = 1;

  function automatic int round_real(real value);
    if (value >= 0.0) return $rtoi($floor(value + 0.5));
    return -$rtoi($floor(-value + 0.5));
  endfunction

  function automatic real urand();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic int clamp_int(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Current sense: the board puts the positive full scale at about twice the
  // 10 A knee, so every width spans -3.2 A to 22.4 A. That is 100 mA per LSB at
  // 8 bits, 25 mA at 10 and 6.25 mA at 12.
  localparam real SENSE_SPAN = 25.6;

  // Reference board: the rail's input range and the sense noise in LSB
  localparam real BOARD_VIN_LOW = 5.0;
  localparam real BOARD_VIN_HIGH = 12.0;
  localparam int BOARD_NOISE = 2;

  function automatic real isense_lsb(int sample_width);
    return SENSE_SPAN / real'(1 << sample_width);
  endfunction

  // ADC code of zero amps, so negative currents stay in range
  function automatic int isense_zero_code(int sample_width);
    return 1 << (sample_width - 3);
  endfunction

  function automatic int current_code(real amps, int sample_width);
    return round_real(amps / isense_lsb(sample_width));
  endfunction

  function automatic int cur_max(int sample_width);
    return (1 << (sample_width + 1)) - 1;
  endfunction

  function automatic int dac_code(real volts);
    return round_real(volts / DAC_LSB);
  endfunction

  // DAC codes into Vin codes, Q2.10
  function automatic int vref_scale_code();
    return round_real(1024.0 * DAC_LSB / VIN_LSB);
  endfunction

  // E_p = dVin_code * INV_L / 4096 in Q.4 sense LSB per sample
  function automatic int inv_l_code(real inductance, int sample_width);
    real value;
    value = 4096.0 * 16.0 * VIN_LSB * real'(SAMPLE_SPACING) * TCLK /
        (inductance * isense_lsb(sample_width));
    return clamp_int(round_real(value), 0, 65535);
  endfunction

  //--------------------------------------------------------------------------
  // Plant
  //--------------------------------------------------------------------------

  class fg_plant;
    int num_phases;
    real vin_nominal = 12.0;
    real vin_drift_amp = 0.0;
    real vin_drift_clocks = 300000.0;
    real vin = 12.0;
    real cout = 600e-6;
    real esr = 0.5e-3;
    real vdiode = 0.7;
    real l0[8];
    real sat_ratio[8];
    real isat_nominal[8];
    real dcr[8];
    real rds_on = 3.0e-3;
    real rds_scale[8];
    real il[8];
    real temperature = 25.0;
    real isat_tempco = 0.004;
    real iload = 0.0;
    real gload = 1.0;
    real load_knee = 0.3;
    real vcap = 0.0;
    real vout = 0.0;
    longint steps;
    int shoot_through;

    function new(int num_phases);
      this.num_phases = num_phases;
      for (int p = 0; p < 8; p++) begin
        l0[p] = 150e-9;
        sat_ratio[p] = 2.0;
        isat_nominal[p] = 100.0;
        dcr[p] = 0.6e-3;
        rds_scale[p] = 1.0;
        il[p] = 0.0;
      end
    endfunction

    function real isat(int p);
      return isat_nominal[p] * (1.0 - isat_tempco * (temperature - 25.0));
    endfunction

    function real inductance(int p, real current);
      if (current >= isat(p) || current <= -isat(p)) return l0[p] / sat_ratio[p];
      return l0[p];
    endfunction

    // Spread L and DCR evenly over +-fraction, in shuffled phase order, and the
    // power stage resistance with it when asked
    function void spread(real fraction, bit stages = 0);
      int order[8];
      for (int p = 0; p < 8; p++) order[p] = p;
      for (int p = num_phases - 1; p > 0; p--) begin
        int k = $urandom_range(p, 0);
        int swap = order[p];
        order[p] = order[k];
        order[k] = swap;
      end
      for (int p = 0; p < num_phases; p++) begin
        real k = 1.0;
        if (num_phases > 1)
          k = 1.0 + fraction * (2.0 * real'(order[p]) / real'(num_phases - 1) - 1.0);
        l0[p] *= k;
        dcr[p] *= k;
        if (stages) rds_scale[p] = k;
      end
    endfunction

    function void precharge(real volts);
      vcap = volts;
      vout = volts;
    endfunction

    // Electronic load: constant current above load_knee, falling to zero below it
    function real load_current();
      real scale = 1.0;
      if (vout < load_knee) scale = (vout > 0.0) ? vout / load_knee : 0.0;
      return iload * scale + vout * gload;
    endfunction

    function void step(logic [7:0] hs, logic [7:0] ls);
      real isum = 0.0;
      real iout;
      steps++;
      vin = vin_nominal + vin_drift_amp * $sin(6.283185307 * real'(steps) / vin_drift_clocks);

      for (int p = 0; p < num_phases; p++) begin
        real vsw, current, next;
        bit high, low;
        high = (hs[p] === 1'b1);
        low = (ls[p] === 1'b1);
        current = il[p];
        if (high && low) begin
          shoot_through++;
          vsw = 0.5 * vin;
        end else if (high) vsw = vin;
        else if (low) vsw = 0.0;
        else if (current > 0.0) vsw = -vdiode;
        else if (current < 0.0) vsw = vin + vdiode;
        else vsw = vout;
        next = current + (vsw - vout - current * (dcr[p] + rds_on * rds_scale[p])) * TCLK /
            inductance(p, current);

        // Body diodes stop conduction at zero current
        if (!high && !low && ((current > 0.0 && next < 0.0) || (current < 0.0 && next > 0.0)))
          next = 0.0;
        il[p] = next;
        isum += next;
      end

      iout = load_current();
      vcap += (isum - iout) * TCLK / cout;
      vout = vcap + esr * (isum - iout);
    endfunction

    function real total_current();
      real sum = 0.0;
      for (int p = 0; p < num_phases; p++) sum += il[p];
      return sum;
    endfunction
  endclass

  //--------------------------------------------------------------------------
  // Converter models
  //--------------------------------------------------------------------------

  typedef struct {
    longint due;
    longint strobe;
    int     code;
    real    current;
    bit     on;
    bit     post_blank;
    longint rise;
    int     index;
  } fg_sample_t;

  class fg_adc_channel;
    fg_sample_t inflight[$];
  endclass

  class fg_current_adc;
    int num_phases;
    int sample_width;
    int latency = 4;
    int noise_lsb = 0;
    int gap_permille = 0;
    int spurious_permille = 0;
    real lsb;
    int zero_code;
    fg_adc_channel channel[8];
    bit valid[8];
    int code[8];
    fg_sample_t delivered[8];
    int conversions;
    int returned;
    int dropped;
    int spurious;
    int dropped_phase[8];

    // Forced codes on one phase, for faults and single pre-check hits
    int force_phase = -1;
    int force_value;
    longint force_from;
    longint force_until;
    int forced_post_blank;
    longint forced_last;

    function new(int num_phases, int sample_width);
      this.num_phases = num_phases;
      this.sample_width = sample_width;
      lsb = isense_lsb(sample_width);
      zero_code = isense_zero_code(sample_width);
      for (int p = 0; p < 8; p++) channel[p] = new();
    endfunction

    function int to_code(real amps);
      int value = round_real(amps / lsb) + zero_code;
      if (noise_lsb > 0) value += $urandom_range(2 * noise_lsb, 0) - noise_lsb;
      return clamp_int(value, 0, (1 << sample_width) - 1);
    endfunction

    function void convert(int p, longint now, real amps, bit on, bit post_blank, longint rise,
                          int index);
      fg_sample_t sample;
      sample.due = now + latency;
      sample.strobe = now;
      sample.code = to_code(amps);
      sample.current = amps;
      sample.on = on;
      sample.post_blank = post_blank;
      sample.rise = rise;
      sample.index = index;
      channel[p].inflight.push_back(sample);
      conversions++;
    endfunction

    function void flush();
      for (int p = 0; p < 8; p++) channel[p].inflight.delete();
    endfunction

    function void deliver(longint now);
      for (int p = 0; p < 8; p++) begin
        valid[p] = 0;
        code[p]  = 0;
        if (p >= num_phases) continue;
        if (channel[p].inflight.size() > 0 && channel[p].inflight[0].due <= now) begin
          fg_sample_t sample = channel[p].inflight.pop_front();
          if (gap_permille > 0 && $urandom_range(999, 0) < gap_permille) begin
            dropped++;
            dropped_phase[p]++;
          end else begin
            valid[p] = 1;
            code[p] = sample.code;
            delivered[p] = sample;
            returned++;
            if (p == force_phase && now >= force_from && now <= force_until) begin
              code[p] = force_value;
              forced_last = now;
              if (sample.post_blank) forced_post_blank++;
            end
          end
        end else if (spurious_permille > 0 && $urandom_range(999, 0) < spurious_permille) begin
          valid[p] = 1;
          code[p] = $urandom_range((1 << sample_width) - 1, 0);
          delivered[p].strobe = -1;
          delivered[p].on = 0;
          delivered[p].post_blank = 0;
          spurious++;
        end
      end
    endfunction
  endclass

  class fg_error_adc;
    bit enabled = 1;
    int min_gap = 16;
    int max_gap = 20;
    int noise_lsb = 0;
    longint next_valid = 24;
    int samples;
    int force_count;
    int force_code;

    function void clock(longint now, int vref, real vout, output bit valid, output int code);
      real diff;
      valid = 0;
      code  = 0;
      if (!enabled || now < next_valid) return;
      diff = (real'(vref) * DAC_LSB - vout) / VERR_LSB;
      code = round_real(diff);
      if (noise_lsb > 0) code += $urandom_range(2 * noise_lsb, 0) - noise_lsb;
      code = clamp_int(code, VERR_MIN, VERR_MAX);
      if (force_count > 0) begin
        code = force_code;
        force_count--;
      end
      valid = 1;
      samples++;
      next_valid = now + $urandom_range(max_gap, min_gap);
    endfunction
  endclass

  class fg_vin_adc;
    bit enabled = 1;
    int min_gap = 250;
    int max_gap = 350;
    longint next_valid = 40;
    int samples;

    function void clock(longint now, real vin, output bit valid, output int code);
      valid = 0;
      code  = 0;
      if (!enabled || now < next_valid) return;
      code  = clamp_int(round_real(vin / VIN_LSB), 0, 4095);
      valid = 1;
      samples++;
      next_valid = now + $urandom_range(max_gap, min_gap);
    endfunction
  endclass

  //--------------------------------------------------------------------------
  // Gate monitor
  //--------------------------------------------------------------------------

  typedef enum int {
    CUT_NONE,
    CUT_SLOPE,
    CUT_PEAK,
    CUT_PRECHECK
  } fg_cut_e;

  typedef struct {
    int      phase;
    longint  rise;
    longint  fall;
    int      width;
    bit      truncated;
    bit      shortened;
    fg_cut_e cut;
    int      latency;
    longint  confirm_valid;
    bit      confirm_in_pulse;
    int      confirm_index;
    int      knee_index;
    int      post_blank;
    real     peak;
    bit      saturated;
    longint  first_hit;
    bit      ambiguous;
    real     rise_current;
    int      useful;
    int      band_run;
    bit      low_saturated;
    bit      clipped;
  } fg_pulse_t;

  typedef struct {
    longint clock;
    bit     post_blank;
    longint rise;
    int     index;
  } fg_valid_t;

  // With +SAT_DUMP=FILE the scored pulses and their post-blanking samples are
  // written for offline study of the decision. +SAT_DUMP_NOCUT also sets RATIO
  // out of reach, so that every on-time runs to its natural end. The dump lives
  // at package scope because constructing an object draws on the random
  // stream, and the runs must stay the same with the dump on or off.
  int dump_fd;
  bit dump_no_cut;
  fg_scoreboard dump_sb;

  function automatic void dump_open(string text);
    string path;
    if (!$value$plusargs("SAT_DUMP=%s", path)) return;
    dump_fd = $fopen(path, "w");
    if (dump_fd == 0) $fatal(1, "cannot open %s", path);
    dump_no_cut = $test$plusargs("SAT_DUMP_NOCUT");
    $fdisplay(dump_fd, "H %s", text);
  endfunction

  // The model's cycle of a pulse that rose at monitor clock rise
  function automatic fg_cycle dump_cycle(int p, longint rise);
    fg_cycle found;
    longint  best = 4;
    if (dump_sb == null) return null;
    for (int k = 0; k < 16; k++) begin
      fg_cycle c = dump_sb.model.by_id[p][k];
      longint  gap;
      if (c == null) continue;
      gap = c.rise - (rise - MODEL_CLOCK_OFFSET);
      if (gap < 0) gap = -gap;
      if (gap < best) begin
        best  = gap;
        found = c;
      end
    end
    return found;
  endfunction

  function automatic void dump_sample(int p, longint now, int code, fg_sample_t delivered);
    longint x = 0;
    if (dump_fd == 0 || !delivered.post_blank) return;
    if (dump_sb != null) x = dump_sb.model.trim_sample(p, code, now - MODEL_CLOCK_OFFSET);
    $fdisplay(dump_fd, "S %0d %0d %0d %0d %0d %.4f", p, delivered.rise, delivered.index, code, x,
              delivered.current);
  endfunction

  function automatic void dump_pulse(fg_pulse_t pulse, real isat);
    fg_cycle c;
    if (dump_fd == 0) return;
    c = dump_cycle(pulse.phase, pulse.rise);
    if (c == null) begin
      $fdisplay(dump_fd, "X %0d %0d no model cycle", pulse.phase, pulse.rise);
      return;
    end
    $fdisplay(dump_fd,
              "P %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %.3f %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              pulse.phase, pulse.rise, pulse.fall, pulse.truncated, int'(pulse.cut),
              pulse.confirm_in_pulse, pulse.confirm_index, pulse.knee_index, pulse.post_blank,
              pulse.useful, int'(pulse.saturated), isat, c.cyc, c.baseline, c.expected, c.ratio,
              c.curv_min, c.persist, c.slope_margin, int'(c.slope_mode && c.armed), pulse.band_run,
              int'(pulse.low_saturated));
  endfunction

  class fg_phase_track;
    bit prev_hs;
    bit prev_ls;
    longint last_hs_high = -1;
    longint last_ls_high = -1;
    longint ls_rise = -1;
    longint rise;
    int post_blank;
    int knee_index;
    real peak;
    real rise_current;
    int useful;
    int band_run;
    bit low_saturated;
    bit clipped;
    bit saturated;
    longint first_hit;
    bit ambiguous;
    bit rose_since_start;
    longint last_strobe = -1;
    longint starts[$];
    fg_valid_t valids[$];
  endclass

  class fg_gate_monitor;
    int num_phases;
    fg_phase_track track[8];
    int blank = 12;
    int dt_lh_min = 4;
    int dt_hl_min = 4;
    int min_off = 0;
    int adc_lat = 4;
    int expected_width[8];
    int max_width = 0;
    real peak_hi[8];
    real peak_lo[8];
    real sense_top = 1.0e9;
    bit keep_pulses;
    bit keep_starts;
    bit log_pulses;
    fg_pulse_t pulses[$];
    real isat_now[8];

    // Counters per phase since the last clear
    int n_pulses[8];
    int n_truncated[8];
    int n_measured[8];
    int n_other_cut[8];
    int n_cancelled[8];
    int n_tie[8];
    int worst_latency[8];
    int n_slope[8];
    int n_peak[8];
    int n_precheck_cut[8];
    int n_precheck_cancel[8];
    int n_request_cancel[8];
    int n_unmatched[8];
    int worst_slope_latency;
    int worst_peak_latency;
    int latency_violations;

    // Truncation records of the scoreboard, matched to pulses by their fall
    fg_scoreboard sb;
    int record_index;
    fg_trunc_rec open_records[8][$];
    int deadtime_violations;
    int shoot_through;
    int width_violations;
    string first_violation;

    function new(int num_phases);
      this.num_phases = num_phases;
      for (int p = 0; p < 8; p++) track[p] = new();
      clear_counts();
      log_pulses = $test$plusargs("PULSE_LOG");
    endfunction

    function void clear_counts();
      for (int p = 0; p < 8; p++) begin
        n_pulses[p] = 0;
        n_truncated[p] = 0;
        n_measured[p] = 0;
        n_other_cut[p] = 0;
        n_cancelled[p] = 0;
        n_tie[p] = 0;
        worst_latency[p] = 0;
        n_slope[p] = 0;
        n_peak[p] = 0;
        n_precheck_cut[p] = 0;
        n_precheck_cancel[p] = 0;
        n_request_cancel[p] = 0;
        n_unmatched[p] = 0;
      end
      worst_slope_latency = 0;
      worst_peak_latency  = 0;
    endfunction

    // Cancelled pulses never rise, so they are counted as their records arrive
    function void pull_records();
      if (sb == null) return;
      while (record_index < sb.truncs.size()) begin
        fg_trunc_rec record = sb.truncs[record_index];
        record_index++;
        if (record.phase >= num_phases) continue;
        if (record.cancelled) begin
          if (record.kind == "precheck") n_precheck_cancel[record.phase]++;
          else n_request_cancel[record.phase]++;
          continue;
        end
        open_records[record.phase].push_back(record);
      end
    endfunction

    function int total_latency_measured();
      return total(n_slope) + total(n_peak);
    endfunction

    function void violation(string msg);
      if (first_violation == "") first_violation = msg;
      $display("[%0t] monitor: %s", $time, msg);
    endfunction

    function void observe(longint now, logic [7:0] hs, logic [7:0] ls, fg_plant plant);
      pull_records();
      for (int p = 0; p < num_phases; p++) begin
        fg_phase_track t = track[p];
        bit high = (hs[p] === 1'b1);
        bit low = (ls[p] === 1'b1);

        if (high && low) begin
          shoot_through++;
          violation($sformatf("phase %0d shoot-through at clock %0d", p, now));
        end

        // Dead time
        if (high && !t.prev_hs && t.last_ls_high >= 0 && now - t.last_ls_high - 1 < dt_lh_min) begin
          deadtime_violations++;
          violation($sformatf(
                    "phase %0d DT_LH gap %0d < %0d at clock %0d",
                    p,
                    now - t.last_ls_high - 1,
                    dt_lh_min,
                    now
                    ));
        end
        if (low && !t.prev_ls && t.last_hs_high >= 0 && now - t.last_hs_high - 1 < dt_hl_min) begin
          deadtime_violations++;
          violation($sformatf(
                    "phase %0d DT_HL gap %0d < %0d at clock %0d",
                    p,
                    now - t.last_hs_high - 1,
                    dt_hl_min,
                    now
                    ));
        end

        if (low && !t.prev_ls) t.ls_rise = now;

        // Start: ls_on falls in the clock after the start
        if (!low && t.prev_ls) begin
          if (min_off > 0 && t.ls_rise >= 0 && now - t.ls_rise < min_off) begin
            deadtime_violations++;
            violation($sformatf(
                      "phase %0d ls_on high %0d clocks, below MIN_OFF %0d at clock %0d",
                      p,
                      now - t.ls_rise,
                      min_off,
                      now
                      ));
          end
          if (!t.rose_since_start && t.starts.size() > 0) n_cancelled[p]++;
          t.rose_since_start = 0;
          if (keep_starts) t.starts.push_back(now - 1);
        end

        if (high && !t.prev_hs) begin
          t.rise = now;
          t.post_blank = 0;
          t.knee_index = -1;
          t.peak = plant.il[p];
          t.rise_current = plant.il[p];
          t.useful = 0;
          t.band_run = 0;
          t.low_saturated = 0;
          t.clipped = 0;
          t.saturated = 0;
          t.first_hit = -1;
          t.ambiguous = 0;
          t.rose_since_start = 1;
        end

        if (!high && t.prev_hs) finish_pulse(p, now);

        if (high) t.last_hs_high = now;
        if (low) t.last_ls_high = now;
        t.prev_hs = high;
        t.prev_ls = low;
      end
    endfunction

    // Inductor current during the pulse, after the plant step of this clock
    function void observe_current(fg_plant plant);
      for (int p = 0; p < num_phases; p++) begin
        if (!track[p].prev_hs) continue;
        if (plant.il[p] > track[p].peak) track[p].peak = plant.il[p];
        if (plant.il[p] >= plant.isat(p)) track[p].saturated = 1;
        isat_now[p] = plant.isat(p);
      end
    endfunction

    // Position tag of a strobe, mirroring the sense tag rules
    function void tag(int p, longint now, real amps, real isat, output bit on,
                      output bit post_blank, output longint rise, output int index);
      fg_phase_track t = track[p];
      t.last_strobe = now;
      on = t.prev_hs;
      rise = t.rise;
      post_blank = on && (now - t.rise >= blank);
      index = -1;
      if (post_blank) begin
        index = t.post_blank;

        // Samples between minus and plus the knee current, up to the knee sample. The
        // plant's inductor is saturated below that band too, and at every current when
        // the knee current is zero or below.
        if (t.knee_index < 0) begin
          if (amps >= isat) t.knee_index = index;
          else if (amps > -isat) t.band_run++;
          else begin
            t.band_run = 0;
            t.low_saturated = 1;
          end
        end

        // The sense reads full scale from sense_top up, where a ramp shows no slope
        if (amps >= sense_top && (t.knee_index < 0 || index <= t.knee_index + 2)) t.clipped = 1;
        t.post_blank++;
        if (expected_width[p] > 0 && now + adc_lat + TRUNC_LAT < t.rise + expected_width[p])
          t.useful++;

        // Peak-test bands: a sure hit above peak_hi, rounding can go either way below it
        if (peak_hi[p] > 0.0 && t.first_hit < 0) begin
          if (amps >= peak_hi[p]) t.first_hit = now;
          else if (amps >= peak_lo[p]) t.ambiguous = 1;
        end
      end
    endfunction

    function void record_valid(int p, longint now, fg_sample_t sample);
      fg_valid_t v;
      v.clock = now;
      v.post_blank = sample.post_blank;
      v.rise = sample.rise;
      v.index = sample.index;
      track[p].valids.push_back(v);
      if (track[p].valids.size() > 64) void'(track[p].valids.pop_front());
    endfunction

    function void finish_pulse(int p, longint fall);
      fg_phase_track t = track[p];
      fg_pulse_t pulse;
      fg_trunc_rec record;
      longint model_fall = fall - MODEL_CLOCK_OFFSET;
      pulse.phase = p;
      pulse.rise = t.rise;
      pulse.fall = fall;
      pulse.width = int'(fall - t.rise);
      pulse.shortened = expected_width[p] > 0 && pulse.width < expected_width[p];
      pulse.cut = CUT_NONE;
      pulse.latency = -1;
      pulse.confirm_valid = -1;
      pulse.confirm_in_pulse = 0;
      pulse.confirm_index = -1;
      pulse.knee_index = t.knee_index;
      pulse.post_blank = t.post_blank;
      pulse.peak = t.peak;
      pulse.saturated = t.saturated;
      pulse.first_hit = t.first_hit;
      pulse.rise_current = t.rise_current;
      pulse.useful = t.useful;
      pulse.band_run = t.band_run;
      pulse.low_saturated = t.low_saturated;
      pulse.clipped = t.clipped;
      pulse.ambiguous = t.ambiguous;

      // The record whose predicted fall is this fall ended the pulse. Older open
      // records belong to pulses that a kill ended first.
      pull_records();
      if (sb == null) violation("no scoreboard, truncations cannot be told from short pulses");
      while (open_records[p].size() > 0 && open_records[p][0].predicted_fall < model_fall) begin
        void'(open_records[p].pop_front());
        n_unmatched[p]++;
      end
      if (open_records[p].size() > 0 && open_records[p][0].predicted_fall == model_fall)
        record = open_records[p].pop_front();
      pulse.truncated = (record != null);

      if (record != null) begin
        if (record.kind == "precheck") pulse.cut = CUT_PRECHECK;
        else if (record.kind == "peak") pulse.cut = CUT_PEAK;
        else pulse.cut = CUT_SLOPE;
      end

      // Latency from the confirming sample, for slope and peak requests only
      if (pulse.cut == CUT_SLOPE || pulse.cut == CUT_PEAK) begin
        pulse.confirm_valid = record.valid_clock + MODEL_CLOCK_OFFSET;
        pulse.latency = int'(model_fall - record.valid_clock);
        foreach (t.valids[k]) begin
          if (t.valids[k].clock != pulse.confirm_valid) continue;
          pulse.confirm_in_pulse = t.valids[k].post_blank && t.valids[k].rise == t.rise;
          pulse.confirm_index = t.valids[k].index;
        end
      end

      n_pulses[p]++;

      // A sure hit whose request lands on the natural end of the pulse
      if (!pulse.truncated && expected_width[p] > 0 && t.first_hit >= 0 &&
          t.first_hit + adc_lat + TRUNC_LAT == fall)
        n_tie[p]++;
      if (max_width > 0 && pulse.width > max_width) begin
        width_violations++;
        violation($sformatf(
                  "phase %0d on-time %0d above %0d at clock %0d", p, pulse.width, max_width, fall));
      end

      case (pulse.cut)
        CUT_SLOPE, CUT_PEAK: begin
          n_truncated[p]++;
          n_measured[p]++;
          if (pulse.cut == CUT_SLOPE) begin
            n_slope[p]++;
            if (pulse.latency > worst_slope_latency) worst_slope_latency = pulse.latency;
          end else begin
            n_peak[p]++;
            if (pulse.latency > worst_peak_latency) worst_peak_latency = pulse.latency;
          end
          if (pulse.latency > worst_latency[p]) worst_latency[p] = pulse.latency;
          if (pulse.latency > LATENCY_LIMIT) begin
            latency_violations++;
            violation($sformatf(
                      "phase %0d %s truncation latency %0d at clock %0d, sample valid %0d",
                      p,
                      record.kind,
                      pulse.latency,
                      fall,
                      pulse.confirm_valid
                      ));
          end
        end
        CUT_PRECHECK: begin
          n_truncated[p]++;
          n_precheck_cut[p]++;
        end
        default: if (pulse.shortened) n_other_cut[p]++;
      endcase
      if (keep_pulses) pulses.push_back(pulse);
      if (keep_pulses) dump_pulse(pulse, isat_now[p]);
      if (log_pulses)
        $display(
            "[%0t] pulse phase %0d rise %0d fall %0d width %0d cut %s latency %0d rise_i %.2f peak %.2f knee_idx %0d hit %0d confirm %0d/%0d in_pulse %0d",
            $time,
            p,
            pulse.rise,
            fall,
            pulse.width,
            pulse.cut.name(),
            pulse.latency,
            pulse.rise_current,
            pulse.peak,
            pulse.knee_index,
            pulse.first_hit,
            pulse.confirm_valid,
            pulse.confirm_index,
            pulse.confirm_in_pulse
        );
    endfunction

    function int total(ref int counts[8]);
      int sum = 0;
      for (int p = 0; p < num_phases; p++) sum += counts[p];
      return sum;
    endfunction
  endclass

  //--------------------------------------------------------------------------
  // Environment: steps the models once per clock at the falling edge
  //--------------------------------------------------------------------------

  class fg_env;
    virtual fg_tb_if vif;
    int num_phases;
    int sample_width;
    int window;
    fg_plant plant;
    fg_current_adc adc;
    fg_error_adc eadc;
    fg_vin_adc vadc;
    fg_gate_monitor mon;
    longint clock;
    bit reset_noise;
    int trace_every;
    longint gate_trace_from;

    // Output voltage window statistics
    real win_min;
    real win_max;
    real win_sum;
    longint win_count;
    real il_sum[8];
    real il_min[8];
    real il_max[8];

    // Plant current per switching cycle, cycles delimited by the rise of hs_on,
    // followed by the same first-order average as the phase's AVG field
    int avg_shift = 4;
    real cycle_sum[8];
    int cycle_clocks[8];
    real cycle_average[8];
    int cycles_closed[8];
    bit hs_before[8];

    // Plant history for measurements, indexed by clock modulo its length: the
    // current of every phase and Vout after each clock's step, and that step's Vin
    bit keep_history;
    real hist_il[8][HISTORY];
    real hist_vout[HISTORY];
    real hist_vin[HISTORY];

    // Newest error valids out of reset, clock and code
    longint verr_clocks[$];
    int verr_codes[$];

    function new(virtual fg_tb_if vif, int num_phases, int sample_width, int window);
      this.vif = vif;
      this.num_phases = num_phases;
      this.sample_width = sample_width;
      this.window = window;
      plant = new(num_phases);
      adc = new(num_phases, sample_width);
      eadc = new();
      vadc = new();
      mon = new(num_phases);
      mon.sense_top = isense_lsb(sample_width) *
          (real'((1 << sample_width) - 1 - isense_zero_code(sample_width)) - 0.5);
      clear_window();
      void'($value$plusargs("TRACE_EVERY=%d", trace_every));
      void'($value$plusargs("GATE_TRACE=%d", gate_trace_from));
    endfunction

    function void clear_window();
      win_min   = 1.0e9;
      win_max   = -1.0e9;
      win_sum   = 0.0;
      win_count = 0;
      for (int p = 0; p < 8; p++) begin
        il_sum[p] = 0.0;
        il_min[p] = 1.0e9;
        il_max[p] = -1.0e9;
      end
    endfunction

    function real phase_mean(int p);
      return (win_count > 0) ? il_sum[p] / real'(win_count) : 0.0;
    endfunction

    function real win_mean();
      return (win_count > 0) ? win_sum / real'(win_count) : 0.0;
    endfunction

    task run();
      // Step one picosecond after the edge, so every driver of this edge has
      // already written (reset, APB) and the models see a settled clock.
      forever begin
        @(negedge vif.clk);
        #1;
        step();
      end
    endtask

    function void step();
      logic [7:0] hs, ls, strobe;
      bit in_reset;
      bit verr_valid, vin_valid;
      int verr_code, vin_code;

      clock++;
      hs = vif.hs_on;
      ls = vif.ls_on;
      strobe = vif.isense_strobe;
      in_reset = (vif.rst_n !== 1'b1);

      mon.observe(clock, hs, ls, plant);
      plant.step(hs, ls);
      mon.observe_current(plant);
      if (keep_history) begin
        int slot = int'(clock % HISTORY);
        for (int p = 0; p < num_phases; p++) hist_il[p][slot] = plant.il[p];
        hist_vout[slot] = plant.vout;
        hist_vin[slot]  = plant.vin;
      end
      for (int p = 0; p < num_phases; p++) begin
        if (hs[p] === 1'b1 && !hs_before[p]) begin
          if (cycle_clocks[p] > 0) begin
            real cycle_mean = cycle_sum[p] / real'(cycle_clocks[p]);
            cycle_average[p] += (cycle_mean - cycle_average[p]) / real'(1 << avg_shift);
            cycles_closed[p]++;
          end
          cycle_sum[p] = 0.0;
          cycle_clocks[p] = 0;
        end
        if (hs[p] === 1'b1 || cycle_clocks[p] > 0 || cycles_closed[p] > 0) begin
          cycle_sum[p] += plant.il[p];
          cycle_clocks[p]++;
        end
        hs_before[p] = (hs[p] === 1'b1);
      end
      if (gate_trace_from > 0 && clock >= gate_trace_from && clock < gate_trace_from + 400)
        $display(
            "gate clock %0d hs %b ls %b strobe %b vref %0d iL0 %.3f Vout %.4f",
            clock,
            hs,
            ls,
            strobe,
            vif.vref_code,
            plant.il[0],
            plant.vout
        );
      if (trace_every > 0 && clock % trace_every == 0)
        $display(
            "[%0t] trace clock %0d: Vout %.4f Vin %.2f vref %0d iL0 %.2f iL1 %.2f load %.1f",
            $time,
            clock,
            plant.vout,
            plant.vin,
            vif.vref_code,
            plant.il[0],
            plant.il[1],
            plant.load_current()
        );

      if (plant.vout < win_min) win_min = plant.vout;
      if (plant.vout > win_max) win_max = plant.vout;
      win_sum += plant.vout;
      win_count++;
      for (int p = 0; p < num_phases; p++) begin
        il_sum[p] += plant.il[p];
        if (plant.il[p] < il_min[p]) il_min[p] = plant.il[p];
        if (plant.il[p] > il_max[p]) il_max[p] = plant.il[p];
      end

      // Conversions started this clock
      if (in_reset) adc.flush();
      else begin
        for (int p = 0; p < num_phases; p++) begin
          if (strobe[p] === 1'b1) begin
            bit on, post_blank;
            longint rise;
            int index;
            mon.tag(p, clock, plant.il[p], plant.isat(p), on, post_blank, rise, index);
            adc.convert(p, clock, plant.il[p], on, post_blank, rise, index);
          end
        end
      end

      adc.deliver(clock);
      eadc.clock(clock, int'(vif.vref_code), plant.vout, verr_valid, verr_code);
      if (verr_valid && !in_reset) begin
        verr_clocks.push_back(clock);
        verr_codes.push_back(verr_code);
        if (verr_clocks.size() > 8) begin
          void'(verr_clocks.pop_front());
          void'(verr_codes.pop_front());
        end
      end
      vadc.clock(clock, plant.vin, vin_valid, vin_code);

      // Random valids while in reset must be ignored
      if (in_reset && reset_noise) begin
        for (int p = 0; p < num_phases; p++) begin
          adc.valid[p] = $urandom_range(1, 0);
          adc.code[p]  = $urandom_range((1 << sample_width) - 1, 0);
        end
        verr_valid = $urandom_range(1, 0);
        verr_code  = $urandom_range(255, 0) - 128;
        vin_valid  = $urandom_range(1, 0);
        vin_code   = $urandom_range(4095, 0);
      end

      for (int p = 0; p < 8; p++) begin
        vif.isense_valid[p] = (p < num_phases) ? adc.valid[p] : 1'b0;
        vif.isense_code[p]  = adc.code[p][11:0];
        if (!in_reset && adc.valid[p] && p < num_phases)
          mon.record_valid(p, clock, adc.delivered[p]);
        if (!in_reset && adc.valid[p] && p < num_phases && mon.keep_pulses)
          dump_sample(p, clock, adc.code[p], adc.delivered[p]);
      end
      vif.verr_valid = verr_valid;
      vif.verr_code  = verr_code[8:0];
      vif.vin_valid  = vin_valid;
      vif.vin_code   = vin_code[11:0];
    endfunction
  endclass

  //--------------------------------------------------------------------------
  // APB driver and register access
  //--------------------------------------------------------------------------

  class fg_apb_driver;
    virtual fg_tb_if vif;
    fg_env env;
    int protocol_errors;
    string first_error;
    longint access_clock;

    function new(virtual fg_tb_if vif, fg_env env);
      this.vif = vif;
      this.env = env;
    endfunction

    function void idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // One transfer: setup clock, access clock, then back to idle
    task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                  output bit [31:0] rdata, output bit err);
      @(negedge vif.clk);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = $urandom_range(7, 0);
      @(negedge vif.clk);
      vif.penable = 1;
      #100;
      access_clock = env.clock;
      if (vif.pready !== 1'b1) begin
        protocol_errors++;
        if (first_error == "")
          first_error = $sformatf("pready low in access phase to 0x%03h", addr);
      end
      rdata = vif.prdata;
      err   = (vif.pslverr === 1'b1);
      if (write && vif.prdata !== '0) begin
        protocol_errors++;
        if (first_error == "") first_error = $sformatf("prdata not zero in write to 0x%03h", addr);
      end
      @(negedge vif.clk);
      idle();
    endtask
  endclass

  class fg_regs;
    fg_apb_driver apb;
    int num_phases;
    int errors;
    string first_error;

    function new(fg_apb_driver apb, int num_phases);
      this.apb = apb;
      this.num_phases = num_phases;
    endfunction

    function void error(string msg);
      errors++;
      if (first_error == "") first_error = msg;
      $display("[%0t] regs: %s", $time, msg);
    endfunction

    function bit [11:0] addr_of(string name);
      case (name)
        "ID": return ADDR_ID;
        "CTRL": return ADDR_CTRL;
        "COMMIT": return ADDR_COMMIT;
        "STATUS": return ADDR_STATUS;
        "IRQ_EN": return ADDR_IRQ_EN;
        "STATE": return ADDR_STATE;
        "FAULT_LOG": return ADDR_FAULT_LOG;
        "LOG_STATUS": return ADDR_LOG_STATUS;
        "SHED": return ADDR_SHED;
        "DUTY": return ADDR_DUTY;
        "PERIOD": return ADDR_PERIOD;
        "DEADTIME": return ADDR_DEADTIME;
        "ON_LIMITS": return ADDR_ON_LIMITS;
        "MAX_ON": return ADDR_MAX_ON;
        "SENSE": return ADDR_SENSE;
        "PHASE_CFG": return ADDR_PHASE_CFG;
        "SAT_CFG": return ADDR_SAT_CFG;
        "KNEE_MARGIN": return ADDR_KNEE_MARGIN;
        "SAT_MARGIN": return ADDR_SAT_MARGIN;
        "BASE_BOUND": return ADDR_BASE_BOUND;
        "VREF_SCALE": return ADDR_VREF_SCALE;
        "VLOOP_CFG": return ADDR_VLOOP_CFG;
        "NL_GAIN": return ADDR_NL_GAIN;
        "DUTY_MAX": return ADDR_DUTY_MAX;
        "ADD_TH": return ADDR_ADD_TH;
        "DROP_TH": return ADDR_DROP_TH;
        "BALANCE": return ADDR_BALANCE;
        "BAL_KI": return ADDR_BAL_KI;
        "PHASE_TIMING": return ADDR_PHASE_TIMING;
        "VREF_TARGET": return ADDR_VREF_TARGET;
        "SLEW": return ADDR_SLEW;
        "VPROT": return ADDR_VPROT;
        "OCP": return ADDR_OCP;
        "HICCUP": return ADDR_HICCUP;
        "PGOOD": return ADDR_PGOOD;
        "CNT_SAMPLE_ERR": return ADDR_CNT_SAMPLE_ERR;
        "CNT_STALE": return ADDR_CNT_STALE;
        "CNT_DEFER": return ADDR_CNT_DEFER;
        "CNT_START_DROP": return ADDR_CNT_START_DROP;
        "CNT_LATE": return ADDR_CNT_LATE;
        "CNT_VERR_EARLY": return ADDR_CNT_VERR_EARLY;
        default: begin
          error({"unknown register name ", name});
          return 12'hFFC;
        end
      endcase
    endfunction

    function bit [11:0] phase_addr(int p, bit [4:0] offset);
      return ADDR_PHASE_BASE + 12'(p * PHASE_STRIDE) + 12'(offset);
    endfunction

    task write_addr(bit [11:0] addr, bit [31:0] data);
      bit [31:0] rdata;
      bit err;
      apb.transfer(1, addr, data, 4'hF, rdata, err);
      if (err) error($sformatf("write 0x%08h to 0x%03h answered pslverr", data, addr));
    endtask

    task read_addr(bit [11:0] addr, output bit [31:0] data);
      bit err;
      apb.transfer(0, addr, '0, 4'h0, data, err);
      if (err) error($sformatf("read of 0x%03h answered pslverr", addr));
    endtask

    task write(string name, bit [31:0] data);
      write_addr(addr_of(name), data);
    endtask

    task read(string name, output bit [31:0] data);
      read_addr(addr_of(name), data);
    endtask

    task write_phase(int p, bit [4:0] offset, bit [31:0] data);
      write_addr(phase_addr(p, offset), data);
    endtask

    task read_phase(int p, bit [4:0] offset, output bit [31:0] data);
      read_addr(phase_addr(p, offset), data);
    endtask

    // Copy the programmed set and wait for its activation
    task commit(int timeout_clocks = 4000);
      bit [31:0] value;
      int waited = 0;
      write("COMMIT", 1);
      do begin
        read("COMMIT", value);
        waited += 3;
      end while (value[0] && waited < timeout_clocks);
      if (value[0]) error("commit still in flight at its timeout");
    endtask
  endclass

  //--------------------------------------------------------------------------
  // Register settings, reset values by default
  //--------------------------------------------------------------------------

  class fg_settings;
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
    int slope_margin = 'h18;
    int fit = 0;
    int base_bound = 'h100;
    int vref_scale = 'h400;
    bit coef_sel = 0;
    bit nl_en = 0;
    bit nl_use_b = 0;
    int nl_thresh = 64;
    int nl_gain = 0;
    int aw_shift = 3;
    bit ff_en = 0;
    bit lead_en = 0;
    bit lift_en = 0;
    int err_avg = 0;
    int duty_max = 'hE000;
    int coef_a[6];
    int coef_b[6];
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
    int diode = 0;
    int err_scale = 0;
    int neg_limit = 0;
    int ocp_limit = 'h1FFF;
    int ocp_deb = 4;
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
      for (int k = 0; k < 6; k++) begin
        coef_a[k] = 0;
        coef_b[k] = 0;
      end
    endfunction

    function bit [31:0] word(string name);
      case (name)
        "PERIOD": return 32'(period);
        "DEADTIME": return 32'((dt_hl << 8) | dt_lh);
        "ON_LIMITS": return 32'((min_off << 8) | min_on);
        "MAX_ON": return 32'(max_on);
        "SENSE": return 32'((adc_lat << 8) | blank);
        "PHASE_CFG":
        return 32'((int'(bal_en) << 13) | (int'(auto_phase) << 12) | (min_phases << 8) | phase_en);
        "SAT_CFG":
        return 32'((base_shift << 24) | (knee_shift << 20) | (int'(peak_backstop) << 19) |
                   (persist << 16) | (curv_min << 8) | ratio);
        "KNEE_MARGIN": return 32'(knee_margin & 'h3FFF);
        "SAT_MARGIN": return 32'(((fit & 'hF) << 8) | (slope_margin & 'hFF));
        "BASE_BOUND": return 32'(base_bound & 'hFFFF);
        "VREF_SCALE": return 32'(vref_scale);
        "VLOOP_CFG":
        return 32'((int'(lift_en) << 24) | (aw_shift << 16) | (nl_thresh << 8) | (err_avg << 5) |
                   (int'(lead_en) << 4) | (int'(ff_en) << 3) | (int'(nl_use_b) << 2) |
                   (int'(nl_en) << 1) | int'(coef_sel));
        "NL_GAIN": return 32'(nl_gain);
        "DUTY_MAX": return 32'(duty_max);
        "ADD_TH": return 32'(add_th & 'h3FFF);
        "DROP_TH": return 32'(drop_th & 'h3FFF);
        "BALANCE":
        return 32'((trim_max << 16) | (bal_shift << 11) | (avg_shift << 8) | bal_gain);
        "BAL_KI": return 32'(bal_ki);
        "PHASE_TIMING": return 32'((shed_count << 8) | dwell);
        "VREF_TARGET": return 32'(vref_target);
        "SLEW": return 32'((dvfs_interval << 16) | ss_interval);
        "VPROT":
        return 32'((int'(pre_track) << 29) | (int'(ss_taper) << 28) | (release_th << 20) |
                   (vdeb << 16) | (uvp_th << 8) | ovp_th);
        "PRECHECK": return 32'((err_scale << 16) | diode);
        "DISCHARGE": return 32'(neg_limit & 'h3FFF);
        "OCP": return 32'((ocp_deb << 16) | (ocp_limit & 'h3FFF));
        "HICCUP": return 32'((retry_max << 16) | hiccup_time);
        "PGOOD": return 32'((pg_deb << 8) | pg_win);
        default: return 0;
      endcase
    endfunction
  endclass

  //--------------------------------------------------------------------------
  // Compensator coefficient table
  //--------------------------------------------------------------------------

  function automatic bit load_coef(string set_name, output int coef[6]);
    string candidates[$];
    string path;
    int fd = 0;
    string line;
    for (int k = 0; k < 6; k++) coef[k] = 0;
    if ($value$plusargs("COEF_FILE=%s", path)) candidates.push_back(path);
    candidates.push_back("dv/cases/comp_coef.txt");
    candidates.push_back("../cases/comp_coef.txt");
    path = "dv/cases/comp_coef.txt";
    for (int up = 1; up <= 6; up++) begin
      path = {"../", path};
      candidates.push_back(path);
    end
    foreach (candidates[k]) begin
      fd = $fopen(candidates[k], "r");
      if (fd != 0) break;
    end
    if (fd == 0) begin
      $display("coefficient table not found, give +COEF_FILE=PATH");
      return 0;
    end
    while (!$feof(
        fd
    )) begin
      string name;
      int b0, b1, b2, a1, a2, a3;
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;
      if ($sscanf(
              line, "%s %d %d %d %d %d %d", name, b0, b1, b2, a1, a2, a3
          ) == 7 && name == set_name) begin
        coef[0] = b0;
        coef[1] = b1;
        coef[2] = b2;
        coef[3] = a1;
        coef[4] = a2;
        coef[5] = a3;
        $fclose(fd);
        return 1;
      end
    end
    $fclose(fd);
    $display("coefficient set %s not in the table", set_name);
    return 0;
  endfunction

  //--------------------------------------------------------------------------
  // Test base
  //--------------------------------------------------------------------------

  class fg_test_base;
    string name;
    virtual fg_tb_if vif;
    fg_env env;
    fg_apb_driver apb;
    fg_regs regs;
    fg_settings cfg;
    fg_scoreboard sb;
    int num_phases;
    int sample_width;
    int window;
    longint budget_clocks = 100000;

    // Registers that program_settings leaves alone ("KNEE_INIT" for every phase)
    string unwritten[$];
    bit failed;
    string reason;
    bit done;

    function new(string name);
      this.name = name;
    endfunction

    function void connect(virtual fg_tb_if vif, int num_phases, int sample_width, int window);
      this.vif = vif;
      this.num_phases = num_phases;
      this.sample_width = sample_width;
      this.window = window;
      env = new(vif, num_phases, sample_width, window);
      apb = new(vif, env);
      regs = new(apb, num_phases);
      cfg = new();
    endfunction

    function void fail(string msg);
      if (!failed) reason = msg;
      failed = 1;
      $display("[%0t] ERROR %s: %s", $time, name, msg);
    endfunction

    function void check(bit condition, string msg);
      if (!condition) fail(msg);
    endfunction

    function void note(string msg);
      $display("[%0t] %s: %s", $time, name, msg);
    endfunction

    virtual task body();
    endtask

    task run();
      vif.rst_n = 0;
      apb.idle();
      for (int p = 0; p < 8; p++) begin
        vif.isense_valid[p] = 0;
        vif.isense_code[p]  = 0;
      end
      vif.verr_valid = 0;
      vif.verr_code  = 0;
      vif.vin_valid  = 0;
      vif.vin_code   = 0;
      note($sformatf(
           "clock budget %0d, %0d phases, %0d-bit samples, window %0d",
           budget_clocks,
           num_phases,
           sample_width,
           window
           ));
      fork
        env.run();
        watchdog();
      join_none
      body();
      wrap_up();
      done = 1;
    endtask

    task watchdog();
      while (!done) begin
        @(negedge vif.clk);
        if (env.clock > budget_clocks) begin
          $display("FAIL %s: clock budget of %0d exceeded", name, budget_clocks);
          $fatal(1, "watchdog");
        end
      end
    endtask

    // Checks that hold in every test
    virtual function void wrap_up();
      check(env.mon.shoot_through == 0, "high and low side on together");
      check(env.mon.deadtime_violations == 0, {"dead time cut: ", env.mon.first_violation});
      check(env.mon.width_violations == 0, {"on-time limit: ", env.mon.first_violation});
      check(env.mon.latency_violations == 0, $sformatf(
            "%0d truncations slower than %0d clocks", env.mon.latency_violations, LATENCY_LIMIT));
      check(sb != null && env.mon.sb != null, "no scoreboard attached");
      check(apb.protocol_errors == 0, apb.first_error);
      check(regs.errors == 0, regs.first_error);
    endfunction

    task wait_clocks(int n);
      repeat (n) @(negedge vif.clk);
    endtask

    task reset_dut(int clocks = 20);
      @(negedge vif.clk);
      vif.rst_n = 0;
      apb.idle();
      repeat (clocks) @(negedge vif.clk);
      vif.rst_n = 1;
    endtask

    // Compensator set that the recommended settings run at an input
    function string recommended_set(real vin);
      return vin < 10.6 ? "vin5" : "vin12";
    endfunction

    // Default rail: the recommended settings of the input's range at the given
    // Vout and period. A test that asks for a compensator set other than the
    // recommended one for its input tests that set, and gets it in both slots.
    function void rail_defaults(real vin, real vout, int period, real l0, string coef_set);
      int coef[6];
      cfg.period = period;
      cfg.phase_en = (1 << num_phases) - 1;
      cfg.vref_scale = vref_scale_code();
      cfg.vref_target = dac_code(vout);

      // Timing by period and power stage
      cfg.dt_lh = 4;
      cfg.dt_hl = 4;
      cfg.min_on = 4;
      cfg.min_off = 8;
      cfg.max_on = period;
      cfg.blank = (period >= 225) ? 12 : 4;
      cfg.adc_lat = (period >= 225) ? 4 : 1;
      cfg.diode = round_real(env.plant.vdiode / VIN_LSB);
      cfg.err_scale = round_real(16.0 * VERR_LSB / DAC_LSB);

      // Detection
      cfg.persist = 1;
      detection_scale(vout, l0);
      cfg.base_bound = (sample_width >= 12) ? 'h400 : (sample_width == 11) ? 'h200 : 'h100;

      // Loop
      cfg.nl_en = 1;
      cfg.nl_use_b = 0;
      cfg.nl_thresh = 20;
      cfg.nl_gain = 300;
      cfg.ff_en = 1;
      cfg.err_avg = 4;
      cfg.aw_shift = 3;
      cfg.duty_max = 'hE000;
      cfg.lead_en = 1;
      cfg.lift_en = 1;
      if (!load_coef("vin12", coef)) fail("no coefficient set vin12");
      for (int k = 0; k < 6; k++) cfg.coef_a[k] = coef[k];
      if (!load_coef("vin5", coef)) fail("no coefficient set vin5");
      for (int k = 0; k < 6; k++) cfg.coef_b[k] = coef[k];
      cfg.coef_sel = vin < 10.6;
      if (coef_set != recommended_set(vin)) begin
        if (!load_coef(coef_set, coef)) fail({"no coefficient set ", coef_set});
        for (int k = 0; k < 6; k++) begin
          cfg.coef_a[k] = coef[k];
          cfg.coef_b[k] = coef[k];
        end
        cfg.coef_sel = 0;
      end

      // Phase management and balance
      cfg.min_phases = (num_phases + 1) / 2;
      cfg.auto_phase = 1;
      cfg.add_th = current_code(6.0, sample_width);
      cfg.drop_th = current_code(2.0, sample_width);
      cfg.dwell = 8;
      cfg.shed_count = 0;
      cfg.bal_en = 1;
      cfg.bal_gain = 128;
      cfg.bal_ki = 100;
      cfg.bal_shift = 0;
      cfg.avg_shift = 4;
      cfg.trim_max = 1023;

      // Sequencing and protection. The start ramp stays at SS_INTERVAL 48 without
      // the taper here, because the recommended ramp takes 386,000 clocks from
      // zero to 0.75 V and would not fit the budgets of tests that only need a
      // running rail. The start, load-step and release tests use recommended_ramp.
      cfg.ss_interval = 48;
      cfg.ss_taper = 0;
      cfg.pre_track = 1;
      cfg.dvfs_interval = 48;
      cfg.release_th = 18;
      cfg.ovp_th = 64;
      cfg.uvp_th = 64;
      cfg.vdeb = 4;
      cfg.ocp_limit = cur_max(sample_width);
      cfg.ocp_deb = 4;
      cfg.neg_limit = current_code(-2.5, sample_width);
      cfg.hiccup_time = 1024;
      cfg.retry_max = 3;
      cfg.pg_win = 16;
      cfg.pg_deb = 16;

      for (int p = 0; p < num_phases; p++) begin
        cfg.offset[p] = isense_zero_code(sample_width);
        cfg.inv_l[p] = inv_l_code(l0, sample_width);
        cfg.knee_init[p] = cur_max(sample_width);
      end

      env.plant.vin_nominal = vin;
      env.plant.vin = vin;
      for (int p = 0; p < 8; p++) env.plant.l0[p] = l0;
      env.mon.blank = cfg.blank;
      env.mon.dt_lh_min = cfg.dt_lh;
      env.mon.dt_hl_min = cfg.dt_hl;
      env.adc.latency = cfg.adc_lat;
    endfunction

    // Detection fields that follow the sense scale, from the healthy slope at
    // the board's lowest Vin of its stiffest inductor: RATIO by WINDOW, FIT and
    // SLOPE_MARGIN where RATIO's lift is under a third of an LSB per sample,
    // and BASE_SHIFT where the teaching window is under two standard deviations
    // of the early slope on either side.
    function void detection_scale(real vout, real l_max);
      real healthy, sigma;
      sigma = $sqrt(real'(BOARD_NOISE * (BOARD_NOISE + 1)) / 15.0);
      healthy = (BOARD_VIN_LOW - vout) * real'(SAMPLE_SPACING) * TCLK /
          (l_max * isense_lsb(sample_width));
      cfg.ratio = 16 + (48 * (3 * window - 5)) / (10 * window * (window * window - 1) / 6);
      if (real'(cfg.ratio - 16) * healthy < 16.0 / 3.0) begin
        cfg.fit = 4;
        cfg.slope_margin = round_real(48.0 * sigma);
      end else begin
        cfg.fit = 0;
        cfg.slope_margin = 'h18;
      end
      cfg.base_shift = (healthy < 8.0 * sigma) ? 6 : 3;
    endfunction

    // Start ramp of the recommended settings
    function void recommended_ramp();
      cfg.ss_interval = 192;
      cfg.ss_taper = 1;
    endfunction

    function void coef_set_b(string coef_set);
      int coef[6];
      if (!load_coef(coef_set, coef)) fail({"no coefficient set ", coef_set});
      for (int k = 0; k < 6; k++) cfg.coef_b[k] = coef[k];
    endfunction

    task program_settings();
      string names[$] = '{
          "PERIOD",
          "DEADTIME",
          "ON_LIMITS",
          "MAX_ON",
          "SENSE",
          "PHASE_CFG",
          "SAT_CFG",
          "KNEE_MARGIN",
          "BASE_BOUND",
          "VREF_SCALE",
          "VLOOP_CFG",
          "NL_GAIN",
          "DUTY_MAX",
          "ADD_TH",
          "DROP_TH",
          "BALANCE",
          "PHASE_TIMING",
          "VREF_TARGET",
          "SLEW",
          "VPROT",
          "OCP",
          "HICCUP",
          "PGOOD"
      };
      foreach (names[k]) if (!left_alone(names[k])) regs.write(names[k], cfg.word(names[k]));
      if (cfg.bal_ki != 0) regs.write("BAL_KI", cfg.word("BAL_KI"));
      // Written only when changed, so the other tests keep their APB timing
      if (cfg.slope_margin != 'h18 || cfg.fit != 0) regs.write("SAT_MARGIN", cfg.word("SAT_MARGIN"));
      if (cfg.diode != 0 || cfg.err_scale != 0) regs.write_addr(ADDR_PRECHECK, cfg.word("PRECHECK"));
      if (cfg.neg_limit != 0 && !left_alone("DISCHARGE"))
        regs.write_addr(ADDR_DISCHARGE, cfg.word("DISCHARGE"));
      for (int k = 0; k < 6; k++) begin
        regs.write_addr(ADDR_COEF_A + 12'(4 * k), 32'(cfg.coef_a[k]) & 32'h00FF_FFFF);
        regs.write_addr(ADDR_COEF_B + 12'(4 * k), 32'(cfg.coef_b[k]) & 32'h00FF_FFFF);
      end
      for (int p = 0; p < num_phases; p++) begin
        regs.write_phase(p, PH_GAIN, 32'(cfg.gain[p]));
        regs.write_phase(p, PH_OFFSET, 32'(cfg.offset[p]) & 32'h1FFF);
        regs.write_phase(p, PH_INV_L, 32'(cfg.inv_l[p]));
        if (!left_alone("KNEE_INIT"))
          regs.write_phase(p, PH_KNEE_INIT, 32'(cfg.knee_init[p]) & 32'h3FFF);
      end
    endtask

    function bit left_alone(string name);
      foreach (unwritten[k]) if (unwritten[k] == name) return 1;
      return 0;
    endfunction

    // Program, commit and keep the monitors in step with the new timing
    task apply_settings();
      if (dump_no_cut) cfg.ratio = 'hFF;

      // KNEE_MARGIN covers the board's peak sense noise. No test board spreads its
      // inductors and reaches its knee with a bound on the cuts, so the spread term stays out.
      if (cfg.knee_margin < env.adc.noise_lsb) cfg.knee_margin = env.adc.noise_lsb;
      program_settings();
      regs.commit();
      sync_models();
    endtask

    function void sync_models();
      env.mon.blank = cfg.blank;
      env.mon.dt_lh_min = (cfg.dt_lh < env.mon.dt_lh_min) ? cfg.dt_lh : env.mon.dt_lh_min;
      env.mon.dt_hl_min = (cfg.dt_hl < env.mon.dt_hl_min) ? cfg.dt_hl : env.mon.dt_hl_min;
      env.adc.latency = cfg.adc_lat;
      env.mon.adc_lat = cfg.adc_lat;
    endfunction

    task read_state(output int state, output bit [31:0] raw);
      regs.read("STATE", raw);
      state = int'(raw[2:0]);
    endtask

    // Poll STATE until it shows the wanted state; the states seen are logged in order
    task wait_state(int wanted, int timeout_clocks, ref int seen[$], output bit reached);
      bit [31:0] raw;
      int state;
      longint stop = env.clock + timeout_clocks;
      reached = 0;
      while (env.clock < stop) begin
        read_state(state, raw);
        if (seen.size() == 0 || seen[$] != state) seen.push_back(state);
        if (state == wanted) begin
          reached = 1;
          return;
        end
        wait_clocks(29);
      end
    endtask

    task enable_rail();
      regs.write("CTRL", 1);
    endtask

    // Vout mean and extremes over a number of clocks
    task measure_vout(int clocks, output real mean, output real vmin, output real vmax);
      env.clear_window();
      wait_clocks(clocks);
      mean = env.win_mean();
      vmin = env.win_min;
      vmax = env.win_max;
    endtask

    task read_status(output bit [31:0] value);
      regs.read("STATUS", value);
    endtask

    function string state_list(int seen[$]);
      string text = "";
      foreach (seen[k]) text = {text, $sformatf("%0d ", seen[k])};
      return text;
    endfunction

    // Soft start from a precharged output up to RUN and power good
    task start_up(real vout, real precharge, int timeout_clocks, output bit ok);
      int seen[$];
      bit reached;
      bit [31:0] raw;
      int state;
      int order;
      env.plant.precharge(precharge);
      enable_rail();
      wait_state(SEQ_RUN, timeout_clocks, seen, reached);
      note({"states seen: ", state_list(seen)});
      ok = reached;
      if (!reached) begin
        fail($sformatf("no RUN within %0d clocks, states %s", timeout_clocks, state_list(seen)));
        read_status(raw);
        note($sformatf(
             "failed start: STATUS 0x%04h, Vout %.4f V, vref_code %0d",
             raw[15:0],
             env.plant.vout,
             vif.vref_code
             ));
        for (int k = 0; k < 8; k++) begin
          regs.read("FAULT_LOG", raw);
          if (raw == 0) break;
          note($sformatf(
               "failed start: log entry cause %0d phase %0d time %0d",
               raw[31:28],
               raw[27:24],
               raw[23:0]
               ));
        end
        return;
      end
      order = 0;
      foreach (seen[k]) begin
        if (seen[k] < order || seen[k] > SEQ_RUN) begin
          fail({"start-up left the PREBIAS, SOFT_START, RUN order: ", state_list(seen)});
          ok = 0;
        end
        order = seen[k];
      end
    endtask

    // No protection fault and an empty log
    task check_no_faults(string when);
      bit [31:0] status, log_status;
      read_status(status);
      regs.read("LOG_STATUS", log_status);
      check(
          status[ST_OVP] == 0 && status[ST_UVP] == 0 && status[ST_OCP] == 0 &&
                status[ST_SAT_FAULT] == 0,
          $sformatf("%s: fault in STATUS 0x%04h", when, status[15:0]));
      check(log_status[3:0] == 0, $sformatf("%s: %0d fault-log entries", when, log_status[3:0]));
    endtask

    task wait_until_clock(longint target);
      while (env.clock < target) begin
        @(negedge vif.clk);
        #2;
      end
    endtask

    // Interleave offset of rank k among n active phases
    function int offset_of(int k, int period, int n);
      longint recip = longint'(round_real(65536.0 / real'(n)));
      return int'((longint'(k) * period * recip) / 65536);
    endfunction

    // Rail whose command sits at DUTY_MAX, so MAX_ON sets every on-time
    function void max_hold_rail(real vin, real vref, int period, int max_on, real l0);
      rail_defaults(vin, vref, period, l0, "max_hold");
      cfg.max_on = max_on;
      cfg.uvp_th = 255;
      cfg.ovp_th = 255;
      cfg.vdeb = 8;
      cfg.ss_interval = 8;
      cfg.dvfs_interval = 8;
      env.plant.iload = 0.0;
    endfunction

    // Peak-test bands for a knee code, in amps
    function void set_peak_bands(int knee_code);
      real lsb = isense_lsb(sample_width);
      for (int p = 0; p < num_phases; p++) begin
        env.mon.peak_hi[p] = (real'(knee_code) - 0.5 + 0.01) * lsb;
        env.mon.peak_lo[p] = (real'(knee_code) - 0.5 - 0.01) * lsb;
      end
    endfunction

    // Post-blanking strobes of an on-time of ton clocks that are useful, when the
    // first comes first_strobe clocks after the rise
    function int useful_strobes(int first_strobe, int ton, int adc_lat);
      int count = 0;
      for (int t = first_strobe; t + adc_lat + TRUNC_LAT < ton; t += SAMPLE_SPACING) count++;
      return count;
    endfunction

    // Clocks from a rise to the first post-blanking strobe, on the phase's
    // strobe grid, which stays put while ADC_LAT does
    function int first_strobe_offset(int p, longint rise, int blank);
      int ahead = int'(((rise + blank - env.mon.track[p].last_strobe) % SAMPLE_SPACING +
                        SAMPLE_SPACING) % SAMPLE_SPACING);
      return blank + ((SAMPLE_SPACING - ahead) % SAMPLE_SPACING);
    endfunction

    // Mean current that phases carry in continuous conduction when every pulse
    // is cut at cut amps. At or under the knee that is the peak-mode figure,
    // above it the slope-mode one with both slopes sat_ratio times steeper over
    // the knee.
    function real limit_capacity(real vout, real cut, real knee, int phases);
      real resistance = env.plant.dcr[0] + env.plant.rds_on;
      real period = real'(cfg.period) * TCLK;
      real diode = env.plant.vdiode * real'(cfg.dt_lh + cfg.dt_hl) * TCLK;
      real l0 = env.plant.l0[0];
      real vin = env.plant.vin_nominal;
      real current = cut;
      for (int k = 0; k < 60; k++) begin
        real a = vout + current * resistance;
        real b = vin - a;
        if (cut <= knee) begin
          current = cut - (a * period + diode) * b / (l0 * vin) / 2.0;
        end else begin
          real above = (cut - knee) * l0 * vin / (env.plant.sat_ratio[0] * a * b);
          real drop;
          if (above > period) above = period;
          drop = ((period - above) * a + diode) * b / (l0 * vin);
          current = (above * (cut + knee) / 2.0 + (period - above) * (knee - drop / 2.0)) / period;
        end
      end
      return real'(phases) * current;
    endfunction

    // Every pulse with a sure peak hit that can still land in the pulse must be
    // cut by it, and nothing else may cut a pulse. With peak_mode_only the hit
    // binds only pulses whose whole on-time is in peak mode, because the peak
    // test is off in slope mode while PEAK_BACKSTOP is clear.
    function void check_peak_rule(int adc_lat, string label, output int must_cut, output int cut,
                                  input bit peak_mode_only = 0);
      int errors = 0;
      must_cut = 0;
      cut = 0;
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        int ton = env.mon.expected_width[pulse.phase];
        longint deadline;
        bit slope_mode = peak_mode_only && useful_strobes(
            first_strobe_offset(pulse.phase, pulse.rise, env.mon.blank), ton, adc_lat) >=
            3 + cfg.persist;
        if (pulse.truncated) cut++;
        if (pulse.first_hit >= 0) begin
          deadline = pulse.first_hit + adc_lat + TRUNC_LAT;
          if (deadline < pulse.rise + ton && !slope_mode) begin
            must_cut++;
            if (!pulse.truncated || pulse.fall > deadline) begin
              errors++;
              if (errors <= 3)
                fail($sformatf(
                     "%s phase %0d: hit strobed at %0d, pulse %0d to %0d, expected low by %0d",
                     label,
                     pulse.phase,
                     pulse.first_hit,
                     pulse.rise,
                     pulse.fall,
                     deadline
                     ));
            end
          end
        end else if (pulse.truncated && !pulse.ambiguous) begin
          errors++;
          if (errors <= 3)
            fail($sformatf(
                 "%s phase %0d: pulse %0d to %0d cut with no sample at the knee",
                 label,
                 pulse.phase,
                 pulse.rise,
                 pulse.fall
                 ));
        end
      end
      note($sformatf(
           "%s: %0d pulses, %0d had to be cut, %0d cut, %0d rule errors",
           label,
           env.mon.pulses.size(),
           must_cut,
           cut,
           errors
           ));
    endfunction

    task clear_counter(string name);
      regs.write(name, 0);
    endtask

    task read_counter(string name, output int value);
      bit [31:0] raw;
      regs.read(name, raw);
      value = int'(raw[15:0]);
    endtask

    // Regulated Vout inside the band around the reference
    task check_regulation(real vref, real band, int clocks, string when);
      real mean, vmin, vmax;
      bit [31:0] state, duty, status;
      int pulses;
      pulses = env.mon.total(env.mon.n_pulses);
      measure_vout(clocks, mean, vmin, vmax);
      note($sformatf(
           "%s: Vout mean %.4f V, min %.4f, max %.4f, target %.4f", when, mean, vmin, vmax, vref));
      if (!(mean > vref - band && mean < vref + band)) begin
        regs.read("STATE", state);
        regs.read("DUTY", duty);
        regs.read("STATUS", status);
        fail($sformatf(
             "%s: Vout mean %.4f V outside %.4f +- %.4f (STATE 0x%08h, DUTY 0x%04h, STATUS 0x%04h, %0d pulses in the window)",
             when,
             mean,
             vref,
             band,
             state,
             duty[15:0],
             status[15:0],
             env.mon.total(
                 env.mon.n_pulses
             ) - pulses
             ));
      end
    endtask
  endclass

  //--------------------------------------------------------------------------
  // Tests, one file per group
  //--------------------------------------------------------------------------

  `include "fg_tests_core.svh"
  `include "fg_tests_detect.svh"
  `include "fg_tests_loop.svh"
  `include "fg_tests_phase.svh"
  `include "fg_tests_char.svh"
  `include "fg_tests_range.svh"

  function automatic fg_test_base create_test(string name);
    fg_test_base test;
    test = create_core_test(name);
    if (test != null) return test;
    test = create_detect_test(name);
    if (test != null) return test;
    test = create_loop_test(name);
    if (test != null) return test;
    test = create_phase_test(name);
    if (test != null) return test;
    test = create_char_test(name);
    if (test != null) return test;
    test = create_range_test(name);
    if (test != null) return test;
    return null;
  endfunction
endpackage
