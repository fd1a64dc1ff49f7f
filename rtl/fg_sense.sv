// Current sensing. Every phase's ADC is strobed so that its sample returns in slot p mod 4,
// which lets the four phases of a lane share it without arbitration. We keep each outstanding
// conversion, with the PWM tag of its strobe, in a small per-phase table indexed by its due
// clock, match the returning valids against it and trim the codes. Samples reach their lane
// three clocks after the valid, and missing ones appear there as drop markers.
module fg_sense
  import fg_pkg::*;
#(
    parameter int NUM_PHASES   = 6,
    parameter int SAMPLE_WIDTH = 10
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    output logic             [             NUM_PHASES-1:0] isense_strobe,
    input  logic             [             NUM_PHASES-1:0] isense_valid,
    input  logic             [NUM_PHASES*SAMPLE_WIDTH-1:0] isense_code,
           fg_cfg_if.sink                                  cfg,
           fg_pwm_if.sink                                  pwm,
           fg_lane_if.source                               lane,
           fg_stat_if.sense                                stat
);

  localparam int NUM_LANES = num_lanes(NUM_PHASES);
  localparam int CUR_W = SAMPLE_WIDTH + 2;

  // The due table holds 8 conversions, enough for one strobe every 4 clocks over 31 clocks.
  localparam int DUE_DEPTH = 8;
  localparam int DUE_IDX_W = $clog2(DUE_DEPTH);
  localparam int TIME_W = SLOT_W + DUE_IDX_W;

  // Trim arithmetic: code * GAIN - OFS_TERM + 1024 fits one bit above OFS_TERM for codes of
  // up to 12 bits.
  localparam int RAW_W = SAMPLE_WIDTH + GAIN_W;
  localparam int PROD_W = OFS_TERM_W + 1;
  localparam int HEAD_W = PROD_W - GAIN_FRAC - CUR_W + 1;
  localparam logic signed [PROD_W-1:0] ROUND = PROD_W'(1 << (GAIN_FRAC - 1));
  localparam logic [BLANK_W-1:0] AGE_MAX = '1;
  localparam logic [IDX_W-1:0] IDX_MAX = '1;

  // Time base
  logic [TIME_W-1:0] time_q;
  logic [TIME_W-1:0] check_time_q;
  logic [SLOT_W-1:0] next_slot;
  logic [SLOT_W-1:0] check_slot;
  logic [DUE_IDX_W-1:0] check_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_q <= '0;
      check_time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
      check_time_q <= time_q;
    end
  end

  assign next_slot   = time_q[SLOT_W-1:0] + 1'b1;
  assign check_slot  = check_time_q[SLOT_W-1:0];
  assign check_index = check_time_q[TIME_W-1:SLOT_W];

  // Strobes
  // The latency register travels with the strobes so that a strobe and its due clock always
  // use the same ADC_LAT, even in the clock after an activation.
  logic [ADC_LAT_W-1:0] lat_q;
  logic [NUM_PHASES-1:0] strobe_q;
  logic [NUM_PHASES-1:0] strobe_d1_q;
  logic [NUM_PHASES-1:0] strobe_d2_q;
  logic [NUM_PHASES-1:0] strobe_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // The slot bits of the due clock always equal p mod 4 and are not needed.
  logic [TIME_W-1:0] due_time;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DUE_IDX_W-1:0] write_index;

  // An ADC_LAT change moves the strobe slot. We skip any strobe that would follow the
  // previous one of its phase by fewer than four clocks, because the ADCs convert at most
  // once every four clocks.
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_strobe
    localparam logic [SLOT_W-1:0] HOME = SLOT_W'(unsigned'(p % LANE_PHASES));

    assign strobe_next[p] = (next_slot == HOME - cfg.active.adc_lat[SLOT_W-1:0])
        && !strobe_q[p] && !strobe_d1_q[p] && !strobe_d2_q[p];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lat_q <= '0;
      strobe_q <= '0;
      strobe_d1_q <= '0;
      strobe_d2_q <= '0;
    end else begin
      lat_q <= cfg.active.adc_lat;
      strobe_q <= strobe_next;
      strobe_d1_q <= strobe_q;
      strobe_d2_q <= strobe_d1_q;
    end
  end

  assign isense_strobe = strobe_q;
  assign due_time = time_q + lat_q;
  assign write_index = due_time[TIME_W-1:SLOT_W];

  // Tag at the strobe
  logic [BLANK_W-1:0] blank_q[NUM_PHASES];
  logic [BLANK_W-1:0] age_q[NUM_PHASES];
  logic [IDX_W-1:0] count_q[NUM_PHASES];
  tag_t tag_now[NUM_PHASES];

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_tag
    logic [BLANK_W-1:0] age_now;
    logic [  IDX_W-1:0] count_now;

    assign age_now   = pwm.hs_rise[p] ? '0 : age_q[p];
    assign count_now = pwm.hs_rise[p] ? '0 : count_q[p];

    always_comb begin
      tag_now[p].cyc = pwm.cyc[p];
      tag_now[p].on = pwm.hs[p];
      tag_now[p].blanked = pwm.hs[p] && (age_now < blank_q[p]);
      tag_now[p].idx = pwm.hs[p] ? count_now : '0;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        blank_q[p] <= '0;
        age_q[p]   <= '0;
        count_q[p] <= '0;
      end else begin
        if (pwm.start[p]) begin
          blank_q[p] <= cfg.active.blank;
        end

        if (!pwm.hs[p]) begin
          age_q[p] <= '0;
        end else if (age_now != AGE_MAX) begin
          age_q[p] <= age_now + 1'b1;
        end else begin
          age_q[p] <= age_now;
        end

        if (!pwm.hs[p]) begin
          count_q[p] <= '0;
        end else if (strobe_q[p] && count_now != IDX_MAX) begin
          count_q[p] <= count_now + 1'b1;
        end else begin
          count_q[p] <= count_now;
        end
      end
    end
  end

  // Input flops
  logic [NUM_PHASES-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= isense_valid;
    end
  end

  // Due table and slot check
  logic [DUE_DEPTH-1:0] pending_q[NUM_PHASES];
  tag_t due_tag_q[NUM_PHASES][DUE_DEPTH];
  logic [NUM_PHASES-1:0] due;
  logic [NUM_PHASES-1:0] taken;
  logic [NUM_PHASES-1:0] dropped;
  logic [NUM_PHASES-1:0] spurious;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_check
    localparam logic [SLOT_W-1:0] HOME = SLOT_W'(unsigned'(p % LANE_PHASES));

    assign due[p] = (check_slot == HOME) && pending_q[p][check_index];
  end

  assign taken = valid_q & due;
  assign dropped = ~valid_q & due;
  assign spurious = valid_q & ~due;

  // A strobe with ADC_LAT 31 writes the entry that is read in the same clock, and the write
  // must win over the clear.
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_due
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_q[p] <= '0;
      end else begin
        if (due[p]) begin
          pending_q[p][check_index] <= 1'b0;
        end
        if (strobe_q[p]) begin
          pending_q[p][write_index] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (strobe_q[p]) begin
        due_tag_q[p][write_index] <= tag_now[p];
      end
    end
  end

  // Lane pipeline
  logic [NUM_LANES-1:0] s2_valid_q;
  logic [NUM_LANES-1:0] s2_drop_q;
  logic [PHASE_IDX_W-1:0] s2_phase_q[NUM_LANES];
  tag_t s2_tag_q[NUM_LANES];
  logic signed [PROD_W-1:0] s2_sum_q[NUM_LANES];

  logic [NUM_LANES-1:0] lane_valid_q;
  logic [NUM_LANES-1:0] lane_drop_q;
  logic [NUM_LANES-1:0][PHASE_IDX_W-1:0] lane_phase_q;
  logic [CUR_W-1:0] lane_current_q[NUM_LANES];
  tag_t lane_tag_q[NUM_LANES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    localparam logic [PHASE_IDX_W-1:0] LANE_BASE = PHASE_IDX_W'(unsigned'(l * LANE_PHASES));
    logic [LANE_PHASES-1:0] slot_taken;
    logic [LANE_PHASES-1:0] slot_dropped;
    logic [SAMPLE_WIDTH-1:0] slot_code[LANE_PHASES];
    logic [GAIN_W-1:0] slot_gain[LANE_PHASES];
    logic signed [OFS_TERM_W-1:0] slot_ofs[LANE_PHASES];
    tag_t slot_tag[LANE_PHASES];

    for (genvar k = 0; k < LANE_PHASES; k++) begin : g_slot
      if (l * LANE_PHASES + k < NUM_PHASES) begin : g_built
        localparam int P = l * LANE_PHASES + k;
        assign slot_taken[k] = taken[P];
        assign slot_dropped[k] = dropped[P];
        assign slot_code[k] = isense_code[P*SAMPLE_WIDTH+:SAMPLE_WIDTH];
        assign slot_gain[k] = cfg.phase[P].gain;
        assign slot_ofs[k] = cfg.ofs_term[P];
        assign slot_tag[k] = due_tag_q[P][check_index];
      end else begin : g_empty
        assign slot_taken[k] = 1'b0;
        assign slot_dropped[k] = 1'b0;
        assign slot_code[k] = '0;
        assign slot_gain[k] = '0;
        assign slot_ofs[k] = '0;
        assign slot_tag[k] = '0;
      end
    end

    // Stage 1: the code of the slot that is checked next, and that slot as one-hot
    logic [SAMPLE_WIDTH-1:0] code_q;
    logic [ LANE_PHASES-1:0] slot_onehot_q;

    always_ff @(posedge clk) begin
      code_q <= slot_code[time_q[SLOT_W-1:0]];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_onehot_q <= '0;
      end else begin
        slot_onehot_q <= LANE_PHASES'(1) << time_q[SLOT_W-1:0];
      end
    end

    // Stage 2: multiply with offset and rounding folded in. GAIN and OFFSET must be the
    // values active in this clock, so we pick them here with the one-hot slot rather than a
    // clock early.
    logic [GAIN_W-1:0] sel_gain;
    logic signed [OFS_TERM_W-1:0] sel_ofs;
    logic [RAW_W-1:0] raw;
    logic signed [PROD_W-1:0] sum;

    always_comb begin
      sel_gain = '0;
      sel_ofs  = '0;
      for (int k = 0; k < LANE_PHASES; k++) begin
        sel_gain |= slot_onehot_q[k] ? slot_gain[k] : '0;
        sel_ofs |= slot_onehot_q[k] ? slot_ofs[k] : '0;
      end
    end

    assign raw = RAW_W'(code_q) * RAW_W'(sel_gain);
    assign sum = $signed({{(PROD_W - RAW_W) {1'b0}}, raw}) - PROD_W'(sel_ofs) + ROUND;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        s2_valid_q[l] <= 1'b0;
        s2_drop_q[l]  <= 1'b0;
      end else begin
        s2_valid_q[l] <= slot_taken[check_slot];
        s2_drop_q[l]  <= slot_dropped[check_slot];
      end
    end

    // An on-time conversion at code zero reads the converter's floor, under which
    // the ramp is cut off, so it is tagged as blanked. A fit across it would see
    // the ramp bend up where it leaves the floor and confirm a knee that is not
    // there.
    tag_t floor_tag;

    always_comb begin
      floor_tag = slot_tag[check_slot];
      if (slot_taken[check_slot] && floor_tag.on && code_q == '0) begin
        floor_tag.blanked = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      s2_phase_q[l] <= LANE_BASE | PHASE_IDX_W'(check_slot);
      s2_tag_q[l]   <= floor_tag;
      s2_sum_q[l]   <= sum;
    end

    // Stage 3: shift, saturate, lane register
    logic [HEAD_W-1:0] head;
    logic [ CUR_W-1:0] current;

    assign head = s2_sum_q[l][PROD_W-1-:HEAD_W];

    always_comb begin
      if (head == '0 || head == '1) begin
        current = s2_sum_q[l][GAIN_FRAC+:CUR_W];
      end else begin
        current = {s2_sum_q[l][PROD_W-1], {(CUR_W - 1) {!s2_sum_q[l][PROD_W-1]}}};
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_valid_q[l] <= 1'b0;
        lane_drop_q[l] <= 1'b0;
        lane_phase_q[l] <= '0;
        lane_current_q[l] <= '0;
        lane_tag_q[l] <= '0;
      end else begin
        lane_valid_q[l] <= s2_valid_q[l];
        lane_drop_q[l] <= s2_drop_q[l];
        lane_phase_q[l] <= (s2_valid_q[l] || s2_drop_q[l]) ? s2_phase_q[l] : '0;
        lane_current_q[l] <= s2_valid_q[l] ? current : '0;
        lane_tag_q[l] <= (s2_valid_q[l] || s2_drop_q[l]) ? s2_tag_q[l] : '0;
      end
    end

    assign lane.valid[l] = lane_valid_q[l];
    assign lane.drop[l] = lane_drop_q[l];
    assign lane.phase[l] = lane_phase_q[l];
    assign lane.current[l] = $signed(lane_current_q[l]);
    assign lane.tag[l] = lane_tag_q[l];
  end

  // Event pulses, in the clock the sample would be on its lane
  logic [NUM_PHASES-1:0] s2_err_q;
  logic [NUM_PHASES-1:0] s2_dropped_q;
  logic [NUM_PHASES-1:0] err_q;
  logic [NUM_PHASES-1:0] drop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_err_q <= '0;
      s2_dropped_q <= '0;
      err_q <= '0;
      drop_q <= '0;
    end else begin
      s2_err_q <= spurious;
      s2_dropped_q <= dropped;
      err_q <= s2_err_q;
      drop_q <= s2_dropped_q;
    end
  end

  assign stat.sample_err  = err_q;
  assign stat.sample_drop = drop_q;

endmodule
