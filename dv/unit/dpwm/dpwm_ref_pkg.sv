// Clock-by-clock reference of the PWM, written from the interface document
package dpwm_ref_pkg;
  import fg_pkg::*;

  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;

  // Settings that one start takes
  typedef struct {
    int period;
    int dt_lh;
    int dt_hl;
    int min_on;
    int min_off;
    int max_on;
  } timing_t;

  // Upper bound of the on-time in clocks
  function automatic int on_bound(timing_t tm);
    int room;
    room = tm.period - tm.dt_lh - tm.dt_hl - tm.min_off;
    if (room <= 0) return 0;
    return (tm.max_on < room) ? tm.max_on : room;
  endfunction

  // Q.4 on-time before the clamp; negative means the pulse is skipped
  function automatic longint raw_ton_q4(int duty, int trim, int period);
    longint sum;
    sum = longint'(duty) + longint'(trim);
    if (sum <= 0) return -1;
    return (sum * period) / 4096;
  endfunction

  class dpwm_ref;
    int n;
    longint t;
    int master;
    int period;

    // Inputs of the current clock
    int in_offset[];
    bit in_mask[];
    int in_trim[];
    bit in_req[];
    int in_req_cyc[];
    int in_duty;
    bit in_run;
    bit in_ready;
    bit in_soft_start;
    kill_e in_kill;
    timing_t in_timing;

    // Phase state
    bit started[];
    bit idle[];
    bit first[];
    bit pend[];
    bit from_low[];
    bit held[];
    int cyc[];
    int dither[];
    int low_acc[];
    longint s[];
    longint r[];
    longint hs_end[];
    longint ls_rise[];
    longint rep_t[];
    int ton[];
    int dt_hl[];
    int min_off[];
    int ub[];

    // Report of the open cycle
    int rep_cyc[];
    int rep_dlv[];
    bit rep_trunc[];

    // Pulses expected in the current clock
    bit stale_q[];
    bit late_q[];
    bit defer_q[];
    bit drop_q[];

    // Start decisions of the clock last stepped
    bit start_now[];

    // Tallies for the tests
    int n_starts;
    int n_skip;
    int n_clamp_low;
    int n_low_skip;
    int n_clamp_high;
    int n_free;
    int n_trunc;
    int n_cancel;
    int n_late;
    int n_stale;
    int n_defer;
    int n_drop;
    int n_kill_cut;
    int n_park;
    int n_early_cut;
    int n_defer_held;
    int n_first;
    int n_second;
    int n_held_start;
    int n_held_late;
    int n_held_trunc;
    int n_held_kill;

    function new(int phases);
      n = phases;
      in_offset = new[n];
      in_mask = new[n];
      in_trim = new[n];
      in_req = new[n];
      in_req_cyc = new[n];
      started = new[n];
      idle = new[n];
      first = new[n];
      pend = new[n];
      from_low = new[n];
      held = new[n];
      cyc = new[n];
      dither = new[n];
      low_acc = new[n];
      s = new[n];
      r = new[n];
      hs_end = new[n];
      ls_rise = new[n];
      rep_t = new[n];
      ton = new[n];
      dt_hl = new[n];
      min_off = new[n];
      ub = new[n];
      rep_cyc = new[n];
      rep_dlv = new[n];
      rep_trunc = new[n];
      stale_q = new[n];
      late_q = new[n];
      defer_q = new[n];
      drop_q = new[n];
      start_now = new[n];
      reset();
    endfunction

    function void reset();
      t = 0;
      master = 0;
      for (int p = 0; p < n; p++) begin
        started[p] = 0;
        idle[p] = 1;
        first[p] = 0;
        pend[p] = 0;
        from_low[p] = 0;
        held[p] = 0;
        cyc[p] = 0;
        dither[p] = 0;
        low_acc[p] = 0;
        s[p] = -100;
        r[p] = NEVER;
        hs_end[p] = NEVER;
        ls_rise[p] = NEVER;
        rep_t[p] = NEVER;
        ton[p] = 0;
        stale_q[p] = 0;
        late_q[p] = 0;
        defer_q[p] = 0;
        drop_q[p] = 0;
        start_now[p] = 0;
      end
    endfunction

    // Expected outputs of the current clock
    function bit wrap();
      return master == period - 1;
    endfunction

    function bit hs(int p);
      return started[p] && !idle[p] && t >= r[p] && t < hs_end[p];
    endfunction

    // A held cycle keeps ls_on high from the clock after the hold to the end of its DT_HL time
    function bit ls(int p);
      return started[p] && !idle[p] && (held[p] || t >= ls_rise[p]);
    endfunction

    function bit hs_rise(int p);
      return hs(p) && t == r[p];
    endfunction

    function bit ton_valid(int p);
      return started[p] && t == s[p] + 3;
    endfunction

    function bit report_valid(int p);
      return started[p] && t == rep_t[p];
    endfunction

    function bit pulse_open(int p);
      return started[p] && !idle[p] && t > s[p] && t < hs_end[p];
    endfunction

    function bit ready(int p);
      if (!started[p]) return 1;
      if (idle[p]) return t >= s[p] + 3;
      if (t < ls_rise[p]) return 0;
      return t - ls_rise[p] >= longint'(min_off[p]) - 1;
    endfunction

    // End the open pulse so that the high side is low from the next clock
    function void cut(int p, bit by_request);
      hs_end[p] = t + 1;
      ls_rise[p] = t + 1 + dt_hl[p];
      rep_dlv[p] = (t + 1 > r[p]) ? int'(t + 1 - r[p]) : 0;
      rep_trunc[p] = by_request;
      rep_t[p] = (t + 1 > s[p] + 3) ? t + 1 : s[p] + 3;
      if (t + 1 < s[p] + 3) n_early_cut++;
    endfunction

    function void begin_cycle(int p);
      timing_t tm;
      longint y;
      int low;
      int high;
      int frac;
      int scale;
      tm = in_timing;

      // A start from the low-side time with D + T <= 0 is held from the next clock
      from_low[p] = ls(p);
      held[p] = from_low[p] && longint'(in_duty) + longint'(in_trim[p]) <= 0;
      n_held_start += int'(held[p]);

      if (tm.dt_lh < DT_MIN) tm.dt_lh = DT_MIN;
      if (tm.dt_hl < DT_MIN) tm.dt_hl = DT_MIN;

      // First pulse from idle in soft start and the one after it
      scale = tm.period;
      if (in_soft_start && idle[p]) begin
        scale = tm.period / 2 - tm.period / 32;
        n_first++;
      end else if (first[p] && !idle[p]) begin
        scale = tm.period + tm.period / 8;
        n_second++;
      end
      first[p] = in_soft_start && idle[p];

      cyc[p] = (cyc[p] + 1) % 16;
      started[p] = 1;
      idle[p] = 0;
      s[p] = t;
      dt_hl[p] = tm.dt_hl;
      min_off[p] = tm.min_off;
      ub[p] = on_bound(tm);
      n_starts++;

      y = raw_ton_q4(in_duty, in_trim[p], scale);
      low = 16 * tm.min_on;
      high = 16 * ub[p];
      if (y < 0) begin
        ton[p] = 0;
        n_skip++;
      end else if (y >= high || low > high) begin
        ton[p] = ub[p];
        n_clamp_high++;
      end else if (y < low) begin
        // MIN_ON pulses at the density of y
        low_acc[p] += int'(y);
        if (low_acc[p] >= low) begin
          low_acc[p] -= low;
          ton[p] = tm.min_on;
          n_clamp_low++;
        end else begin
          ton[p] = 0;
          n_low_skip++;
        end
      end else begin
        frac   = int'(y % 16);
        ton[p] = int'(y / 16);
        dither[p] += frac;
        if (dither[p] >= 16) begin
          dither[p] -= 16;
          ton[p]++;
        end
        n_free++;
      end

      r[p] = t + 1 + tm.dt_lh;
      hs_end[p] = r[p] + ton[p];
      ls_rise[p] = hs_end[p] + tm.dt_hl;
      rep_t[p] = hs_end[p];
      rep_cyc[p] = cyc[p];
      rep_dlv[p] = ton[p];
      rep_trunc[p] = 0;
    endfunction

    // Advance over the current clock with the inputs set for it
    function void step();
      bit killed;
      for (int p = 0; p < n; p++) begin
        bit hit;
        bit enable;
        bit was_ready;
        bit trunc_hit;
        bit lead;
        hit = master == in_offset[p];
        enable = in_mask[p] && in_run && in_ready;
        killed = in_kill != KILL_NONE;
        was_ready = ready(p);
        trunc_hit = in_req[p] && in_req_cyc[p] == cyc[p];
        start_now[p] = 0;

        stale_q[p] = in_req[p] && !trunc_hit;
        late_q[p] = trunc_hit && !pulse_open(p);
        defer_q[p] = hit && enable && !killed && !was_ready && !pend[p];
        drop_q[p] = hit && enable && !killed && !was_ready && pend[p];
        n_stale += int'(stale_q[p]);
        n_late += int'(late_q[p]);
        n_defer += int'(defer_q[p]);
        n_drop += int'(drop_q[p]);

        // Late hold: TON zero in clock s + 3, still in the DT_LH time and no kill
        lead = pulse_open(p) && t < r[p];
        if (started[p] && from_low[p] && !held[p] && t == s[p] + 3 && lead && ton[p] == 0 &&
            !killed) begin
          held[p] = 1;
          n_held_late++;
        end

        // Truncation and kill
        if (pulse_open(p) && held[p]) begin
          n_held_trunc += int'(trunc_hit);
          n_held_kill += int'(killed);
        end
        if (pulse_open(p) && (trunc_hit || killed)) begin
          if (trunc_hit && t + 1 <= r[p]) n_cancel++;
          else if (trunc_hit) n_trunc++;
          else n_kill_cut++;
          cut(p, trunc_hit);
        end
        if (in_kill == KILL_LS_OFF) begin
          idle[p] = 1;
        end else if (in_kill == KILL_LS_TIME && !in_mask[p] && (held[p] || t + 1 >= ls_rise[p])) begin
          idle[p] = 1;
        end

        // Start, park or defer
        if (killed) begin
          pend[p] = 0;
        end else if (was_ready && (hit || pend[p])) begin
          if (pend[p] && in_mask[p] && in_run && !in_ready) n_defer_held++;
          pend[p] = 0;
          if (enable) begin
            start_now[p] = 1;
            begin_cycle(p);
          end else begin
            if (!idle[p]) n_park++;
            idle[p] = 1;
          end
        end else if (hit && !was_ready) begin
          pend[p] = 1;
        end
      end

      master = (master == period - 1) ? 0 : master + 1;
      t++;
    endfunction

  endclass

endpackage
