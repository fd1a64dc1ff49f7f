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

  // Current sense: every width spans the same range, -6.4 A at code zero to
  // about 44.8 A at full scale, as a board scales its ADC to the phase current.
  // That is 200 mA per LSB at 8 bits, 50 mA at 10 and 12.5 mA at 12.
  function automatic real isense_lsb(int sample_width);
    return 0.05 * real'(1 << 12) / real'(1 << (sample_width + 2));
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
  } fg_pulse_t;

  typedef struct {
    longint clock;
    bit     post_blank;
    longint rise;
    int     index;
  } fg_valid_t;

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
    bit saturated;
    longint first_hit;
    bit ambiguous;
    bit rose_since_start;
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
    bit keep_pulses;
    bit keep_starts;
    bit log_pulses;
    fg_pulse_t pulses[$];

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
      end
    endfunction

    // Position tag of a strobe, mirroring the sense tag rules
    function void tag(int p, longint now, real amps, real isat, output bit on,
                      output bit post_blank, output longint rise, output int index);
      fg_phase_track t = track[p];
      on = t.prev_hs;
      rise = t.rise;
      post_blank = on && (now - t.rise >= blank);
      index = -1;
      if (post_blank) begin
        index = t.post_blank;
        if (amps >= isat && t.knee_index < 0) t.knee_index = index;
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
        "BASE_BOUND": return ADDR_BASE_BOUND;
        "VREF_SCALE": return ADDR_VREF_SCALE;
        "VLOOP_CFG": return ADDR_VLOOP_CFG;
        "NL_GAIN": return ADDR_NL_GAIN;
        "DUTY_MAX": return ADDR_DUTY_MAX;
        "ADD_TH": return ADDR_ADD_TH;
        "DROP_TH": return ADDR_DROP_TH;
        "BALANCE": return ADDR_BALANCE;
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
    int base_bound = 'h100;
    int vref_scale = 'h400;
    bit coef_sel = 0;
    bit nl_en = 0;
    bit nl_use_b = 0;
    int nl_thresh = 64;
    int nl_gain = 0;
    int duty_max = 'hE000;
    int coef_a[6];
    int coef_b[6];
    int add_th = 'h1FFF;
    int drop_th = 0;
    int bal_gain = 0;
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
        "BASE_BOUND": return 32'(base_bound & 'hFFFF);
        "VREF_SCALE": return 32'(vref_scale);
        "VLOOP_CFG":
        return 32'((nl_thresh << 8) | (int'(nl_use_b) << 2) | (int'(nl_en) << 1) | int'(coef_sel));
        "NL_GAIN": return 32'(nl_gain);
        "DUTY_MAX": return 32'(duty_max);
        "ADD_TH": return 32'(add_th & 'h3FFF);
        "DROP_TH": return 32'(drop_th & 'h3FFF);
        "BALANCE": return 32'((trim_max << 16) | (avg_shift << 8) | bal_gain);
        "PHASE_TIMING": return 32'((shed_count << 8) | dwell);
        "VREF_TARGET": return 32'(vref_target);
        "SLEW": return 32'((dvfs_interval << 16) | ss_interval);
        "VPROT": return 32'((vdeb << 16) | (uvp_th << 8) | ovp_th);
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

    // Default rail: six-phase style settings for the given Vin, Vout and period
    function void rail_defaults(real vin, real vout, int period, real l0, string coef_set);
      int coef[6];
      cfg.period = period;
      cfg.phase_en = (1 << num_phases) - 1;
      cfg.vref_scale = vref_scale_code();
      cfg.vref_target = dac_code(vout);
      // The loop follows a ramp with a lag of about 3 mV per (mV/us), so the
      // ramps stay near 5 mV/us to keep the lag inside the UVP threshold.
      cfg.ss_interval = 48;
      cfg.dvfs_interval = 48;
      cfg.ocp_limit = cur_max(sample_width);
      cfg.add_th = cur_max(sample_width);
      cfg.max_on = period;
      for (int p = 0; p < num_phases; p++) begin
        cfg.offset[p] = isense_zero_code(sample_width);
        cfg.inv_l[p] = inv_l_code(l0, sample_width);
        cfg.knee_init[p] = cur_max(sample_width);
      end
      if (!load_coef(coef_set, coef)) fail({"no coefficient set ", coef_set});
      for (int k = 0; k < 6; k++) begin
        cfg.coef_a[k] = coef[k];
        cfg.coef_b[k] = coef[k];
      end

      env.plant.vin_nominal = vin;
      env.plant.vin = vin;
      for (int p = 0; p < 8; p++) env.plant.l0[p] = l0;
      env.mon.blank = cfg.blank;
      env.mon.dt_lh_min = cfg.dt_lh;
      env.mon.dt_hl_min = cfg.dt_hl;
      env.adc.latency = cfg.adc_lat;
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
      foreach (names[k]) regs.write(names[k], cfg.word(names[k]));
      for (int k = 0; k < 6; k++) begin
        regs.write_addr(ADDR_COEF_A + 12'(4 * k), 32'(cfg.coef_a[k]) & 32'h00FF_FFFF);
        regs.write_addr(ADDR_COEF_B + 12'(4 * k), 32'(cfg.coef_b[k]) & 32'h00FF_FFFF);
      end
      for (int p = 0; p < num_phases; p++) begin
        regs.write_phase(p, PH_GAIN, 32'(cfg.gain[p]));
        regs.write_phase(p, PH_OFFSET, 32'(cfg.offset[p]) & 32'h1FFF);
        regs.write_phase(p, PH_INV_L, 32'(cfg.inv_l[p]));
        regs.write_phase(p, PH_KNEE_INIT, 32'(cfg.knee_init[p]) & 32'h3FFF);
      end
    endtask

    // Program, commit and keep the monitors in step with the new timing
    task apply_settings();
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

    // Every pulse with a sure peak hit that can still land in the pulse must be
    // cut by it, and nothing else may cut a pulse
    function void check_peak_rule(int adc_lat, string label, output int must_cut, output int cut);
      int errors = 0;
      must_cut = 0;
      cut = 0;
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        int ton = env.mon.expected_width[pulse.phase];
        longint deadline;
        if (pulse.truncated) cut++;
        if (pulse.first_hit >= 0) begin
          deadline = pulse.first_hit + adc_lat + TRUNC_LAT;
          if (deadline < pulse.rise + ton) begin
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
  // Tests
  //--------------------------------------------------------------------------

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

  // Truncation latency on every phase at 300 kHz, 1 MHz and 4 MHz. The loop is
  // pinned at DUTY_MAX so MAX_ON sets every on-time, and a shorter pulse is a
  // truncation.
  class fg_test_latency extends fg_test_base;
    real vin = 5.0;
    int min_measured = 5;

    function new(string name = "latency");
      super.new(name);
      budget_clocks = 1200000;
    endfunction

    function void place_knee(int p, bit peak_mode, real amps);
      if (peak_mode) cfg.knee_init[p] = current_code(amps, sample_width);
      else env.plant.isat_nominal[p] = amps;
    endfunction

    // Each phase gets its own knee inside its own current ramp, so every phase
    // cuts part of its pulses whatever the current sharing is
    task run_leg(string label, int period, int max_on, int blank, int adc_lat, bit peak_mode,
                 int settle_clocks, int measure_clocks);
      bit [31:0] raw;
      int counted[8];
      real mean, vmin, vmax;
      real valley[8], span[8], fraction[8];

      cfg.period  = period;
      cfg.max_on  = max_on;
      cfg.blank   = blank;
      cfg.adc_lat = adc_lat;
      for (int p = 0; p < num_phases; p++) begin
        env.mon.expected_width[p] = 0;
        env.plant.isat_nominal[p] = 100.0;
        cfg.knee_init[p] = cur_max(sample_width);
      end
      if (peak_mode) begin
        // A zero baseline keeps the pre-check quiet, so the on-time samples do the cutting
        cfg.base_bound = 0;
        for (int p = 0; p < num_phases; p++) cfg.inv_l[p] = 0;
      end
      apply_settings();
      wait_clocks(settle_clocks / 2);
      measure_vout(settle_clocks / 2, mean, vmin, vmax);
      for (int p = 0; p < num_phases; p++) begin
        valley[p] = env.il_min[p];
        span[p] = env.il_max[p] - env.il_min[p];
        fraction[p] = peak_mode ? 0.55 : 0.7;
        place_knee(p, peak_mode, valley[p] + fraction[p] * span[p]);
        note($sformatf(
             "%s phase %0d: %.2f to %.2f A, knee %.2f A",
             label,
             p,
             valley[p],
             env.il_max[p],
             valley[p] + fraction[p] * span[p]
             ));
      end
      if (peak_mode) begin
        apply_settings();
        for (int p = 0; p < num_phases; p++) begin
          real lsb = isense_lsb(sample_width);
          env.mon.peak_hi[p] = (real'(cfg.knee_init[p]) - 0.5 + 0.01) * lsb;
          env.mon.peak_lo[p] = (real'(cfg.knee_init[p]) - 0.5 - 0.01) * lsb;
        end
      end
      wait_clocks(settle_clocks / 4);

      // Nudge each knee until the phase cuts a fair share of its pulses
      for (int round = 0; round < 10; round++) begin
        bit settled = 1;
        // The phase currents drift with the L/R time constant, so a phase that
        // stopped cutting gets a knee placed in its present, uncut ramp
        for (int p = 0; p < num_phases; p++) env.mon.expected_width[p] = max_on;
        env.mon.clear_counts();
        measure_vout(12 * period, mean, vmin, vmax);
        for (int p = 0; p < num_phases; p++) begin
          real share = real'(env.mon.n_truncated[p]) / real'(env.mon.n_pulses[p] + 1);
          if (share < 0.2) begin
            settled = 0;
            valley[p] = env.il_min[p];
            span[p] = env.il_max[p] - env.il_min[p];
            fraction[p] = (fraction[p] > 0.3) ? fraction[p] - 0.1 : 0.3;
            place_knee(p, peak_mode, valley[p] + fraction[p] * span[p]);
          end else if (share > 0.95 && fraction[p] < 0.9) begin
            settled = 0;
            fraction[p] += 0.08;
            place_knee(p, peak_mode, valley[p] + fraction[p] * span[p]);
          end
        end
        if (settled) break;
        if (peak_mode) begin
          apply_settings();
          for (int p = 0; p < num_phases; p++) begin
            real lsb = isense_lsb(sample_width);
            env.mon.peak_hi[p] = (real'(cfg.knee_init[p]) - 0.5 + 0.01) * lsb;
            env.mon.peak_lo[p] = (real'(cfg.knee_init[p]) - 0.5 - 0.01) * lsb;
          end
        end
      end
      note($sformatf("%s: Vout %.3f V, load %.1f A", label, env.plant.vout, env.plant.load_current()
           ));

      for (int p = 0; p < num_phases; p++) begin
        regs.write_phase(p, PH_COUNT, 0);
        env.mon.expected_width[p] = max_on;
      end
      env.mon.clear_counts();

      // A write clears COUNT; an event in the clearing clock may leave one
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        check(raw[15:0] <= 2, $sformatf(
              "%s phase %0d: COUNT %0d after the clearing write", label, p, raw[15:0]));
      end
      wait_clocks(measure_clocks);
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        counted[p] = int'(raw[15:0]);
      end

      for (int p = 0; p < num_phases; p++) begin
        int seen = env.mon.n_truncated[p] + env.mon.n_cancelled[p];
        note($sformatf(
             "%s phase %0d: %0d pulses, %0d truncated (%0d measured, worst %0d clocks, %0d other), %0d cancelled, %0d ties, COUNT %0d",
             label,
             p,
             env.mon.n_pulses[p],
             env.mon.n_truncated[p],
             env.mon.n_measured[p],
             env.mon.worst_latency[p],
             env.mon.n_other_cut[p],
             env.mon.n_cancelled[p],
             env.mon.n_tie[p],
             counted[p]
             ));
        check(env.mon.n_measured[p] >= min_measured, $sformatf(
              "%s phase %0d: only %0d truncations measured", label, p, env.mon.n_measured[p]));
        // Without a detection model the slope mode ties cannot be told apart, so
        // there COUNT may only exceed the pulses seen cut
        if (peak_mode)
          check(counted[p] >= seen - 1 && counted[p] <= seen + env.mon.n_tie[p] + 1, $sformatf(
                "%s phase %0d: COUNT %0d, %0d truncated pulses seen (%0d ties)",
                label,
                p,
                counted[p],
                seen,
                env.mon.n_tie[p]
                ));
        else
          check(counted[p] >= seen - 1, $sformatf(
                "%s phase %0d: COUNT %0d, %0d truncated pulses seen", label, p, counted[p], seen));
      end
      check(env.mon.latency_violations == 0, $sformatf(
            "%s: %0d truncations slower than %0d clocks, first: %s",
            label,
            env.mon.latency_violations,
            LATENCY_LIMIT,
            env.mon.first_violation
            ));
      env.mon.latency_violations = 0;
    endtask

    task body();
      bit ok;
      max_hold_rail(vin, 1.0, 1500, 270, 220e-9);
      env.plant.gload = 40.0;
      reset_dut();
      apply_settings();
      start_up(1.0, 0.0, 80000, ok);
      if (!ok) return;

      run_leg("300 kHz", 1500, 270, 12, 4, 0, 60000, 90000);
      run_leg("1 MHz", 450, 81, 12, 4, 0, 40000, 40000);
      run_leg("4 MHz", 112, 20, 4, 1, 1, 20000, 30000);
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

  // Knee inside the blanking window: the peak backstop cuts at the first
  // post-blanking sample. The ratio is set out of reach so only the peak test acts.
  class fg_test_blank_knee extends fg_test_base;
    function new(string name = "blank_knee");
      super.new(name);
      budget_clocks = 160000;
    endfunction

    task body();
      bit ok;
      int must_cut, cut;
      int  knee_code;
      int  in_blank = 0;
      int  bad = 0;
      real isat = 8.0;
      // A knee inside blanking cuts the pulse near BLANK + 9 clocks, which
      // holds Vout near 0.6 V. The resistive load is sized so that this
      // operating point puts the valley current inside the blanking ramp.
      max_hold_rail(5.0, 0.95, 450, 81, 220e-9);
      cfg.blank = 43;
      cfg.ratio = 'hFF;
      cfg.peak_backstop = 1;
      knee_code = current_code(isat, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = isat;
      end
      env.plant.gload = real'(num_phases) * (isat + 0.3) / 0.6;
      set_peak_bands(knee_code);
      reset_dut();
      apply_settings();
      start_up(0.95, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(10000);

      for (int p = 0; p < num_phases; p++) env.mon.expected_width[p] = 81;
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();

      // Sweep the load so the valley current passes through the knee
      for (int k = 0; k < 40; k++) begin
        env.plant.iload = real'(num_phases) * isat * 0.1 * urand();
        wait_clocks(1500);
      end
      check_peak_rule(cfg.adc_lat, "blank knee", must_cut, cut);
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        if (pulse.knee_index != 0 || pulse.rise_current >= isat) continue;
        in_blank++;
        if (!pulse.truncated || pulse.confirm_index != 0) begin
          bad++;
          if (bad <= 3)
            fail($sformatf(
                 "phase %0d knee in blanking, pulse %0d to %0d not cut at sample 0",
                 pulse.phase,
                 pulse.rise,
                 pulse.fall
                 ));
        end
      end
      note($sformatf("%0d pulses had the knee inside blanking", in_blank));
      check(in_blank >= 20, $sformatf("only %0d pulses had the knee inside blanking", in_blank));
      check(env.mon.latency_violations == 0, env.mon.first_violation);
    endtask
  endclass

  // Saturation with the on-time at MIN_ON: truncation overrides MIN_ON
  class fg_test_sat_min_on extends fg_test_base;
    function new(string name = "sat_min_on");
      super.new(name);
      budget_clocks = 150000;
    endfunction

    task body();
      bit ok;
      int must_cut, cut;
      int  knee_code;
      int  short_pulses = 0;
      real isat = 6.0;
      max_hold_rail(12.0, 0.9, 450, 24, 150e-9);
      cfg.min_on = 24;
      cfg.blank = 4;
      cfg.adc_lat = 1;
      cfg.base_bound = 0;
      knee_code = current_code(isat, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        cfg.inv_l[p] = 0;
        env.plant.isat_nominal[p] = isat;
      end
      env.plant.gload = real'(num_phases) * isat / 0.6;
      set_peak_bands(knee_code);
      reset_dut();
      apply_settings();
      start_up(0.9, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(10000);

      for (int p = 0; p < num_phases; p++) env.mon.expected_width[p] = 24;
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      wait_clocks(40000);
      check_peak_rule(cfg.adc_lat, "min on-time", must_cut, cut);
      foreach (env.mon.pulses[k]) if (env.mon.pulses[k].width < 24) short_pulses++;
      note($sformatf(
           "%0d pulses shorter than MIN_ON, %0d cancelled",
           short_pulses,
           env.mon.total(
               env.mon.n_cancelled
           )
           ));
      check(short_pulses + env.mon.total(env.mon.n_cancelled) >= 20,
            "saturation never cut a MIN_ON pulse");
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
      real mean, vmin, vmax;
      max_hold_rail(5.0, 1.1, 450, 81, 220e-9);
      env.plant.gload   = real'(num_phases) * isat / 0.85;
      env.adc.noise_lsb = 1;
      reset_dut();
      apply_settings();
      start_up(1.1, 0.0, 60000, ok);
      if (!ok) return;

      // Knee at 60% of every phase's own ramp
      wait_clocks(6000);
      measure_vout(4000, mean, vmin, vmax);
      for (int p = 0; p < num_phases; p++)
        env.plant.isat_nominal[p] = env.il_min[p] + 0.6 * (env.il_max[p] - env.il_min[p]);
      wait_clocks(4000);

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

  // DVFS ramp 0.55 V to 0.9 V at 5 V and 12 V in: the baseline follows, no truncation
  class fg_test_dvfs_ramp extends fg_test_base;
    function new(string name = "dvfs_ramp");
      super.new(name);
      budget_clocks = 300000;
    endfunction

    task ramp_at(real vin, string coef_set);
      bit ok;
      bit [31:0] raw;
      rail_defaults(vin, 0.55, 450, 150e-9, coef_set);
      env.plant.iload   = 12.0;
      env.adc.noise_lsb = 1;
      reset_dut();
      apply_settings();
      start_up(0.55, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(20000);
      for (int p = 0; p < num_phases; p++) regs.write_phase(p, PH_COUNT, 0);
      regs.write("STATUS", 32'hFFFF);

      cfg.vref_target = dac_code(0.9);
      regs.write("VREF_TARGET", cfg.vref_target);
      regs.commit();
      wait_clocks(40000);
      check_regulation(0.9, 0.010, 10000, $sformatf("%.0f V in after the ramp", vin));
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        check(raw[15:0] == 0, $sformatf(
              "%.0f V in: phase %0d truncated %0d cycles in the ramp", vin, p, raw[15:0]));
      end
      read_status(raw);
      check(!raw[ST_TRUNC], $sformatf("%.0f V in: STATUS.TRUNC set", vin));
      check_no_faults($sformatf("%.0f V in", vin));
    endtask

    task body();
      ramp_at(5.0, "vin5");
      ramp_at(12.0, "vin12");
    endtask
  endclass

  // Frequency change by commit in both directions while the detector is cutting.
  // A load step just before each commit makes the phases saturate, so requests
  // are in flight when the new period activates.
  class fg_test_freq_change extends fg_test_base;
    real base_load = 24.0;

    function new(string name = "freq_change");
      super.new(name);
      budget_clocks = 300000;
    endfunction

    task watch(int clocks, string label);
      real mean, vmin, vmax;
      measure_vout(clocks, mean, vmin, vmax);
      note($sformatf("%s: Vout %.4f to %.4f, mean %.4f", label, vmin, vmax, mean));
      check(vmin > 0.75 - 0.128 && vmax < 0.75 + 0.128, $sformatf(
            "%s: Vout %.4f to %.4f left the OVP/UVP thresholds", label, vmin, vmax));
    endtask

    // Load step, truncations seen, then the commit and the load back
    task change(int period, int blank, int adc_lat, int knee_code, real step, string label);
      bit [31:0] raw;
      int truncations = 0;
      for (int p = 0; p < num_phases; p++) regs.write_phase(p, PH_COUNT, 0);
      env.plant.iload = base_load + step;
      watch(3000, {label, ", load step"});
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        truncations += int'(raw[15:0]);
      end
      note($sformatf("%s: %0d truncations before the commit", label, truncations));
      check(truncations > 0, {label, ": no truncation pending at the commit"});

      cfg.period  = period;
      cfg.blank   = blank;
      cfg.adc_lat = adc_lat;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = knee_code;
      apply_settings();
      env.plant.iload = base_load;
      watch(30000, {label, ", after the commit"});
    endtask

    task body();
      bit ok;
      // Short dead times: at 4 MHz each clock of dead time costs 0.6% of duty
      rail_defaults(12.0, 0.75, 1500, 150e-9, "vin12");
      cfg.max_on = 112;
      cfg.dt_lh  = 4;
      cfg.dt_hl  = 4;
      for (int p = 0; p < num_phases; p++) env.plant.isat_nominal[p] = 10.0;
      env.plant.iload = base_load;
      reset_dut();
      apply_settings();
      start_up(0.75, 0.3, 80000, ok);
      if (!ok) return;
      watch(20000, "300 kHz");

      // 300 kHz to 4 MHz while the slope detector cuts the stepped load
      change(112, 4, 1, cur_max(sample_width), 12.0, "to 4 MHz");
      check_regulation(0.75, 0.010, 10000, "4 MHz");

      // A 10 A peak limit at 4 MHz, then back while it cuts the stepped load
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = current_code(10.0, sample_width);
        regs.write_phase(p, PH_KNEE_INIT, 32'(cfg.knee_init[p]));
      end
      regs.commit();
      watch(20000, "4 MHz with a 10 A peak limit");
      change(1500, 12, 4, cur_max(sample_width), 40.0, "to 300 kHz");
      check_no_faults("end of run");
    endtask
  endclass

  // 4 MHz at 12 V with ADC latency 1 and 31: peak mode and CNT_LATE
  class fg_test_adc_lat_4mhz extends fg_test_base;
    function new(string name = "adc_lat_4mhz");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task leg(int adc_lat);
      int late, expected = 0, ambiguous = 0, must_cut, cut;
      cfg.adc_lat = adc_lat;
      apply_settings();
      wait_clocks(5000);
      clear_counter("CNT_LATE");
      env.mon.keep_pulses = 1;
      env.mon.pulses.delete();
      wait_clocks(20000);
      read_counter("CNT_LATE", late);
      env.mon.keep_pulses = 0;
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        if (pulse.ambiguous) ambiguous++;
        else if (pulse.first_hit >= 0 && !pulse.truncated) expected++;
      end
      check_peak_rule(adc_lat, $sformatf("ADC_LAT %0d", adc_lat), must_cut, cut);
      note($sformatf(
           "ADC_LAT %0d: CNT_LATE %0d, %0d late hits expected, %0d ambiguous",
           adc_lat,
           late,
           expected,
           ambiguous
           ));
      check(late >= expected - 2 && late <= expected + ambiguous + 2, $sformatf(
            "ADC_LAT %0d: CNT_LATE %0d, expected %0d (+%0d ambiguous)",
            adc_lat,
            late,
            expected,
            ambiguous
            ));
      check(expected > 20, $sformatf("ADC_LAT %0d: only %0d late hits", adc_lat, expected));
    endtask

    task body();
      bit  ok;
      int  knee_code;
      real isat = 5.0;
      max_hold_rail(12.0, 0.75, 112, 7, 150e-9);
      cfg.blank = 0;
      cfg.base_bound = 0;
      knee_code = current_code(isat, sample_width);
      for (int p = 0; p < num_phases; p++) begin
        cfg.knee_init[p] = knee_code;
        cfg.inv_l[p] = 0;
        env.plant.isat_nominal[p] = isat;
        env.mon.expected_width[p] = 7;
      end
      env.plant.gload = real'(num_phases) * isat / 0.65;
      set_peak_bands(knee_code);
      reset_dut();
      apply_settings();
      start_up(0.75, 0.0, 60000, ok);
      if (!ok) return;
      leg(1);
      leg(31);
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
      longint stop;
      max_hold_rail(5.0, 1.1, 450, 81, 220e-9);
      cfg.phase_en = 'h3;
      cfg.peak_backstop = 1;
      cfg.retry_max = 0;
      knee_code = current_code(isat, sample_width);
      for (int p = 0; p < 2; p++) begin
        cfg.knee_init[p] = knee_code;
        env.plant.isat_nominal[p] = isat;
      end
      env.plant.gload = 17.0;
      reset_dut();
      apply_settings();
      start_up(1.1, 0.0, 60000, ok);
      if (!ok) return;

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
        note("needs two phases or more");
        return;
      end
      max_hold_rail(5.0, 1.1, 450, 81, 220e-9);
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

  // Current balance with inductors and power stages spread +-20%: every phase
  // within 5% of the mean, 200 switching cycles after a step to 40% load
  class fg_test_balance extends fg_test_base;
    function new(string name = "balance");
      super.new(name);
      budget_clocks = 330000;
    endfunction

    // Largest deviation from the mean of the phase means, as a fraction
    function real spread_of(output real mean);
      real worst = 0.0;
      mean = 0.0;
      for (int p = 0; p < num_phases; p++) mean += env.phase_mean(p);
      mean /= real'(num_phases);
      for (int p = 0; p < num_phases; p++) begin
        real deviation = (env.phase_mean(p) - mean) / mean;
        if (deviation < 0.0) deviation = -deviation;
        if (deviation > worst) worst = deviation;
      end
      return worst;
    endfunction

    task body();
      bit ok;
      real mean, vmin, vmax, total, worst;
      real   avg_tolerance;
      string text;
      // Two sense LSBs for the floor of the readout and the sampled ripple
      avg_tolerance = 2.0 * isense_lsb(sample_width) + 0.05;
      if (num_phases < 2) begin
        note("needs two phases or more");
        return;
      end
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      env.plant.spread(0.2, 1);
      env.plant.iload = 0.1 * 10.0 * real'(num_phases);
      reset_dut();
      apply_settings();
      start_up(0.75, 0.3, 100000, ok);
      if (!ok) return;

      // Without balancing the spread shows
      env.plant.iload = 0.4 * 10.0 * real'(num_phases);
      wait_clocks(60000);
      measure_vout(18000, mean, vmin, vmax);
      worst = spread_of(total);
      note($sformatf("balance off: worst phase %.1f%% from the mean of %.2f A", 100.0 * worst, total
           ));

      // Balance on, then a step from 10% to 40% load. The phase averages are
      // taken over whole cycles, so a short average (2^2 cycles) carries no ripple.
      cfg.bal_en = 1;
      cfg.bal_gain = 32;
      cfg.avg_shift = 2;
      cfg.trim_max = 1023;
      void'($value$plusargs("BAL_GAIN=%d", cfg.bal_gain));
      void'($value$plusargs("AVG_SHIFT=%d", cfg.avg_shift));
      apply_settings();
      env.avg_shift   = cfg.avg_shift;
      env.plant.iload = 0.1 * 10.0 * real'(num_phases);
      wait_clocks(40000);
      env.plant.iload = 0.4 * 10.0 * real'(num_phases);
      wait_clocks(200 * 450);
      measure_vout(40 * 450, mean, vmin, vmax);
      worst = spread_of(total);
      text  = "";
      for (int p = 0; p < num_phases; p++) text = {text, $sformatf(" %.3f", env.phase_mean(p))};
      note($sformatf(
           "balance on, 200 cycles after the step: phase means%s A, worst %.1f%%",
           text,
           100.0 * worst
           ));
      // The AVG field against the plant's own cycle means, averaged alike
      for (int p = 0; p < num_phases; p++) begin
        bit [31:0] raw;
        real reading, truth;
        regs.read_phase(p, PH_AVG_TRIM, raw);
        truth   = env.cycle_average[p];
        reading = real'($signed(raw[13:0])) * isense_lsb(sample_width);
        note($sformatf(
             "phase %0d: plant mean %.3f A, cycle average %.3f A, AVG %.3f A, trim %0d",
             p,
             env.phase_mean(
                 p
             ),
             truth,
             reading,
             $signed(
                 raw[27:16]
             )
             ));
        check(reading - truth <= avg_tolerance && truth - reading <= avg_tolerance, $sformatf(
              "phase %0d AVG reads %.3f A, plant cycle average %.3f A", p, reading, truth));
      end
      check(worst <= 0.05, $sformatf("phase current %.1f%% from the mean, limit 5%%", 100.0 * worst
            ));
      check_no_faults("end of run");
    endtask
  endclass

  // Detection rate and false truncations with +-2 LSB sense noise. Saturating
  // segments place a random knee in every phase; clean segments keep the knee
  // out of reach and give the cycles for the false-truncation bound. A
  // saturating cycle counts when its knee sample has at least two post-blanking
  // samples before it and two useful samples after it, and it is detected when
  // the confirming sample is the knee sample or one of the two after it.
  // Detector settings and segment counts come per build from the test list.
  class fg_test_detection extends fg_test_base;
    int segments = 8;
    int clean_segments = 10;
    int segment_clocks = 50000;
    int eligible;
    int detected;
    int clean;
    int false_cuts;
    int false_prechecks;
    int late_or_missed;

    function new(string name = "detection");
      super.new(name);
      void'($value$plusargs("SEGMENTS=%d", segments));
      void'($value$plusargs("CLEAN_SEGMENTS=%d", clean_segments));
      budget_clocks = 120000 + longint'(segments + clean_segments) * segment_clocks;
    endfunction

    function void score();
      foreach (env.mon.pulses[k]) begin
        fg_pulse_t pulse = env.mon.pulses[k];
        bit before_knee = pulse.truncated &&
            (pulse.knee_index < 0 || (pulse.confirm_in_pulse && pulse.confirm_index < pulse.knee_index));
        if (pulse.knee_index < 0 || before_knee) begin
          clean++;
          if (pulse.truncated) begin
            false_cuts++;
            if (pulse.cut == CUT_PRECHECK) false_prechecks++;
            if (false_cuts <= 5)
              note($sformatf(
                   "cut without a knee: %s request, phase %0d rise %0d fall %0d width %0d, knee sample %0d, confirm %0d, %0d post-blanking samples, peak %.2f A",
                   pulse.cut.name(),
                   pulse.phase,
                   pulse.rise,
                   pulse.fall,
                   pulse.width,
                   pulse.knee_index,
                   pulse.confirm_index,
                   pulse.post_blank,
                   pulse.peak
                   ));
          end
          continue;
        end
        if (pulse.knee_index < 2 || pulse.knee_index + 2 >= pulse.useful) continue;
        eligible++;
        if (pulse.truncated && pulse.confirm_in_pulse && pulse.confirm_index <= pulse.knee_index + 2)
          detected++;
        else late_or_missed++;
      end
      env.mon.pulses.delete();
    endfunction

    task run_segment(bit saturating);
      real mean, vmin, vmax;

      // New load, then a knee inside the measured ripple or none at all
      for (int p = 0; p < num_phases; p++) begin
        env.plant.isat_nominal[p] = 100.0;
        env.mon.expected_width[p] = 0;
      end
      env.mon.keep_pulses = 0;
      env.plant.gload = real'(num_phases) * (2.0 + 3.0 * urand()) / 0.9;
      wait_clocks(4000);
      measure_vout(4000, mean, vmin, vmax);
      for (int p = 0; p < num_phases; p++) begin
        if (saturating) begin
          env.plant.isat_nominal[p] = env.il_min[p] + (0.3 + 0.5 * urand()) *
              (env.il_max[p] - env.il_min[p]);
          env.plant.sat_ratio[p] = 1.6 + 0.9 * urand();
        end
        env.mon.expected_width[p] = cfg.max_on;
      end
      env.mon.pulses.delete();
      env.mon.keep_pulses = 1;
      wait_clocks(segment_clocks - 8000);
      score();
    endtask

    task body();
      bit  ok;
      real vin;
      real rate, false_rate;
      int least_saturating, least_clean;

      vin = 7.0 + 5.0 * urand();
      max_hold_rail(vin, 1.1, 450, round_real(450.0 / vin), 150e-9);
      cfg.blank = 8;
      cfg.ratio = 'h13;
      cfg.curv_min = 'h04;
      cfg.persist = 1;
      void'($value$plusargs("RATIO=%h", cfg.ratio));
      void'($value$plusargs("CURV_MIN=%h", cfg.curv_min));
      void'($value$plusargs("PERSIST=%d", cfg.persist));
      void'($value$plusargs("BASE_SHIFT=%d", cfg.base_shift));
      void'($value$plusargs("BASE_BOUND=%h", cfg.base_bound));
      env.adc.noise_lsb = 2;
      env.plant.gload = real'(num_phases) * 5.0 / 0.9;
      env.plant.vin_drift_amp = 0.2;
      note($sformatf(
           "Vin %.2f V, MAX_ON %0d, RATIO 0x%02h, CURV_MIN 0x%02h, PERSIST %0d, BASE_SHIFT %0d, BASE_BOUND 0x%04h, %0d saturating and %0d clean segments",
           vin,
           cfg.max_on,
           cfg.ratio,
           cfg.curv_min,
           cfg.persist,
           cfg.base_shift,
           cfg.base_bound,
           segments,
           clean_segments
           ));
      reset_dut();
      apply_settings();
      start_up(1.1, 0.0, 80000, ok);
      if (!ok) return;
      env.mon.clear_counts();

      // Clean and saturating segments interleaved, so both see the same Vin drift
      for (int segment = 0; segment < segments + clean_segments; segment++)
        run_segment((segment * segments) % (segments + clean_segments) < segments);

      rate = (eligible > 0) ? real'(detected) / real'(eligible) : 0.0;
      false_rate = (clean > 0) ? real'(false_cuts) / real'(clean) : 1.0;
      note($sformatf(
           "%0d saturating cycles, %0d detected within 2 samples (%.2f%%), %0d late or missed",
           eligible,
           detected,
           100.0 * rate,
           late_or_missed
           ));
      note($sformatf(
           "%0d unsaturated cycles, %0d cut (%.3f%%), %0d of them by a pre-check",
           clean,
           false_cuts,
           100.0 * false_rate,
           false_prechecks
           ));
      note($sformatf(
           "requests: %0d slope and %0d peak cuts (worst latency %0d and %0d clocks), %0d pre-check cuts, %0d pre-check and %0d other cancellations, %0d pulses shortened by the loop alone",
           env.mon.total(
               env.mon.n_slope
           ),
           env.mon.total(
               env.mon.n_peak
           ),
           env.mon.worst_slope_latency,
           env.mon.worst_peak_latency,
           env.mon.total(
               env.mon.n_precheck_cut
           ),
           env.mon.total(
               env.mon.n_precheck_cancel
           ),
           env.mon.total(
               env.mon.n_request_cancel
           ),
           env.mon.total(
               env.mon.n_other_cut
           )
           ));
      check(env.mon.total_latency_measured() > 0, "no truncation latency measured");
      check(env.mon.latency_violations == 0, $sformatf(
            "%0d truncations slower than %0d clocks, first: %s",
            env.mon.latency_violations,
            LATENCY_LIMIT,
            env.mon.first_violation
            ));
      check(env.mon.total(env.mon.n_unmatched) == 0, $sformatf(
            "%0d truncation records matched no pulse", env.mon.total(env.mon.n_unmatched)));
      least_saturating = (num_phases >= 4) ? 500 : 100 * num_phases;
      least_clean = 1000 * num_phases < 3000 ? 1000 * num_phases : 3000;
      check(eligible >= least_saturating, $sformatf("only %0d saturating cycles", eligible));
      check(rate >= 0.98, $sformatf("detection within 2 samples %.2f%%, target 98%%", 100.0 * rate
            ));
      check(clean >= least_clean, $sformatf("only %0d unsaturated cycles", clean));
      check(false_rate <= 0.001, $sformatf(
            "false truncations %.3f%%, limit 0.1%%", 100.0 * false_rate));
    endtask
  endclass

  // A shed and a drop meeting in one frame evaluation. Phase 2 is cut every
  // cycle and sheds after SHED_COUNT reports while the mean sits below DROP_TH,
  // so the highest phase is due for a drop. A sweep of DWELL moves the drop
  // across the shed frame. With MIN_PHASES one below the build, a drop in the
  // same frame as the shed, or after it, must be cancelled.
  class fg_test_shed_drop_same_frame extends fg_test_base;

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

    task trial(int dwell);
      bit ok;
      bit [31:0] raw;
      int shed_phase = 2;
      int last = num_phases - 1;
      int knee_code = current_code(3.0, sample_width);
      bit [7:0] all = 8'((1 << num_phases) - 1);
      longint last_start_shed, last_start_drop;
      bit drop_stopped;

      max_hold_rail(5.0, 1.1, 450, 81, 220e-9);
      cfg.peak_backstop = 1;
      cfg.knee_init[shed_phase] = knee_code;
      env.plant.isat_nominal[shed_phase] = 3.0;
      env.plant.gload = real'(num_phases) * 6.0 / 0.85;
      reset_dut();
      apply_settings();
      start_up(1.1, 0.0, 60000, ok);
      if (!ok) return;
      wait_clocks(3000);

      cfg.auto_phase = 1;
      cfg.min_phases = num_phases - 1;
      cfg.drop_th = cur_max(sample_width);
      cfg.dwell = dwell;
      cfg.shed_count = 4;
      env.mon.keep_starts = 1;
      for (int p = 0; p < num_phases; p++) env.mon.track[p].starts.delete();
      apply_settings();
      wait_clocks(24 * 450);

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
        note("needs three phases or more");
        return;
      end
      for (int dwell = 2; dwell <= 6; dwell++) trial(dwell);
    endtask
  endclass

  // Frequency change by commit in both directions while a detection is
  // pending, at loads that the saturation-limited phases can carry. Both
  // directions keep Vout inside the OVP and UVP thresholds. The 4 MHz stage
  // also forces one pre-check cancellation on phase 0 and logs how far the
  // duty command moves after it.
  class fg_test_freq_change_pending extends fg_test_base;
    real vref = 0.75;
    real base_load = 12.0;
    real run_min = 1.0e9;
    real run_max = -1.0e9;

    function new(string name = "freq_change_pending");
      super.new(name);
      budget_clocks = 200000;
    endfunction

    task watch(int clocks, string label);
      real mean, vmin, vmax;
      measure_vout(clocks, mean, vmin, vmax);
      if (vmin < run_min) run_min = vmin;
      if (vmax > run_max) run_max = vmax;
      note($sformatf("%s: Vout %.4f to %.4f, mean %.4f", label, vmin, vmax, mean));
      check(vmin > vref - 0.128 && vmax < vref + 0.128, $sformatf(
            "%s: Vout %.4f to %.4f left the OVP/UVP thresholds", label, vmin, vmax));
    endtask

    task clear_counts();
      for (int p = 0; p < num_phases; p++) regs.write_phase(p, PH_COUNT, 32'h0000_00FF);
    endtask

    task read_truncations(output int total);
      bit [31:0] raw;
      total = 0;
      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        total += int'(raw[15:0]);
      end
    endtask

    // COMMIT write with the load changed in the same clock, then the activation
    task commit_with_load(real load);
      bit [31:0] value;
      int waited = 0;
      regs.write("COMMIT", 1);
      env.plant.iload = load;
      env.clear_window();
      do begin
        regs.read("COMMIT", value);
        waited += 3;
      end while (value[0] && waited < 4000);
      check(!value[0], "commit still in flight at its timeout");
      if (env.win_min < run_min) run_min = env.win_min;
      if (env.win_max > run_max) run_max = env.win_max;
      check(env.win_min > vref - 0.128 && env.win_max < vref + 0.128, $sformatf(
            "Vout %.4f to %.4f around the activation", env.win_min, env.win_max));
      sync_models();
    endtask

    task read_duty_trace(int clocks, ref real trace[$]);
      bit [31:0] raw;
      longint stop = env.clock + clocks;
      while (env.clock < stop) begin
        regs.read("DUTY", raw);
        trace.push_back(real'(raw[15:0]) / 65536.0);
      end
    endtask

    // One off-time sample of phase 0 forced far above the knee, so the
    // pre-check of the next start cancels that pulse
    task precheck_cancel();
      real trace_before[$], trace_after[$];
      real mean = 0.0, low = 1.0, high = 0.0, after_low = 1.0;
      longint start;
      bit [31:0] raw;
      int cut0 = 0, cut_other = 0;

      env.mon.keep_starts = 1;
      env.mon.track[0].starts.delete();
      wait_clocks(3 * cfg.period);
      clear_counts();
      read_duty_trace(400, trace_before);
      foreach (trace_before[k]) begin
        mean += trace_before[k];
        if (trace_before[k] < low) low = trace_before[k];
        if (trace_before[k] > high) high = trace_before[k];
      end
      mean /= real'(trace_before.size());

      start = env.mon.track[0].starts[$];
      while (start < env.clock + 20) start += cfg.period;
      env.adc.force_value = (1 << sample_width) - 1;
      env.adc.force_from  = start - 3;
      env.adc.force_until = start;
      env.adc.force_phase = 0;
      wait_until_clock(start + 1);
      env.adc.force_phase = -1;
      read_duty_trace(100, trace_after);
      foreach (trace_after[k]) if (trace_after[k] < after_low) after_low = trace_after[k];
      wait_clocks(2 * cfg.period);

      for (int p = 0; p < num_phases; p++) begin
        regs.read_phase(p, PH_COUNT, raw);
        if (p == 0) cut0 = int'(raw[15:0]);
        else cut_other += int'(raw[15:0]);
      end
      note($sformatf(
           "pre-check cancellation at clock %0d: DUTY %.4f mean (%.4f to %.4f) before, lowest %.4f within 100 clocks after",
           start,
           mean,
           low,
           high,
           after_low
           ));
      check(cut0 == 1 && cut_other == 0, $sformatf(
            "forced pre-check: phase 0 cut %0d times, other phases %0d, expected 1 and 0",
            cut0,
            cut_other
            ));
      env.mon.keep_starts = 0;
    endtask

    task body();
      bit ok;
      int truncations;

      rail_defaults(12.0, vref, 1500, 150e-9, "vin12");
      cfg.dt_lh = 4;
      cfg.dt_hl = 4;
      for (int p = 0; p < num_phases; p++) env.plant.isat_nominal[p] = 10.0;
      env.plant.iload = base_load;
      reset_dut();
      apply_settings();
      start_up(vref, 0.3, 80000, ok);
      if (!ok) return;
      watch(20000, "300 kHz");

      // 300 kHz to 4 MHz, committed while the slope test cuts a load step
      cfg.period  = 112;
      cfg.max_on  = 112;
      cfg.blank   = 4;
      cfg.adc_lat = 1;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = current_code(5.0, sample_width);
      program_settings();
      clear_counts();
      env.plant.iload = 22.0;
      watch(1500, "300 kHz, load step");
      read_truncations(truncations);
      note($sformatf("to 4 MHz: %0d truncations before the commit", truncations));
      check(truncations > 0, "to 4 MHz: no truncation pending at the commit");
      commit_with_load(22.0);
      watch(30000, "4 MHz with a 5 A peak limit");
      check_regulation(vref, 0.010, 10000, "4 MHz");

      precheck_cancel();
      watch(10000, "4 MHz after the pre-check cancellation");

      // 4 MHz to 300 kHz, committed while the peak limit cuts a load step
      cfg.period  = 1500;
      cfg.max_on  = 1500;
      cfg.blank   = 12;
      cfg.adc_lat = 4;
      for (int p = 0; p < num_phases; p++) cfg.knee_init[p] = cur_max(sample_width);
      program_settings();
      clear_counts();
      env.plant.iload = 36.0;
      watch(600, "4 MHz, load step");
      read_truncations(truncations);
      note($sformatf("to 300 kHz: %0d truncations before the commit", truncations));
      check(truncations > 0, "to 300 kHz: no truncation pending at the commit");
      commit_with_load(base_load);
      watch(30000, "300 kHz");
      check_regulation(vref, 0.010, 10000, "300 kHz");
      note($sformatf("Vout %.4f to %.4f over the whole run", run_min, run_max));
      check_no_faults("end of run");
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

  // Enable into a precharged output: the gates stay off in PREBIAS, no OVP,
  // and Vout rises from the precharge without a dip
  class fg_test_precharge_start extends fg_test_base;
    function new(string name = "precharge_start");
      super.new(name);
      budget_clocks = 320000;
    endfunction

    task leg(real precharge);
      bit [31:0] raw;
      int state, last = SEQ_OFF;
      longint stop;
      real low = 1.0e9, high = -1.0e9;
      bit switched_early = 0;
      string label = $sformatf("precharge %.2f V", precharge);

      // No load until RUN, because a loaded output would sag during the long
      // PREBIAS ramp with the gates off and hide what the controller does
      env.plant.iload = 0.0;
      env.plant.gload = 0.0;
      reset_dut();
      apply_settings();
      env.plant.precharge(precharge);
      enable_rail();
      stop = env.clock + 120000;
      while (env.clock < stop) begin
        read_state(state, raw);
        if (env.plant.vout < low) low = env.plant.vout;
        if (env.plant.vout > high) high = env.plant.vout;
        if (state == SEQ_PREBIAS && (vif.hs_on !== '0 || vif.ls_on !== '0)) switched_early = 1;
        check(state >= last && state <= SEQ_RUN, $sformatf(
              "%s: state %0d after %0d", label, state, last));
        last = state;
        if (state == SEQ_RUN) break;
        wait_clocks(5);
      end
      check(last == SEQ_RUN, $sformatf("%s: no RUN, last state %0d", label, last));
      check(!switched_early, {label, ": gates on in PREBIAS"});
      note($sformatf("%s: Vout %.4f to %.4f up to RUN", label, low, high));
      check(low > precharge - 0.015, $sformatf("%s: Vout dipped to %.4f", label, low));
      check(high < 0.75 + 0.040, $sformatf("%s: Vout overshot to %.4f", label, high));
      env.plant.iload = 3.0;
      env.plant.gload = 1.0;
      wait_clocks(20000);
      check_regulation(0.75, 0.010, 10000, label);
      check_no_faults(label);
      regs.write("CTRL", 0);
    endtask

    task body();
      rail_defaults(12.0, 0.75, 450, 150e-9, "vin12");
      leg(0.5);
      leg(0.72);
    endtask
  endclass

  // Start positions of every active phase against the interleave offsets, for
  // several periods and phase masks
  class fg_test_start_offsets extends fg_test_base;
    function new(string name = "start_offsets");
      super.new(name);
      budget_clocks = 250000;
    endfunction

    task check_starts(int period, int mask);
      bit [31:0] raw;
      int active[$];
      longint base;
      int bad = 0;
      string label = $sformatf("PERIOD %0d, PHASE_EN 0x%02h", period, mask);

      cfg.period   = period;
      cfg.max_on   = period;
      cfg.phase_en = mask;
      apply_settings();
      wait_clocks(4 * period + 2000);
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
                     label,
                     p,
                     k,
                     active.size(),
                     relative,
                     offset_of(
                         k, period, active.size()
                     )
                     ));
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

  function automatic fg_test_base create_test(string name);
    case (name)
      "regulate": begin
        fg_test_regulate t = new();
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
      "latency": begin
        fg_test_latency t = new();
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
      "blank_knee": begin
        fg_test_blank_knee t = new();
        return t;
      end
      "sat_min_on": begin
        fg_test_sat_min_on t = new();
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
      "dvfs_ramp": begin
        fg_test_dvfs_ramp t = new();
        return t;
      end
      "freq_change": begin
        fg_test_freq_change t = new();
        return t;
      end
      "adc_lat_4mhz": begin
        fg_test_adc_lat_4mhz t = new();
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
      "balance": begin
        fg_test_balance t = new();
        return t;
      end
      "detection": begin
        fg_test_detection t = new();
        return t;
      end
      "shed_drop_same_frame": begin
        fg_test_shed_drop_same_frame t = new();
        return t;
      end
      "freq_change_pending": begin
        fg_test_freq_change_pending t = new();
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
      "precharge_start": begin
        fg_test_precharge_start t = new();
        return t;
      end
      "start_offsets": begin
        fg_test_start_offsets t = new();
        return t;
      end
      default: return null;
    endcase
  endfunction
endpackage
