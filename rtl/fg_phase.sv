// Phase management for the interleaved phases.
// Each phase keeps its newest whole-cycle current and a running average of them.
// Once a frame the values of the wrap clock go through a short pipeline that forms
// the means and the resolved phase set (adds, drops and sheds together), and then
// one phase per clock through a proportional-integral balance step whose gains are
// scaled by Vin and the period. The resolved set waits in a plan register, and a
// small offset pipeline keeps the interleave offsets of the plan ready. The mask
// loads on a wrap edge, or on the activating edge while a commit is in flight. When
// phases only leave, the others move towards their new offsets by at most
// PERIOD/128 + 1 clocks a frame, so no period jumps by a large part of a slot, and
// while a phase moves its cycle averages sum only the samples that a cycle
// shortened by such a move holds.
module fg_phase
  import fg_pkg::*;
#(
    parameter int NUM_PHASES   = 6,
    parameter int SAMPLE_WIDTH = 10
) (
    input logic clk,
    input logic rst_n,

    input logic                   vin_valid,
    input logic [VIN_INDEX_W-1:0] vin_index,

    fg_cfg_if.sink     cfg,
    fg_lane_if.sink    lane,
    fg_pwm_if.sink     pwm,
    fg_loop_if.sink    loop,
    fg_seq_if.sink     seq,
    fg_phase_if.source phases,
    fg_stat_if.phase   stat
);

  localparam int NUM_LANES = num_lanes(NUM_PHASES);
  localparam int CUR_W = SAMPLE_WIDTH + 2;
  localparam int AVG_W = CUR_W + 8;
  localparam int MEAN_W = AVG_W + 2;
  localparam int CMP_W = CUR_MAX_W + 2;
  localparam int DIFF_W = MEAN_W + 1;
  localparam int ERR_W = 18;
  localparam int BAL_K_W = 17;
  localparam int SCALE_W = 18;
  localparam int RP_W = RECIP_W - 9;
  localparam int SCALE_FULL_W = RP_W + VIN_RECIP_W;
  localparam int VIN_SPLIT_W = VIN_RECIP_W / 2;
  localparam int SCALE_PROD_W = SCALE_FULL_W - 12;
  localparam int GAIN_FULL_W = SCALE_W + BAL_GAIN_W;
  localparam int GAIN_PROD_W = GAIN_FULL_W - 8;
  localparam int PROD_W = ERR_W + BAL_K_W + 1;
  localparam int SPLIT_W = ERR_W / 2;
  localparam int PART_HI_W = ERR_W - SPLIT_W + BAL_K_W + 1;
  localparam int PART_LO_W = SPLIT_W + BAL_K_W;
  localparam int STEP_SUM_W = PROD_W + 5;
  localparam int INTEG_W = TRIM_W + 8;
  localparam int INTEG_SUM_W = STEP_SUM_W - 8;
  localparam int PROP_W = STEP_SUM_W - 12;
  localparam int NEG_SUM_W = ERR_W + 3;
  localparam int TRIM_SUM_W = PROP_W + 1;
  localparam int RANK_W = 3;
  localparam int SPAN_W = PERIOD_W + RANK_W;
  localparam int OFS_PROD_W = SPAN_W + COUNT_RECIP_W;
  localparam int EVAL_STAGES = 8;
  localparam int PERIOD_RESET = 450;
  localparam int MOVE_SHIFT = 7;
  localparam int MOVE_W = PERIOD_W + 2;
  localparam int COUNT_MIN = (PERIOD_MIN - (PERIOD_MIN >> MOVE_SHIFT) - 1) / 4;

  typedef logic [NUM_PHASES-1:0] mask_t;
  localparam mask_t BUILT = '1;

  // Set helpers
  function automatic logic [3:0] popcount(input mask_t bits);
    logic [3:0] total;
    total = '0;
    for (int i = 0; i < NUM_PHASES; i++) total = total + 4'(bits[i]);
    return total;
  endfunction

  function automatic mask_t lowest_bit(input mask_t bits);
    return bits & (~bits + mask_t'(1));
  endfunction

  function automatic mask_t highest_bit(input mask_t bits);
    mask_t found;
    found = '0;
    for (int i = 0; i < NUM_PHASES; i++) begin
      if (bits[i]) found = mask_t'(1) << i;
    end
    return found;
  endfunction

  // Balance error in 1/16 LSB, floor(diff / 16) limited to ERR_W bits
  function automatic logic signed [ERR_W-1:0] error_saturate(
      input logic signed [DIFF_W-5:0] shifted);
    if (longint'(shifted) > longint'(2 ** (ERR_W - 1) - 1)) return {1'b0, {(ERR_W - 1) {1'b1}}};
    if (longint'(shifted) < -longint'(2 ** (ERR_W - 1))) return {1'b1, {(ERR_W - 1) {1'b0}}};
    return ERR_W'(shifted);
  endfunction

  // Gain of the balance step limited to BAL_K_W bits
  function automatic logic [BAL_K_W-1:0] gain_saturate(input logic [GAIN_PROD_W-1:0] gain);
    return (|gain[GAIN_PROD_W-1:BAL_K_W]) ? '1 : gain[BAL_K_W-1:0];
  endfunction

  // The last error of a frame, clamped like the others
  function automatic logic signed [ERR_W-1:0] sum_saturate(input logic signed [NEG_SUM_W-1:0] sum);
    if (sum > NEG_SUM_W'(2 ** (ERR_W - 1) - 1)) return {1'b0, {(ERR_W - 1) {1'b1}}};
    if (sum < -NEG_SUM_W'(2 ** (ERR_W - 1))) return {1'b1, {(ERR_W - 1) {1'b0}}};
    return ERR_W'(sum);
  endfunction

  function automatic logic [PERIOD_W-1:0] reset_offset(input int p);
    return PERIOD_W'((p * PERIOD_RESET * int'(count_recip(4'(NUM_PHASES)))) >>> 16);
  endfunction

  // Samples of one cycle average while the phase moves, N = (PERIOD - STEP) / 4
  function automatic logic [SAMPLES_W-1:0] cycle_samples(input logic [PERIOD_W-1:0] period);
    return SAMPLES_W'((period - ((period >> MOVE_SHIFT) + 1'b1)) >> 2);
  endfunction

  // floor(2^30 / N) for every N that a legal PERIOD gives
  typedef logic [RECIP_W-1:0] cycle_recip_table_t[2**SAMPLES_W];

  function automatic cycle_recip_table_t cycle_recip_table();
    cycle_recip_table_t table_value;
    for (int n = 0; n < 2 ** SAMPLES_W; n++) begin
      if (n < COUNT_MIN) table_value[n] = '0;
      else table_value[n] = RECIP_W'((64'd1 << 30) / n);
    end
    return table_value;
  endfunction

  localparam cycle_recip_table_t CYCLE_RECIP = cycle_recip_table();

  // Output registers
  mask_t                       mask_q;
  mask_t                       shed_q;
  logic        [          3:0] count_q;
  logic        [ PERIOD_W-1:0] offset_q         [NUM_PHASES];
  logic signed [   TRIM_W-1:0] trim_q           [NUM_PHASES];
  logic                        sat_fault_q;
  mask_t                       shed_event_q;

  // Plan: resolved set and sheds waiting for a wrap edge
  mask_t                       plan_mask;
  mask_t                       plan_shed;

  // Copies of the plan that travel with the offsets
  mask_t                       offset_mask      [         3];

  // -------------------------------------------------------------------------
  // Cycle averages
  // -------------------------------------------------------------------------

  logic signed [    AVG_W-1:0] average          [NUM_PHASES];
  logic signed [    AVG_W-1:0] newest           [NUM_PHASES];
  mask_t                       newest_valid;
  mask_t                       ready;
  mask_t                       reseed;

  // Sample counts and their reciprocals for the active period, whole and
  // shortened by a move, worked out from the pending period while a commit prepares
  logic        [SAMPLES_W-1:0] whole_count_next;
  logic        [  RECIP_W-1:0] whole_recip_next;
  logic        [SAMPLES_W-1:0] short_count_next;
  logic        [  RECIP_W-1:0] short_recip_next;
  logic        [SAMPLES_W-1:0] whole_count;
  logic        [  RECIP_W-1:0] whole_recip;
  logic        [SAMPLES_W-1:0] short_count;
  logic        [  RECIP_W-1:0] short_recip;
  mask_t                       move_flag;

  always_ff @(posedge clk) begin
    whole_count_next <= cfg.next_period[PERIOD_W-1:2];
    whole_recip_next <= SAMPLE_RECIP[whole_count_next];
    short_count_next <= cycle_samples(cfg.next_period);
    short_recip_next <= CYCLE_RECIP[short_count_next];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      whole_count <= SAMPLES_W'(PERIOD_RESET / 4);
      whole_recip <= SAMPLE_RECIP[PERIOD_RESET/4];
      short_count <= cycle_samples(PERIOD_W'(PERIOD_RESET));
      short_recip <= CYCLE_RECIP[cycle_samples(PERIOD_W'(PERIOD_RESET))];
    end else if (cfg.activate) begin
      whole_count <= whole_count_next;
      whole_recip <= whole_recip_next;
      short_count <= short_count_next;
      short_recip <= short_recip_next;
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    localparam int BASE = l * LANE_PHASES;
    localparam int SLOTS = (NUM_PHASES - BASE < LANE_PHASES) ? NUM_PHASES - BASE : LANE_PHASES;

    logic        [SLOTS-1:0] lane_mask;
    logic        [SLOTS-1:0] lane_seed;
    logic        [SLOTS-1:0] lane_move;
    logic        [SLOTS-1:0] lane_start;
    logic        [CYC_W-1:0] lane_cyc          [SLOTS];
    logic signed [AVG_W-1:0] lane_average      [SLOTS];
    logic signed [AVG_W-1:0] lane_newest       [SLOTS];
    logic        [SLOTS-1:0] lane_newest_valid;

    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      assign lane_mask[k]         = mask_q[BASE+k];
      assign lane_seed[k]         = reseed[BASE+k];
      assign lane_move[k]         = move_flag[BASE+k];
      assign lane_start[k]        = pwm.start[BASE+k];
      assign lane_cyc[k]          = pwm.cyc[BASE+k];
      assign average[BASE+k]      = lane_average[k];
      assign newest[BASE+k]       = lane_newest[k];
      assign newest_valid[BASE+k] = lane_newest_valid[k];
    end

    fg_phase_avg #(
        .CUR_W(CUR_W),
        .AVG_W(AVG_W),
        .SLOTS(SLOTS)
    ) u_avg (
        .clk           (clk),
        .rst_n         (rst_n),
        .whole_count   (whole_count),
        .whole_recip   (whole_recip),
        .short_count   (short_count),
        .short_recip   (short_recip),
        .avg_shift     (cfg.active.avg_shift),
        .sample_valid  (lane.valid[l]),
        .sample_drop   (lane.drop[l]),
        .sample_slot   (lane.phase[l][SLOT_W-1:0]),
        .sample_current(lane.current[l]),
        .sample_cyc    (lane.tag[l].cyc),
        .in_mask       (lane_mask),
        .seed          (lane_seed),
        .move          (lane_move),
        .start         (lane_start),
        .cyc           (lane_cyc),
        .average       (lane_average),
        .newest        (lane_newest),
        .newest_valid  (lane_newest_valid)
    );
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_readout
    assign stat.avg[p] = CUR_MAX_W'(average[p] >>> 8);
  end

  // -------------------------------------------------------------------------
  // Shed runs and fast-add request
  // -------------------------------------------------------------------------

  logic  [SHED_CNT_W-1:0] shed_run        [NUM_PHASES];
  mask_t                  shed_request;
  mask_t                  shed_mark;
  mask_t                  shed_take;
  logic                   add_all_pending;

  // A phase that is shed, or waiting to be, counts nothing until its bit clears
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_shed_run
    assign shed_request[p] = (cfg.active.shed_count != '0) && (shed_run[p] >= cfg.active.shed_count);
    assign shed_take[p] = pwm.wrap && seq.run && (shed_request[p] || shed_mark[p]);

    always_ff @(posedge clk) begin
      if (!rst_n || !seq.run || shed_take[p] || shed_q[p] || plan_shed[p]) begin
        shed_run[p] <= '0;
      end else if (pwm.report_valid[p]) begin
        if (!pwm.report[p].trunc) shed_run[p] <= '0;
        else if (shed_run[p] != '1) shed_run[p] <= shed_run[p] + 1'b1;
      end
    end

    // Hold the mark until a frame takes it, because a clean report restarts
    // the run before the wrap. A taken phase still counts until its shed
    // reaches the plan, so the plan's shed clears that mark as well as the run.
    always_ff @(posedge clk) begin
      if (!rst_n || !seq.run || shed_take[p] || shed_q[p] || plan_shed[p]) shed_mark[p] <= 1'b0;
      else if (shed_request[p]) shed_mark[p] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !seq.run || pwm.wrap) add_all_pending <= 1'b0;
    else if (loop.add_all) add_all_pending <= 1'b1;
  end


  // -------------------------------------------------------------------------
  // Frame evaluation
  // -------------------------------------------------------------------------

  logic        [EVAL_STAGES-1:0] eval_stage;

  logic                          snap_run;
  mask_t                         snap_plan;
  mask_t                         snap_shed;
  mask_t                         snap_blocked;
  logic                          snap_add_all;
  logic                          snap_stale;
  logic signed [     MEAN_W-1:0] mean;
  logic                          mean_above;
  logic                          mean_below;
  logic        [    DWELL_W-1:0] add_dwell;
  logic        [    DWELL_W-1:0] drop_dwell;
  logic                          add_fire;
  logic                          drop_fire;
  mask_t                         resolved;
  mask_t                         resolved_q;
  mask_t                         new_shed_q;

  logic signed [      AVG_W-1:0] masked_average[8];

  for (genvar i = 0; i < 8; i++) begin : g_masked
    if (i < NUM_PHASES) begin : g_built
      assign masked_average[i] = mask_q[i] ? average[i] : '0;
    end else begin : g_empty
      assign masked_average[i] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) eval_stage <= '0;
    else eval_stage <= {eval_stage[EVAL_STAGES-2:0], pwm.wrap};
  end

  // Snapshot of the wrap clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_run     <= 1'b0;
      snap_plan    <= BUILT;
      snap_shed    <= '0;
      snap_blocked <= '0;
      snap_add_all <= 1'b0;
      snap_stale   <= 1'b0;
    end else if (pwm.wrap) begin
      snap_run     <= seq.run;
      snap_plan    <= offset_mask[2];
      snap_shed    <= shed_take;
      snap_blocked <= shed_q | plan_shed;
      snap_add_all <= seq.run && (add_all_pending || loop.add_all);
      snap_stale   <= (mask_q & (~ready | reseed)) != '0;
    end
  end

  // Mean of the active phases
  logic [COUNT_RECIP_W-1:0] active_recip;

  assign active_recip = count_recip(count_q);

  fg_phase_mean #(
      .VALUE_W(AVG_W)
  ) u_active_mean (
      .clk(clk),
      .load(pwm.wrap),
      .values(masked_average),
      .recip(active_recip),
      .mean(mean)
  );

  // -------------------------------------------------------------------------
  // Current balance
  // -------------------------------------------------------------------------

  // Ready bits of the newest cycle averages
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!rst_n || !seq.run || !mask_q[p]) ready[p] <= 1'b0;
      else if (newest_valid[p]) ready[p] <= 1'b1;
    end
  end

  // Vin telemetry and the gain scale, from the snapshot of the wrap clock. The
  // scale is split into two partial products because a whole 17x17 multiply
  // left no margin; the gains are still ready by W + 7, when the first phase
  // reaches its multiply.
  logic [ VIN_INDEX_W-1:0] vin_held;
  logic [ VIN_INDEX_W-1:0] snap_vin;
  logic [ VIN_RECIP_W-1:0] scale_vin;
  logic [        RP_W-1:0] scale_period;
  logic [SCALE_FULL_W-1:0] scale_part_hi;
  logic [SCALE_FULL_W-1:0] scale_part_lo;
  logic [SCALE_PROD_W-1:0] scale_product;
  logic [     SCALE_W-1:0] scale;
  logic [ GAIN_PROD_W-1:0] kp_product;
  logic [ GAIN_PROD_W-1:0] ki_product;
  logic [     BAL_K_W-1:0] kp;
  logic [     BAL_K_W-1:0] ki;

  always_ff @(posedge clk) begin
    if (!rst_n) vin_held <= '0;
    else if (vin_valid) vin_held <= vin_index;
  end

  always_ff @(posedge clk) begin
    if (pwm.wrap) snap_vin <= vin_held;
  end

  always_ff @(posedge clk) begin
    scale_vin <= VIN_RECIP[snap_vin];
    scale_period <= cfg.period_recip[RECIP_W-1:9];
    scale_part_hi <= (SCALE_FULL_W'(scale_vin[VIN_RECIP_W-1:VIN_SPLIT_W]) * SCALE_FULL_W'(scale_period))
        << VIN_SPLIT_W;
    scale_part_lo <= SCALE_FULL_W'(scale_vin[VIN_SPLIT_W-1:0]) * SCALE_FULL_W'(scale_period);
    scale_product <= SCALE_PROD_W'((scale_part_hi + scale_part_lo) >> 12);
    scale <= (|scale_product[SCALE_PROD_W-1:SCALE_W]) ? '1 : scale_product[SCALE_W-1:0];
    kp_product <= GAIN_PROD_W'((GAIN_FULL_W'(cfg.active.bal_gain) * GAIN_FULL_W'(scale)) >> 8);
    ki_product <= GAIN_PROD_W'((GAIN_FULL_W'(cfg.active.bal_ki) * GAIN_FULL_W'(scale)) >> 8);
    kp <= gain_saturate(kp_product);
    ki <= gain_saturate(ki_product);
  end

  // Mean of the balancing set
  mask_t                           balancing;
  logic signed [        AVG_W-1:0] masked_newest   [8];
  logic        [COUNT_RECIP_W-1:0] balancing_recip;
  logic signed [       MEAN_W-1:0] balance_mean;

  assign balancing = mask_q & ready;

  for (genvar i = 0; i < 8; i++) begin : g_masked_newest
    if (i < NUM_PHASES) begin : g_built
      assign masked_newest[i] = balancing[i] ? newest[i] : '0;
    end else begin : g_empty
      assign masked_newest[i] = '0;
    end
  end

  assign balancing_recip = count_recip(popcount(balancing));

  fg_phase_mean #(
      .VALUE_W(AVG_W)
  ) u_balance_mean (
      .clk(clk),
      .load(pwm.wrap),
      .values(masked_newest),
      .recip(balancing_recip),
      .mean(balance_mean)
  );

  // One phase per clock: the snapshots shift past a single balance step, so
  // no stage has to select a phase's average
  localparam int INDEX_W = $clog2(NUM_PHASES + 1);

  logic                      issue;
  logic        [INDEX_W-1:0] issue_index;
  logic signed [  AVG_W-1:0] newest_shift    [NUM_PHASES];
  mask_t                     balancing_shift;
  mask_t                     trunc_seen;
  mask_t                     trunc_shift;
  logic                      frame_live;

  assign issue = issue_index != INDEX_W'(NUM_PHASES);

  always_ff @(posedge clk) begin
    if (!rst_n) issue_index <= INDEX_W'(NUM_PHASES);
    else if (eval_stage[3]) issue_index <= '0;
    else if (issue) issue_index <= issue_index + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (pwm.wrap) newest_shift <= newest;
    else if (issue) for (int p = 0; p + 1 < NUM_PHASES; p++) newest_shift[p] <= newest_shift[p+1];
  end

  // Truncated reports since the previous frame hold back positive integral steps
  mask_t trunc_report;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_trunc_report
    assign trunc_report[p] = pwm.report_valid[p] && pwm.report[p].trunc;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balancing_shift <= '0;
      trunc_shift     <= '0;
      trunc_seen      <= '0;
    end else if (pwm.wrap) begin
      balancing_shift <= seq.run ? balancing : '0;
      trunc_shift     <= trunc_seen | trunc_report;
      trunc_seen      <= '0;
    end else begin
      trunc_seen <= trunc_seen | trunc_report;
      if (issue) begin
        for (int p = 0; p + 1 < NUM_PHASES; p++) begin
          balancing_shift[p] <= balancing_shift[p+1];
          trunc_shift[p]     <= trunc_shift[p+1];
        end
        balancing_shift[NUM_PHASES-1] <= 1'b0;
        trunc_shift[NUM_PHASES-1]     <= 1'b0;
      end
    end
  end

  // A clear after the wrap also drops the frame's later writes
  always_ff @(posedge clk) begin
    if (!rst_n) frame_live <= 1'b0;
    else if (pwm.wrap) frame_live <= seq.run;
    else if (!seq.run || !cfg.active.bal_en) frame_live <= 1'b0;
  end

  // Step pipeline, stages a to h
  logic                          a_valid;
  logic                          a_last;
  logic                          a_trunc;
  logic        [    INDEX_W-1:0] a_index;
  logic signed [     DIFF_W-5:0] a_diff;
  logic                          b_valid;
  logic                          b_last;
  logic                          b_trunc;
  logic        [    INDEX_W-1:0] b_index;
  logic signed [      ERR_W-1:0] b_error;
  logic signed [    INTEG_W-1:0] b_integ;
  logic                          c_valid;
  logic        [    INDEX_W-1:0] c_index;
  logic signed [      ERR_W-1:0] c_error;
  logic signed [      ERR_W-1:0] c_integ_error;
  logic signed [    INTEG_W-1:0] c_integ;
  logic signed [  NEG_SUM_W-1:0] neg_sum;
  logic                          d_valid;
  logic        [    INDEX_W-1:0] d_index;
  logic signed [  PART_HI_W-1:0] d_prop_hi;
  logic        [  PART_LO_W-1:0] d_prop_lo;
  logic signed [  PART_HI_W-1:0] d_integ_hi;
  logic        [  PART_LO_W-1:0] d_integ_lo;
  logic signed [    INTEG_W-1:0] d_integ;
  logic                          e_valid;
  logic        [    INDEX_W-1:0] e_index;
  logic signed [INTEG_SUM_W-1:0] e_integ_sum;
  logic signed [     PROP_W-1:0] e_prop;
  logic                          f_valid;
  logic        [    INDEX_W-1:0] f_index;
  logic signed [    INTEG_W-1:0] f_integ;
  logic signed [     PROP_W-1:0] f_prop;
  logic                          g_valid;
  logic        [    INDEX_W-1:0] g_index;
  logic signed [ TRIM_SUM_W-1:0] g_trim_sum;

  logic signed [    INTEG_W-1:0] integ         [NUM_PHASES];
  logic signed [    INTEG_W-1:0] integ_read    [2**INDEX_W];
  logic signed [INTEG_SUM_W-1:0] integ_limit;
  logic signed [ TRIM_SUM_W-1:0] trim_limit;
  logic signed [    INTEG_W-1:0] integ_clamped;
  logic signed [     TRIM_W-1:0] trim_clamped;
  logic signed [      ERR_W-1:0] frame_error;
  logic signed [ STEP_SUM_W-1:0] prop_sum;
  logic signed [ STEP_SUM_W-1:0] integ_sum;
  logic        [BAL_SHIFT_W-1:0] shift;

  assign integ_limit = INTEG_SUM_W'({1'b0, cfg.active.trim_max, 8'h00});
  assign trim_limit  = TRIM_SUM_W'({1'b0, cfg.active.trim_max});
  assign shift       = cfg.active.bal_shift;

  for (genvar i = 0; i < 2 ** INDEX_W; i++) begin : g_integ_read
    if (i < NUM_PHASES) begin : g_built
      assign integ_read[i] = integ[i];
    end else begin : g_empty
      assign integ_read[i] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      c_valid <= 1'b0;
      d_valid <= 1'b0;
      e_valid <= 1'b0;
      f_valid <= 1'b0;
      g_valid <= 1'b0;
    end else begin
      a_valid <= issue && balancing_shift[0];
      b_valid <= a_valid;
      c_valid <= b_valid;
      d_valid <= c_valid;
      e_valid <= d_valid;
      f_valid <= e_valid;
      g_valid <= f_valid;
    end
  end

  // The highest-index phase of the set takes minus the sum of the others, so
  // the errors of a frame add up to zero and the integrators cannot drift
  // together on the rounding of E.
  assign frame_error = b_last ? sum_saturate(neg_sum) : b_error;

  always_ff @(posedge clk) begin
    if (pwm.wrap) neg_sum <= '0;
    else if (b_valid) neg_sum <= neg_sum - NEG_SUM_W'(b_error);
  end

  // Each product is kept as two partial products of half the error, which the
  // next stage adds together with the rounding constant and, for the integral
  // step, the integrator itself. A whole 18x18 multiply took most of a clock.
  always_comb begin
    prop_sum = (STEP_SUM_W'(d_prop_hi) <<< (SPLIT_W + int'(shift))) +
        (STEP_SUM_W'($signed({1'b0, d_prop_lo})) <<< shift) + STEP_SUM_W'(2 ** 11);
    integ_sum = (STEP_SUM_W'(d_integ_hi) <<< (SPLIT_W + int'(shift))) +
        (STEP_SUM_W'($signed({1'b0, d_integ_lo})) <<< shift) + (STEP_SUM_W'(d_integ) <<< 8) +
        STEP_SUM_W'(2 ** 7);
  end

  always_ff @(posedge clk) begin
    a_index <= issue_index;
    a_last <= balancing_shift[0] && (balancing_shift & ~mask_t'(1)) == '0;
    a_trunc <= trunc_shift[0];
    a_diff <= (DIFF_W - 4)'((DIFF_W'(balance_mean) - DIFF_W'(newest_shift[0])) >>> 4);
    b_index <= a_index;
    b_last <= a_last;
    b_trunc <= a_trunc;
    b_error <= error_saturate(a_diff);
    b_integ <= integ_read[a_index];
    c_index <= b_index;
    c_error <= frame_error;
    c_integ_error <= (b_trunc && frame_error > 0) ? '0 : frame_error;
    c_integ <= b_integ;
    d_index <= c_index;
    d_prop_hi <= $signed(c_error[ERR_W-1:SPLIT_W]) * $signed({1'b0, kp});
    d_prop_lo <= c_error[SPLIT_W-1:0] * kp;
    d_integ_hi <= $signed(c_integ_error[ERR_W-1:SPLIT_W]) * $signed({1'b0, ki});
    d_integ_lo <= c_integ_error[SPLIT_W-1:0] * ki;
    d_integ <= c_integ;
    e_index <= d_index;
    e_integ_sum <= INTEG_SUM_W'(integ_sum >>> 8);
    e_prop <= PROP_W'(prop_sum >>> 12);
    f_index <= e_index;
    f_integ <= integ_clamped;
    f_prop <= e_prop;
    g_index <= f_index;
    g_trim_sum <= TRIM_SUM_W'(f_prop) + TRIM_SUM_W'(f_integ >>> 8);
  end

  always_comb begin
    if (e_integ_sum > integ_limit) integ_clamped = INTEG_W'(integ_limit);
    else if (e_integ_sum < -integ_limit) integ_clamped = INTEG_W'(-integ_limit);
    else integ_clamped = INTEG_W'(e_integ_sum);

    if (g_trim_sum > trim_limit) trim_clamped = TRIM_W'(trim_limit);
    else if (g_trim_sum < -trim_limit) trim_clamped = TRIM_W'(-trim_limit);
    else trim_clamped = TRIM_W'(g_trim_sum);
  end

  // Clears win over a step of the same phase in the same clock
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_balance
    logic hold_zero;

    assign hold_zero = !seq.run || !cfg.active.bal_en || !mask_q[p];

    always_ff @(posedge clk) begin
      if (!rst_n || hold_zero) begin
        integ[p]  <= '0;
        trim_q[p] <= '0;
      end else if (frame_live) begin
        if (e_valid && e_index == INDEX_W'(p)) integ[p] <= integ_clamped;
        if (g_valid && g_index == INDEX_W'(p)) trim_q[p] <= trim_clamped;
      end
    end
  end

  // Add and drop runs
  logic signed [  CMP_W-1:0] add_threshold;
  logic signed [  CMP_W-1:0] drop_threshold;
  logic        [DWELL_W-1:0] dwell;

  assign add_threshold  = CMP_W'($signed(cfg.active.add_th));
  assign drop_threshold = CMP_W'($signed(cfg.active.drop_th));
  assign dwell          = (cfg.active.dwell == '0) ? DWELL_W'(1) : cfg.active.dwell;

  always_ff @(posedge clk) begin
    mean_above <= CMP_W'(mean >>> 8) > add_threshold;
    mean_below <= CMP_W'(mean >>> 8) < drop_threshold;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_dwell  <= '0;
      drop_dwell <= '0;
      add_fire   <= 1'b0;
      drop_fire  <= 1'b0;
    end else if (eval_stage[5]) begin
      add_fire  <= 1'b0;
      drop_fire <= 1'b0;
      // A phase without a fresh average would pull the mean towards its old load
      if (!snap_run || !cfg.active.auto_phase || snap_add_all || snap_stale) begin
        add_dwell  <= '0;
        drop_dwell <= '0;
      end else begin
        if (!mean_above) begin
          add_dwell <= '0;
        end else if (add_dwell + 1'b1 >= dwell) begin
          add_dwell <= '0;
          add_fire  <= 1'b1;
        end else begin
          add_dwell <= add_dwell + 1'b1;
        end
        if (!mean_below) begin
          drop_dwell <= '0;
        end else if (drop_dwell + 1'b1 >= dwell) begin
          drop_dwell <= '0;
          drop_fire  <= 1'b1;
        end else begin
          drop_dwell <= drop_dwell + 1'b1;
        end
      end
    end
  end

  // Resolve adds, drops and sheds on the remaining set. The frame starts from
  // the set that its wrap edge loaded or left waiting for a commit, not from
  // the plan, which a stop inside the frame reloads.
  mask_t enabled;
  mask_t eligible;
  mask_t remaining;

  assign enabled   = cfg.active.phase_en[NUM_PHASES-1:0];
  assign eligible  = enabled & ~(snap_blocked | snap_shed);
  assign remaining = snap_plan & eligible;

  always_comb begin
    if (!cfg.active.auto_phase || snap_add_all) begin
      resolved = eligible;
    end else if (add_fire) begin
      resolved = remaining | lowest_bit(eligible & ~remaining);
    end else if (drop_fire && popcount(remaining) > cfg.active.min_phases) begin
      resolved = remaining & ~highest_bit(remaining);
    end else begin
      resolved = remaining;
    end
  end

  always_ff @(posedge clk) begin
    if (eval_stage[6]) begin
      resolved_q <= resolved;
      new_shed_q <= snap_shed;
    end
  end

  // -------------------------------------------------------------------------
  // Plan and interleave offsets
  // -------------------------------------------------------------------------

  logic plan_write;
  logic apply;
  mask_t idle_mask;

  mask_t offset_shed[3];
  logic [3:0] offset_count[3];
  logic [RANK_W-1:0] rank[NUM_PHASES];
  logic [PERIOD_W-1:0] rank_period;
  logic [COUNT_RECIP_W-1:0] offset_recip;
  logic [SPAN_W-1:0] span[NUM_PHASES];
  logic [PERIOD_W-1:0] offset_next[NUM_PHASES];
  logic [PERIOD_W-1:0] move_step;
  logic signed [MOVE_W-1:0] move_low[NUM_PHASES];
  logic signed [MOVE_W-1:0] move_high[NUM_PHASES];
  logic [PERIOD_W-1:0] offset_moved[NUM_PHASES];
  mask_t beyond;
  logic period_change;
  logic jump;
  mask_t moving;

  assign plan_write = eval_stage[7] && snap_run && (resolved_q != '0);
  assign idle_mask  = enabled & ~(shed_q | plan_shed);
  assign apply      = pwm.wrap && (!cfg.commit_armed || cfg.activate);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_mask   <= BUILT;
      plan_shed   <= '0;
      sat_fault_q <= 1'b0;
    end else begin
      // An empty idle set is not loaded, so the plan and the mask both keep
      // the last set that had a phase
      if (!seq.run) begin
        if (idle_mask != '0) plan_mask <= idle_mask;
      end else if (plan_write) begin
        plan_mask <= resolved_q;
      end
      plan_shed   <= (plan_shed & ~(apply ? offset_shed[2] : '0)) | (plan_write ? new_shed_q : '0);
      sat_fault_q <= eval_stage[7] && snap_run && (resolved_q == '0);
    end
  end

  // The mask and sheds travel with their offsets to keep the three consistent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_mask  <= '{default: BUILT};
      offset_shed  <= '{default: '0};
      offset_count <= '{default: 4'(NUM_PHASES)};
    end else begin
      offset_mask  <= '{plan_mask, offset_mask[0], offset_mask[1]};
      offset_shed  <= '{plan_shed, offset_shed[0], offset_shed[1]};
      offset_count <= '{popcount(plan_mask), offset_count[0], offset_count[1]};
    end
  end

  always_ff @(posedge clk) begin
    rank_period  <= cfg.commit_armed ? cfg.next_period : cfg.active.period;
    offset_recip <= count_recip(offset_count[0]);
    for (int p = 0; p < NUM_PHASES; p++) begin
      rank[p] <= (p == 0) ? '0 : RANK_W'(popcount(plan_mask & ((mask_t'(1) << p) - 1'b1)));
      span[p] <= SPAN_W'(rank[p] * rank_period);
      offset_next[p] <= offset_mask[1][p] ? PERIOD_W'((OFS_PROD_W'(span[p]) * offset_recip) >> 16) : '0;
    end
  end

  // Move window around the offsets in force, which change only on wrap edges
  always_ff @(posedge clk) begin
    move_step <= (cfg.active.period >> MOVE_SHIFT) + 1'b1;
    for (int p = 0; p < NUM_PHASES; p++) begin
      move_low[p]  <= MOVE_W'(offset_q[p]) - MOVE_W'(move_step);
      move_high[p] <= MOVE_W'(offset_q[p]) + MOVE_W'(move_step);
    end
  end

  // A target outside the window leaves the phase moving after this edge
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      beyond[p] = 1'b1;
      if ($signed(MOVE_W'(offset_next[p])) > move_high[p]) begin
        offset_moved[p] = PERIOD_W'(move_high[p]);
      end else if ($signed(MOVE_W'(offset_next[p])) < move_low[p]) begin
        offset_moved[p] = PERIOD_W'(move_low[p]);
      end else begin
        offset_moved[p] = offset_next[p];
        beyond[p] = 1'b0;
      end
    end
  end

  // Joining phases, a new period and a stopped sequencer take their targets at once
  always_ff @(posedge clk) begin
    period_change <= cfg.next_period != cfg.active.period;
  end

  assign jump   = !seq.run || (cfg.activate && period_change) || (offset_mask[2] & ~mask_q) != '0;
  assign moving = jump ? '0 : (mask_q & offset_mask[2]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q       <= BUILT;
      count_q      <= 4'(NUM_PHASES);
      shed_q       <= '0;
      shed_event_q <= '0;
      move_flag    <= '0;
      for (int p = 0; p < NUM_PHASES; p++) offset_q[p] <= reset_offset(p);
    end else begin
      shed_q       <= (shed_q & ~cfg.shed_clear) | (apply ? offset_shed[2] : '0);
      shed_event_q <= apply ? offset_shed[2] : '0;
      if (apply) begin
        mask_q  <= offset_mask[2];
        count_q <= offset_count[2];
        for (int p = 0; p < NUM_PHASES; p++) begin
          offset_q[p]  <= moving[p] ? offset_moved[p] : offset_next[p];
          move_flag[p] <= moving[p] && beyond[p];
        end
      end
    end
  end

  // A joining phase and, after a load step, every phase restart their averages
  // from their next cycle
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!rst_n) reseed[p] <= 1'b0;
      else if (pwm.wrap && seq.run && (add_all_pending || loop.add_all)) reseed[p] <= 1'b1;
      else if (apply && seq.run && offset_mask[2][p] && !mask_q[p]) reseed[p] <= 1'b1;
      else if (newest_valid[p]) reseed[p] <= 1'b0;
    end
  end

  // Outputs
  assign phases.mask      = mask_q;
  assign phases.offset    = offset_q;
  assign phases.count     = count_q;
  assign phases.trim      = trim_q;
  assign phases.shed      = shed_q;
  assign phases.sat_fault = sat_fault_q;
  assign stat.shed_event  = shed_event_q;

endmodule
