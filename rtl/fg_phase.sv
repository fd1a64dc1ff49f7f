// Phase management for the interleaved phases.
// Each phase keeps a running average of its whole-cycle currents, and once a frame
// the averages of the wrap clock go through a short pipeline that forms the mean,
// the balance trims and the resolved phase set (adds, drops and sheds together).
// The resolved set waits in a plan register, and a small offset pipeline keeps
// the interleave offsets of the plan ready, so the mask and its offsets load
// together on a wrap edge, or on the activating edge while a commit is in flight.
module fg_phase
  import fg_pkg::*;
#(
    parameter int NUM_PHASES   = 6,
    parameter int SAMPLE_WIDTH = 10
) (
    input logic clk,
    input logic rst_n,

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
  localparam int PAIR_W = AVG_W + 1;
  localparam int QUAD_W = AVG_W + 2;
  localparam int SUM_W = AVG_W + 3;
  localparam int SUM_HI_W = SUM_W - 8;
  localparam int HI_PROD_W = SUM_HI_W + COUNT_RECIP_W + 1;
  localparam int LO_PROD_W = 8 + COUNT_RECIP_W;
  localparam int MEAN_W = AVG_W + 2;
  localparam int GAP_W = AVG_W + 1;
  localparam int CMP_W = CUR_MAX_W + 2;
  localparam int BAL_W = GAP_W + BAL_GAIN_W + 1;
  localparam int BAL_STEP_W = BAL_W - 14;
  localparam int TRIM_SUM_W = ((BAL_STEP_W > TRIM_W) ? BAL_STEP_W : TRIM_W) + 1;
  localparam int RANK_W = 3;
  localparam int SPAN_W = PERIOD_W + RANK_W;
  localparam int OFS_PROD_W = SPAN_W + COUNT_RECIP_W;
  localparam int EVAL_STAGES = 8;
  localparam int PERIOD_RESET = 450;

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

  function automatic logic [PERIOD_W-1:0] reset_offset(input int p);
    return PERIOD_W'((p * PERIOD_RESET * int'(count_recip(4'(NUM_PHASES)))) >>> 16);
  endfunction

  // Output registers
  mask_t                      mask_q;
  mask_t                      shed_q;
  logic        [         3:0] count_q;
  logic        [PERIOD_W-1:0] offset_q     [NUM_PHASES];
  logic signed [  TRIM_W-1:0] trim_q       [NUM_PHASES];
  logic                       sat_fault_q;
  mask_t                      shed_event_q;

  // Plan: resolved set and sheds waiting for a wrap edge
  mask_t                      plan_mask;
  mask_t                      plan_shed;

  // -------------------------------------------------------------------------
  // Cycle averages
  // -------------------------------------------------------------------------

  logic signed [   AVG_W-1:0] average      [NUM_PHASES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    localparam int BASE = l * LANE_PHASES;
    localparam int SLOTS = (NUM_PHASES - BASE < LANE_PHASES) ? NUM_PHASES - BASE : LANE_PHASES;

    logic        [SLOTS-1:0] lane_mask;
    logic        [SLOTS-1:0] lane_start;
    logic        [CYC_W-1:0] lane_cyc    [SLOTS];
    logic signed [AVG_W-1:0] lane_average[SLOTS];

    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      assign lane_mask[k]    = mask_q[BASE+k];
      assign lane_start[k]   = pwm.start[BASE+k];
      assign lane_cyc[k]     = pwm.cyc[BASE+k];
      assign average[BASE+k] = lane_average[k];
    end

    fg_phase_avg #(
        .CUR_W(CUR_W),
        .AVG_W(AVG_W),
        .SLOTS(SLOTS)
    ) u_avg (
        .clk           (clk),
        .rst_n         (rst_n),
        .period        (cfg.active.period),
        .period_recip  (cfg.period_recip),
        .avg_shift     (cfg.active.avg_shift),
        .sample_valid  (lane.valid[l]),
        .sample_drop   (lane.drop[l]),
        .sample_slot   (lane.phase[l][SLOT_W-1:0]),
        .sample_current(lane.current[l]),
        .sample_cyc    (lane.tag[l].cyc),
        .in_mask       (lane_mask),
        .start         (lane_start),
        .cyc           (lane_cyc),
        .average       (lane_average)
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
  mask_t                  shed_take;
  logic                   add_all_pending;

  // A phase that is shed, or waiting to be, counts nothing until its bit clears
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_shed_run
    assign shed_request[p] = (cfg.active.shed_count != '0) && (shed_run[p] >= cfg.active.shed_count);
    assign shed_take[p] = pwm.wrap && seq.run && shed_request[p];

    always_ff @(posedge clk) begin
      if (!rst_n || !seq.run || shed_take[p] || shed_q[p] || plan_shed[p]) begin
        shed_run[p] <= '0;
      end else if (pwm.report_valid[p]) begin
        if (!pwm.report[p].trunc) shed_run[p] <= '0;
        else if (shed_run[p] != '1) shed_run[p] <= shed_run[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !seq.run || pwm.wrap) add_all_pending <= 1'b0;
    else if (loop.add_all) add_all_pending <= 1'b1;
  end

  // -------------------------------------------------------------------------
  // Frame evaluation
  // -------------------------------------------------------------------------

  logic        [  EVAL_STAGES-1:0] eval_stage;

  logic                            snap_run;
  mask_t                           snap_mask;
  mask_t                           snap_shed;
  mask_t                           snap_blocked;
  logic                            snap_add_all;
  logic        [COUNT_RECIP_W-1:0] snap_recip;
  logic signed [        AVG_W-1:0] snap_average  [NUM_PHASES];
  logic signed [       PAIR_W-1:0] pair_sum      [         4];
  logic signed [       QUAD_W-1:0] quad_sum      [         2];
  logic signed [        SUM_W-1:0] frame_sum;
  logic signed [    HI_PROD_W-1:0] mean_hi;
  logic        [    LO_PROD_W-1:0] mean_lo;
  logic signed [       MEAN_W-1:0] mean;
  logic signed [        GAP_W-1:0] gap           [NUM_PHASES];
  logic                            mean_above;
  logic                            mean_below;
  logic signed [        BAL_W-1:0] bal_prod      [NUM_PHASES];
  logic        [      DWELL_W-1:0] add_dwell;
  logic        [      DWELL_W-1:0] drop_dwell;
  logic                            add_fire;
  logic                            drop_fire;
  logic signed [   TRIM_SUM_W-1:0] trim_sum      [NUM_PHASES];
  mask_t                           resolved;
  mask_t                           resolved_q;
  mask_t                           new_shed_q;

  logic signed [        AVG_W-1:0] masked_average[         8];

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
      snap_mask    <= '0;
      snap_shed    <= '0;
      snap_blocked <= '0;
      snap_add_all <= 1'b0;
    end else if (pwm.wrap) begin
      snap_run     <= seq.run;
      snap_mask    <= mask_q;
      snap_shed    <= shed_take;
      snap_blocked <= shed_q | plan_shed;
      snap_add_all <= seq.run && (add_all_pending || loop.add_all);
    end
  end

  always_ff @(posedge clk) begin
    if (pwm.wrap) begin
      snap_recip <= count_recip(count_q);
      for (int p = 0; p < NUM_PHASES; p++) snap_average[p] <= average[p];
      for (int i = 0; i < 4; i++) begin
        pair_sum[i] <= PAIR_W'(masked_average[2*i]) + PAIR_W'(masked_average[2*i+1]);
      end
    end
  end

  // Mean of the active phases
  always_ff @(posedge clk) begin
    quad_sum[0] <= QUAD_W'(pair_sum[0]) + QUAD_W'(pair_sum[1]);
    quad_sum[1] <= QUAD_W'(pair_sum[2]) + QUAD_W'(pair_sum[3]);
    frame_sum   <= SUM_W'(quad_sum[0]) + SUM_W'(quad_sum[1]);
    mean_hi     <= HI_PROD_W'($signed(frame_sum[SUM_W-1:8])) * $signed({1'b0, snap_recip});
    mean_lo     <= frame_sum[7:0] * snap_recip;
    mean        <= MEAN_W'((mean_hi + $signed(HI_PROD_W'(mean_lo >> 8))) >>> 8);
  end

  // Balance trims
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_balance
    logic signed [BAL_STEP_W-1:0] bal_step;
    logic signed [TRIM_SUM_W-1:0] trim_max;

    assign bal_step = BAL_STEP_W'(bal_prod[p] >>> 14);
    assign trim_max = TRIM_SUM_W'({1'b0, cfg.active.trim_max});

    // Bit 13 of the product is the carry-in that rounds the step to nearest
    always_ff @(posedge clk) begin
      gap[p]      <= GAP_W'(mean) - GAP_W'(snap_average[p]);
      bal_prod[p] <= BAL_W'(gap[p]) * $signed({1'b0, cfg.active.bal_gain});
      trim_sum[p] <= TRIM_SUM_W'(trim_q[p]) + TRIM_SUM_W'(bal_step) + TRIM_SUM_W'(bal_prod[p][13]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        trim_q[p] <= '0;
      end else if (eval_stage[7]) begin
        if (!snap_run || !cfg.active.bal_en || !snap_mask[p]) trim_q[p] <= '0;
        else if (trim_sum[p] > trim_max) trim_q[p] <= TRIM_W'(trim_max);
        else if (trim_sum[p] < -trim_max) trim_q[p] <= TRIM_W'(-trim_max);
        else trim_q[p] <= TRIM_W'(trim_sum[p]);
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
      if (!snap_run || !cfg.active.auto_phase) begin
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

  // Resolve adds, drops and sheds on the remaining set
  mask_t enabled;
  mask_t eligible;
  mask_t remaining;

  assign enabled   = cfg.active.phase_en[NUM_PHASES-1:0];
  assign eligible  = enabled & ~(snap_blocked | snap_shed);
  assign remaining = plan_mask & eligible;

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

  mask_t offset_mask[3];
  mask_t offset_shed[3];
  logic [3:0] offset_count[3];
  logic [RANK_W-1:0] rank[NUM_PHASES];
  logic [PERIOD_W-1:0] rank_period;
  logic [COUNT_RECIP_W-1:0] offset_recip;
  logic [SPAN_W-1:0] span[NUM_PHASES];
  logic [PERIOD_W-1:0] offset_next[NUM_PHASES];

  assign plan_write = eval_stage[7] && snap_run && (resolved_q != '0);
  assign idle_mask  = enabled & ~(shed_q | plan_shed);
  assign apply      = pwm.wrap && (!cfg.commit_armed || cfg.activate) && (offset_mask[2] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_mask   <= BUILT;
      plan_shed   <= '0;
      sat_fault_q <= 1'b0;
    end else begin
      if (!seq.run) plan_mask <= idle_mask;
      else if (plan_write) plan_mask <= resolved_q;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q       <= BUILT;
      count_q      <= 4'(NUM_PHASES);
      shed_q       <= '0;
      shed_event_q <= '0;
      for (int p = 0; p < NUM_PHASES; p++) offset_q[p] <= reset_offset(p);
    end else begin
      shed_q       <= (shed_q & ~cfg.shed_clear) | (apply ? offset_shed[2] : '0);
      shed_event_q <= apply ? offset_shed[2] : '0;
      if (apply) begin
        mask_q   <= offset_mask[2];
        count_q  <= offset_count[2];
        offset_q <= offset_next;
      end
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
