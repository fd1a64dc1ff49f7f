// Soft-start preload of the voltage loop. On the first clock of soft start we take the
// reference and Vin, and a restoring divider works out the duty that holds the reference,
// less the dead-time lead. That duty then seeds both history sets, the large part of each a_k
// through the loop's shared multiplier and the small part from local products, and loaded
// is raised in time for the first sample to read the sums.
module fg_vloop_preload
  import fg_pkg::*;
  import fg_vloop_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             running,
    input  logic                             first_done,
    input  logic                             vin_valid_q,
    input  logic          [       VIN_W-1:0] vin_code_q,
    input  logic                             vin_seen,
    input  logic          [       VIN_W-1:0] vin_held,
    input  logic signed   [      COEF_W-1:0] b1           [2],
    input  logic signed   [      COEF_W-1:0] b2           [2],
    input  logic signed   [      COEF_W-1:0] a1           [2],
    input  logic signed   [      COEF_W-1:0] a2           [2],
    input  logic signed   [      COEF_W-1:0] a3           [2],
           fg_cfg_if.sink                    cfg,
           fg_seq_if.sink                    seq,
    output logic                             preload_begin,
    output logic                             loaded,
    output logic                             first_pending,
    output logic signed   [FIRST_COEF_W-1:0] first_coef   [2],
    output logic                             preloading,
    output logic          [  PRE_STEP_W-1:0] pre_step,
    output logic signed   [  HIGH_SUM_W-1:0] high_sum     [2],
    output logic          [   LOW_SUM_W-1:0] low_sum      [2],
    output logic signed   [         V_W-1:0] preload_v
);

  localparam int RECIP_LOW_W = 13;
  localparam int BOUND_SHIFT = HIST_FRAC - DUTY_W;
  localparam int LEAD_W = DT_W + RECIP_W;

  localparam int PRELOAD_LAT = 20;
  localparam int QUOTIENT_W = DUTY_W;
  localparam int REM_W = VIN_W;
  localparam int REF_PRODUCT_W = VREF_W + VREF_SCALE_W;
  localparam int SCALE_FRAC = 10;
  localparam int REF_W = REF_PRODUCT_W - SCALE_FRAC;
  localparam int LOW_PRODUCT_W = LOW_COEF_W + DUTY_W;

  // Preload control
  logic soft_start_q;

  assign preload_begin = running && seq.state == SEQ_SOFT_START && !soft_start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_start_q <= 1'b0;
    end else begin
      soft_start_q <= seq.state == SEQ_SOFT_START;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      preloading <= 1'b0;
      pre_step   <= '0;
      loaded     <= 1'b0;
    end else if (preload_begin) begin
      preloading <= 1'b1;
      pre_step   <= PRE_STEP_W'(1);
      loaded     <= 1'b0;
    end else if (preloading) begin
      preloading <= pre_step != PRE_LOW_SUM;
      pre_step   <= pre_step + PRE_STEP_W'(1);
      if (pre_step == PRE_STEP_W'(PRELOAD_LAT - 1)) begin
        loaded <= 1'b1;
      end
    end
  end

  // The first sample after a preload takes its own error as the two older ones. A zero error
  // history would turn the handover error of a start above the target into a step, and the
  // type III zeros answer a step with a kick that the clamp at zero only half undoes.
  logic signed [FIRST_COEF_W-1:0] error_tail[2];

  always_ff @(posedge clk) begin
    if (!rst_n || !running || first_done) begin
      first_pending <= 1'b0;
    end else if (preloading && pre_step == PRE_STEP_W'(PRELOAD_LAT - 1)) begin
      first_pending <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (preloading && pre_step == PRE_STEP_W'(1)) begin
        error_tail[s] <= FIRST_COEF_W'(b1[s]) + FIRST_COEF_W'(b2[s]);
      end
    end
  end

  assign first_coef[0] = FIRST_COEF_W'(cfg.active.coef_a.b0) + error_tail[0];
  assign first_coef[1] = FIRST_COEF_W'(cfg.active.coef_b.b0) + error_tail[1];

  // Operands of the first soft-start clock. A Vin valid in that clock itself is still in the
  // port register, so it does not count.
  logic [REF_PRODUCT_W-1:0] ref_product;
  logic [VIN_W-1:0] divisor;
  logic vin_known;
  logic [DUTY_W-1:0] preload_max;
  logic [DT_W-1:0] lead_clocks;
  logic [RECIP_W-1:0] lead_recip;

  always_ff @(posedge clk) begin
    if (preload_begin) begin
      ref_product <= seq.vref * cfg.active.vref_scale;
      divisor     <= vin_valid_q ? vin_code_q : vin_held;
      vin_known   <= vin_seen || vin_valid_q;
      preload_max <= cfg.active.duty_max;
      lead_clocks <= cfg.active.lead_en ? cfg.active.dt_lh : '0;
      lead_recip  <= cfg.period_recip;
    end
  end

  // Dead-time lead, floor(DT_LH * RECIP / 2^16). With the rail unloaded the inductor current
  // is negative when the low side opens, so the high side's body diode holds the switch node
  // at Vin in DT_LH until the current is back at zero, which takes about one on-time. We take
  // that share off the preload, but never more than half of it, or a start near the target
  // overshoots by about Vin * DT_LH / PERIOD while the integrator catches up.
  logic [LEAD_W-1:0] lead_high;
  logic [LEAD_W-1:0] lead_low;
  logic [DUTY_W-1:0] lead;
  logic [  DUTY_W:0] clamp_point;

  always_ff @(posedge clk) begin
    if (preloading && pre_step == PRE_STEP_W'(1)) begin
      lead_high <= LEAD_W'(lead_clocks) * LEAD_W'(lead_recip[RECIP_W-1:RECIP_LOW_W]);
      lead_low  <= LEAD_W'(lead_clocks) * LEAD_W'(lead_recip[RECIP_LOW_W-1:0]);
    end
    if (preloading && pre_step == PRE_STEP_W'(2)) begin
      lead <= DUTY_W'(((lead_high << RECIP_LOW_W) + lead_low) >> BOUND_SHIFT);
    end
    if (preloading && pre_step == PRE_STEP_W'(3)) begin
      clamp_point <= (DUTY_W + 1)'(preload_max) + (DUTY_W + 1)'(lead);
    end
  end

  // Restoring divider, floor(65536 R / VIN) for R < VIN, one quotient bit per clock. The
  // first step divides R straight from the product register. When VIN is not above R (a zero
  // VIN or R included) we do not trust the telemetry and preload zero.
  logic [REF_W-1:0] reference;
  logic [REM_W-1:0] dividend;
  logic [REM_W+1:0] trial;
  logic quotient_bit;
  logic [REM_W-1:0] remainder;
  logic [QUOTIENT_W-1:0] quotient;
  logic out_of_range;
  logic [DUTY_W-1:0] preload_duty;

  // The lead fits when Q - LEAD is at least floor(Q / 2), that is LEAD <= Q - floor(Q / 2)
  logic [DUTY_W-1:0] half;
  logic lead_fits;

  assign half = quotient >> 1;
  assign lead_fits = lead < half || lead == half || (lead == half + 1'b1 && quotient[0]);

  assign reference = REF_W'(ref_product >> SCALE_FRAC);
  assign dividend = (pre_step == PRE_STEP_W'(1)) ? REM_W'(reference) : remainder;
  assign trial = {1'b0, dividend, 1'b0} - (REM_W + 2)'(divisor);
  assign quotient_bit = !trial[REM_W+1];

  always_ff @(posedge clk) begin
    if (preloading && pre_step <= PRE_DIVIDE_LAST) begin
      remainder <= quotient_bit ? trial[REM_W-1:0] : {dividend[REM_W-2:0], 1'b0};
      quotient  <= {quotient[QUOTIENT_W-2:0], quotient_bit};
    end
    if (preloading && pre_step == PRE_STEP_W'(1)) begin
      out_of_range <= reference >= REF_W'(divisor);
    end
    if (preloading && pre_step == PRE_CLAMP) begin
      if (!vin_known || out_of_range) begin
        preload_duty <= '0;
      end else if (lead_fits) begin
        preload_duty <= ((DUTY_W + 1)'(quotient) > clamp_point) ? preload_max : quotient - lead;
      end else begin
        preload_duty <= (half > preload_max) ? preload_max : half;
      end
    end
  end

  // Every history value is 65536 D0, so a_k v / 2^22 is a_k D0 / 64. We split each a_k into
  // its floor part a_k >>> 6, which goes through the shared multiplier once per set as a sum,
  // and its low six bits, whose floored terms come from small multipliers and seed the sums.
  logic signed [HIGH_SUM_W-1:0] high_pair[2];
  logic [LOW_PRODUCT_W-1:0] low_product[2][3];
  logic [LOW_SUM_W-1:0] low_pair[2];
  logic [LOW_SUM_W-1:0] low_third[2];

  assign preload_v = $signed(V_W'({preload_duty, 16'h0000}));

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (preloading && pre_step == PRE_STEP_W'(1)) begin
        high_pair[s] <= HIGH_SUM_W'(a1[s] >>> LOW_COEF_W) + HIGH_SUM_W'(a2[s] >>> LOW_COEF_W);
      end
      if (preloading && pre_step == PRE_STEP_W'(2)) begin
        high_sum[s] <= high_pair[s] + HIGH_SUM_W'(a3[s] >>> LOW_COEF_W);
      end
      if (preloading && pre_step == PRE_ISSUE_A) begin
        low_product[s][0] <= a1[s][LOW_COEF_W-1:0] * preload_duty;
        low_product[s][1] <= a2[s][LOW_COEF_W-1:0] * preload_duty;
        low_product[s][2] <= a3[s][LOW_COEF_W-1:0] * preload_duty;
      end
      if (preloading && pre_step == PRE_LOW_PAIR) begin
        low_pair[s]  <= LOW_SUM_W'(low_product[s][0] >> LOW_COEF_W)
                      + LOW_SUM_W'(low_product[s][1] >> LOW_COEF_W);
        low_third[s] <= LOW_SUM_W'(low_product[s][2] >> LOW_COEF_W);
      end
    end
  end

  assign low_sum[0] = low_pair[0] + low_third[0];
  assign low_sum[1] = low_pair[1] + low_third[1];

endmodule
