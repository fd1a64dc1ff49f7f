// Per-phase cycle state of the saturation detector.
// At each start we push a new cycle record and keep the previous one, because
// samples of the old on-time still arrive for up to 34 clocks after the start.
// Three to five clocks after the start the baseline correction is updated and
// the mode is chosen from the on-time. The pre-check moves the newest off-time
// sample down to the current at the rise, then steps the predicted current by
// the expected rise once per clock of on-time and requests in the clock that
// ends the pulse before the prediction reaches the limit. In slope mode it stops
// stepping once the on-time left would reach slope mode, where the slope tests
// take over. The pre-check works in 1/256 LSB and rounds every term towards an
// early cut.
module fg_satdet_phase
  import fg_pkg::*;
  import fg_satdet_pkg::*;
#(
    parameter int                CUR_W = 12,
    parameter logic [SLOT_W-1:0] SLOT  = '0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [SLOT_W-1:0] slot,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the detection and timing fields of the settings are used
    input cfg_t              active,
    /* verilator lint_on UNUSEDSIGNAL */

    // PWM position
    input logic             start,
    input logic [CYC_W-1:0] cyc,
    input logic             ton_valid,
    input logic [TON_W-1:0] ton,

    // Expected slope and knee seed
    input logic        [    EXP_W-1:0] expected,
    input logic        [   FINE_W-1:0] rise_fine,
    input logic                        rise_up,
    input logic                        hs,
    input logic        [   FINE_W-1:0] off_slope,
    input logic        [   DEAD_W-1:0] dead_fall,
    input logic                        activate,
    input logic                        near_ref,
    input logic                        ceiling,
    input logic                        armed,
    input logic signed [CUR_MAX_W-1:0] knee_init,
    input logic                        knee_load,

    // Events from the lane
    input logic                      hit,
    input logic                      hit_newest,
    input logic                      off_valid,
    input logic                      on_valid,
    input logic        [  CYC_W-1:0] off_cyc,
    input logic signed [  CUR_W-1:0] off_current,
    input logic                      learn,
    input logic signed [  CUR_W-1:0] learn_current,
    input logic        [SHIFT_W-1:0] learn_shift,
    input logic                      early_valid,
    input logic        [  CYC_W-1:0] early_cyc,
    input logic signed [ STEP_W-1:0] early_step,

    output cycle_t                        newest,
    output cycle_t                        previous,
    output logic signed [     BASE_W-1:0] corr,
    output logic        [CORR_FRAC_W-1:0] corr_frac,
    output logic signed [  CUR_MAX_W-1:0] knee,
    output logic                          precheck
);

  localparam int MODE_W = 9;
  localparam int GAP_W = LIMIT_W + 1;
  localparam int LEAD_W = $clog2(PRECHECK_LAT + 2);
  localparam int PRE_BASE_W = FINE_W + 1;
  localparam int RISE_W = PRE_BASE_W + TON_W;
  localparam int PRE_W = RISE_W + 2;
  localparam int AGE_W = 6;
  localparam int FALL_K_W = FALL_CLK_W + 1;
  localparam int FALL_W = FINE_W + FALL_K_W;
  localparam int NEAR_W = GAP_W + 8 + 2;
  localparam int DM_W = DEAD_W + 1;
  localparam logic signed [DM_W-1:0] HALF_LSB = DM_W'(128);
  localparam logic [AGE_W-1:0] AGE_OLD = '1;

  cycle_t newest_q;
  cycle_t previous_q;
  cycle_t newest_d;
  cycle_t previous_d;
  cycle_t fresh;

  logic [3:0] since;
  logic eligible;
  logic signed [STEP_W-1:0] early_q;
  logic signed [BASE_W-1:0] corr_q;
  logic [CORR_FRAC_W-1:0] frac_q;
  logic signed [CUR_MAX_W-1:0] knee_q;
  logic signed [CUR_MAX_W-1:0] floor_q;
  logic [TON_W-1:0] ton_q;
  logic signed [CUR_W-1:0] off_q;
  logic [CYC_W-1:0] off_cyc_q;
  logic off_ok_q;
  logic [AGE_W-1:0] off_age_q;
  logic moved_q;
  logic use_q;
  logic [FALL_K_W-1:0] fall_k_q;
  logic signed [GAP_W-1:0] lx_q;
  logic [FALL_W-1:0] fall_q;
  logic signed [NEAR_W-1:0] near_q;
  logic signed [DM_W-1:0] dead_q;
  logic signed [PRE_W-1:0] gap_q;
  logic [MODE_W-1:0] slope_min_q;
  logic [LEAD_W-1:0] lead_q;
  logic [DT_W-1:0] delay_q;
  logic [TON_W-1:0] left_q;
  logic [RISE_W-1:0] rise_q;
  logic run_q;

  // Clocks after the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since <= '0;
    end else begin
      since <= {since[2:0], start};
    end
  end

  // New cycle record
  logic [SLOT_W-1:0] align;
  logic signed [LIMIT_W-1:0] limit_now;

  assign limit_now = LIMIT_W'(knee_q) - LIMIT_W'($signed(active.knee_margin));

  always_comb begin
    fresh = '0;
    fresh.valid = 1'b1;
    fresh.cyc = cyc + 1'b1;
    fresh.armed = armed;
    fresh.limit = limit_now;
    fresh.expected = expected;
    fresh.rise_fine = rise_fine;
    fresh.rise_up = rise_up;
    fresh.off_slope = off_slope;
    fresh.in_window = near_ref;
    fresh.ceiling = ceiling;
    fresh.dead_fall = dead_fall;
    fresh.fall_clocks = FALL_CLK_W'(1) + FALL_CLK_W'(active.dt_lh) + FALL_CLK_W'(active.adc_lat);
    fresh.settled = !moved_q;
    fresh.lag = (FALL_CLK_W - 1)'(3) + (FALL_CLK_W - 1)'(active.adc_lat);
    fresh.ratio = active.ratio;
    fresh.margin = active.slope_margin;
    fresh.fit = active.fit;
    fresh.curv_min = active.curv_min;
    fresh.persist = active.persist;
    fresh.backstop = active.peak_backstop;
    fresh.knee_shift = active.knee_shift;
    fresh.base_shift = active.base_shift;
    fresh.base_bound = active.base_bound[BASE_W-1] ? '1 : active.base_bound[BOUND_W-1:0];
  end

  // Smallest on-time with 3 + PERSIST useful strobes. The first post-blanking
  // strobe comes 'align' clocks after r + BLANK, and a strobe at t is useful
  // while t <= r + TON - ADC_LAT - 6.
  assign align = SLOT - SLOT_W'(active.adc_lat) - slot - 1'b1 - SLOT_W'(active.dt_lh)
      - SLOT_W'(active.blank);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slope_min_q <= '0;
    end else if (start) begin
      slope_min_q <= MODE_W'(active.adc_lat) + MODE_W'(active.blank) + MODE_W'(align)
          + MODE_W'(14) + MODE_W'({active.persist, 2'b00});
    end
  end

  // Correction and baseline, three clocks after the start. The correction is held
  // as C + 1/2 in 1/128 of Q.4, the step from the lane included, so its integer
  // part is C rounded to Q.4 and its clamp bounds are +-BASE_BOUND + 1/2. The
  // expected slope is added to every clamp candidate in parallel to keep one
  // adder on the path. The pre-check's rise R, the finer expected slope rounded
  // up plus four times the correction, is formed the same way.
  localparam int RSUM_W = STEP_INT_W + 3;
  localparam logic signed [STEP_W-1:0] HALF_T = STEP_W'(CORR_HALF);

  logic signed [STEP_INT_W-1:0] bound;
  logic signed [STEP_W-1:0] bound_t;
  logic signed [STEP_INT_W-1:0] expected_wide;
  logic signed [RSUM_W-1:0] up_wide;
  logic above;
  logic below;
  logic signed [BASE_W-1:0] early_int;
  logic signed [BASE_W-1:0] corr_next;
  logic [CORR_FRAC_W-1:0] frac_next;
  logic signed [STEP_INT_W:0] base_sum;
  logic signed [RSUM_W-1:0] rise_sum;
  logic [BASE_W-1:0] base_next;
  logic [PRE_BASE_W-1:0] up_q;
  logic [PRE_BASE_W-1:0] pre_base_q;

  assign bound = STEP_INT_W'(previous_q.base_bound);
  assign bound_t = (STEP_W'(bound) <<< CORR_FRAC_W) + HALF_T;
  assign expected_wide = STEP_INT_W'(newest_q.expected);
  assign up_wide = RSUM_W'(up_q);
  // The finished cycle moved to the older record at the start
  assign eligible = previous_q.valid && previous_q.armed && previous_q.teach && !previous_q.ceiling;
  assign above = early_q > bound_t;
  assign below = early_q < HALF_T + HALF_T - bound_t;
  assign early_int = BASE_W'(early_q >>> CORR_FRAC_W);

  always_comb begin
    if (!eligible) begin
      corr_next = corr_q;
      frac_next = frac_q;
      base_sum  = (STEP_INT_W + 1)'(expected_wide) + (STEP_INT_W + 1)'(corr_q);
      rise_sum  = up_wide + (RSUM_W'(corr_q) <<< 2);
    end else if (above) begin
      corr_next = BASE_W'(bound);
      frac_next = CORR_HALF;
      base_sum  = (STEP_INT_W + 1)'(expected_wide) + (STEP_INT_W + 1)'(bound);
      rise_sum  = up_wide + (RSUM_W'(bound) <<< 2);
    end else if (below) begin
      corr_next = BASE_W'(-bound);
      frac_next = CORR_HALF;
      base_sum  = (STEP_INT_W + 1)'(expected_wide) - (STEP_INT_W + 1)'(bound);
      rise_sum  = up_wide - (RSUM_W'(bound) <<< 2);
    end else begin
      corr_next = early_int;
      frac_next = early_q[CORR_FRAC_W-1:0];
      base_sum  = (STEP_INT_W + 1)'(expected_wide) + (STEP_INT_W + 1)'(early_int);
      rise_sum  = up_wide + (RSUM_W'(early_int) <<< 2);
    end
  end

  assign base_next = base_sum[STEP_INT_W] ? '0 : BASE_W'(base_sum);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q <= '0;
      pre_base_q <= '0;
    end else begin
      if (since[0]) begin
        up_q <= PRE_BASE_W'(newest_q.rise_fine) + PRE_BASE_W'(newest_q.rise_up);
      end
      if (since[2]) begin
        pre_base_q <= rise_sum[RSUM_W-1] ? '0 : PRE_BASE_W'(rise_sum);
      end
    end
  end

  // On-time and mode, four clocks after the start
  logic [TON_W-1:0] ton_now;
  logic slope_now;

  assign ton_now   = ton_valid ? ton : ton_q;
  assign slope_now = ton_now >= TON_W'(slope_min_q);

  // Pre-check compare, from five clocks after the start: R (j + 1) >= G, where j
  // is the on-time that a request raised from this clock would leave and G the
  // gap to the limit at the rise in 1/256 LSB.
  logic signed [PRE_W-1:0] pre_diff;
  logic fire_pre;

  assign pre_diff = PRE_W'(rise_q) - gap_q;
  assign fire_pre = run_q && delay_q == '0 && !newest_q.req && !pre_diff[PRE_W-1];

  // Cycle records
  always_comb begin
    newest_d   = newest_q;
    previous_d = previous_q;

    if (hit) begin
      if (hit_newest) begin
        newest_d.req = 1'b1;
      end else begin
        previous_d.req = 1'b1;
      end
    end
    if (early_valid) begin
      if (newest_q.valid && newest_q.cyc == early_cyc) begin
        newest_d.teach = 1'b1;
      end else if (previous_q.valid && previous_q.cyc == early_cyc) begin
        previous_d.teach = 1'b1;
      end
    end

    if (since[2]) begin
      newest_d.base = base_next;
    end
    if (since[3]) begin
      newest_d.slope = slope_now;
      newest_d.peak = !slope_now || newest_q.backstop;
      newest_d.ratio_base = newest_q.ratio * newest_q.base;
    end
    if (fire_pre) begin
      newest_d.req = 1'b1;
    end

    if (start) begin
      previous_d = newest_d;
      newest_d   = fresh;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_q   <= '0;
      previous_q <= '0;
    end else begin
      newest_q   <= newest_d;
      previous_q <= previous_d;
    end
  end

  // Correction learning, three clocks after the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_q <= '0;
      corr_q  <= '0;
      frac_q  <= CORR_HALF;
    end else begin
      if (early_valid) begin
        early_q <= early_step;
      end
      if (since[2]) begin
        corr_q <= corr_next;
        frac_q <= frac_next;
      end
    end
  end

  // On-time of the cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ton_q <= '0;
    end else if (start) begin
      ton_q <= '0;
    end else if (ton_valid) begin
      ton_q <= ton;
    end
  end

  // Newest off-time sample, its age on the lane and its cycle. An on-time sample
  // after it means it was taken before the last pulse, so it is no longer used.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      off_q     <= '0;
      off_cyc_q <= '0;
      off_ok_q  <= 1'b0;
      off_age_q <= AGE_OLD;
    end else if (off_valid) begin
      off_q     <= off_current;
      off_cyc_q <= off_cyc;
      off_ok_q  <= 1'b1;
      off_age_q <= AGE_W'(1);
    end else begin
      if (on_valid) begin
        off_ok_q <= 1'b0;
      end
      if (off_age_q != AGE_OLD) begin
        off_age_q <= off_age_q + 1'b1;
      end
    end
  end

  // Clocks since hs_on last fell, so that a sample taken before the last pulse
  // is not used
  localparam int SINCE_W = 7;
  localparam logic [SINCE_W-1:0] SINCE_OLD = '1;

  logic hs_q;
  logic [SINCE_W-1:0] since_fall_q;
  logic [SINCE_W-1:0] since_fall_now;
  logic after_fall;
  logic counted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hs_q <= 1'b0;
      since_fall_q <= SINCE_OLD;
    end else begin
      hs_q <= hs;
      if (hs_q && !hs) begin
        since_fall_q <= SINCE_W'(1);
      end else if (since_fall_q != SINCE_OLD) begin
        since_fall_q <= since_fall_q + 1'b1;
      end
    end
  end

  assign since_fall_now = (hs_q && !hs) ? '0 : since_fall_q;

  // A commit activation between two starts leaves the sample taken under the old
  // settings, so such a cycle counts no fall, which can only cut early
  assign counted = newest_q.in_window && newest_q.settled;

  // Commit activations since the previous start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moved_q <= 1'b1;
    end else if (start) begin
      moved_q <= activate;
    end else if (activate) begin
      moved_q <= 1'b1;
    end
  end

  // Gap to the limit at the rise, G = 256 (L - x) - 128 + F k + D. Two clocks
  // after the start the sample is taken with its clock count k, then F k and the
  // scaled gap plus D are formed side by side, and their sum is ready four clocks
  // after the start. The sample counts half an LSB high to cover its rounding.
  // With Vout more than PG_WIN below the reference the reference does not stand
  // for Vout, so the sample itself is taken as the current at the rise.
  logic signed [CUR_W-1:0] x_now;
  logic [AGE_W-1:0] age_now;
  logic [CYC_W-1:0] x_cyc_now;
  logic x_ok_now;
  logic usable;

  assign x_now = off_valid ? off_current : off_q;
  assign age_now = off_valid ? '0 : off_age_q;
  assign x_cyc_now = off_valid ? off_cyc : off_cyc_q;
  assign x_ok_now = off_valid || (off_ok_q && !on_valid);
  assign after_fall = since_fall_now == SINCE_OLD
      || since_fall_now >= SINCE_W'(age_now) + SINCE_W'(newest_q.lag);
  assign usable = x_ok_now && age_now != AGE_OLD && x_cyc_now + 1'b1 == newest_q.cyc && after_fall;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      use_q    <= 1'b0;
      fall_k_q <= '0;
      lx_q     <= '0;
      fall_q   <= '0;
      near_q   <= '0;
      dead_q   <= '0;
      gap_q    <= '0;
    end else begin
      if (since[0]) begin
        dead_q <= (counted ? DM_W'(newest_q.dead_fall) : '0) - HALF_LSB;
      end
      if (since[1]) begin
        use_q    <= usable;
        fall_k_q <= counted ? FALL_K_W'(age_now) + FALL_K_W'(newest_q.fall_clocks) : '0;
        lx_q     <= GAP_W'(newest_q.limit) - GAP_W'(x_now);
      end
      if (since[2]) begin
        fall_q <= FALL_W'(newest_q.off_slope) * FALL_W'(fall_k_q);
        near_q <= (NEAR_W'(lx_q) <<< 8) + NEAR_W'(dead_q);
      end
      if (since[3]) begin
        gap_q <= PRE_W'(near_q) + PRE_W'(fall_q);
      end
    end
  end

  // Pre-check schedule. Five clocks after the start a request would leave
  // PRECHECK_LAT - DT_LH clocks of on-time. With a shorter DT_LH the rise starts
  // that many steps ahead, and with a longer one it waits for the clock before r.
  // lead_q holds that on-time plus one, from 1 to 7.
  logic [RISE_W-1:0] lead_a;
  logic [RISE_W-1:0] lead_b;
  logic lead_seven;

  // B times a lead of at most seven is two shifted terms, with 7 B = 8 B - B
  if (PRECHECK_LAT > 6) begin : g_lead_check
    $error("the pre-check lead needs more than two terms");
  end

  assign lead_seven = lead_q == LEAD_W'(7);
  assign lead_a = lead_seven ? RISE_W'(pre_base_q) << 3
      : lead_q[2] ? RISE_W'(pre_base_q) << 2
      : lead_q[1] ? RISE_W'(pre_base_q) << 1 : '0;
  assign lead_b = lead_q == LEAD_W'(6) ? RISE_W'(pre_base_q) << 1
      : lead_q[0] ? RISE_W'(pre_base_q) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_q  <= '0;
      delay_q <= '0;
      run_q   <= 1'b0;
    end else begin
      if (start) begin
        run_q <= 1'b0;
        if (active.dt_lh < DT_W'(PRECHECK_LAT)) begin
          lead_q  <= LEAD_W'(DT_W'(PRECHECK_LAT + 1) - active.dt_lh);
          delay_q <= '0;
        end else begin
          lead_q  <= LEAD_W'(1);
          delay_q <= active.dt_lh - DT_W'(PRECHECK_LAT);
        end
      end else if (since[3]) begin
        run_q <= use_q && ton_now >= TON_W'(lead_q);
      end else if (run_q) begin
        if (fire_pre) begin
          run_q <= 1'b0;
        end else if (delay_q != '0) begin
          delay_q <= delay_q - 1'b1;
        end else begin
          run_q <= left_q > TON_W'(1);
        end
      end
    end
  end

  // The late start port stays off these enables, because a start clears run_q
  // before the rise or the on-time count is used again. A slope-mode cycle counts
  // down from the smallest slope-mode on-time instead of its own, so its last
  // request leaves one clock less than that. Both differences are formed beside
  // the mode compare, which only selects between them.
  logic [LEAD_W-1:0] ahead;
  logic [ TON_W-1:0] left_ton;
  logic [ TON_W-1:0] left_slope;

  assign ahead = lead_q - 1'b1;
  assign left_ton = ton_now - TON_W'(ahead);
  assign left_slope = TON_W'(slope_min_q) - TON_W'(ahead);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_q <= '0;
      rise_q <= '0;
    end else if (since[3]) begin
      rise_q <= lead_seven ? lead_a - lead_b : lead_a + lead_b;
      left_q <= slope_now ? left_slope : left_ton;
    end else if (run_q && delay_q == '0) begin
      rise_q <= rise_q + RISE_W'(pre_base_q);
      left_q <= left_q - 1'b1;
    end
  end

  // Learned knee, its floor and its ceiling; a load wins over a learning update.
  // The knee moves towards the confirming sample capped at the loaded value,
  // because that sample lies past the bend by up to the detection latency. The
  // cap is chosen beside the two differences, so the update keeps one subtract,
  // one shift and one add.
  localparam logic signed [CUR_MAX_W-1:0] KNEE_RESET = phase_cfg_reset().knee_init;
  localparam logic signed [CUR_MAX_W-1:0] FLOOR_RESET = KNEE_RESET - (KNEE_RESET >>> 2);

  logic signed [CUR_MAX_W-1:0] ceiling_q;
  logic signed [CUR_MAX_W:0] to_sample;
  logic signed [CUR_MAX_W:0] to_ceiling;
  logic signed [CUR_MAX_W:0] knee_step;
  logic signed [CUR_MAX_W-1:0] floor_init;
  logic above_floor;
  logic above_ceiling;

  assign to_sample     = (CUR_MAX_W + 1)'(learn_current) - (CUR_MAX_W + 1)'(knee_q);
  assign to_ceiling    = (CUR_MAX_W + 1)'(ceiling_q) - (CUR_MAX_W + 1)'(knee_q);
  assign above_ceiling = CUR_MAX_W'(learn_current) > ceiling_q;
  assign knee_step     = (above_ceiling ? to_ceiling : to_sample) >>> learn_shift;
  assign floor_init    = knee_init - (knee_init >>> 2);
  assign above_floor   = CUR_MAX_W'(learn_current) >= floor_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      knee_q    <= KNEE_RESET;
      floor_q   <= FLOOR_RESET;
      ceiling_q <= KNEE_RESET;
    end else if (knee_load) begin
      knee_q    <= knee_init;
      floor_q   <= floor_init;
      ceiling_q <= knee_init;
    end else if (learn && above_floor) begin
      knee_q <= CUR_MAX_W'((CUR_MAX_W + 1)'(knee_q) + knee_step);
    end
  end

  assign newest = newest_q;
  assign previous = previous_q;
  assign corr = corr_q;
  assign corr_frac = frac_q;
  assign knee = knee_q;
  assign precheck = fire_pre;

endmodule
