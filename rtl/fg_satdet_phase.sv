// Per-phase cycle state of the saturation detector.
// At each start we push a new cycle record and keep the previous one, because
// samples of the old on-time still arrive for up to 34 clocks after the start.
// Three to five clocks after the start the baseline correction is updated, the
// mode is chosen from the on-time and, in peak mode, the pre-check may request.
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
    input logic                        armed,
    input logic signed [CUR_MAX_W-1:0] knee_init,
    input logic                        knee_load,

    // Events from the lane
    input logic                      hit,
    input logic                      hit_newest,
    input logic                      off_valid,
    input logic signed [  CUR_W-1:0] off_current,
    input logic                      learn,
    input logic signed [  CUR_W-1:0] learn_current,
    input logic        [SHIFT_W-1:0] learn_shift,
    input logic                      early_valid,
    input logic        [  CYC_W-1:0] early_cyc,
    input logic signed [ STEP_W-1:0] early_step,

    output cycle_t                      newest,
    output cycle_t                      previous,
    output logic signed [   BASE_W-1:0] corr,
    output logic signed [CUR_MAX_W-1:0] knee,
    output logic                        precheck
);

  localparam int MODE_W = 9;
  localparam int LOW_W = 6;
  localparam int GAP_W = LIMIT_W + 1;
  localparam int PRE_W = BASE_W + TON_W + 2;

  cycle_t newest_q;
  cycle_t previous_q;
  cycle_t newest_d;
  cycle_t previous_d;
  cycle_t fresh;

  logic [4:0] since;
  logic eligible;
  logic signed [STEP_W-1:0] early_q;
  logic signed [BASE_W-1:0] corr_q;
  logic signed [CUR_MAX_W-1:0] knee_q;
  logic signed [CUR_MAX_W-1:0] floor_q;
  logic [TON_W-1:0] ton_q;
  logic signed [CUR_W-1:0] off_q;
  logic signed [CUR_W-1:0] snap_q;
  logic [MODE_W-1:0] slope_min_q;
  logic [BASE_W+LOW_W-1:0] product_lo_q;
  logic [BASE_W+TON_W-LOW_W-1:0] product_hi_q;
  logic signed [GAP_W-1:0] gap_q;
  logic live_q;

  // Clocks after the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since <= '0;
    end else begin
      since <= {since[3:0], start};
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
    fresh.ratio = active.ratio;
    fresh.margin = active.slope_margin;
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

  // Correction and baseline, three clocks after the start. The expected slope is
  // added to every clamp candidate in parallel to keep one adder on the path.
  logic signed [STEP_W-1:0] bound;
  logic signed [STEP_W-1:0] expected_wide;
  logic above;
  logic below;
  logic signed [BASE_W-1:0] corr_next;
  logic signed [STEP_W:0] base_sum;
  logic [BASE_W-1:0] base_next;

  assign bound = STEP_W'(previous_q.base_bound);
  assign expected_wide = STEP_W'(newest_q.expected);
  // The finished cycle moved to the older record at the start
  assign eligible = previous_q.valid && previous_q.armed && previous_q.teach;
  assign above = early_q > bound;
  assign below = early_q < -bound;

  always_comb begin
    if (!eligible) begin
      corr_next = corr_q;
      base_sum  = (STEP_W + 1)'(expected_wide) + (STEP_W + 1)'(corr_q);
    end else if (above) begin
      corr_next = BASE_W'(bound);
      base_sum  = (STEP_W + 1)'(expected_wide) + (STEP_W + 1)'(bound);
    end else if (below) begin
      corr_next = BASE_W'(-bound);
      base_sum  = (STEP_W + 1)'(expected_wide) - (STEP_W + 1)'(bound);
    end else begin
      corr_next = BASE_W'(early_q);
      base_sum  = (STEP_W + 1)'(expected_wide) + (STEP_W + 1)'(early_q);
    end
  end

  assign base_next = base_sum[STEP_W] ? '0 : BASE_W'(base_sum);

  // On-time, off-time sample and mode, four clocks after the start
  logic [TON_W-1:0] ton_now;
  logic signed [CUR_W-1:0] snap_now;
  logic signed [CUR_W-1:0] snap_use;
  logic slope_now;

  assign ton_now   = ton_valid ? ton : ton_q;
  assign snap_now  = off_valid ? off_current : off_q;
  assign snap_use  = ton_valid ? snap_now : snap_q;
  assign slope_now = ton_now >= TON_W'(slope_min_q);

  // Pre-check, five clocks after the start: x + floor(B * TON / 64) >= limit.
  // B * TON is kept as two partial products so that the multiply and the
  // compare each get a clock.
  logic signed [PRE_W-1:0] pre_sum;
  logic fire_pre;

  assign pre_sum = PRE_W'($signed(
      {2'b00, product_hi_q, {LOW_W{1'b0}}}
  )) + PRE_W'($signed(
      {2'b00, product_lo_q}
  )) - (PRE_W'(gap_q) <<< 6);
  assign fire_pre = since[4] && !newest_q.slope && live_q && !newest_q.req && !pre_sum[PRE_W-1];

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
    end else begin
      if (early_valid) begin
        early_q <= early_step;
      end
      if (since[2]) begin
        corr_q <= corr_next;
      end
    end
  end

  // Pre-check operands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ton_q <= '0;
      off_q <= '0;
      snap_q <= '0;
      product_lo_q <= '0;
      product_hi_q <= '0;
      gap_q <= '0;
      live_q <= 1'b0;
    end else begin
      if (start) begin
        ton_q <= '0;
      end else if (ton_valid) begin
        ton_q <= ton;
      end
      if (off_valid) begin
        off_q <= off_current;
      end
      if (ton_valid) begin
        snap_q <= snap_now;
      end
      if (since[3]) begin
        product_lo_q <= newest_q.base * ton_now[LOW_W-1:0];
        product_hi_q <= newest_q.base * ton_now[TON_W-1:LOW_W];
        gap_q <= GAP_W'(newest_q.limit) - GAP_W'(snap_use);
        live_q <= ton_now != '0;
      end
    end
  end

  // Learned knee and its floor; a load wins over a learning update
  logic signed [CUR_MAX_W:0] knee_step;
  logic signed [CUR_MAX_W-1:0] floor_init;
  logic above_floor;

  assign knee_step   = ((CUR_MAX_W + 1)'(learn_current) - (CUR_MAX_W + 1)'(knee_q)) >>> learn_shift;
  assign floor_init  = knee_init - (knee_init >>> 2);
  assign above_floor = CUR_MAX_W'(learn_current) >= floor_q;

  always_ff @(posedge clk) begin
    if (!rst_n || knee_load) begin
      knee_q  <= knee_init;
      floor_q <= floor_init;
    end else if (learn && above_floor) begin
      knee_q <= CUR_MAX_W'((CUR_MAX_W + 1)'(knee_q) + knee_step);
    end
  end

  assign newest = newest_q;
  assign previous = previous_q;
  assign corr = corr_q;
  assign knee = knee_q;
  assign precheck = fire_pre;

endmodule
