// Saturation detector: Vin intake, expected slopes per phase, one pipeline per lane.
// The expected on-time slope, the off-time slope and the dead-time fall are
// recomputed every clock from the newest Vin code, the reference code and the
// active settings four clocks earlier. With ERR_SCALE set, a sagging rail is
// taken at the Vout of the error sample for the expected slope and the
// pre-check's rise and fall, three stages ahead, so the baseline stays right
// while the rail sags. At the code ceiling the rise and fall take Vout as zero,
// which only cuts early, while the expected slope keeps the sample's own Vout,
// which only errs low. Each lane decides its samples
// and sends the truncation requests, knees and corrections out.
module fg_satdet
  import fg_pkg::*;
  import fg_satdet_pkg::*;
#(
    parameter int NUM_PHASES = 6,
    parameter int SAMPLE_WIDTH = 10,
    parameter int WINDOW = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              vin_valid,
    input logic [ VIN_W-1:0] vin_code,
    input logic              verr_valid,
    input logic [VERR_W-1:0] verr_code,

    fg_cfg_if.sink     cfg,
    fg_lane_if.sink    lane,
    fg_pwm_if.sink     pwm,
    fg_seq_if.sink     seq,
    fg_trunc_if.source trunc,
    fg_stat_if.satdet  stat
);

  localparam int NUM_LANES = num_lanes(NUM_PHASES);
  localparam int CUR_W = SAMPLE_WIDTH + 2;
  localparam int SLOTS = NUM_LANES * LANE_PHASES;
  localparam int REF_W = VREF_W + VREF_SCALE_W - VREF_SCALE_FRAC;
  localparam int HEAD_W = VIN_W;
  localparam int EXP_PROD_W = HEAD_W + INV_L_W;
  localparam int OFF_PROD_W = REF_W + INV_L_W;
  localparam int DL_W = VIN_W + DT_W;
  localparam int DEAD_PROD_W = DL_W + INV_L_W;
  localparam int ERR_MAG_W = VERR_W - 1;
  localparam int ERR_PROD_W = ERR_MAG_W + ERR_SCALE_W;
  localparam int LOWERED_W = VREF_W + ERR_SCALE_FRAC;
  localparam int VOUT_PROD_W = LOWERED_W + VREF_SCALE_W;
  localparam int VOUT_SHIFT = ERR_SCALE_FRAC + VREF_SCALE_FRAC;
  localparam logic [ERR_MAG_W-1:0] ERR_CEIL = '1;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // Slot counter, in step with the sense unit's
  logic [SLOT_W-1:0] slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
    end else begin
      slot <= slot + 1'b1;
    end
  end

  // Expected slope, stage 1: input flops, and the reference in Vin codes straight
  // from the reference and settings flops
  logic [VIN_W-1:0] vin_q;
  logic seen_q;
  logic [REF_W-1:0] ref_q;
  logic [DL_W-1:0] dl_q;
  logic [INV_L_W-1:0] inv_l_q[NUM_PHASES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vin_q  <= '0;
      seen_q <= 1'b0;
      ref_q  <= '0;
      dl_q   <= '0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        inv_l_q[p] <= '0;
      end
    end else begin
      if (vin_valid) begin
        vin_q  <= vin_code;
        seen_q <= 1'b1;
      end
      ref_q <= REF_W'((VREF_W + VREF_SCALE_W)'(seq.vref) * cfg.active.vref_scale >> VREF_SCALE_FRAC);
      dl_q <= DL_W'(cfg.active.diode) * DL_W'(cfg.active.dt_lh);
      for (int p = 0; p < NUM_PHASES; p++) begin
        inv_l_q[p] <= cfg.phase[p].inv_l;
      end
    end
  end

  // Newest error sample, and whether it puts Vout at most PG_WIN below the reference
  logic near_ref_q;
  logic err_seen_q;
  logic err_ceil_q;
  logic [ERR_MAG_W-1:0] err_q;
  logic signed [VERR_W:0] err_wide;
  logic signed [VERR_W:0] win_wide;

  assign err_wide = {verr_code[VERR_W-1], verr_code};
  assign win_wide = {2'b00, cfg.active.pg_win};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_ref_q <= 1'b0;
      err_seen_q <= 1'b0;
      err_ceil_q <= 1'b0;
      err_q <= '0;
    end else if (verr_valid) begin
      near_ref_q <= err_wide <= win_wide;
      err_seen_q <= 1'b1;
      err_ceil_q <= !verr_code[VERR_W-1] && (verr_code[ERR_MAG_W-1:0] == ERR_CEIL);
      err_q <= verr_code[ERR_MAG_W-1:0];
    end
  end

  // Error rule, stage 1: the sag in 1/16 reference code. Only the magnitude
  // bits are kept, because the sag is used only for a sample above PG_WIN.
  logic [ERR_PROD_W-1:0] sag_e1;
  logic [VREF_W-1:0] vref_e1;
  logic [VREF_SCALE_W-1:0] vref_scale_e1;
  logic rule_e1;
  logic low_e1;
  logic ceil_e1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sag_e1 <= '0;
      vref_e1 <= '0;
      vref_scale_e1 <= '0;
      rule_e1 <= 1'b0;
      low_e1 <= 1'b0;
      ceil_e1 <= 1'b0;
    end else begin
      sag_e1 <= ERR_PROD_W'(err_q) * ERR_PROD_W'(cfg.active.err_scale);
      vref_e1 <= seq.vref;
      vref_scale_e1 <= cfg.active.vref_scale;
      rule_e1 <= err_seen_q && (cfg.active.err_scale != '0);
      low_e1 <= !near_ref_q;
      ceil_e1 <= err_ceil_q;
    end
  end

  // Error rule, stage 2: the lowered reference, stopping at zero
  logic [LOWERED_W-1:0] lowered_e2;
  logic [VREF_SCALE_W-1:0] vref_scale_e2;
  logic rule_e2;
  logic sagged_e2;
  logic ceiling_e2;
  logic [LOWERED_W-1:0] vref_fine;

  assign vref_fine = {vref_e1, {ERR_SCALE_FRAC{1'b0}}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lowered_e2 <= '0;
      vref_scale_e2 <= '0;
      rule_e2 <= 1'b0;
      sagged_e2 <= 1'b0;
      ceiling_e2 <= 1'b0;
    end else begin
      lowered_e2 <= (vref_fine > LOWERED_W'(sag_e1)) ? vref_fine - LOWERED_W'(sag_e1) : '0;
      vref_scale_e2 <= vref_scale_e1;
      rule_e2 <= rule_e1;
      sagged_e2 <= rule_e1 && low_e1;
      ceiling_e2 <= rule_e1 && low_e1 && ceil_e1;
    end
  end

  // Error rule, stage 3: Vout in Vin codes, in step with the reference
  logic [REF_W-1:0] vout_e3;
  logic rule_e3;
  logic sagged_e3;
  logic ceiling_e3;
  logic [VOUT_PROD_W-1:0] vout_prod;

  assign vout_prod = VOUT_PROD_W'(lowered_e2) * VOUT_PROD_W'(vref_scale_e2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vout_e3    <= '0;
      rule_e3    <= 1'b0;
      sagged_e3  <= 1'b0;
      ceiling_e3 <= 1'b0;
    end else begin
      vout_e3    <= REF_W'(vout_prod >> VOUT_SHIFT);
      rule_e3    <= rule_e2;
      sagged_e3  <= sagged_e2;
      ceiling_e3 <= ceiling_e2;
    end
  end

  // Stage 2: Vout of the rise and the headroom above it, and Vout of the fall.
  // At the ceiling the fall's multiplier takes the sample's own Vout, which
  // stage 4 takes off the rise for the expected slope.
  logic [HEAD_W-1:0] rise_head_2;
  logic [REF_W-1:0] off_vout_2;
  logic [DL_W-1:0] dl_2;
  logic seen_2;
  logic rule_2;
  logic ceiling_2;
  logic [INV_L_W-1:0] inv_l_2[NUM_PHASES];
  logic [REF_W-1:0] vout_pick;
  logic [REF_W-1:0] off_pick;

  assign off_pick  = sagged_e3 ? vout_e3 : ref_q;
  assign vout_pick = ceiling_e3 ? '0 : off_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rise_head_2 <= '0;
      off_vout_2 <= '0;
      dl_2 <= '0;
      seen_2 <= 1'b0;
      rule_2 <= 1'b0;
      ceiling_2 <= 1'b0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        inv_l_2[p] <= '0;
      end
    end else begin
      rise_head_2 <= (REF_W'(vin_q) > vout_pick) ? HEAD_W'(REF_W'(vin_q) - vout_pick) : '0;
      off_vout_2 <= off_pick;
      dl_2 <= dl_q;
      seen_2 <= seen_q;
      rule_2 <= rule_e3;
      ceiling_2 <= ceiling_e3;
      inv_l_2 <= inv_l_q;
    end
  end

  // Stage 3: times 1/L, as two partial products
  localparam int HALF_W = INV_L_W / 2;
  localparam int PART_W = HEAD_W + HALF_W;

  localparam int OFF_PART_W = REF_W + HALF_W;
  localparam int DEAD_PART_W = DL_W + HALF_W;

  logic [PART_W-1:0] rise_hi_3[NUM_PHASES];
  logic [PART_W-1:0] rise_lo_3[NUM_PHASES];
  logic [OFF_PART_W-1:0] off_hi_3[NUM_PHASES];
  logic [OFF_PART_W-1:0] off_lo_3[NUM_PHASES];
  logic [DEAD_PART_W-1:0] dead_hi_3[NUM_PHASES];
  logic [DEAD_PART_W-1:0] dead_lo_3[NUM_PHASES];
  logic seen_3;
  logic rule_3;
  logic ceiling_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_3 <= 1'b0;
      rule_3 <= 1'b0;
      ceiling_3 <= 1'b0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        rise_hi_3[p] <= '0;
        rise_lo_3[p] <= '0;
        off_hi_3[p]  <= '0;
        off_lo_3[p]  <= '0;
        dead_hi_3[p] <= '0;
        dead_lo_3[p] <= '0;
      end
    end else begin
      seen_3 <= seen_2;
      rule_3 <= rule_2;
      ceiling_3 <= ceiling_2;
      for (int p = 0; p < NUM_PHASES; p++) begin
        rise_hi_3[p] <= PART_W'(rise_head_2) * PART_W'(inv_l_2[p][INV_L_W-1:HALF_W]);
        rise_lo_3[p] <= PART_W'(rise_head_2) * PART_W'(inv_l_2[p][HALF_W-1:0]);
        off_hi_3[p]  <= OFF_PART_W'(off_vout_2) * OFF_PART_W'(inv_l_2[p][INV_L_W-1:HALF_W]);
        off_lo_3[p]  <= OFF_PART_W'(off_vout_2) * OFF_PART_W'(inv_l_2[p][HALF_W-1:0]);
        dead_hi_3[p] <= DEAD_PART_W'(dl_2) * DEAD_PART_W'(inv_l_2[p][INV_L_W-1:HALF_W]);
        dead_lo_3[p] <= DEAD_PART_W'(dl_2) * DEAD_PART_W'(inv_l_2[p][HALF_W-1:0]);
      end
    end
  end

  // Stage 4: expected slope per phase, Q.4 per sample, and the same rise with
  // two more fraction bits for the pre-check, with its fall and dead-time fall.
  // At the ceiling the rise's product holds Vin alone, and the expected slope
  // takes the fall's product off it.
  logic [EXP_W-1:0] expected[SLOTS];
  logic [FINE_W-1:0] rise_fine[SLOTS];
  logic [SLOTS-1:0] rise_up;
  logic [FINE_W-1:0] off_slope[SLOTS];
  logic [DEAD_W-1:0] dead_fall[SLOTS];
  logic armed;
  logic rule_4;
  logic ceiling_4;
  logic [EXP_PROD_W-1:0] rise_prod[NUM_PHASES];
  logic [OFF_PROD_W-1:0] off_prod[NUM_PHASES];
  logic [DEAD_PROD_W-1:0] dead_prod[NUM_PHASES];
  logic [OFF_PROD_W:0] ceiling_diff[NUM_PHASES];
  logic [EXP_PROD_W-1:0] exp_prod[NUM_PHASES];

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      rise_prod[p] = (EXP_PROD_W'(rise_hi_3[p]) << HALF_W) + EXP_PROD_W'(rise_lo_3[p]);
      off_prod[p] = (OFF_PROD_W'(off_hi_3[p]) << HALF_W) + OFF_PROD_W'(off_lo_3[p]);
      dead_prod[p] = (DEAD_PROD_W'(dead_hi_3[p]) << HALF_W) + DEAD_PROD_W'(dead_lo_3[p]);
      ceiling_diff[p] = (OFF_PROD_W + 1)'(rise_prod[p]) - (OFF_PROD_W + 1)'(off_prod[p]);
      if (!ceiling_3) begin
        exp_prod[p] = rise_prod[p];
      end else if (ceiling_diff[p][OFF_PROD_W]) begin
        exp_prod[p] = '0;
      end else begin
        exp_prod[p] = EXP_PROD_W'(ceiling_diff[p]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      rule_4 <= 1'b0;
      ceiling_4 <= 1'b0;
      rise_up <= '0;
      for (int p = 0; p < SLOTS; p++) begin
        expected[p]  <= '0;
        rise_fine[p] <= '0;
        off_slope[p] <= '0;
        dead_fall[p] <= '0;
      end
    end else begin
      armed <= seen_3;
      rule_4 <= rule_3;
      ceiling_4 <= ceiling_3;
      for (int p = 0; p < NUM_PHASES; p++) begin
        expected[p] <= exp_prod[p][EXP_PROD_W-1] ? EXP_MAX : EXP_W'(exp_prod[p] >> INV_L_SHIFT);
        rise_fine[p] <= rise_prod[p][EXP_PROD_W-1] ? '1 : FINE_W'(rise_prod[p] >> PRE_SHIFT);
        rise_up[p] <= !rise_prod[p][EXP_PROD_W-1] && |rise_prod[p][PRE_SHIFT-1:0]
            && !(&rise_prod[p][EXP_PROD_W-2:PRE_SHIFT]);
        if (ceiling_3) begin
          off_slope[p] <= '0;
        end else begin
          off_slope[p] <= |off_prod[p][OFF_PROD_W-1:PRE_SHIFT+FINE_W] ? '1
              : FINE_W'(off_prod[p] >> PRE_SHIFT);
        end
        dead_fall[p] <= DEAD_W'(dead_prod[p] >> PRE_SHIFT);
      end
    end
  end

  assign stat.vin_seen = seen_q;

  // A cycle counts the fall when in the window or under the error rule
  logic count_fall;

  assign count_fall = near_ref_q || rule_4;

  // Lanes
  logic [SLOTS-1:0] start;
  logic [SLOTS-1:0] ton_valid;
  logic [SLOTS-1:0] hs;
  logic [SLOTS-1:0] knee_load;
  logic [CYC_W-1:0] cyc[SLOTS];
  logic [TON_W-1:0] ton[SLOTS];
  logic signed [CUR_MAX_W-1:0] knee_init[SLOTS];
  // Slots past NUM_PHASES in the last lane carry no phase
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOTS-1:0] req;
  logic [SLOTS-1:0] confirm;
  logic [SLOTS-1:0] peak_mode;
  logic [CYC_W-1:0] req_cyc[SLOTS];
  logic signed [CUR_MAX_W-1:0] knee[SLOTS];
  logic signed [BASE_W-1:0] corr[SLOTS];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < SLOTS; p++) begin : g_slot
    if (p < NUM_PHASES) begin : g_used
      assign start[p] = pwm.start[p];
      assign ton_valid[p] = pwm.ton_valid[p];
      assign hs[p] = pwm.hs[p];
      assign knee_load[p] = cfg.knee_load[p];
      assign cyc[p] = pwm.cyc[p];
      assign ton[p] = pwm.ton[p];
      assign knee_init[p] = cfg.phase[p].knee_init;
    end else begin : g_empty
      assign start[p] = 1'b0;
      assign ton_valid[p] = 1'b0;
      assign hs[p] = 1'b0;
      assign knee_load[p] = 1'b0;
      assign cyc[p] = '0;
      assign ton[p] = '0;
      assign knee_init[p] = '0;
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    fg_satdet_lane #(
        .CUR_W (CUR_W),
        .WINDOW(WINDOW),
        .LANE  (l)
    ) u_lane (
        .clk           (clk),
        .rst_n         (rst_n),
        .slot          (slot),
        .active        (cfg.active),
        .sample_valid  (lane.valid[l]),
        .sample_drop   (lane.drop[l]),
        .sample_phase  (lane.phase[l]),
        .sample_current(lane.current[l]),
        .sample_tag    (lane.tag[l]),
        .start         (start[l*LANE_PHASES+:LANE_PHASES]),
        .cyc           (cyc[l*LANE_PHASES+:LANE_PHASES]),
        .ton_valid     (ton_valid[l*LANE_PHASES+:LANE_PHASES]),
        .ton           (ton[l*LANE_PHASES+:LANE_PHASES]),
        .expected      (expected[l*LANE_PHASES+:LANE_PHASES]),
        .rise_fine     (rise_fine[l*LANE_PHASES+:LANE_PHASES]),
        .rise_up       (rise_up[l*LANE_PHASES+:LANE_PHASES]),
        .hs            (hs[l*LANE_PHASES+:LANE_PHASES]),
        .off_slope     (off_slope[l*LANE_PHASES+:LANE_PHASES]),
        .dead_fall     (dead_fall[l*LANE_PHASES+:LANE_PHASES]),
        .activate      (cfg.activate),
        .near_ref      (count_fall),
        .ceiling       (ceiling_4),
        .armed         (armed),
        .knee_init     (knee_init[l*LANE_PHASES+:LANE_PHASES]),
        .knee_load     (knee_load[l*LANE_PHASES+:LANE_PHASES]),
        .req           (req[l*LANE_PHASES+:LANE_PHASES]),
        .req_cyc       (req_cyc[l*LANE_PHASES+:LANE_PHASES]),
        .confirm       (confirm[l*LANE_PHASES+:LANE_PHASES]),
        .peak_mode     (peak_mode[l*LANE_PHASES+:LANE_PHASES]),
        .knee          (knee[l*LANE_PHASES+:LANE_PHASES]),
        .corr          (corr[l*LANE_PHASES+:LANE_PHASES])
    );
  end

  // Outputs
  assign trunc.req = req[NUM_PHASES-1:0];
  assign trunc.confirm = confirm[NUM_PHASES-1:0];
  assign trunc.peak_mode = peak_mode[NUM_PHASES-1:0];

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_out
    assign trunc.req_cyc[p] = req_cyc[p];
    assign trunc.knee[p] = knee[p];
    assign stat.base_corr[p] = corr[p];
  end

endmodule
