// One PWM phase. A start latches the cycle's settings and walks the gate enables
// through dead time, on-time, dead time and low-side time on one down-counter.
// We compute the on-time in the three clocks after the start, well inside the
// first dead time of at least four clocks. Truncation and kill reach the gate
// flops on the next edge.
module fg_dpwm_phase
  import fg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start conditions
    input logic  hit,
    input logic  enable,
    input logic  in_mask,
    input logic  soft_start,
    input kill_e kill,

    // Cycle inputs, sampled in the start clock
    input logic        [   DUTY_W-1:0] duty,
    input logic signed [   TRIM_W-1:0] trim,
    input logic        [ PERIOD_W-1:0] period,
    input logic        [     DT_W-1:0] dt_lh,
    input logic        [     DT_W-1:0] dt_hl,
    input logic        [ MIN_ON_W-1:0] min_on,
    input logic        [MIN_OFF_W-1:0] min_off,
    input logic        [    TON_W-1:0] max_on,

    // Truncation request
    input logic             trunc_req,
    input logic [CYC_W-1:0] trunc_cyc,

    // Gate enables
    output logic hs_on,
    output logic ls_on,

    // Cycle position
    output logic             start,
    output logic [CYC_W-1:0] cyc,
    output logic             hs_rise,
    output logic             ton_valid,
    output logic [TON_W-1:0] ton,

    // End of pulse
    output logic        report_valid,
    output pwm_report_t report,

    // Event pulses
    output logic stale,
    output logic late,
    output logic defer,
    output logic start_drop,
    output logic truncated
);

  localparam int SUM_W = DUTY_W + 2;
  localparam int PRODUCT_W = DUTY_W + 1 + PERIOD_W;
  localparam int Q4_SHIFT = 12;
  localparam int Y_W = PRODUCT_W - Q4_SHIFT;
  localparam int TIMER_W = TON_W;
  localparam int ROOM_W = PERIOD_W + 2;
  localparam int LOW_W = MIN_ON_W + TON_FRAC_W;

  typedef enum logic [2:0] {
    S_IDLE    = 3'd0,
    S_DEAD_LH = 3'd1,
    S_HIGH    = 3'd2,
    S_DEAD_HL = 3'd3,
    S_LOW     = 3'd4
  } state_e;

  state_e state;
  state_e state_next;
  logic [TIMER_W-1:0] timer;
  logic [TIMER_W-1:0] timer_next;
  logic pending;
  logic report_wait;

  // Held cycle. A skipped cycle that starts from the low-side time keeps ls_on high, because
  // opening the low side lets a negative current lift the switch node to Vin through the
  // high side's body diode.
  logic hold;
  logic hold_next;
  logic from_low_l;

  // Shadow of the cycle
  logic signed [SUM_W-1:0] sum_l;
  logic [PERIOD_W-1:0] scale_l;
  /* verilator lint_off UNUSEDSIGNAL */
  // The product uses the scaled period and the first dead time is timed from the live setting at
  // the start, so these copies serve the checker
  logic [PERIOD_W-1:0] period_l;
  logic [DT_W-1:0] dt_lh_l;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DT_W-1:0] dt_hl_l;
  logic [MIN_ON_W-1:0] min_on_l;
  logic [MIN_OFF_W-1:0] min_off_l;
  logic [TON_W-1:0] ub_l;

  // On-time pipeline
  logic stage1;
  logic stage2;
  logic skip;
  logic [Y_W-1:0] y;
  logic [DITHER_W-1:0] dither;
  logic [LOW_W-1:0] low_acc;
  logic [TON_W-1:0] dlv;
  logic report_trunc;

  // Settings as the start latches them
  logic [DT_W-1:0] dt_lh_c;
  logic [DT_W-1:0] dt_hl_c;
  logic signed [ROOM_W-1:0] room;
  logic [TON_W-1:0] ub_c;

  // First and second pulse from idle in soft start. An idle phase starts from zero current,
  // so a full first pulse would leave its current half a ripple high and charge the output.
  // We scale the period of the product instead of the on-time to keep the clamp stage short.
  logic first_start;
  logic second_start;
  logic first_l;
  logic [PERIOD_W-1:0] scale_c;

  always_comb begin
    first_start  = soft_start && state == S_IDLE;
    second_start = first_l && state != S_IDLE;
    if (first_start) begin
      scale_c = (period >> 1) - (period >> 5);
    end else if (second_start) begin
      scale_c = period + (period >> 3);
    end else begin
      scale_c = period;
    end
  end

  always_comb begin
    dt_lh_c = (dt_lh < DT_W'(DT_MIN)) ? DT_W'(DT_MIN) : dt_lh;
    dt_hl_c = (dt_hl < DT_W'(DT_MIN)) ? DT_W'(DT_MIN) : dt_hl;
    room = $signed({2'b00, period}) - $signed(ROOM_W'(dt_lh_c)) - $signed(ROOM_W'(dt_hl_c)) -
        $signed(ROOM_W'(min_off));
    if (room <= 0) begin
      ub_c = '0;
    end else if (ROOM_W'(max_on) < room) begin
      ub_c = max_on;
    end else begin
      ub_c = room[TON_W-1:0];
    end
  end

  // Start decision
  logic signed [SUM_W-1:0] sum_c;
  logic killed;
  logic cut_low;
  logic ready;
  logic want;
  logic park;

  always_comb begin
    sum_c = $signed({2'b00, duty}) + SUM_W'(trim);
    killed = kill != KILL_NONE;
    // Any kill code other than the timed one keeps the low side off
    cut_low = killed && kill != KILL_LS_TIME;
    ready = (state == S_LOW && timer == '0) || (state == S_IDLE && !stage1 && !stage2);
    want = hit || pending;
    start = !killed && ready && want && enable;
    park = !killed && ready && want && !enable;
  end

  // Truncation match
  logic trunc_hit;
  logic pulse_open;

  assign trunc_hit  = trunc_req && (trunc_cyc == cyc);
  assign pulse_open = (state == S_DEAD_LH) || (state == S_HIGH);

  // Clamp and dither
  logic [Y_W-1:0] y_low;
  logic [Y_W-1:0] y_high;
  logic clamp_high;
  logic clamp_low;
  logic [DITHER_W:0] dither_sum;
  logic [TON_W-1:0] ton_next;
  logic [DITHER_W-1:0] dither_next;
  logic [LOW_W:0] low_sum;
  logic [LOW_W-1:0] low_next;

  always_comb begin
    y_low = Y_W'({min_on_l, 4'b0000});
    y_high = Y_W'({ub_l, 4'b0000});
    clamp_high = (y >= y_high) || (TON_W'(min_on_l) > ub_l);
    clamp_low = y < y_low;
    dither_sum = {1'b0, dither} + {1'b0, y[TON_FRAC_W-1:0]};
    ton_next = TON_W'(y[Y_W-1:TON_FRAC_W]) + TON_W'(dither_sum[DITHER_W]);
    dither_next = dither;
    low_sum = (LOW_W + 1)'(low_acc) + (LOW_W + 1)'(y);
    low_next = low_acc;
    if (skip) begin
      ton_next = '0;
    end else if (clamp_high) begin
      ton_next = ub_l;
    end else if (clamp_low) begin
      // Below MIN_ON the phase gives MIN_ON pulses at the density that averages y, so a
      // short period does not turn a small command into MIN_ON every cycle
      if (low_sum >= (LOW_W + 1)'(y_low)) begin
        ton_next = TON_W'(min_on_l);
        low_next = LOW_W'(low_sum - (LOW_W + 1)'(y_low));
      end else begin
        ton_next = '0;
        low_next = LOW_W'(low_sum);
      end
    end else begin
      dither_next = dither_sum[DITHER_W-1:0];
    end
  end

  // Sequencer
  logic [TIMER_W-1:0] lead_load;
  logic [TIMER_W-1:0] tail_load;
  logic [TIMER_W-1:0] low_load;
  logic end_pulse;
  logic drop_held;

  always_comb begin
    // A held cycle meets a discharging kill outside the mask as the low-side time does
    drop_held  = hold && killed && !in_mask;
    lead_load  = TIMER_W'(dt_lh_c) - 1'b1;
    tail_load  = TIMER_W'(dt_hl_l) - 1'b1;
    low_load   = (min_off_l == '0) ? '0 : TIMER_W'(min_off_l) - 1'b1;
    state_next = state;
    timer_next = (timer == '0) ? '0 : timer - 1'b1;

    unique case (state)
      S_IDLE: begin
        if (start) begin
          state_next = S_DEAD_LH;
          timer_next = lead_load;
        end
      end
      S_DEAD_LH: begin
        if (cut_low || drop_held) begin
          state_next = S_IDLE;
        end else if (killed || trunc_hit || (timer == '0 && ton == '0)) begin
          state_next = S_DEAD_HL;
          timer_next = tail_load;
        end else if (timer == '0) begin
          state_next = S_HIGH;
          timer_next = ton - 1'b1;
        end
      end
      S_HIGH: begin
        if (cut_low) begin
          state_next = S_IDLE;
        end else if (killed || trunc_hit || timer == '0) begin
          state_next = S_DEAD_HL;
          timer_next = tail_load;
        end
      end
      S_DEAD_HL: begin
        if (cut_low || drop_held) begin
          state_next = S_IDLE;
        end else if (timer == '0) begin
          // OVP never turns on the low side of a phase outside the mask
          state_next = (killed && !in_mask) ? S_IDLE : S_LOW;
          timer_next = low_load;
        end
      end
      S_LOW: begin
        if (cut_low || (killed && !in_mask) || park) begin
          state_next = S_IDLE;
        end else if (start) begin
          state_next = S_DEAD_LH;
          timer_next = lead_load;
        end
      end
      default: state_next = S_IDLE;
    endcase

    end_pulse = pulse_open && state_next != S_DEAD_LH && state_next != S_HIGH;
  end

  // Hold decision
  logic hold_start;
  logic hold_late;

  always_comb begin
    hold_start = state == S_LOW && sum_c <= 0;
    hold_late  = from_low_l && state == S_DEAD_LH && ton_valid && ton == '0 && !killed;
    if (start) begin
      hold_next = hold_start;
    end else if (state_next == S_DEAD_LH || state_next == S_DEAD_HL) begin
      hold_next = hold || hold_late;
    end else begin
      hold_next = 1'b0;
    end
  end

  // State, gates and cycle id
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      timer <= '0;
      hs_on <= 1'b0;
      ls_on <= 1'b0;
      hs_rise <= 1'b0;
      cyc <= '0;
      pending <= 1'b0;
      hold <= 1'b0;
      from_low_l <= 1'b0;
    end else begin
      state <= state_next;
      timer <= timer_next;
      hold <= hold_next;
      hs_on <= state_next == S_HIGH;
      ls_on <= state_next == S_LOW || hold_next;
      hs_rise <= state_next == S_HIGH && state != S_HIGH;
      if (start) begin
        from_low_l <= state == S_LOW;
      end
      if (start) begin
        cyc <= cyc + 1'b1;
      end
      if (killed || (ready && want)) begin
        pending <= 1'b0;
      end else if (hit && !ready) begin
        pending <= 1'b1;
      end
    end
  end

  // Cycle shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_l <= '0;
      period_l <= '0;
      scale_l <= '0;
      first_l <= 1'b0;
      dt_lh_l <= DT_W'(DT_MIN);
      dt_hl_l <= DT_W'(DT_MIN);
      min_on_l <= '0;
      min_off_l <= '0;
      ub_l <= '0;
    end else if (start) begin
      sum_l <= sum_c;
      period_l <= period;
      scale_l <= scale_c;
      first_l <= first_start;
      dt_lh_l <= dt_lh_c;
      dt_hl_l <= dt_hl_c;
      min_on_l <= min_on;
      min_off_l <= min_off;
      ub_l <= ub_c;
    end
  end

  // On-time pipeline: multiply, then clamp and dither
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1 <= 1'b0;
      stage2 <= 1'b0;
      ton_valid <= 1'b0;
      skip <= 1'b0;
      y <= '0;
      ton <= '0;
      dither <= '0;
      low_acc <= '0;
    end else begin
      stage1 <= start;
      stage2 <= stage1;
      ton_valid <= stage2;
      if (stage1) begin
        skip <= (sum_l <= 0);
        y <= Y_W'((PRODUCT_W'(sum_l[SUM_W-2:0]) * PRODUCT_W'(scale_l)) >> Q4_SHIFT);
      end
      if (stage2) begin
        ton <= ton_next;
        dither <= dither_next;
        low_acc <= low_next;
      end
    end
  end

  // Reports wait for the on-time when a pulse ends in the clock after its start
  logic report_now;

  assign report_now = (end_pulse && !stage1) || (report_wait && stage2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
      report_wait <= 1'b0;
      report_trunc <= 1'b0;
      dlv <= '0;
    end else begin
      report_valid <= report_now;
      report_wait  <= (end_pulse && stage1) || (report_wait && !stage2);
      if (end_pulse) begin
        report_trunc <= trunc_hit;
        dlv <= (state == S_HIGH) ? ton - timer : '0;
      end
    end
  end

  assign report.cyc = cyc;
  assign report.ton_cmd = ton;
  assign report.ton_dlv = dlv;
  assign report.trunc = report_trunc;
  assign truncated = report_valid && report_trunc;

  // Event pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= 1'b0;
      late <= 1'b0;
      defer <= 1'b0;
      start_drop <= 1'b0;
    end else begin
      stale <= trunc_req && !trunc_hit;
      late <= trunc_hit && !pulse_open;
      defer <= hit && enable && !killed && !ready && !pending;
      start_drop <= hit && enable && !killed && !ready && pending;
    end
  end

endmodule
