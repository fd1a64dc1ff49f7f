// Formal properties of one PWM phase, bound into every fg_dpwm_phase
module fg_dpwm_props
  import fg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input kill_e kill,
    input logic  in_mask,

    input logic [ PERIOD_W-1:0] period,
    input logic [     DT_W-1:0] dt_lh,
    input logic [     DT_W-1:0] dt_hl,
    input logic [MIN_OFF_W-1:0] min_off,
    input logic [    TON_W-1:0] max_on,

    input logic             trunc_req,
    input logic [CYC_W-1:0] trunc_cyc,

    input logic             hs_on,
    input logic             ls_on,
    input logic             start,
    input logic [CYC_W-1:0] cyc,
    input logic [TON_W-1:0] ton,

    // Sequencer internals
    input logic [          2:0] state,
    input logic [    TON_W-1:0] timer,
    input logic                 stage1,
    input logic                 stage2,
    input logic                 skip,
    input logic                 hold,
    input logic                 from_low_l,
    input logic [   DUTY_W+1:0] sum_l,
    input logic [ PERIOD_W-1:0] period_l,
    input logic [     DT_W-1:0] dt_lh_l,
    input logic [     DT_W-1:0] dt_hl_l,
    input logic [ MIN_ON_W-1:0] min_on_l,
    input logic [MIN_OFF_W-1:0] min_off_l,
    input logic [    TON_W-1:0] ub_l
);

  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_DEAD_LH = 3'd1;
  localparam logic [2:0] S_HIGH = 3'd2;
  localparam logic [2:0] S_DEAD_HL = 3'd3;
  localparam logic [2:0] S_LOW = 3'd4;
  localparam int LOW_RUN_W = DT_W + 1;
  localparam int HIGH_RUN_W = TON_W + 1;
  localparam int SHADOW_W = DUTY_W + 2 + PERIOD_W + 2 * DT_W + MIN_ON_W + MIN_OFF_W + TON_W;

  // Reset in the first clock
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // Our own copy of the settings a start takes, and the bound they give
  logic [DT_W-1:0] own_dt_lh;
  logic [DT_W-1:0] own_dt_hl;
  logic [PERIOD_W-1:0] own_period;
  logic [MIN_OFF_W-1:0] own_min_off;
  logic [TON_W-1:0] own_max_on;
  logic [TON_W-1:0] own_bound;
  integer room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_dt_lh   <= DT_W'(DT_MIN);
      own_dt_hl   <= DT_W'(DT_MIN);
      own_period  <= '0;
      own_min_off <= '0;
      own_max_on  <= '0;
    end else if (start) begin
      own_dt_lh   <= (dt_lh > DT_W'(DT_MIN)) ? dt_lh : DT_W'(DT_MIN);
      own_dt_hl   <= (dt_hl > DT_W'(DT_MIN)) ? dt_hl : DT_W'(DT_MIN);
      own_period  <= period;
      own_min_off <= min_off;
      own_max_on  <= max_on;
    end
  end

  always_comb begin
    room = integer'(own_period) - integer'(own_dt_lh) - integer'(own_dt_hl) - integer'(own_min_off);
    if (room <= 0) own_bound = '0;
    else if (integer'(own_max_on) < room) own_bound = own_max_on;
    else own_bound = TON_W'(room);
  end

  // History of the gate enables and of the requests
  logic [LOW_RUN_W-1:0] low_run;
  logic [HIGH_RUN_W-1:0] high_run;
  logic [LOW_RUN_W-1:0] since_high;
  logic hs_before;
  logic ls_before;
  logic high_since_low;
  logic cut_due;
  logic low_due;
  logic start_before;
  logic running_before;
  logic [SHADOW_W-1:0] shadow;
  logic [SHADOW_W-1:0] shadow_before;

  assign shadow = {sum_l, period_l, dt_lh_l, dt_hl_l, min_on_l, min_off_l, ub_l};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_run <= '0;
      high_run <= '0;
      since_high <= '0;
      hs_before <= 1'b0;
      ls_before <= 1'b0;
      high_since_low <= 1'b0;
      cut_due <= 1'b0;
      low_due <= 1'b0;
      start_before <= 1'b0;
      running_before <= 1'b0;
      shadow_before <= '0;
    end else begin
      low_run <= (hs_on || ls_on) ? '0 : (&low_run ? low_run : low_run + 1'b1);
      high_run <= hs_on ? high_run + 1'b1 : '0;
      since_high <= hs_on ? '0 : (&since_high ? since_high : since_high + 1'b1);
      hs_before <= hs_on;
      ls_before <= ls_on;
      high_since_low <= ls_on ? 1'b0 : (high_since_low || hs_on);
      cut_due <= (trunc_req && trunc_cyc == cyc) || kill != KILL_NONE;
      low_due <= kill != KILL_NONE && (kill != KILL_LS_TIME || !in_mask);
      start_before <= start;
      running_before <= 1'b1;
      shadow_before <= shadow;
    end
  end

  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      // (1) no overlap, dead times at least their latched values
      assert (!(hs_on && ls_on));
      if (hs_on && !hs_before) assert (low_run >= LOW_RUN_W'(dt_lh_l));
      // A held cycle may raise ls_on again when hs_on has not risen since it fell
      if (ls_on && !ls_before) assert (since_high >= LOW_RUN_W'(dt_hl_l) || !high_since_low);
      assert (dt_lh_l >= DT_W'(DT_MIN) && dt_hl_l >= DT_W'(DT_MIN));

      // (2) on-time within the latched bound, cut by a matching request or a kill
      if (hs_on) assert (high_run < HIGH_RUN_W'(own_bound));
      if (cut_due) assert (!hs_on);
      if (low_due) assert (!ls_on);

      // (4) the shadow holds between starts and matches the settings of the start
      if (running_before && !start_before) assert (shadow == shadow_before);
      assert (dt_lh_l == own_dt_lh && dt_hl_l == own_dt_hl && period_l == own_period);
      assert (min_off_l == own_min_off && ub_l == own_bound);

      // Helpers that make the proof inductive
      assert (state <= S_LOW);
      assert (hs_on == (state == S_HIGH));
      assert (ls_on == (state == S_LOW || hold));
      if (hold) begin
        assert (state == S_DEAD_LH || state == S_DEAD_HL);
        if (stage1) assert ($signed(sum_l) <= 0);
        if (stage2) assert (skip);
        if (!stage1 && !stage2) assert (ton == '0);
      end
      if (state == S_DEAD_LH && from_low_l) assert (!high_since_low);
      if (state == S_HIGH) begin
        assert (HIGH_RUN_W'(high_run) + HIGH_RUN_W'(timer) + 1'b1 == HIGH_RUN_W'(ton));
        assert (ton <= ub_l);
      end else begin
        assert (high_run == '0 || hs_before);
      end
      if (state == S_DEAD_LH) begin
        assert (timer < TON_W'(dt_lh_l));
        if (!hold) assert (integer'(low_run) + integer'(timer) + 1 >= integer'(dt_lh_l));
      end
      if (state == S_DEAD_HL) begin
        assert (timer < TON_W'(dt_hl_l));
        if (!hold) assert (integer'(low_run) + integer'(timer) + 1 >= integer'(dt_hl_l));
        assert (integer'(since_high) + integer'(timer) + 1 >= integer'(dt_hl_l));
      end
      if (state == S_LOW) assert (since_high >= LOW_RUN_W'(dt_hl_l));
      if (stage1) assert (state == S_DEAD_LH && timer == TON_W'(dt_lh_l) - 1'b1);
      if (stage2) begin
        assert (state == S_IDLE || state == S_DEAD_HL ||
                (state == S_DEAD_LH && timer == TON_W'(dt_lh_l) - 2'd2));
      end
      if (!stage1 && !stage2) assert (ton <= ub_l);

      // Reachability
      cover (hs_on && !hs_before);
      cover (ls_on && !ls_before && low_run == LOW_RUN_W'(dt_hl_l) && hs_before == 1'b0);
      cover (hs_before && cut_due && kill == KILL_NONE);
      cover (ls_on && kill == KILL_LS_TIME && !ls_before);
      cover (ls_on && !ls_before && low_run > LOW_RUN_W'(dt_hl_l));
      cover (hold && ls_before && state == S_DEAD_HL && timer == '0);
      cover (hold && ls_on && !ls_before);
      cover (hs_on && high_run + 1'b1 == HIGH_RUN_W'(own_bound) && ub_l > TON_W'(4));
    end
  end

endmodule

bind fg_dpwm_phase fg_dpwm_props u_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .kill      (kill),
    .in_mask   (in_mask),
    .period    (period),
    .dt_lh     (dt_lh),
    .dt_hl     (dt_hl),
    .min_off   (min_off),
    .max_on    (max_on),
    .trunc_req (trunc_req),
    .trunc_cyc (trunc_cyc),
    .hs_on     (hs_on),
    .ls_on     (ls_on),
    .start     (start),
    .cyc       (cyc),
    .ton       (ton),
    .state     (state),
    .timer     (timer),
    .stage1    (stage1),
    .stage2    (stage2),
    .skip      (skip),
    .hold      (hold),
    .from_low_l(from_low_l),
    .sum_l     (sum_l),
    .period_l  (period_l),
    .dt_lh_l   (dt_lh_l),
    .dt_hl_l   (dt_hl_l),
    .min_on_l  (min_on_l),
    .min_off_l (min_off_l),
    .ub_l      (ub_l)
);
