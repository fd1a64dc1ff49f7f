// Saturation detection for one lane of four phases.
// A sample is decided in the clock it is on the lane, against thresholds that
// were prepared while its phase waited for it, so the request leaves on the next
// edge. The same sample then runs four stages that move the phase's window and
// prepare the thresholds for its next sample, which comes exactly four clocks
// later in the same slot.
module fg_satdet_lane
  import fg_pkg::*;
  import fg_satdet_pkg::*;
#(
    parameter int CUR_W  = 12,
    parameter int WINDOW = 6,
    parameter int LANE   = 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [SLOT_W-1:0] slot,
    input cfg_t              active,

    // Lane from the sense unit
    input logic                          sample_valid,
    input logic                          sample_drop,
    input logic        [PHASE_IDX_W-1:0] sample_phase,
    input logic signed [      CUR_W-1:0] sample_current,
    /* verilator lint_off UNUSEDSIGNAL */
    // The strobe index of the tag is not needed here
    input tag_t                          sample_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // Per phase of the lane
    input logic        [LANE_PHASES-1:0] start,
    input logic        [      CYC_W-1:0] cyc      [LANE_PHASES],
    input logic        [LANE_PHASES-1:0] ton_valid,
    input logic        [      TON_W-1:0] ton      [LANE_PHASES],
    input logic        [      EXP_W-1:0] expected [LANE_PHASES],
    input logic        [     FINE_W-1:0] rise_fine[LANE_PHASES],
    input logic        [LANE_PHASES-1:0] rise_up,
    input logic        [LANE_PHASES-1:0] hs,
    input logic        [     FINE_W-1:0] off_slope[LANE_PHASES],
    input logic        [     DEAD_W-1:0] dead_fall[LANE_PHASES],
    input logic                          activate,
    input logic                          near_ref,
    input logic                          ceiling,
    input logic                          armed,
    input logic signed [  CUR_MAX_W-1:0] knee_init[LANE_PHASES],
    input logic        [LANE_PHASES-1:0] knee_load,

    output logic        [LANE_PHASES-1:0] req,
    output logic        [      CYC_W-1:0] req_cyc  [LANE_PHASES],
    output logic        [LANE_PHASES-1:0] confirm,
    output logic        [LANE_PHASES-1:0] peak_mode,
    output logic signed [  CUR_MAX_W-1:0] knee     [LANE_PHASES],
    output logic signed [     BASE_W-1:0] corr     [LANE_PHASES]
);

  localparam int HIST = WINDOW - 1;
  localparam int NUM_W = 4;
  localparam int SUM_W = CUR_W + 6;
  localparam int THR_W = CUR_W + 4;
  localparam int CMP_W = CUR_W + 5;
  localparam int KR_W = RB_W + 8;
  localparam int KC_W = CURV_W + 9;
  localparam int RCP_W = 18;
  localparam int PROD_W = SUM_W + RCP_W + 1;
  localparam int RCP_LO_W = 8;
  localparam int RCP_HI_W = RCP_W - 1 - RCP_LO_W;
  localparam int PART_W = SUM_W + RCP_W - RCP_LO_W;
  localparam int S_LO_W = SUM_W / 2;
  localparam int S_HI_W = SUM_W - S_LO_W;
  localparam int PIECE_W = S_HI_W + RCP_HI_W + 1;
  localparam int NORM_W = 8;
  localparam int GAP_W = SUM_W + 3;
  localparam int ROUND_HALF = 32768;
  localparam int HALF_W = 1 << SHIFT_W;
  localparam int ADJ_W = CORR_FRAC_W + 3;
  localparam logic signed [THR_W-1:0] THR_MAX = {1'b0, {(THR_W - 1) {1'b1}}};
  localparam logic signed [THR_W-1:0] THR_MIN = {1'b1, {(THR_W - 1) {1'b0}}};

  // Window of one phase, hist[0] newest
  typedef struct packed {
    logic                       open;
    logic [CYC_W-1:0]           cyc;
    logic [NUM_W-1:0]           n;
    logic [HIST-1:0][CUR_W-1:0] hist;
    logic [2:0]                 ratio_run;
    logic [NUM_W-1:0]           curv_age;
    logic                       seen;
    logic [CYC_W-1:0]           seen_cyc;
    logic                       first;
  } window_t;

  // Prepared for the phase's next sample
  typedef struct packed {
    logic                    open;
    logic [CYC_W-1:0]        cyc;
    logic [NUM_W-1:0]        m;
    logic [NUM_W-1:0]        m_following;
    logic                    decision;
    logic                    slope_en;
    logic                    run_ok;
    logic                    curv_recent;
    logic                    teach_due;
    logic signed [THR_W-1:0] ratio_thr;
    logic signed [THR_W-1:0] curv_thr;
    logic signed [SUM_W-1:0] part;
    logic [MARGIN_W-1:0]     margin;
  } thr_t;

  typedef struct packed {
    logic                    valid;
    logic                    drop;
    logic                    drop_post;
    logic                    off;
    logic                    post;
    logic [SLOT_W-1:0]       slot;
    logic signed [CUR_W-1:0] x;
    logic [CYC_W-1:0]        cyc;
    logic                    cont;
    logic                    decision;
    logic                    ratio_pass;
    logic                    curv_pass;
    logic                    confirm;
    logic                    teach;
    logic [NUM_W-1:0]        fit_len;
    logic signed [SUM_W-1:0] s;
    logic signed [RCP_W-1:0] recip;
    logic signed [EXP_W+1:0] ec;
    logic [CORR_FRAC_W-1:0]  frac;
    logic [MT_W-1:0]         margin_term;
    logic [BASE_W-1:0]       base;
    logic [SHIFT_W-1:0]      base_shift;
    logic [SHIFT_W-1:0]      knee_shift;
  } stage1_t;

  typedef struct packed {
    logic [SLOT_W-1:0]         slot;
    window_t                   win;
    logic [NUM_W-1:0]          n;
    logic [NUM_W-1:0]          m;
    logic [NUM_W-1:0]          fit_len;
    logic                      found;
    logic                      slope;
    logic [RB_W-1:0]           ratio_base;
    logic [CURV_W-1:0]         curv_min;
    logic [MARGIN_W-1:0]       margin;
    logic [PERSIST_W-1:0]      persist;
    logic                      teach;
    logic                      decision;
    logic [NORM_W-1:0]         ratio_norm;
    logic [NORM_W-1:0]         curv_norm;
    logic signed [PIECE_W-1:0] prod_top;
    logic signed [PIECE_W-1:0] prod_mid;
    logic signed [PART_W-1:0]  prod_lo;
    logic signed [EXP_W+1:0]   ec;
    logic signed [ADJ_W-1:0]   adj;
    logic [BASE_W:0]           teach_lo;
    logic [BASE_W:0]           teach_hi;
    logic [SHIFT_W-1:0]        base_shift;
  } stage2_t;

  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic                     open;
    logic [CYC_W-1:0]         cyc;
    logic [NUM_W-1:0]         m;
    logic [NUM_W-1:0]         m_following;
    logic                     decision;
    logic                     slope_en;
    logic                     run_ok;
    logic                     curv_recent;
    logic                     teach_due;
    logic [KR_W-1:0]          ratio_k;
    logic                     ratio_up;
    logic [KC_W-1:0]          curv_k;
    logic                     curv_up;
    logic signed [SUM_W-1:0]  part;
    logic [MARGIN_W-1:0]      margin;
    logic signed [SUM_W-1:0]  quad;
    logic                     teach;
    logic signed [GAP_W-1:0]  gap;
    logic signed [STEP_W-1:0] corr_t;
    logic signed [GAP_W-1:0]  early;
    logic [BASE_W:0]          teach_lo;
    logic [BASE_W:0]          teach_hi;
    logic [SHIFT_W-1:0]       base_shift;
  } stage3_t;

  cycle_t newest[LANE_PHASES];
  cycle_t previous[LANE_PHASES];
  logic signed [BASE_W-1:0] corr_int[LANE_PHASES];
  logic [CORR_FRAC_W-1:0] frac_int[LANE_PHASES];
  logic [LANE_PHASES-1:0] precheck;

  thr_t thr_q;
  stage1_t p1;
  stage2_t p2;
  stage3_t p3;
  window_t win_q[LANE_PHASES];

  // Decision, in the clock the sample is on the lane
  logic [SLOT_W-1:0] slot_d;
  logic mine;
  logic take;
  logic post;
  // The decision reads only part of the cycle records
  /* verilator lint_off UNUSEDSIGNAL */
  cycle_t set_a;
  cycle_t set_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic eq_a;
  logic eq_b;
  logic hit_a;
  logic hit_b;
  logic blocked;
  logic peak_hit;
  logic cont;
  logic ratio_pass;
  logic curv_pass;
  logic slope_hit;
  logic fire;
  logic teach_now;
  logic signed [LIMIT_W-1:0] x_limit;
  logic signed [CMP_W-1:0] x_cmp;
  logic signed [CMP_W-1:0] ratio_hi;
  logic signed [CMP_W-1:0] ratio_lo;
  logic signed [CMP_W-1:0] curv_hi;
  logic signed [CMP_W-1:0] curv_lo;
  logic signed [CMP_W-1:0] ratio_diff;
  logic signed [CMP_W-1:0] curv_diff;

  assign slot_d = slot + 1'b1;
  assign mine = sample_phase == PHASE_IDX_W'(LANE * LANE_PHASES) + PHASE_IDX_W'(slot_d);
  assign take = sample_valid && mine;
  assign post = take && sample_tag.on && !sample_tag.blanked;
  assign set_a = newest[slot_d];
  assign set_b = previous[slot_d];

  // Cycle of the sample and the peak test
  assign x_limit = LIMIT_W'(sample_current);
  assign eq_a = set_a.valid && sample_tag.cyc == set_a.cyc;
  assign eq_b = !eq_a && set_b.valid && sample_tag.cyc == set_b.cyc;
  assign hit_a = x_limit >= set_a.limit;
  assign hit_b = x_limit >= set_b.limit;
  assign blocked = eq_a ? set_a.req : !eq_b || set_b.req;
  assign peak_hit = (eq_a && set_a.peak && hit_a) || (eq_b && set_b.peak && hit_b);

  // Newest sample's share of S and Q as two shifted terms. At m = 8 the weight
  // 7 is 8x + ~x, one short, and the threshold was lowered by one to match.
  assign x_cmp = CMP_W'(sample_current);

  always_comb begin
    case (thr_q.m)
      NUM_W'(4): begin
        ratio_hi = x_cmp <<< 1;
        ratio_lo = x_cmp;
        curv_hi  = x_cmp;
        curv_lo  = '0;
      end
      NUM_W'(5): begin
        ratio_hi = x_cmp <<< 2;
        ratio_lo = '0;
        curv_hi  = x_cmp <<< 1;
        curv_lo  = '0;
      end
      NUM_W'(6): begin
        ratio_hi = x_cmp <<< 2;
        ratio_lo = x_cmp;
        curv_hi  = x_cmp <<< 2;
        curv_lo  = x_cmp;
      end
      NUM_W'(7): begin
        ratio_hi = x_cmp <<< 2;
        ratio_lo = x_cmp <<< 1;
        curv_hi  = x_cmp <<< 2;
        curv_lo  = x_cmp;
      end
      default: begin
        ratio_hi = x_cmp <<< 3;
        ratio_lo = ~x_cmp;
        curv_hi  = x_cmp <<< 3;
        curv_lo  = ~x_cmp;
      end
    endcase
  end

  assign ratio_diff = ratio_hi + ratio_lo - CMP_W'(thr_q.ratio_thr);
  assign curv_diff = curv_hi + curv_lo - CMP_W'(thr_q.curv_thr);
  assign ratio_pass = !ratio_diff[CMP_W-1];
  assign curv_pass = !curv_diff[CMP_W-1];

  // Confirmation and request
  assign cont = thr_q.open && sample_tag.cyc == thr_q.cyc;
  assign slope_hit = cont && thr_q.slope_en && thr_q.run_ok && ratio_pass
      && (curv_pass || thr_q.curv_recent);
  assign fire = post && !blocked && (peak_hit || slope_hit);
  assign teach_now = post && cont && thr_q.teach_due && !curv_pass && (eq_a || eq_b);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req <= '0;
      confirm <= '0;
      for (int j = 0; j < LANE_PHASES; j++) begin
        req_cyc[j] <= '0;
      end
    end else begin
      for (int j = 0; j < LANE_PHASES; j++) begin
        req[j] <= (fire && slot_d == SLOT_W'(j)) || precheck[j];
        confirm[j] <= fire && slope_hit && slot_d == SLOT_W'(j);
        if (precheck[j]) begin
          req_cyc[j] <= newest[j].cyc;
        end else if (fire && slot_d == SLOT_W'(j)) begin
          req_cyc[j] <= sample_tag.cyc;
        end
      end
    end
  end

  // Stage 1: full slope sum and the cycle's settings
  logic signed [SUM_W-1:0] s_sum;
  logic [NUM_W-1:0] m_less;
  logic signed [RCP_W-1:0] recip;

  assign m_less = thr_q.m - 1'b1;

  // Ratio margin of the phase's next sample, whose window is one longer up to the fit length
  logic [4:0] margin_scale;
  logic [MARGIN_W-1:0] margin_cycle;
  logic [MT_W-1:0] margin_term;

  assign margin_cycle = thr_q.margin;
  assign margin_term  = MT_W'(margin_cycle) * MT_W'(margin_scale);

  always_comb begin
    margin_scale = 5'(margin_weight(8));
    for (int size = 4; size < 8; size++) begin
      if (thr_q.m_following == NUM_W'(size)) begin
        margin_scale = 5'(margin_weight(size));
      end
    end
  end
  assign s_sum = SUM_W'(sample_current) * SUM_W'($signed({1'b0, m_less})) + thr_q.part;

  // Fit length of the sample's cycle. FIT below 4 or at WINDOW and above leaves the whole
  // window, and so does a cycle with no record.
  logic [FIT_W-1:0] fit_cycle;
  logic [NUM_W-1:0] fit_len;

  assign fit_cycle = eq_a ? set_a.fit : eq_b ? set_b.fit : '0;
  assign fit_len = (fit_cycle < FIT_W'(4) || fit_cycle >= FIT_W'(WINDOW)) ? NUM_W'(WINDOW)
      : NUM_W'(fit_cycle);

  always_comb begin
    recip = RCP_W'(slope_recip(8));
    for (int size = 4; size < 8; size++) begin
      if (thr_q.m == NUM_W'(size)) begin
        recip = RCP_W'(slope_recip(size));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1 <= '0;
    end else begin
      p1.valid <= take;
      p1.drop <= sample_drop && mine;
      p1.drop_post <= sample_drop && mine && sample_tag.on && !sample_tag.blanked;
      p1.off <= take && !sample_tag.on;
      p1.post <= post;
      p1.slot <= slot_d;
      p1.x <= sample_current;
      p1.cyc <= sample_tag.cyc;
      p1.cont <= cont;
      p1.decision <= post && cont && thr_q.decision;
      p1.ratio_pass <= ratio_pass;
      p1.curv_pass <= curv_pass;
      p1.confirm <= fire && slope_hit;
      p1.teach <= teach_now;
      p1.fit_len <= fit_len;
      p1.s <= s_sum;
      p1.recip <= recip;
      p1.ec <= (EXP_W + 2)'(eq_a ? set_a.expected : set_b.expected)
          + (EXP_W + 2)'(corr_int[slot_d]);
      p1.frac <= frac_int[slot_d];
      p1.margin_term <= margin_term;
      p1.base <= eq_a ? set_a.base : set_b.base;
      p1.base_shift <= eq_a ? set_a.base_shift : set_b.base_shift;
      p1.knee_shift <= eq_a ? set_a.knee_shift : set_b.knee_shift;
    end
  end

  // Stage 2: window update, slope readout, and the next window's size and
  // cycle settings
  window_t win_cur;
  window_t win_next;

  assign win_cur = win_q[p1.slot];

  always_comb begin
    win_next = win_cur;
    if (p1.drop || (p1.valid && !p1.post)) begin
      win_next.open  = 1'b0;
      win_next.first = 1'b0;

      // A lost post-blanking sample marks its cycle as seen, so the windows after the gap
      // never teach the correction
      if (p1.drop_post) begin
        win_next.seen     = 1'b1;
        win_next.seen_cyc = p1.cyc;
      end

      // Nothing of the finished on-time can follow an off-time sample. Forgetting the cycle
      // here keeps a reused cycle id from looking seen after 16 starts without samples.
      if (p1.off) begin
        win_next.seen = 1'b0;
      end
    end else if (p1.post && p1.cont) begin
      if (win_cur.n != '1) begin
        win_next.n = win_cur.n + 1'b1;
      end
      win_next.hist = {win_cur.hist[HIST-2:0], p1.x};
      if (p1.decision) begin
        if (!p1.ratio_pass) begin
          win_next.ratio_run = '0;
        end else if (win_cur.ratio_run != '1) begin
          win_next.ratio_run = win_cur.ratio_run + 1'b1;
        end
        if (p1.curv_pass) begin
          win_next.curv_age = NUM_W'(1);
        end else if (win_cur.curv_age != '0 && win_cur.curv_age != '1) begin
          win_next.curv_age = win_cur.curv_age + 1'b1;
        end
      end
    end else if (p1.post) begin
      win_next.open      = 1'b1;
      win_next.cyc       = p1.cyc;
      win_next.n         = '0;
      win_next.hist      = '0;
      win_next.hist[0]   = p1.x;
      win_next.ratio_run = '0;
      win_next.curv_age  = '0;
      win_next.first     = !win_cur.seen || win_cur.seen_cyc != p1.cyc;
      win_next.seen      = 1'b1;
      win_next.seen_cyc  = p1.cyc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < LANE_PHASES; j++) begin
        win_q[j] <= '0;
      end
    end else begin
      win_q[p1.slot] <= win_next;
    end
  end

  logic [NUM_W-1:0] n_next;
  logic [NUM_W-1:0] m_next;
  logic look_a;
  logic look_b;

  assign n_next = (win_next.n == '1) ? win_next.n : win_next.n + 1'b1;
  assign m_next = (n_next >= p1.fit_len - 1'b1) ? p1.fit_len : n_next + 1'b1;
  // After a post-blanking sample the window holds the sample's own cycle, so the records are
  // looked up by p1.cyc rather than through the window update, which settles late
  logic [CYC_W-1:0] look_cyc;

  assign look_cyc = p1.post ? p1.cyc : win_cur.cyc;
  assign look_a   = newest[p1.slot].valid && newest[p1.slot].cyc == look_cyc;
  assign look_b   = !look_a && previous[p1.slot].valid && previous[p1.slot].cyc == look_cyc;

  // S times the Q.4 reciprocal, as three partial products. We split S in two for the upper
  // reciprocal bits because the full-width product there missed the clock. The rounding
  // constant rides on the low product, which has time to spare.
  logic signed [S_HI_W-1:0] s_hi;
  logic signed [S_LO_W:0] s_lo;
  logic signed [RCP_HI_W:0] recip_hi;
  logic signed [PIECE_W-1:0] prod_top;
  logic signed [PIECE_W-1:0] prod_mid;
  logic signed [PART_W-1:0] prod_lo;

  assign s_hi = p1.s[SUM_W-1:S_LO_W];
  assign s_lo = {1'b0, p1.s[S_LO_W-1:0]};
  assign recip_hi = {1'b0, p1.recip[RCP_W-2:RCP_LO_W]};
  assign prod_top = PIECE_W'(s_hi) * PIECE_W'(recip_hi);
  assign prod_mid = PIECE_W'(s_lo) * PIECE_W'(recip_hi);
  assign prod_lo = PART_W'(p1.s) * PART_W'($signed(
      {1'b0, p1.recip[RCP_LO_W-1:0]}
  )) + PART_W'(ROUND_HALF);

  // The correction is kept in 1/128 of its Q.4 unit as its integer part C and
  // fraction f of C + 1/2, so that C is the correction rounded to Q.4. The step
  // 128 (F - E - C) - f + 64 + H, shifted right, is split into the shifted
  // first term and the shifted rest, which is formed here. H is half of the
  // step's divisor, so that the shift rounds to nearest instead of down, and a
  // shift of zero gets none.
  logic [HALF_W-1:0] round_half;
  logic signed [ADJ_W-1:0] adj_sum;

  assign round_half = (HALF_W'(1) << p1.base_shift) >> 1;
  assign adj_sum = ADJ_W'(CORR_HALF) + ADJ_W'(round_half) - ADJ_W'(p1.frac);

  // Window size constants of the next sample
  logic [NORM_W-1:0] ratio_norm_next;
  logic [NORM_W-1:0] curv_norm_next;

  always_comb begin
    ratio_norm_next = '0;
    curv_norm_next  = '0;
    for (int size = 4; size <= WINDOW; size++) begin
      if (m_next == NUM_W'(size)) begin
        ratio_norm_next = NORM_W'(slope_norm(size));
        curv_norm_next  = NORM_W'(curv_norm(size));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2 <= '0;
    end else begin
      p2.slot <= p1.slot;
      p2.win <= win_next;
      p2.n <= n_next;
      p2.m <= m_next;
      p2.fit_len <= p1.fit_len;
      p2.found <= look_a || look_b;
      p2.slope <= look_a ? newest[p1.slot].slope && newest[p1.slot].armed
          : previous[p1.slot].slope && previous[p1.slot].armed;
      p2.ratio_base <= (look_a ? newest[p1.slot].ratio_base : previous[p1.slot].ratio_base)
          + RB_W'(p1.margin_term);
      p2.curv_min <= look_a ? newest[p1.slot].curv_min : previous[p1.slot].curv_min;
      p2.margin <= look_a ? newest[p1.slot].margin : previous[p1.slot].margin;
      p2.persist <= look_a ? newest[p1.slot].persist : previous[p1.slot].persist;
      p2.teach <= p1.teach;
      p2.decision <= p1.decision;
      p2.ratio_norm <= ratio_norm_next;
      p2.curv_norm <= curv_norm_next;
      p2.prod_top <= prod_top;
      p2.prod_mid <= prod_mid;
      p2.prod_lo <= prod_lo;
      p2.ec <= p1.ec;
      p2.adj <= adj_sum >>> p1.base_shift;
      p2.teach_lo <= (BASE_W + 1)'(p1.base) - (BASE_W + 1)'(p1.base >> 2);
      p2.teach_hi <= (BASE_W + 1)'(p1.base) + (BASE_W + 1)'(p1.base >> 2);
      p2.base_shift <= p1.base_shift;
    end
  end

  // Stage 3: older samples' share of S and Q for the next window, and the
  // window size terms of both thresholds
  logic signed [SUM_W-1:0] part_by_size[4:WINDOW];
  logic signed [SUM_W-1:0] quad_by_size[4:WINDOW];
  logic signed [SUM_W-1:0] part_next;
  logic signed [SUM_W-1:0] quad_next;
  logic [KR_W-1:0] ratio_scaled;
  logic [KC_W-1:0] curv_scaled;
  logic signed [PROD_W-1:0] readout_sum;
  logic signed [PROD_W-1:0] gap_sum;

  // Q.4 slope of each decision sample, read by the testbench's slope check
  /* verilator lint_off UNUSEDSIGNAL */
  logic slope_valid;
  logic [SLOT_W-1:0] slope_slot;
  logic signed [SLOPE_W-1:0] slope_q4;
  /* verilator lint_on UNUSEDSIGNAL */

  // The early slope less E_cycle + C. Subtracting a multiple of 2^16 leaves
  // the readout's own rounding alone.
  assign readout_sum = (PROD_W'(p2.prod_top) <<< (RCP_LO_W + S_LO_W))
      + (PROD_W'(p2.prod_mid) <<< RCP_LO_W) + PROD_W'(p2.prod_lo);
  assign gap_sum = (PROD_W'(p2.prod_top) <<< (RCP_LO_W + S_LO_W))
      + (PROD_W'(p2.prod_mid) <<< RCP_LO_W) + PROD_W'(p2.prod_lo)
      - (PROD_W'(p2.ec) <<< SLOPE_RECIP_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slope_valid <= 1'b0;
      slope_slot <= '0;
      slope_q4 <= '0;
    end else begin
      slope_valid <= p2.decision;
      slope_slot <= p2.slot;
      slope_q4 <= SLOPE_W'(readout_sum >>> SLOPE_RECIP_SHIFT);
    end
  end

  always_comb begin
    for (int size = 4; size <= WINDOW; size++) begin
      part_by_size[size] = '0;
      quad_by_size[size] = '0;
      for (int i = 0; i < size - 1; i++) begin
        part_by_size[size] += SUM_W'($signed(
            p2.win.hist[i]
        )) * SUM_W'(slope_weight(
            size, size - 2 - i
        ));
        quad_by_size[size] += SUM_W'($signed(
            p2.win.hist[i]
        )) * SUM_W'(curv_weight(
            size, size - 2 - i
        ));
      end
    end
  end

  always_comb begin
    part_next = '0;
    quad_next = '0;
    for (int size = 4; size <= WINDOW; size++) begin
      if (p2.m == NUM_W'(size)) begin
        part_next = part_by_size[size];
        quad_next = quad_by_size[size];
      end
    end
  end

  assign ratio_scaled = KR_W'(p2.ratio_base) * KR_W'(p2.ratio_norm);
  assign curv_scaled  = KC_W'(p2.curv_min) * KC_W'(p2.curv_norm);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p3 <= '0;
    end else begin
      p3.slot <= p2.slot;
      p3.open <= p2.win.open;
      p3.cyc <= p2.win.cyc;
      p3.m <= p2.m;
      p3.m_following <= (p2.m >= p2.fit_len) ? p2.fit_len : p2.m + 1'b1;
      p3.decision <= p2.win.open && p2.n >= NUM_W'(3);
      p3.slope_en <= p2.win.open && p2.n >= NUM_W'(3) && p2.found && p2.slope;
      p3.run_ok <= 4'(p2.win.ratio_run) + 4'd1 >= 4'(p2.persist);
      p3.curv_recent <= p2.win.curv_age != '0
          && 5'(p2.win.curv_age) <= 5'(p2.persist) + 5'(WINDOW - 2);
      p3.teach_due <= p2.win.open && p2.n == NUM_W'(3) && p2.win.first;
      p3.ratio_k <= ratio_scaled >> 8;
      p3.ratio_up <= ratio_scaled[7:0] != '0;
      p3.curv_k <= curv_scaled >> 4;
      p3.curv_up <= curv_scaled[3:0] != '0;
      p3.part <= part_next;
      p3.margin <= p2.margin;
      p3.quad <= quad_next;
      p3.teach <= p2.teach;
      p3.gap <= GAP_W'(gap_sum >>> SLOPE_RECIP_SHIFT);
      p3.corr_t <= STEP_W'($signed({corr_int[p2.slot], frac_int[p2.slot]})) + STEP_W'(p2.adj);
      p3.early <= GAP_W'(readout_sum >>> SLOPE_RECIP_SHIFT);
      p3.teach_lo <= p2.teach_lo;
      p3.teach_hi <= p2.teach_hi;
      p3.base_shift <= p2.base_shift;
    end
  end

  // Stage 4: thresholds for the next sample, and the early slope's correction
  // step before its clamp
  logic adjust;
  logic signed [KR_W:0] ratio_raw;
  logic signed [KR_W:0] curv_raw;
  logic signed [STEP_W-1:0] early_step;

  function automatic logic signed [THR_W-1:0] saturate(input logic signed [KR_W:0] value);
    if (value > (KR_W + 1)'(THR_MAX)) begin
      return THR_MAX;
    end else if (value < (KR_W + 1)'(THR_MIN)) begin
      return THR_MIN;
    end
    return THR_W'(value);
  endfunction

  assign adjust = p3.m == NUM_W'(8);
  // Thresholds ceil(K) - P with the ceiling as a carry, one less at m = 8
  assign ratio_raw = $signed(
      {1'b0, p3.ratio_k}
  ) - (KR_W + 1)'(p3.part) + (KR_W + 1)'($signed(
      {1'b0, p3.ratio_up}
  )) - (KR_W + 1)'($signed(
      {1'b0, adjust}
  ));
  assign curv_raw = (KR_W + 1)'($signed(
      {1'b0, p3.curv_k}
  )) - (KR_W + 1)'(p3.quad) + (KR_W + 1)'($signed(
      {1'b0, p3.curv_up}
  )) - (KR_W + 1)'($signed(
      {1'b0, adjust}
  ));
  assign early_step = p3.corr_t + (STEP_W'(p3.gap) <<< (SHIFT_W'(CORR_FRAC_W) - p3.base_shift));

  // Early slope inside the teaching window around the cycle's baseline
  logic signed [GAP_W-1:0] window_lo;
  logic signed [GAP_W-1:0] window_hi;
  logic in_window;

  assign window_lo = GAP_W'(p3.teach_lo);
  assign window_hi = GAP_W'(p3.teach_hi);
  assign in_window = p3.early >= window_lo && p3.early <= window_hi;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      thr_q <= '0;
    end else begin
      thr_q.open <= p3.open;
      thr_q.cyc <= p3.cyc;
      thr_q.m <= p3.m;
      thr_q.m_following <= p3.m_following;
      thr_q.decision <= p3.decision;
      thr_q.slope_en <= p3.slope_en;
      thr_q.run_ok <= p3.run_ok;
      thr_q.curv_recent <= p3.curv_recent;
      thr_q.teach_due <= p3.teach_due;
      thr_q.ratio_thr <= saturate(ratio_raw);
      thr_q.curv_thr <= saturate(curv_raw);
      thr_q.part <= p3.part;
      thr_q.margin <= p3.margin;
    end
  end

  // Phases
  for (genvar j = 0; j < LANE_PHASES; j++) begin : g_phase
    fg_satdet_phase #(
        .CUR_W(CUR_W),
        .SLOT (SLOT_W'(j))
    ) u_phase (
        .clk          (clk),
        .rst_n        (rst_n),
        .slot         (slot),
        .active       (active),
        .start        (start[j]),
        .cyc          (cyc[j]),
        .ton_valid    (ton_valid[j]),
        .ton          (ton[j]),
        .expected     (expected[j]),
        .rise_fine    (rise_fine[j]),
        .rise_up      (rise_up[j]),
        .hs           (hs[j]),
        .off_slope    (off_slope[j]),
        .dead_fall    (dead_fall[j]),
        .activate     (activate),
        .near_ref     (near_ref),
        .ceiling      (ceiling),
        .armed        (armed),
        .knee_init    (knee_init[j]),
        .knee_load    (knee_load[j]),
        .hit          (fire && slot_d == SLOT_W'(j)),
        .hit_newest   (eq_a),
        .off_valid    (take && !sample_tag.on && slot_d == SLOT_W'(j)),
        .on_valid     (take && sample_tag.on && slot_d == SLOT_W'(j)),
        .off_cyc      (sample_tag.cyc),
        .off_current  (sample_current),
        .learn        (p1.confirm && p1.slot == SLOT_W'(j)),
        .learn_current(p1.x),
        .learn_shift  (p1.knee_shift),
        .early_valid  (p3.teach && in_window && p3.slot == SLOT_W'(j)),
        .early_cyc    (p3.cyc),
        .early_step   (early_step),
        .newest       (newest[j]),
        .previous     (previous[j]),
        .corr         (corr_int[j]),
        .corr_frac    (frac_int[j]),
        .knee         (knee[j]),
        .precheck     (precheck[j])
    );

    assign peak_mode[j] = !newest[j].slope;
    assign corr[j] = corr_int[j];
  end

endmodule
