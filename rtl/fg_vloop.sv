// Voltage loop: error intake, compensator with two coefficient sets, nonlinear load-step
// path and anti-windup on the delivered duty. Each accepted sample starts a fixed schedule
// on one pipelined multiplier. The sample's own products (b0 e[n], then the nonlinear gain)
// go first, so the command is out VLOOP_LAT clocks after the valid, and the rest of the
// schedule works out the shortfall, moves the whole history down by it and sums both sets'
// history terms for the next sample.
module fg_vloop
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          verr_valid,
    input logic             [VERR_W-1:0] verr_code,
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
  localparam int V_W = 34;  // every stored history value lies in [-2^32, 2^32)
  localparam logic signed [V_W-1:0] V_MIN = -(V_W'(64'h1_0000_0000));
  localparam int CLAMP_W = 32;
  localparam int SF_W = 33;
  localparam logic [SF_W-1:0] SF_MAX = SF_W'(64'h1_0000_0000);
  localparam int CMD_W = 28;
  localparam int B_SHIFT = HIST_FRAC - B_COEF_FRAC;
  localparam int HALF_SHIFT = HIST_FRAC - DUTY_W - 1;

  localparam int SHORT_W = 16;
  localparam int REPORT_SUM_W = TON_W + 3;
  localparam int SHORT_HALF_W = SHORT_W / 2;
  localparam int SCALE_PART_W = SHORT_HALF_W + COUNT_RECIP_W;
  localparam int SCALE_W = SHORT_W + COUNT_RECIP_W;

  // Schedule steps, counted in clocks after the accepted valid. The last history product
  // must land by step 19, the clock before the next sample's b0 product at the earliest.
  localparam int STEP_W = 4;
  localparam logic [STEP_W-1:0] STEP_NL = 4'd1;
  localparam logic [STEP_W-1:0] STEP_B1_A = 4'd2;
  localparam logic [STEP_W-1:0] STEP_SF = 4'd3;
  localparam logic [STEP_W-1:0] STEP_B1_B = 4'd4;
  localparam logic [STEP_W-1:0] STEP_B2_A = 4'd5;
  localparam logic [STEP_W-1:0] STEP_B2_B = 4'd6;
  localparam logic [STEP_W-1:0] STEP_A2_A = 4'd9;
  localparam logic [STEP_W-1:0] STEP_A2_B = 4'd10;
  localparam logic [STEP_W-1:0] STEP_A3_A = 4'd11;
  localparam logic [STEP_W-1:0] STEP_A3_B = 4'd12;
  localparam logic [STEP_W-1:0] STEP_A1_A = 4'd13;
  localparam logic [STEP_W-1:0] STEP_A1_B = 4'd14;
  localparam logic [STEP_W-1:0] STEP_SHIFT = 4'd15;
  localparam logic [STEP_W-1:0] STEP_CLAMP = 4'd5;
  localparam logic [STEP_W-1:0] STEP_LOWER = 4'd8;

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
  logic start;
  logic busy;
  logic [STEP_W-1:0] step;

  assign running = (seq.state == SEQ_SOFT_START || seq.state == SEQ_RUN) && !seq.restart;
  assign start   = accept && running;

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

  // Settings and coefficients of the accepted clock. The history products of sample n use
  // these, and u[n+1] adds them to the b0 of its own clock, so a new set acts fully from the
  // second sample after its activation.
  logic signed [VERR_W-1:0] err_now;
  logic set_b;
  logic nl_on;
  logic signed [VERR_W:0] nl_err;
  logic [NL_GAIN_W-1:0] nl_gain;
  logic [DUTY_W-1:0] duty_max;
  logic [RECIP_W-1:0] recip;
  logic [COUNT_RECIP_W-1:0] count_recip_q;
  logic signed [COEF_W-1:0] b1[2];
  logic signed [COEF_W-1:0] b2[2];
  logic signed [COEF_W-1:0] a1[2];
  logic signed [COEF_W-1:0] a2[2];
  logic signed [COEF_W-1:0] a3[2];

  always_ff @(posedge clk) begin
    if (start) begin
      err_now       <= code;
      set_b         <= set_b_now;
      nl_on         <= engage;
      nl_err        <= nl_err_now;
      nl_gain       <= cfg.active.nl_gain;
      duty_max      <= cfg.active.duty_max;
      recip         <= cfg.period_recip;
      count_recip_q <= count_recip(phases.count);
      b1[0]         <= cfg.active.coef_a.b1;
      b2[0]         <= cfg.active.coef_a.b2;
      a1[0]         <= cfg.active.coef_a.a1;
      a2[0]         <= cfg.active.coef_a.a2;
      a3[0]         <= cfg.active.coef_a.a3;
      b1[1]         <= cfg.active.coef_b.b1;
      b2[1]         <= cfg.active.coef_b.b2;
      a1[1]         <= cfg.active.coef_b.a1;
      a2[1]         <= cfg.active.coef_b.a2;
      a3[1]         <= cfg.active.coef_b.a3;
    end
  end

  // Pending shortfall P. A report whose delivered time exceeds its command adds nothing, and P
  // stops at 65535 clocks.
  logic [REPORT_SUM_W-1:0] report_sum;
  logic [REPORT_SUM_W-1:0] report_sum_q;
  logic [SHORT_W-1:0] shortfall;
  logic [SHORT_W-1:0] shortfall_used;
  logic [SHORT_W:0] shortfall_wide;
  logic [SHORT_W-1:0] shortfall_next;

  always_comb begin
    report_sum = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (pwm.report_valid[p] && phases.mask[p] && pwm.report[p].ton_cmd > pwm.report[p].ton_dlv)
      begin
        report_sum += REPORT_SUM_W'(pwm.report[p].ton_cmd - pwm.report[p].ton_dlv);
      end
    end
  end

  assign shortfall_wide = (SHORT_W + 1)'(shortfall) + (SHORT_W + 1)'(report_sum_q);
  assign shortfall_next = shortfall_wide[SHORT_W] ? '1 : shortfall_wide[SHORT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      report_sum_q <= '0;
      shortfall    <= '0;
    end else begin
      report_sum_q <= report_sum;
      shortfall    <= start ? '0 : shortfall_next;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      shortfall_used <= shortfall_next;
    end
  end

  // P times CR on its own small multiplier, in two halves of P, so that sf can enter the
  // shared one at step 3 and the history moves before the first a-product at step 9
  logic [SCALE_PART_W-1:0] scale_low;
  logic [SCALE_PART_W-1:0] scale_high;
  logic [     SCALE_W-1:0] scale;

  always_ff @(posedge clk) begin
    scale_low  <= shortfall_used[SHORT_HALF_W-1:0] * count_recip_q;
    scale_high <= shortfall_used[SHORT_W-1:SHORT_HALF_W] * count_recip_q;
    scale      <= SCALE_W'(scale_low) + (SCALE_W'(scale_high) << SHORT_HALF_W);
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
  logic signed [VERR_W-1:0] err_last;

  always_comb begin
    mul_x     = '0;
    mul_y     = '0;
    issue_tag = TAG_NONE;
    if (start) begin
      mul_x = MUL_X_W'(set_b_now ? cfg.active.coef_b.b0 : cfg.active.coef_a.b0);
      mul_y = MUL_Y_W'(code);
      issue_tag = '{kind: PROD_U, set_b: set_b_now};
    end else if (busy) begin
      case (step)
        STEP_NL: begin
          mul_x = MUL_X_W'(nl_gain);
          mul_y = MUL_Y_W'(nl_err);
          issue_tag = '{kind: PROD_NL, set_b: set_b};
        end
        STEP_SF: begin
          mul_x = MUL_X_W'(recip);
          mul_y = MUL_Y_W'(scale);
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

  assign b_term = SUM_W'(product) <<< B_SHIFT;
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
  logic [PROD_W-17:0] sf_raw;
  logic [SF_W-1:0] sf;
  logic signed [V_W-1:0] last_lowered;
  logic signed [V_W-1:0] prev_lowered;

  assign duty_limit = $signed(SUM_W'({duty_max, 16'h0000}));
  assign sf_raw = product[PROD_W-1:16];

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
      if (busy && step == STEP_CLAMP) begin
        hist_a <= '0;
        hist_b <= '0;
      end else if (prod_tag.kind == PROD_B || prod_tag.kind == PROD_A) begin
        if (prod_tag.set_b) begin
          hist_b <= hist_b + (prod_tag.kind == PROD_B ? b_term : a_term);
        end else begin
          hist_a <= hist_a + (prod_tag.kind == PROD_B ? b_term : a_term);
        end
      end
      if (busy && step == STEP_LOWER) begin
        v_last <= last_lowered;
        v_prev <= prev_lowered;
      end
      if (busy && step == STEP_SHIFT) begin
        err_last <= err_now;
        v_prev   <= v_last;
        v_last   <= v_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prod_tag.kind == PROD_U) begin
      u_sum <= (prod_tag.set_b ? hist_b : hist_a) + b_term;
    end
    if (busy && step == STEP_CLAMP) begin
      if (u_sum < 0) begin
        u_clamped <= '0;
      end else if (u_sum > duty_limit) begin
        u_clamped <= CLAMP_W'(duty_limit);
      end else begin
        u_clamped <= CLAMP_W'(u_sum);
      end
    end
    // sf stops at one whole period of duty (2^32), which keeps v[n] within 34 bits
    if (prod_tag.kind == PROD_SF) begin
      sf <= sf_raw > (PROD_W - 16)'(SF_MAX) ? SF_MAX : SF_W'(sf_raw);
    end
    if (busy && step == STEP_LOWER) begin
      v_now <= $signed(V_W'(u_clamped)) - $signed(V_W'(sf));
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
  assign stat.verr_early  = verr_early_q;

endmodule
