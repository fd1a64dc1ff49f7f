// Whole-cycle current averages of the phases on one lane.
// Each phase sums the first N samples tagged with one cycle id, using the N and the
// reciprocal 2^30/N that it latched at the start of that cycle. N is PERIOD/4, or a
// little less while the phase's offset moves, so that a shortened cycle completes. A drop marker
// counts as a repeat of the phase's previous sample, and a phase out of the mask keeps
// no sum. A shared multiply pipeline scales a finished sum to a cycle average in 1/256
// units, which is kept as the phase's newest average, and the phase's running average
// then moves towards it by 2^-AVG_SHIFT. The first average after a slot's ready
// bit was cleared is taken whole, so a phase that rejoins drops its stale value.
module fg_phase_avg
  import fg_pkg::*;
#(
    parameter int CUR_W = 12,
    parameter int AVG_W = CUR_W + 8,
    parameter int SLOTS = LANE_PHASES
) (
    input logic clk,
    input logic rst_n,

    input logic [SAMPLES_W-1:0] whole_count,
    input logic [  RECIP_W-1:0] whole_recip,
    input logic [SAMPLES_W-1:0] short_count,
    input logic [  RECIP_W-1:0] short_recip,
    input logic [  SHIFT_W-1:0] avg_shift,

    input logic                     sample_valid,
    input logic                     sample_drop,
    input logic        [SLOT_W-1:0] sample_slot,
    input logic signed [ CUR_W-1:0] sample_current,
    input logic        [ CYC_W-1:0] sample_cyc,

    input logic [SLOTS-1:0] in_mask,
    input logic [SLOTS-1:0] seed,
    input logic [SLOTS-1:0] move,
    input logic [SLOTS-1:0] start,
    input logic [CYC_W-1:0] cyc[SLOTS],

    output logic signed [AVG_W-1:0] average     [SLOTS],
    output logic signed [AVG_W-1:0] newest      [SLOTS],
    output logic        [SLOTS-1:0] newest_valid
);

  localparam int SUM_W = CUR_W + SAMPLES_W;
  localparam int SPLIT = 17;
  localparam int SUM_HI_W = SUM_W - SPLIT;
  localparam int RECIP_HI_W = RECIP_W - SPLIT;
  localparam int LL_W = 2 * SPLIT;
  localparam int LL_SPLIT = SPLIT / 2;
  localparam int LL_LO_W = SPLIT + LL_SPLIT;
  localparam int LL_HI_W = 2 * SPLIT - LL_SPLIT;
  localparam int LH_W = SPLIT + RECIP_HI_W;
  localparam int HL_W = SUM_HI_W + SPLIT + 1;
  localparam int HH_W = SUM_HI_W + RECIP_HI_W + 1;
  localparam int SCALE_SHIFT = 22 - SPLIT;
  localparam int MID_W = AVG_W + SCALE_SHIFT + 1;
  localparam int DIFF_W = AVG_W + 1;

  // Per-slot cycle sums, padded to a full lane for the slot muxes
  logic        [LANE_PHASES-1:0] finish;
  logic signed [      SUM_W-1:0] sum_next    [LANE_PHASES];
  logic        [    RECIP_W-1:0] recip_next  [LANE_PHASES];
  logic signed [      AVG_W-1:0] lane_average[LANE_PHASES];

  for (genvar k = SLOTS; k < LANE_PHASES; k++) begin : g_empty
    assign finish[k]       = 1'b0;
    assign sum_next[k]     = '0;
    assign recip_next[k]   = '0;
    assign lane_average[k] = '0;
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    logic                        start_seen;
    logic        [    CYC_W-1:0] start_id;
    logic        [SAMPLES_W-1:0] start_target;
    logic        [  RECIP_W-1:0] start_recip;
    logic                        prior_seen;
    logic        [    CYC_W-1:0] prior_id;
    logic        [SAMPLES_W-1:0] prior_target;
    logic        [  RECIP_W-1:0] prior_recip;

    logic                        collecting;
    logic        [    CYC_W-1:0] sum_id;
    logic        [SAMPLES_W-1:0] sum_target;
    logic        [  RECIP_W-1:0] sum_recip;
    logic        [SAMPLES_W-1:0] sum_count;
    logic signed [    SUM_W-1:0] sum_value;
    logic signed [    CUR_W-1:0] held_current;

    logic signed [    CUR_W-1:0] current;

    logic                        hit;
    logic                        fresh;
    logic                        match_start;
    logic                        match_prior;
    logic                        live;
    logic        [SAMPLES_W-1:0] target;
    logic        [SAMPLES_W-1:0] count_next;

    // Settings of the newest two starts
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_seen <= 1'b0;
        prior_seen <= 1'b0;
      end else if (start[k]) begin
        start_seen <= 1'b1;
        prior_seen <= start_seen;
      end
    end

    always_ff @(posedge clk) begin
      if (start[k]) begin
        start_id     <= cyc[k] + 1'b1;
        start_target <= move[k] ? short_count : whole_count;
        start_recip  <= move[k] ? short_recip : whole_recip;
        prior_id     <= start_id;
        prior_target <= start_target;
        prior_recip  <= start_recip;
      end
    end

    // A new cycle id opens a sum, which counts only if one of the two newest
    // starts gave that id. Keeping the older start covers a start that comes
    // before the first sample of the previous cycle has crossed the lane.
    assign hit = (sample_valid || sample_drop) && (sample_slot == SLOT_W'(k));
    assign fresh = sample_cyc != sum_id;
    assign match_start = start_seen && (start_id == sample_cyc);
    assign match_prior = prior_seen && (prior_id == sample_cyc);
    assign live = in_mask[k] && (fresh ? (match_start || match_prior) : collecting);
    assign target = !fresh ? sum_target : match_start ? start_target : prior_target;
    assign recip_next[k] = !fresh ? sum_recip : match_start ? start_recip : prior_recip;
    assign count_next = (fresh ? '0 : sum_count) + 1'b1;
    assign current = sample_valid ? sample_current : held_current;
    assign sum_next[k] = (fresh ? '0 : sum_value) + SUM_W'(current);
    assign finish[k] = hit && live && (count_next == target);

    // Last real current, stood in for by drop markers
    always_ff @(posedge clk) begin
      if (!rst_n) held_current <= '0;
      else if (hit && sample_valid) held_current <= sample_current;
    end

    // Leaving the mask voids the sum, because the samples after parking carry the same id
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        collecting <= 1'b0;
        sum_id     <= '0;
      end else begin
        if (!in_mask[k]) collecting <= 1'b0;
        else if (hit) collecting <= live && !finish[k];
        if (hit) sum_id <= sample_cyc;
      end
    end

    always_ff @(posedge clk) begin
      if (hit) begin
        sum_target <= target;
        sum_recip  <= recip_next[k];
        sum_count  <= count_next;
        sum_value  <= sum_next[k];
      end
    end
  end

  // Scale pipeline: Y = floor(S * RN / 2^22), in partial products of at most 17x17
  logic                      scale_valid;
  logic        [ SLOT_W-1:0] scale_slot;
  logic signed [  SUM_W-1:0] scale_sum;
  logic        [RECIP_W-1:0] scale_recip;

  logic                      product_valid;
  logic        [ SLOT_W-1:0] product_slot;
  logic        [LL_LO_W-1:0] product_ll_lo;
  logic        [LL_HI_W-1:0] product_ll_hi;
  // The low half of the low product cannot reach the cycle average
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   LL_W-1:0] low_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   LH_W-1:0] product_lh;
  logic signed [   HL_W-1:0] product_hl;
  logic signed [   HH_W-1:0] product_hh;

  logic                      partial_valid;
  logic        [ SLOT_W-1:0] partial_slot;
  logic signed [  MID_W-1:0] partial_mid;
  logic signed [  MID_W-1:0] partial_top;

  logic                      cycle_valid;
  logic        [ SLOT_W-1:0] cycle_slot;
  logic signed [  AVG_W-1:0] cycle_average;

  logic                      diff_valid;
  logic                      diff_seed;
  logic        [ SLOT_W-1:0] diff_slot;
  logic signed [ DIFF_W-1:0] diff_value;

  logic                      step_valid;
  logic        [ SLOT_W-1:0] step_slot;
  logic signed [ DIFF_W-1:0] step_value;

  logic signed [  MID_W-1:0] scaled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_valid   <= 1'b0;
      product_valid <= 1'b0;
      partial_valid <= 1'b0;
      cycle_valid   <= 1'b0;
      diff_valid    <= 1'b0;
      step_valid    <= 1'b0;
    end else begin
      scale_valid   <= finish != '0;
      product_valid <= scale_valid;
      partial_valid <= product_valid;
      cycle_valid   <= partial_valid;
      diff_valid    <= cycle_valid;
      step_valid    <= diff_valid;
    end
  end

  // Only the slot of the sample can finish, so its sum is taken by slot
  always_ff @(posedge clk) begin
    scale_slot  <= sample_slot;
    scale_sum   <= sum_next[sample_slot];
    scale_recip <= recip_next[sample_slot];
  end

  always_ff @(posedge clk) begin
    product_slot <= scale_slot;
    product_ll_lo <= scale_sum[SPLIT-1:0] * scale_recip[LL_SPLIT-1:0];
    product_ll_hi <= scale_sum[SPLIT-1:0] * scale_recip[SPLIT-1:LL_SPLIT];
    product_lh <= scale_sum[SPLIT-1:0] * scale_recip[RECIP_W-1:SPLIT];
    product_hl <= $signed(scale_sum[SUM_W-1:SPLIT]) * $signed({1'b0, scale_recip[SPLIT-1:0]});
    product_hh <= $signed(scale_sum[SUM_W-1:SPLIT]) * $signed({1'b0, scale_recip[RECIP_W-1:SPLIT]});
  end

  // The low product comes in two parts, because a whole 17x17 multiply left no
  // margin. Its upper half fits the empty low bits of the high product, so the
  // sum needs only one adder. The low half cannot carry past bit 22 and is
  // dropped. Every sum is kept modulo 2^MID_W, which holds the cycle average
  // and its five dropped bits.
  assign low_product = LL_W'(product_ll_lo) + (LL_W'(product_ll_hi) << LL_SPLIT);

  always_ff @(posedge clk) begin
    partial_slot <= product_slot;
    partial_mid  <= MID_W'(product_hl) + MID_W'($signed({1'b0, product_lh}));
    partial_top  <= MID_W'({product_hh, low_product[LL_W-1:SPLIT]});
  end

  assign scaled = partial_mid + partial_top;

  always_ff @(posedge clk) begin
    cycle_slot    <= partial_slot;
    cycle_average <= AVG_W'(scaled >>> SCALE_SHIFT);
  end

  // Newest cycle average per slot
  for (genvar k = 0; k < SLOTS; k++) begin : g_newest
    assign newest_valid[k] = cycle_valid && cycle_slot == SLOT_W'(k);

    always_ff @(posedge clk) begin
      if (!rst_n) newest[k] <= '0;
      else if (newest_valid[k]) newest[k] <= cycle_average;
    end
  end

  // Running average update
  logic [LANE_PHASES-1:0] seed_slot;

  assign seed_slot = LANE_PHASES'(seed);

  always_ff @(posedge clk) begin
    diff_slot  <= cycle_slot;
    diff_seed  <= seed_slot[cycle_slot];
    diff_value <= DIFF_W'(cycle_average) - DIFF_W'(lane_average[cycle_slot]);
    step_slot  <= diff_slot;
    step_value <= diff_seed ? diff_value : diff_value >>> avg_shift;
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_average
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        average[k] <= '0;
      end else if (step_valid && step_slot == SLOT_W'(k)) begin
        average[k] <= AVG_W'(average[k] + step_value);
      end
    end

    assign lane_average[k] = average[k];
  end

endmodule
