// Clock-level reference model of the voltage loop, written from the interface specification
package vloop_ref_pkg;
  import fg_pkg::*;

  localparam int REF_GAP = 16;
  localparam int REF_LAT = 6;
  localparam int REF_PRELOAD_LAT = 20;
  localparam int REF_LOSS_LAT = 2;  // report to the newest loss
  localparam int REF_LEAST_LAT = 3;  // newest loss to the least over the phases
  localparam int REF_PHASES = 8;
  localparam longint FF_QUOT_MAX = (1 << 20) - 1;
  localparam longint FF_SUM_MAX = 64'h7FFF_FFFF;
  localparam longint FF_SUM_MIN = -64'h8000_0000;
  localparam longint HISTORY_MAX = 64'hFFFF_FFFF;
  localparam longint LIFT_MAX = 64'h7FFF_FFFF;
  localparam int LIFT_NONE = 0;
  localparam int LIFT_FIRST = 1;
  localparam int LIFT_LAST = 2;
  localparam longint SF_LIMIT = 64'h1_0000_0000;
  localparam longint HISTORY_MIN = -SF_LIMIT;

  // Inputs of one clock
  typedef struct {
    bit         valid;
    int         code;
    bit         running;
    bit         braked;
    seq_state_e state;
    int         vref;
    int         vref_scale;
    bit         vin_valid;
    int         vin_code;
    coef_set_t  coef_a;
    coef_set_t  coef_b;
    bit         coef_sel;
    bit         nl_en;
    bit         nl_use_b;
    int         nl_thresh;
    longint     nl_gain;
    longint     duty_max;
    longint     recip;
    int         count;
    int         period;
    int         dt_lh;
    int         dt_hl;
    int         min_off;
    int         max_on;
    int         aw_shift;
    bit         ff_en;
    bit         lead_en;
    bit         lift_en;
    int         vref_target;
    int         err_avg;
    bit         start[REF_PHASES];
    bit         report[REF_PHASES];
    longint     lost[REF_PHASES];
    bit         mask[REF_PHASES];
    int         trim[REF_PHASES];
  } ref_in_t;

  // A report on its way to the pending losses
  typedef struct {
    longint due;
    int     phase;
    longint loss;
    bit     old_period;
  } loss_t;

  // Outputs expected in the following clock
  typedef struct {
    bit     err_valid;
    int     err;
    bit     verr_early;
    int     duty;
    bit     duty_update;
    bit     nl_active;
    bit     add_all;
    bit     from_sample;
    int     sample_err;
    longint sample_u;
    bit     sample_first;
    bit     ready;
  } ref_out_t;

  typedef struct {
    longint due;
    int     duty;
    bit     nl;
    int     err;
    longint u;
    bit     first;
  } pending_t;

  // floor(num / den) for den > 0, without relying on arithmetic shifts
  function automatic longint floor_div(longint num, longint den);
    longint q;
    q = num / den;
    if (num % den != 0 && num < 0) q = q - 1;
    return q;
  endfunction

  function automatic longint clamp(longint x, longint lo, longint hi);
    if (x < lo) return lo;
    if (x > hi) return hi;
    return x;
  endfunction

  function automatic longint active_recip(int n);
    if (n < 1 || n > 8) return 0;
    return (2 * 65536 + n) / (2 * n);
  endfunction

  function automatic longint coef(coef_set_t set, int index);
    case (index)
      0: return longint'(set.b0);
      1: return longint'(set.b1);
      2: return longint'(set.b2);
      3: return longint'(set.a1);
      4: return longint'(set.a2);
      default: return longint'(set.a3);
    endcase
  endfunction

  // D0 = min(DUTY_MAX, max(Q - LEAD, floor(Q / 2))), Q = floor(65536 R / VIN),
  // R = floor(VREF * VREF_SCALE / 1024), LEAD = floor(DT_LH * RECIP / 65536); zero before any
  // Vin valid, for R = 0 and whenever VIN is not above R
  function automatic longint hold_duty(bit vin_seen, longint vin, longint vref, longint vref_scale,
                                       longint duty_max, longint dt_lh, longint recip);
    longint r;
    longint q;
    longint lead;
    if (!vin_seen) return 0;
    r = (vref * vref_scale) / 1024;
    if (r == 0 || vin <= r) return 0;
    q = (65536 * r) / vin;
    lead = (dt_lh * recip) / 65536;
    if (q - lead < q / 2) return clamp(q / 2, 0, duty_max);
    return clamp(q - lead, 0, duty_max);
  endfunction

  class vloop_ref;
    // Set to lower only v[n] by the shortfall, as the loop did before, for comparison runs
    bit        newest_only;

    longint    now;
    int        quiet;
    longint    cycle_recip            [REF_PHASES];
    longint    cycle_trim             [REF_PHASES];
    longint    newest                 [REF_PHASES];
    loss_t     waiting                [         $];
    loss_t     counting               [         $];
    longint    pending_loss           [REF_PHASES];
    bit        pending_old            [REF_PHASES];
    loss_t     flight                 [         $];
    int        ff_count;
    longint    ff_step;
    bit        ff_den_ok;
    longint    ff_num;
    longint    ff_den;
    int        vref_last;
    longint    ff_pending;
    longint    ff_taken;

    // Ramp lift: the flag H, the lift in force K, the pending lift P and the update of the
    // newest sample, decided in clock decide_at and written in clock settle_at
    bit        lift_held;
    longint    lift_kept;
    longint    lift_pending;
    bit        lift_pending_end;
    bit        lift_asked;
    longint    lift_decide_at;
    longint    lift_settle_at;
    bit        lift_ramping;
    bit        lift_rising;
    longint    lift_size;
    int        lift_action;
    longint    err_last;
    longint    v_last;
    longint    v_prev;
    longint    hist                   [         2];
    bit        soft_start_last;
    bit        vin_seen;
    longint    vin_newest;
    bit        loaded;
    bit        first_due;
    longint    preload_due;
    longint    preload_duty;
    coef_set_t preload_set            [         2];
    pending_t  pending                [         $];
    ref_out_t  out;

    // Scenario counts, so a test can show that it reached what it was meant to
    int        samples;
    int        commands;
    int        engaged;
    int        set_b_used;
    int        clamp_high;
    int        clamp_low;
    int        early;
    int        sf_used;
    int        sf_limited;
    int        sf_old_period;
    int        loss_replaced;
    int        loss_trimmed;
    int        loss_uncounted;
    int        loss_counted;
    int        loss_masked;
    int        bound_clamps;
    int        aw_shifted;
    int        ff_used;
    int        history_held;
    int        averaged;
    longint    window                 [         $];
    bit        first_history;
    int        ff_capped;
    int        ff_no_vin;
    int        ff_sat;
    int        ff_clamped;
    int        lift_starts;
    int        lift_ends;
    int        lift_zero;
    int        lift_capped;
    int        lift_between;
    int        lift_falling;
    int        lift_cancelled;
    int        lift_deferred;
    int        lift_deferred_end;
    int        lift_used;
    int        sf_dropped;
    int        sf_braked;
    int        sf_after_drop;
    bit        dropped_last;
    int        ready_rises;
    int        history_limited;
    int        shortfall_same_clock;
    int        first_errors;
    int        gated_clocks;
    int        preloads;
    int        preloads_applied;
    int        samples_before_preload;
    int        aborted;
    bit        abort_step             [        32];
    longint    last_start;

    function new();
      now = 0;
      reset();
    endfunction

    // Power-up and reset state; the tallies carry on
    function void reset();
      last_start = -1000;
      quiet = REF_GAP;
      out = '{default: 0};
      pending.delete();
      soft_start_last = 0;
      vin_seen = 0;
      vin_newest = 0;
      for (int p = 0; p < REF_PHASES; p++) begin
        cycle_recip[p] = 0;
        cycle_trim[p]  = 0;
      end
      ff_count  = 0;
      ff_step   = 0;
      ff_den_ok = 0;
      vref_last = 0;
      clear_lift(1);
      clear_history();
    endfunction

    // A sample asked before the clear still decides in clock t + 6, unless the loop stopped
    function void clear_lift(bit stopped);
      if (lift_action != LIFT_NONE) lift_cancelled++;
      lift_held = 0;
      lift_kept = 0;
      lift_pending = 0;
      lift_pending_end = 0;
      if (stopped) lift_asked = 0;
      lift_action = LIFT_NONE;
    endfunction

    // The edge that ends this clock: the decision of clock t + 6, the write of clock t + 9, and
    // the clear, which wins over both
    function void lift_clock(ref_in_t in);
      if (lift_asked && now == lift_decide_at) begin
        lift_asked = 0;
        if (!lift_held && lift_ramping) lift_action = LIFT_FIRST;
        else if (lift_held && !lift_ramping) lift_action = LIFT_LAST;
        lift_held = lift_ramping;
      end
      if (lift_action != LIFT_NONE && now == lift_settle_at) begin
        if (lift_action == LIFT_FIRST) begin
          lift_kept = lift_rising ? lift_size : -lift_size;
          lift_pending = lift_kept;
          lift_pending_end = 0;
          lift_starts++;
          if (!lift_rising) lift_falling++;
        end else begin
          lift_pending = -lift_kept;
          lift_pending_end = 1;
          lift_kept = 0;
          lift_ends++;
        end
        lift_action = LIFT_NONE;
      end
      if (!in.lift_en || !in.running || in.state != SEQ_RUN) clear_lift(!in.running);
    endfunction

    function void clear_history();
      loaded = 0;
      dropped_last = 0;
      first_due = 0;
      first_history = 0;
      preload_due = -1;
      ff_pending = 0;
      flight.delete();
      waiting.delete();
      counting.delete();
      for (int p = 0; p < REF_PHASES; p++) begin
        pending_loss[p] = 0;
        pending_old[p]  = 0;
        newest[p]       = 0;
      end
      err_last = 0;
      window.delete();
      for (int q = 0; q < 16; q++) window.push_back(0);
      v_last  = 0;
      v_prev  = 0;
      hist[0] = 0;
      hist[1] = 0;
    endfunction

    // One clock: in holds the inputs of clock now; returns the outputs of clock now + 1
    function ref_out_t step(ref_in_t in);
      ref_out_t next;
      bit accept;
      bit first_soft;
      next = out;
      next.duty_update = 0;
      next.add_all = 0;
      next.from_sample = 0;

      accept = in.valid && quiet >= REF_GAP;
      next.err_valid = accept;
      next.verr_early = in.valid && !accept;
      if (accept) next.err = in.code;
      if (next.verr_early) early++;

      if (!in.running) begin
        gated_clocks++;
        if (pending.size() != 0) aborted++;
        if (now - last_start < 32) abort_step[int'(now-last_start)] = 1;
        pending.delete();
        clear_history();
        next.duty_update = out.duty != 0;
        next.duty = 0;
        next.nl_active = 0;
        next.ready = 0;
      end else begin
        first_soft = in.state == SEQ_SOFT_START && !soft_start_last;
        if (first_soft) begin_preload(in);
        if (preload_due == now) apply_preload();
        if (pending.size() != 0 && pending[0].due == now + 1) begin
          next.duty = pending[0].duty;
          next.duty_update = 1;
          next.nl_active = pending[0].nl;
          next.add_all = pending[0].nl;
          next.from_sample = 1;
          next.sample_err = pending[0].err;
          next.sample_u = pending[0].u;
          next.sample_first = pending[0].first;
          if (!out.ready) ready_rises++;
          next.ready = 1;
          commands++;
          void'(pending.pop_front());
        end
        ff_taken = ff_pending;
        least_losses(in);
        if (accept && loaded) begin
          sample (in);
          ff_pending = 0;
        end else begin
          if (accept) samples_before_preload++;
          land_losses();
        end

        // Reference steps after the first soft-start clock
        if (in.ff_en && !first_soft && in.vref != vref_last) begin
          ff_pending += (in.vref > vref_last) ? ff_step : -ff_step;
          if (ff_pending > FF_SUM_MAX || ff_pending < FF_SUM_MIN) ff_sat++;
          ff_pending = clamp(ff_pending, FF_SUM_MIN, FF_SUM_MAX);
        end

        write_newest(in);

        // Reports of this clock, with the period and trim of the cycle that each one ends
        for (int p = 0; p < REF_PHASES; p++) begin
          loss_t  l;
          longint raw;
          if (!in.report[p]) continue;
          l.due = now + REF_LOSS_LAT;
          l.phase = p;
          raw = in.lost[p] * cycle_recip[p];
          l.loss = raw - 256 * cycle_trim[p];
          if (l.loss < 0) l.loss = 0;
          if (raw != 0 && cycle_trim[p] != 0) loss_trimmed++;
          l.old_period = cycle_recip[p] != in.recip / 256;
          flight.push_back(l);
        end
      end
      for (int p = 0; p < REF_PHASES; p++) begin
        if (!in.start[p]) continue;
        cycle_recip[p] = in.recip / 256;
        cycle_trim[p]  = (in.trim[p] > 0) ? in.trim[p] : 0;
      end

      if (accept) quiet = 1;
      else if (quiet < REF_GAP) quiet++;
      lift_clock(in);
      feed_forward_divider(in);
      soft_start_last = in.state == SEQ_SOFT_START;
      vref_last = in.vref;
      if (in.vin_valid) begin
        vin_seen   = 1;
        vin_newest = in.vin_code;
      end
      now++;
      out = next;
      return next;
    endfunction

    // First clock of soft start: the operands of this clock and the Vin of earlier clocks
    function void begin_preload(ref_in_t in);
      clear_history();
      preload_duty = hold_duty(
          vin_seen,
          vin_newest,
          in.vref,
          in.vref_scale,
          in.duty_max,
          in.lead_en ? in.dt_lh : 0,
          in.recip
      );
      preload_due = now + REF_PRELOAD_LAT;
      preload_set[0] = in.coef_a;
      preload_set[1] = in.coef_b;
      preloads++;
    endfunction

    // Every history value becomes 65536 D0 and the error history zero
    function void apply_preload();
      longint v0;
      v0 = 65536 * preload_duty;
      v_last = v0;
      v_prev = v0;
      err_last = 0;
      for (int s = 0; s < 2; s++) begin
        hist[s] = 0;
        for (int k = 3; k <= 5; k++) hist[s] += floor_div(coef(preload_set[s], k) * v0, 1 << 22);
      end
      loaded = 1;
      first_due = 1;
      first_history = 1;
      preloads_applied++;
    endfunction

    // Whether a sample accepted in the coming clock reaches the compensator
    function bit compensating();
      return loaded || preload_due == now;
    endfunction

    // Every 32 clocks from reset the loop starts a division with the VREF_SCALE of this clock
    // and the newest Vin code of earlier clocks; its result is FF_STEP from 32 clocks later
    function void feed_forward_divider(ref_in_t in);
      if (ff_count == 0) begin
        if (!ff_den_ok) begin
          ff_step = 0;
        end else if ((ff_num / ff_den) > FF_QUOT_MAX) begin
          ff_step = FF_QUOT_MAX * 64;
          ff_capped++;
        end else begin
          ff_step = (ff_num / ff_den) * 64;
        end
        ff_den_ok = vin_seen && vin_newest != 0;
        if (!ff_den_ok) ff_no_vin++;
        ff_num = longint'(in.vref_scale) * 65536;
        ff_den = vin_newest;
      end
      ff_count = (ff_count + 1) % 32;
    endfunction

    // A report counts the least newest loss over the phases in the mask, one clock after its
    // own newest loss is written
    function void least_losses(ref_in_t in);
      while (waiting.size() != 0 && waiting[0].due == now) begin
        loss_t  l = waiting.pop_front();
        longint least = -1;
        for (int q = 0; q < REF_PHASES; q++) begin
          if (!in.mask[q]) continue;
          if (least < 0 || newest[q] < least) least = newest[q];
        end
        if (least < 0) least = 0;
        if (!in.mask[l.phase]) loss_masked++;
        if (l.loss != 0 && least == 0) loss_uncounted++;
        if (least != 0) loss_counted++;
        l.loss = least;
        l.due  = now + REF_LEAST_LAT;
        counting.push_back(l);
      end
    endfunction

    // The edge that ends this clock writes the newest losses of the reports of clock now - 2
    // and clears those of the phases out of the mask
    function void write_newest(ref_in_t in);
      bit written[REF_PHASES];
      for (int p = 0; p < REF_PHASES; p++) written[p] = 0;
      while (flight.size() != 0 && flight[0].due == now) begin
        loss_t l = flight.pop_front();
        newest[l.phase] = l.loss;
        written[l.phase] = 1;
        l.due = now + 1;
        waiting.push_back(l);
      end
      for (int p = 0; p < REF_PHASES; p++) if (!written[p] && !in.mask[p]) newest[p] = 0;
    endfunction

    // Counted losses replace their phase's pending one
    function void land_losses();
      while (counting.size() != 0 && counting[0].due == now) begin
        if (pending_loss[counting[0].phase] != 0) loss_replaced++;
        pending_loss[counting[0].phase] = counting[0].loss;
        pending_old[counting[0].phase]  = counting[0].old_period;
        void'(counting.pop_front());
      end
    endfunction

    function longint lower(longint value, longint sf);
      if (value - sf < HISTORY_MIN) begin
        history_limited++;
        return HISTORY_MIN;
      end
      return value - sf;
    endfunction

    function void sample (ref_in_t in);
      longint e;
      longint magnitude;
      bit engage;
      bit use_b;
      coef_set_t set;
      longint u;
      longint g;
      longint d;
      longint u_clamped;
      longint sf;
      longint total;
      longint on_bound;
      longint history_max;
      bit old_period;
      bit frozen;
      int k;
      longint mean;
      longint v;
      longint last;
      longint prev;
      longint lift;
      longint gap;
      pending_t p;

      samples++;
      last_start = now;
      e = in.code;
      magnitude = e < 0 ? -e : e;
      engage = in.nl_en && magnitude > in.nl_thresh;
      use_b = in.coef_sel || (engage && in.nl_use_b);
      set = use_b ? in.coef_b : in.coef_a;
      if (engage) engaged++;
      if (use_b) set_b_used++;

      // Command. The first sample after a preload stands in for the two older errors.
      // The b terms take the mean of the last 2^k errors in 1/16 LSB
      k = in.err_avg > 4 ? 4 : in.err_avg;
      window.push_front(e);
      void'(window.pop_back());
      mean = 0;
      for (int j = 0; j < (1 << k); j++) mean += window[j];
      mean = mean * (16 >> k);
      if (k != 0) averaged++;
      u = hist[use_b] + coef(set, 0) * mean;
      if (first_history) begin
        u += (coef(preload_set[use_b], 1) + coef(preload_set[use_b], 2)) * mean;
        first_errors++;
      end
      g = 0;
      if (engage) g = (e > 0 ? 1 : -1) * in.nl_gain * (magnitude - in.nl_thresh) * 65536;
      d = floor_div(u + g + 32768, 65536);
      if (d > in.duty_max) clamp_high++;
      if (d < 0) clamp_low++;
      d = clamp(d, 0, in.duty_max);

      // Delivered duty, below the on-time bound of this clock's settings
      on_bound = in.period - in.dt_lh - in.dt_hl - in.min_off;
      if (in.max_on < on_bound) on_bound = in.max_on;
      history_max = (on_bound * in.recip) / 65536;
      if (history_max > in.duty_max) history_max = in.duty_max;
      if (history_max < in.duty_max && u > 65536 * history_max) bound_clamps++;
      frozen = u > 65536 * history_max;
      u_clamped = clamp(u, 0, 65536 * history_max);

      // The losses that land in this clock count, and every pending one is taken
      if (counting.size() != 0 && counting[0].due == now) shortfall_same_clock++;
      land_losses();
      total = 0;
      old_period = 0;
      for (int q = 0; q < REF_PHASES; q++) begin
        total += pending_loss[q] >> in.aw_shift;
        if (pending_loss[q] != 0 && pending_old[q]) old_period = 1;
        if (in.aw_shift != 0 && pending_loss[q] != 0) aw_shifted++;
        pending_loss[q] = 0;
        pending_old[q]  = 0;
      end
      sf = (total * active_recip(in.count)) / 256;
      if (sf != 0 && old_period && !engage) sf_old_period++;
      if (sf > SF_LIMIT) begin
        sf = SF_LIMIT;
        sf_limited++;
      end

      // An engaged sample, or one under the sequencer's release brake, throws P away instead
      // of lowering the history with it
      if (engage || in.braked) begin
        if (sf != 0 && !engage) sf_braked++;
        if (sf != 0) sf_dropped++;
        dropped_last = sf != 0;
        sf = 0;
      end else begin
        if (sf != 0 && dropped_last) sf_after_drop++;
        dropped_last = 0;
      end
      p.due = now + REF_LAT;
      p.duty = int'(d);
      p.nl = engage;
      p.err = int'(e);
      p.u = u;
      p.first = first_due;
      first_due = 0;
      pending.push_back(p);

      // Above the bound the whole history holds, and the losses and FF taken are dropped. The
      // pending lift stays for the next sample that does not hold.
      lift = lift_pending;
      if (frozen) begin
        history_held++;
        if (lift != 0) lift_deferred++;
        if (lift != 0 && lift_pending_end) lift_deferred_end++;
        return;
      end
      lift_pending = 0;
      if (first_history) err_last = mean;
      first_history = 0;

      if (sf != 0) sf_used++;
      v = u_clamped + ff_taken + lift - sf;
      if (v < HISTORY_MIN) v = HISTORY_MIN;
      if (ff_taken != 0) ff_used++;
      if (lift != 0) lift_used++;

      // The older values move up with the feed-forward and the lift, stopping at -2^32 and
      // 2^32 - 1, then down with v[n], stopping at -2^32
      if (v_last + ff_taken > HISTORY_MAX || v_last + ff_taken < HISTORY_MIN) ff_clamped++;
      last = clamp(v_last + ff_taken + lift, HISTORY_MIN, HISTORY_MAX);
      prev = clamp(v_prev + ff_taken + lift, HISTORY_MIN, HISTORY_MAX);

      // Ramp lift of this sample, from the raised v[n-1]
      if (in.lift_en) begin
        gap = longint'(in.vref) * ff_step - last;
        lift_size = gap;
        if (gap <= 0) lift_size = 0;
        if (lift_size > longint'(in.dt_lh) * in.recip) lift_size = longint'(in.dt_lh) * in.recip;
        if (lift_size > LIFT_MAX) lift_size = LIFT_MAX;
        if (in.state == SEQ_RUN && in.vref != in.vref_target && !lift_held) begin
          if (lift_size == 0) lift_zero++;
          else if (lift_size < gap) lift_capped++;
          else lift_between++;
        end
        lift_ramping = in.state == SEQ_RUN && in.vref != in.vref_target;
        lift_rising = in.vref < in.vref_target;
        lift_asked = 1;
        lift_decide_at = now + 6;
        lift_settle_at = now + 9;
      end
      if (!newest_only) begin
        last = lower(last, sf);
        prev = lower(prev, sf);
      end

      // History sums of both sets for the next sample
      for (int s = 0; s < 2; s++) begin
        set = s ? in.coef_b : in.coef_a;
        hist[s] = floor_div(coef(set, 3) * v, 1 << 22) + floor_div(coef(set, 4) * last, 1 << 22) +
            floor_div(coef(set, 5) * prev, 1 << 22) + coef(set, 1) * mean + coef(set, 2) * err_last;
      end
      v_prev   = last;
      v_last   = v;
      err_last = mean;
    endfunction
  endclass

endpackage
