// Voltage loop: error intake, compensator with two coefficient sets, nonlinear load-step path
// and anti-windup on the delivered duty. Each accepted sample starts a fixed schedule on one
// pipelined multiplier, whose first products give the command VLOOP_LAT clocks after the valid
// while the rest moves the history by the shortfall, the feed-forward and the ramp lift and sums
// both sets' history terms for the next sample. Soft start begins from a preloaded history, and
// the PWM starts no phase until the first sample's command is out.
module fg_vloop
  import fg_pkg::*;
  import fg_vloop_pkg::*;
#(
    parameter int NUM_PHASES = 6
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          verr_valid,
    input logic             [VERR_W-1:0] verr_code,
    input logic                          vin_valid,
    input logic             [ VIN_W-1:0] vin_code,
          fg_cfg_if.sink                 cfg,
          fg_pwm_if.sink                 pwm,
          fg_phase_if.sink               phases,
          fg_seq_if.sink                 seq,
          fg_loop_if.source              loop,
          fg_stat_if.vloop               stat
);

  localparam int GAP = 16;
  localparam int GAP_W = $clog2(GAP + 1);

  localparam int MUL_X_W = 27;
  localparam int MUL_Y_W = 35;
  localparam int PROD_W = MUL_X_W + MUL_Y_W;
  localparam int MUL_LAT = 4;

  localparam int SUM_W = 40;  // u[n] and history sums, 2^-32 duty
  localparam logic signed [V_W-1:0] V_MIN = -(V_W'(64'h1_0000_0000));
  localparam int CLAMP_W = 32;
  localparam int SF_W = 33;
  localparam logic [SF_W-1:0] SF_MAX = SF_W'(64'h1_0000_0000);
  localparam int CMD_W = 28;
  localparam int B_SHIFT = HIST_FRAC - B_COEF_FRAC;
  localparam int HALF_SHIFT = HIST_FRAC - DUTY_W - 1;

  // Shortfall, from the pending losses in 2^-24 duty
  localparam int SF_SHIFT = 8;

  // On-time bound in duty, floor(UB * RECIP / 2^16), from two partial products
  localparam int ROOM_W = PERIOD_W + 2;
  localparam int RECIP_LOW_W = 13;
  localparam int BOUND_W = TON_W + RECIP_W;
  localparam int BOUND_SHIFT = HIST_FRAC - DUTY_W;

  // Reference feed-forward, 2^-32 duty per reference code
  localparam int FF_SUM_W = 32;
  localparam logic signed [V_W-1:0] V_MAX = V_W'(64'hFFFF_FFFF);


  // Widths of the preloaded history

  // Schedule steps, counted in clocks after the accepted valid. The last history product
  // must land by step 19, the clock before the next sample's b0 product at the earliest.
  // The shift step meets the next sample's first clock when samples come every 16 clocks.
  localparam int STEP_W = 5;
  localparam logic [STEP_W-1:0] STEP_NL = 5'd1;
  localparam logic [STEP_W-1:0] STEP_B1_A = 5'd2;
  localparam logic [STEP_W-1:0] STEP_B1_B = 5'd3;
  localparam logic [STEP_W-1:0] STEP_SF = 5'd4;
  localparam logic [STEP_W-1:0] STEP_B2_A = 5'd5;
  localparam logic [STEP_W-1:0] STEP_B2_B = 5'd6;
  localparam logic [STEP_W-1:0] STEP_A2_A = 5'd10;
  localparam logic [STEP_W-1:0] STEP_A2_B = 5'd11;
  localparam logic [STEP_W-1:0] STEP_A3_A = 5'd12;
  localparam logic [STEP_W-1:0] STEP_A3_B = 5'd13;
  localparam logic [STEP_W-1:0] STEP_A1_A = 5'd14;
  localparam logic [STEP_W-1:0] STEP_A1_B = 5'd15;
  localparam logic [STEP_W-1:0] STEP_SHIFT = 5'd16;
  localparam logic [STEP_W-1:0] STEP_CLAMP = 5'd5;
  localparam logic [STEP_W-1:0] STEP_RAISE = 5'd6;
  localparam logic [STEP_W-1:0] STEP_GAP = 5'd7;
  localparam logic [STEP_W-1:0] STEP_BOUND = 5'd8;
  localparam logic [STEP_W-1:0] STEP_SETTLE = 5'd9;
  localparam logic [STEP_W-1:0] STEP_LOWER = 5'd9;

  typedef enum logic [2:0] {
    PROD_NONE,
    PROD_U,
    PROD_NL,
    PROD_SF,
    PROD_B,
    PROD_A
  } prod_kind_e;

  typedef struct packed {
    prod_kind_e kind;
    logic       set_b;
  } prod_tag_t;

  localparam prod_tag_t TAG_NONE = '{kind: PROD_NONE, set_b: 1'b0};

  // Error intake
  logic signed [VERR_W-1:0] code;
  logic [GAP_W-1:0] quiet;
  logic accept;
  logic err_valid_q;
  logic signed [VERR_W-1:0] err_q;
  logic verr_early_q;

  assign code   = verr_code;
  assign accept = verr_valid && quiet == GAP_W'(GAP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet        <= GAP_W'(GAP);
      err_valid_q  <= 1'b0;
      err_q        <= '0;
      verr_early_q <= 1'b0;
    end else begin
      if (accept) begin
        quiet <= GAP_W'(1);
      end else if (quiet != GAP_W'(GAP)) begin
        quiet <= quiet + GAP_W'(1);
      end
      err_valid_q  <= accept;
      verr_early_q <= verr_valid && !accept;
      if (accept) begin
        err_q <= code;
      end
    end
  end

  // Gating and schedule
  logic running;
  logic loaded;
  logic preload_begin;
  logic start;
  logic busy;
  logic [STEP_W-1:0] step;
  logic freeze_now;
  logic hold_history;

  assign running = (seq.state == SEQ_SOFT_START || seq.state == SEQ_RUN) && !seq.restart;
  assign start   = accept && running && loaded;

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      busy <= 1'b0;
      step <= '0;
    end else if (start) begin
      busy <= 1'b1;
      step <= STEP_W'(1);
    end else if (busy) begin
      busy <= step != STEP_SHIFT;
      step <= step + STEP_W'(1);
    end
  end

  // Set choice and nonlinear term of the sample at the port
  logic [VERR_W-1:0] magnitude;
  logic [VERR_W-1:0] excess;
  logic engage;
  logic set_b_now;
  logic signed [VERR_W:0] nl_err_now;

  assign magnitude = code[VERR_W-1] ? VERR_W'(-code) : VERR_W'(code);
  assign excess = magnitude - VERR_W'(cfg.active.nl_thresh);
  assign engage = cfg.active.nl_en && magnitude > VERR_W'(cfg.active.nl_thresh);
  assign set_b_now = cfg.active.coef_sel || (engage && cfg.active.nl_use_b);

  always_comb begin
    nl_err_now = '0;
    if (engage) begin
      nl_err_now = code[VERR_W-1] ? -$signed({1'b0, excess}) : $signed({1'b0, excess});
    end
  end

  // Error window. The compensator's b terms take the mean of the last 2^ERR_AVG errors, in
  // units of 1/16 LSB, so the ripple of the output does not toggle b0 e between the phase
  // starts. The nonlinear path and the protection keep the raw sample.
  logic signed [MEAN_W-1:0] mean_now;

  fg_vloop_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .start(start),
      .code(code),
      .cfg(cfg),
      .mean_now(mean_now)
  );

  // Settings and coefficients of the accepted clock. The history products of sample n use
  // these, and u[n+1] adds them to the b0 of its own clock, so a new set acts fully from the
  // second sample after its activation.
  logic signed [MEAN_W-1:0] err_now;
  logic set_b;
  logic nl_on;
  logic signed [VERR_W:0] nl_err;
  logic [NL_GAIN_W-1:0] nl_gain;
  logic [DUTY_W-1:0] duty_max;
  logic [RECIP_W-1:0] recip;
  logic signed [ROOM_W-1:0] room;
  logic [TON_W-1:0] max_on;
  logic [COUNT_RECIP_W-1:0] count_recip_q;
  logic signed [COEF_W-1:0] b1[2];
  logic signed [COEF_W-1:0] b2[2];
  logic signed [COEF_W-1:0] a1[2];
  logic signed [COEF_W-1:0] a2[2];
  logic signed [COEF_W-1:0] a3[2];

  logic [ROOM_W-1:0] room_now;

  assign room_now = ROOM_W'(cfg.active.period) - ROOM_W'(cfg.active.dt_lh) -
      ROOM_W'(cfg.active.dt_hl) - ROOM_W'(cfg.active.min_off);

  always_ff @(posedge clk) begin
    if (start) begin
      err_now <= mean_now;
      set_b <= set_b_now;
      nl_on <= engage;
      nl_err <= nl_err_now;
      nl_gain <= cfg.active.nl_gain;
      duty_max <= cfg.active.duty_max;
      recip <= cfg.period_recip;
      room <= room_now;
      max_on <= cfg.active.max_on;
      count_recip_q <= count_recip(phases.count);
      b1[0] <= cfg.active.coef_a.b1;
      b2[0] <= cfg.active.coef_a.b2;
      a1[0] <= cfg.active.coef_a.a1;
      a2[0] <= cfg.active.coef_a.a2;
      a3[0] <= cfg.active.coef_a.a3;
      b1[1] <= cfg.active.coef_b.b1;
      b2[1] <= cfg.active.coef_b.b2;
      a1[1] <= cfg.active.coef_b.a1;
      a2[1] <= cfg.active.coef_b.a2;
      a3[1] <= cfg.active.coef_b.a3;
    end else if (preload_begin) begin
      b1[0] <= cfg.active.coef_a.b1;
      b2[0] <= cfg.active.coef_a.b2;
      a1[0] <= cfg.active.coef_a.a1;
      a2[0] <= cfg.active.coef_a.a2;
      a3[0] <= cfg.active.coef_a.a3;
      b1[1] <= cfg.active.coef_b.b1;
      b2[1] <= cfg.active.coef_b.b2;
      a1[1] <= cfg.active.coef_b.a1;
      a2[1] <= cfg.active.coef_b.a2;
      a3[1] <= cfg.active.coef_b.a3;
    end
  end

  // Vin telemetry, registered at the port
  logic vin_valid_q;
  logic [VIN_W-1:0] vin_code_q;
  logic vin_seen;
  logic [VIN_W-1:0] vin_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vin_valid_q <= 1'b0;
      vin_seen    <= 1'b0;
    end else begin
      vin_valid_q <= vin_valid;
      if (vin_valid_q) begin
        vin_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    vin_code_q <= vin_code;
    if (vin_valid_q) begin
      vin_held <= vin_code_q;
    end
  end

  // Soft-start preload
  logic first_done;
  logic first_pending;
  logic signed [FIRST_COEF_W-1:0] first_coef[2];
  logic preloading;
  logic [PRE_STEP_W-1:0] pre_step;
  logic signed [HIGH_SUM_W-1:0] high_sum[2];
  logic [LOW_SUM_W-1:0] low_sum[2];
  logic signed [V_W-1:0] preload_v;

  assign first_done = busy && step == STEP_CLAMP && !freeze_now;

  fg_vloop_preload u_preload (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .first_done(first_done),
      .vin_valid_q(vin_valid_q),
      .vin_code_q(vin_code_q),
      .vin_seen(vin_seen),
      .vin_held(vin_held),
      .b1(b1),
      .b2(b2),
      .a1(a1),
      .a2(a2),
      .a3(a3),
      .cfg(cfg),
      .seq(seq),
      .preload_begin(preload_begin),
      .loaded(loaded),
      .first_pending(first_pending),
      .first_coef(first_coef),
      .preloading(preloading),
      .pre_step(pre_step),
      .high_sum(high_sum),
      .low_sum(low_sum),
      .preload_v(preload_v)
  );

  // Reference feed-forward
  logic signed [FF_SUM_W-1:0] ff_taken;
  logic [FF_STEP_W-1:0] ff_step;

  fg_vloop_ff #(
      .SUM_W(FF_SUM_W)
  ) u_ff (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .preload_begin(preload_begin),
      .start(start),
      .vin_valid_q(vin_valid_q),
      .vin_code_q(vin_code_q),
      .vin_seen(vin_seen),
      .vin_held(vin_held),
      .cfg(cfg),
      .seq(seq),
      .ff_taken(ff_taken),
      .ff_step(ff_step)
  );

  // Pending losses of the phases, summed for the sample that takes them
  logic [LOSS_TOTAL_W-1:0] loss_total;

  fg_vloop_loss #(
      .NUM_PHASES(NUM_PHASES)
  ) u_loss (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .start(start),
      .engage(engage),
      .cfg(cfg),
      .pwm(pwm),
      .phases(phases),
      .seq(seq),
      .loss_total(loss_total)
  );

  // On-time bound of the sample's settings in duty, for the history clamp
  logic [  TON_W-1:0] bound_on;
  logic [BOUND_W-1:0] bound_high;
  logic [BOUND_W-1:0] bound_low;
  logic [BOUND_W-1:0] bound_product;
  logic [ DUTY_W-1:0] history_max;

  always_ff @(posedge clk) begin
    if (ROOM_W'(max_on) < room) begin
      bound_on <= max_on;
    end else begin
      bound_on <= room[TON_W-1:0];
    end
    bound_high    <= BOUND_W'(bound_on) * BOUND_W'(recip[RECIP_W-1:RECIP_LOW_W]);
    bound_low     <= BOUND_W'(bound_on) * BOUND_W'(recip[RECIP_LOW_W-1:0]);
    bound_product <= (bound_high << RECIP_LOW_W) + bound_low;
    if ((bound_product >> BOUND_SHIFT) < BOUND_W'(duty_max)) begin
      history_max <= DUTY_W'(bound_product >> BOUND_SHIFT);
    end else begin
      history_max <= duty_max;
    end
  end

  // Multiplier issue
  logic signed [MUL_X_W-1:0] mul_x;
  logic signed [MUL_Y_W-1:0] mul_y;
  logic signed [PROD_W-1:0] product;
  prod_tag_t issue_tag;
  prod_tag_t tag_pipe[MUL_LAT];
  prod_tag_t prod_tag;
  logic signed [V_W-1:0] v_now;
  logic signed [V_W-1:0] v_last;
  logic signed [V_W-1:0] v_prev;
  logic signed [MEAN_W-1:0] err_last;

  always_comb begin
    mul_x     = '0;
    mul_y     = '0;
    issue_tag = TAG_NONE;
    if (start) begin
      if (first_pending) begin
        mul_x = MUL_X_W'(first_coef[set_b_now]);
      end else begin
        mul_x = MUL_X_W'(set_b_now ? cfg.active.coef_b.b0 : cfg.active.coef_a.b0);
      end
      mul_y = MUL_Y_W'(mean_now);
      issue_tag = '{kind: PROD_U, set_b: set_b_now};
    end else if (preloading && (pre_step == PRE_ISSUE_A || pre_step == PRE_ISSUE_B)) begin
      mul_x = MUL_X_W'(high_sum[pre_step==PRE_ISSUE_B]) <<< LOW_COEF_W;
      mul_y = MUL_Y_W'(preload_v);
      issue_tag = '{kind: PROD_A, set_b: pre_step == PRE_ISSUE_B};
    end else if (busy && !hold_history && !(step == STEP_CLAMP && freeze_now)) begin
      case (step)
        STEP_NL: begin
          mul_x = MUL_X_W'(nl_gain);
          mul_y = MUL_Y_W'(nl_err);
          issue_tag = '{kind: PROD_NL, set_b: set_b};
        end
        STEP_SF: begin
          mul_x = MUL_X_W'(count_recip_q);
          mul_y = MUL_Y_W'(loss_total);
          issue_tag = '{kind: PROD_SF, set_b: 1'b0};
        end
        STEP_B1_A, STEP_B1_B: begin
          mul_x = MUL_X_W'(b1[step==STEP_B1_B]);
          mul_y = MUL_Y_W'(err_now);
          issue_tag = '{kind: PROD_B, set_b: step == STEP_B1_B};
        end
        STEP_B2_A, STEP_B2_B: begin
          mul_x = MUL_X_W'(b2[step==STEP_B2_B]);
          mul_y = MUL_Y_W'(err_last);
          issue_tag = '{kind: PROD_B, set_b: step == STEP_B2_B};
        end
        STEP_A2_A, STEP_A2_B: begin
          mul_x = MUL_X_W'(a2[step==STEP_A2_B]);
          mul_y = MUL_Y_W'(v_last);
          issue_tag = '{kind: PROD_A, set_b: step == STEP_A2_B};
        end
        STEP_A3_A, STEP_A3_B: begin
          mul_x = MUL_X_W'(a3[step==STEP_A3_B]);
          mul_y = MUL_Y_W'(v_prev);
          issue_tag = '{kind: PROD_A, set_b: step == STEP_A3_B};
        end
        STEP_A1_A, STEP_A1_B: begin
          mul_x = MUL_X_W'(a1[step==STEP_A1_B]);
          mul_y = MUL_Y_W'(v_now);
          issue_tag = '{kind: PROD_A, set_b: step == STEP_A1_B};
        end
        default: ;
      endcase
    end
  end

  fg_vloop_mul #(
      .X_W(MUL_X_W),
      .Y_W(MUL_Y_W)
  ) u_mul (
      .clk(clk),
      .x(mul_x),
      .y(mul_y),
      .product(product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      for (int i = 0; i < MUL_LAT; i++) begin
        tag_pipe[i] <= TAG_NONE;
      end
    end else begin
      tag_pipe[0] <= issue_tag;
      for (int i = 1; i < MUL_LAT; i++) begin
        tag_pipe[i] <= tag_pipe[i-1];
      end
    end
  end

  assign prod_tag = tag_pipe[MUL_LAT-1];

  // Product terms
  logic signed [SUM_W-1:0] b_term;
  logic signed [SUM_W-1:0] a_term;
  logic signed [SUM_W-1:0] hist_a;
  logic signed [SUM_W-1:0] hist_b;
  logic signed [SUM_W-1:0] u_sum;

  assign b_term = SUM_W'(product) <<< (B_SHIFT - AVG_MAX);
  assign a_term = SUM_W'(product >>> A_COEF_FRAC);

  // Command: D = clamp(floor((u + g + 2^15) / 2^16)), taken as (floor(u / 2^15) + 2g + 1) / 2
  logic signed [CMD_W-1:0] u_half;
  logic signed [CMD_W-1:0] nl_twice;
  logic signed [CMD_W-1:0] command_sum;
  logic signed [CMD_W-1:0] command_raw;
  logic [DUTY_W-1:0] command;

  assign u_half = CMD_W'(u_sum >>> HALF_SHIFT);
  assign nl_twice = CMD_W'(product) <<< 1;
  assign command_sum = u_half + nl_twice + CMD_W'(1);
  assign command_raw = command_sum >>> 1;

  always_comb begin
    if (command_raw < 0) begin
      command = '0;
    end else if (command_raw > $signed(CMD_W'(duty_max))) begin
      command = duty_max;
    end else begin
      command = command_raw[DUTY_W-1:0];
    end
  end

  // History: v[n] = clamp(u) - sf, and the two older values lowered by the same sf
  logic signed [SUM_W-1:0] duty_limit;
  logic [CLAMP_W-1:0] u_clamped;
  logic [PROD_W-SF_SHIFT-1:0] sf_raw;
  logic [SF_W-1:0] sf;
  logic signed [V_W-1:0] last_lowered;
  logic signed [V_W-1:0] prev_lowered;

  assign duty_limit = $signed(SUM_W'({history_max, 16'h0000}));
  assign sf_raw = product[PROD_W-1:SF_SHIFT];

  // A stored value and sf both stay within 2^32 of zero, so the difference cannot wrap in
  // V_W bits, and we stop it at -2^32, the lowest value v[n] itself can take
  function automatic logic signed [V_W-1:0] lower(input logic signed [V_W-1:0] value,
                                                  input logic [SF_W-1:0] amount);
    logic signed [V_W-1:0] difference;
    difference = value - $signed(V_W'(amount));
    return (difference < V_MIN) ? V_MIN : difference;
  endfunction

  assign last_lowered = lower(v_last, sf);
  assign prev_lowered = lower(v_prev, sf);

  // Ramp lift, added to FF in the sample that takes it
  logic signed [LIFT_W-1:0] lift_taken;
  logic signed [V_W-1:0] raise_sum;

  fg_vloop_lift u_lift (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .start(start),
      .decide(busy && step == STEP_RAISE && !hold_history),
      .measure(busy && step == STEP_GAP),
      .bound(busy && step == STEP_BOUND),
      .settle(busy && step == STEP_SETTLE),
      .v_last(v_last),
      .ff_step(ff_step),
      .cfg(cfg),
      .seq(seq),
      .lift_taken(lift_taken)
  );

  always_ff @(posedge clk) begin
    raise_sum <= V_W'(ff_taken) + V_W'(lift_taken);
  end

  // The feed-forward and the ramp lift raise the two older values and v[n] once the sample is
  // known to update the history
  function automatic logic signed [V_W-1:0] raise(input logic signed [V_W-1:0] value,
                                                  input logic signed [V_W-1:0] amount);
    logic signed [V_W-1:0] sum;
    sum = value + V_W'(amount);
    if (sum < V_MIN) return V_MIN;
    if (sum > V_MAX) return V_MAX;
    return sum;
  endfunction

  logic signed [V_W-1:0] u_raised;

  // A sample whose u[n] is above the bound holds the whole history, so that neither the
  // error that drove it there winds the integrator up nor the clamp rectifies the lead
  // network's kicks into a drift down
  assign freeze_now = u_sum > duty_limit;

  always_ff @(posedge clk) begin
    if (!rst_n || !running || start) begin
      hold_history <= 1'b0;
    end else if (busy && step == STEP_CLAMP) begin
      hold_history <= freeze_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      hist_a   <= '0;
      hist_b   <= '0;
      v_last   <= '0;
      v_prev   <= '0;
      err_last <= '0;
    end else begin
      // The sums were read for u[n] one clock earlier, and the first history product lands
      // one clock later
      if (busy && step == STEP_CLAMP && !freeze_now) begin
        hist_a <= '0;
        hist_b <= '0;
      end else if (preloading && pre_step == PRE_LOW_SUM) begin
        hist_a <= SUM_W'(low_sum[0]);
        hist_b <= SUM_W'(low_sum[1]);
      end else if ((prod_tag.kind == PROD_B || prod_tag.kind == PROD_A) && !hold_history) begin
        if (prod_tag.set_b) begin
          hist_b <= hist_b + (prod_tag.kind == PROD_B ? b_term : a_term);
        end else begin
          hist_a <= hist_a + (prod_tag.kind == PROD_B ? b_term : a_term);
        end
      end
      if (busy && step == STEP_RAISE && !hold_history) begin
        v_last <= raise(v_last, raise_sum);
        v_prev <= raise(v_prev, raise_sum);
      end
      if (busy && step == STEP_LOWER && !hold_history) begin
        v_last <= last_lowered;
        v_prev <= prev_lowered;
      end
      if (busy && step == STEP_SHIFT && !hold_history) begin
        err_last <= err_now;
        v_prev   <= v_last;
        v_last   <= v_now;
      end
      if (preloading && pre_step == PRE_ISSUE_A) begin
        err_last <= '0;
        v_prev   <= preload_v;
        v_last   <= preload_v;
      end
      if (start && first_pending) begin
        err_last <= mean_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prod_tag.kind == PROD_U) begin
      u_sum <= (prod_tag.set_b ? hist_b : hist_a) + b_term;
    end
    if (busy && step == STEP_CLAMP) begin
      u_clamped <= (u_sum < 0) ? '0 : CLAMP_W'(u_sum);
    end
    // sf stops at one whole period of duty (2^32), which keeps v[n] within 34 bits
    if (prod_tag.kind == PROD_SF) begin
      sf <= sf_raw > (PROD_W - SF_SHIFT)'(SF_MAX) ? SF_MAX : SF_W'(sf_raw);
    end
    if (busy && step == STEP_RAISE) begin
      u_raised <= $signed(V_W'(u_clamped)) + raise_sum;
    end
    if (busy && step == STEP_LOWER) begin
      v_now <= lower(u_raised, sf);
    end
  end

  // Ready from the first command after the preload until the loop stops
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      ready_q <= 1'b0;
    end else if (prod_tag.kind == PROD_NL) begin
      ready_q <= 1'b1;
    end
  end

  // Outputs
  logic [DUTY_W-1:0] duty_q;
  logic duty_update_q;
  logic nl_active_q;
  logic add_all_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      duty_q        <= '0;
      duty_update_q <= 1'b0;
      nl_active_q   <= 1'b0;
      add_all_q     <= 1'b0;
    end else if (!running) begin
      duty_q        <= '0;
      duty_update_q <= duty_q != '0;
      nl_active_q   <= 1'b0;
      add_all_q     <= 1'b0;
    end else if (prod_tag.kind == PROD_NL) begin
      duty_q        <= command;
      duty_update_q <= 1'b1;
      nl_active_q   <= nl_on;
      add_all_q     <= nl_on;
    end else begin
      duty_update_q <= 1'b0;
      add_all_q     <= 1'b0;
    end
  end

  assign loop.duty        = duty_q;
  assign loop.duty_update = duty_update_q;
  assign loop.err_valid   = err_valid_q;
  assign loop.err         = err_q;
  assign loop.nl_active   = nl_active_q;
  assign loop.add_all     = add_all_q;
  assign loop.ready       = ready_q && running;
  assign stat.verr_early  = verr_early_q;

endmodule
