// Commit path from the programmed set to the active set. A COMMIT write copies
// the clamped programmed set into the pending set, then we spend PREP_CLOCKS on
// the period reciprocal and the sense offset terms. The pending set becomes
// active on the first master wrap edge at least PREP_CLOCKS after the copy.
module fg_regs_commit
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  cfg_t                         prog,
    input  cfg_t                         prog_next,
    input  phase_cfg_t                   prog_phase  [NUM_PHASES],
    input  logic                         commit,
    input  logic        [NUM_PHASES-1:0] knee_write,
    input  logic                         wrap,
    output cfg_t                         active,
    output phase_cfg_t                   active_phase[NUM_PHASES],
    output logic signed [OFS_TERM_W-1:0] ofs_term    [NUM_PHASES],
    output logic        [   RECIP_W-1:0] period_recip,
    output logic                         armed,
    output logic        [  PERIOD_W-1:0] next_period,
    output logic                         activate,
    output logic        [NUM_PHASES-1:0] knee_load,
    output logic                         cfg_err
);

  localparam cfg_t CFG_RESET = cfg_reset(NUM_PHASES);
  localparam phase_cfg_t PHASE_RESET = phase_cfg_reset();
  localparam logic [RECIP_W-1:0] RECIP_RESET = RECIP_W'((64'd1 << RECIP_SHIFT) / CFG_RESET.period);
  localparam int SUM_W = MIN_OFF_W + 2;
  localparam int PREP_W = $clog2(PREP_CLOCKS + 1);

  // Clamp stage
  //
  // The clamped fields are staged from the next programmed set, one clock ahead,
  // so the copy edge only has the whole-timing check and the MAX_ON select left.
  // The register can't be stale at a copy because an APB write is always
  // followed by a setup phase.
  typedef struct packed {
    logic [PERIOD_W-1:0]   period;
    logic [DT_W-1:0]       dt_lh;
    logic [DT_W-1:0]       dt_hl;
    logic [MIN_ON_W-1:0]   min_on;
    logic [MIN_OFF_W-1:0]  min_off;
    logic [ADC_LAT_W-1:0]  adc_lat;
    logic [MAX_PHASES-1:0] phase_en;
    logic [3:0]            min_phases;
    logic [PERSIST_W-1:0]  persist;
    logic [SUM_W-1:0]      timing_sum;
    logic                  max_below_min_on;
    logic                  max_below_reset_min_on;
    logic                  changed;
  } stage_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the clamped fields of the set are staged.
  function automatic stage_t stage_of(input cfg_t c);
    /* verilator lint_on UNUSEDSIGNAL */
    stage_t s;
    logic [MAX_PHASES-1:0] built;

    if (c.period < PERIOD_W'(PERIOD_MIN)) s.period = PERIOD_W'(PERIOD_MIN);
    else if (c.period > PERIOD_W'(PERIOD_MAX)) s.period = PERIOD_W'(PERIOD_MAX);
    else s.period = c.period;

    s.dt_lh = c.dt_lh < DT_W'(DT_MIN) ? DT_W'(DT_MIN) : c.dt_lh;
    s.dt_hl = c.dt_hl < DT_W'(DT_MIN) ? DT_W'(DT_MIN) : c.dt_hl;
    s.min_on = c.min_on == '0 ? MIN_ON_W'(1) : c.min_on;
    s.min_off = c.min_off == '0 ? MIN_OFF_W'(1) : c.min_off;
    s.adc_lat = c.adc_lat == '0 ? ADC_LAT_W'(ADC_LAT_MIN) : c.adc_lat;

    built = MAX_PHASES'((1 << NUM_PHASES) - 1);
    s.phase_en = c.phase_en & built;
    if (s.phase_en == '0) s.phase_en = MAX_PHASES'(1);

    if (c.min_phases == '0) s.min_phases = 4'd1;
    else if (32'(c.min_phases) > NUM_PHASES) s.min_phases = 4'(NUM_PHASES);
    else s.min_phases = c.min_phases;

    if (c.persist == '0) s.persist = PERSIST_W'(1);
    else if (c.persist > PERSIST_W'(4)) s.persist = PERSIST_W'(4);
    else s.persist = c.persist;

    s.timing_sum = SUM_W'(s.dt_lh) + SUM_W'(s.dt_hl) + SUM_W'(s.min_on) + SUM_W'(s.min_off);
    s.max_below_min_on = c.max_on < TON_W'(s.min_on);
    s.max_below_reset_min_on = c.max_on < TON_W'(CFG_RESET.min_on);

    s.changed = s.period != c.period || s.dt_lh != c.dt_lh || s.dt_hl != c.dt_hl ||
        s.min_on != c.min_on || s.min_off != c.min_off || s.adc_lat != c.adc_lat ||
        s.phase_en != c.phase_en || s.min_phases != c.min_phases || s.persist != c.persist;
    return s;
  endfunction

  stage_t stage_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_q <= stage_of(CFG_RESET);
    else stage_q <= stage_of(prog_next);
  end

  // Copy value
  cfg_t copy;
  logic timing_bad;
  logic max_below;

  always_comb begin
    timing_bad = {1'b0, stage_q.period} < (PERIOD_W + 1)'(stage_q.timing_sum);

    copy = prog;
    copy.period = stage_q.period;
    copy.adc_lat = stage_q.adc_lat;
    copy.phase_en = stage_q.phase_en;
    copy.min_phases = stage_q.min_phases;
    copy.persist = stage_q.persist;
    if (timing_bad) begin
      copy.dt_lh   = CFG_RESET.dt_lh;
      copy.dt_hl   = CFG_RESET.dt_hl;
      copy.min_on  = CFG_RESET.min_on;
      copy.min_off = CFG_RESET.min_off;
      max_below    = stage_q.max_below_reset_min_on;
    end else begin
      copy.dt_lh   = stage_q.dt_lh;
      copy.dt_hl   = stage_q.dt_hl;
      copy.min_on  = stage_q.min_on;
      copy.min_off = stage_q.min_off;
      max_below    = stage_q.max_below_min_on;
    end

    if (max_below) copy.max_on = TON_W'(copy.min_on);
  end

  assign cfg_err = commit &&
      (stage_q.changed || timing_bad || max_below);

  // Pending set and preparation count
  cfg_t                         pending;
  phase_cfg_t                   pending_phase[NUM_PHASES];
  logic signed [OFS_TERM_W-1:0] pending_ofs  [NUM_PHASES];
  logic        [    PREP_W-1:0] prep_q;
  logic                         armed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= CFG_RESET;
      for (int p = 0; p < NUM_PHASES; p++) pending_phase[p] <= PHASE_RESET;
    end else if (commit) begin
      pending <= copy;
      pending_phase <= prog_phase;
    end
  end

  assign activate = armed_q && prep_q == PREP_W'(PREP_CLOCKS) && wrap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      prep_q  <= '0;
    end else if (commit) begin
      armed_q <= 1'b1;
      prep_q  <= PREP_W'(1);
    end else if (activate) begin
      armed_q <= 1'b0;
      prep_q  <= '0;
    end else if (armed_q && prep_q != PREP_W'(PREP_CLOCKS)) begin
      prep_q <= prep_q + 1'b1;
    end
  end

  assign armed = armed_q;
  assign next_period = pending.period;

  // Period reciprocal
  logic [RECIP_W-1:0] recip_result;

  fg_regs_recip u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .start(commit),
      .divisor(pending.period),
      .quotient(recip_result)
  );

  // Offset terms, one phase per clock through a shared multiplier
  logic        [     GAIN_W-1:0] operand_gain_q;
  logic signed [   OFFSET_W-1:0] operand_offset_q;
  logic        [PHASE_IDX_W-1:0] operand_phase_q;
  logic                          operand_valid_q;
  logic signed [ OFS_TERM_W-1:0] product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid_q  <= 1'b0;
      operand_phase_q  <= '0;
      operand_gain_q   <= '0;
      operand_offset_q <= '0;
    end else begin
      operand_valid_q <= 1'b0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (armed_q && prep_q == PREP_W'(p + 1)) begin
          operand_valid_q  <= 1'b1;
          operand_phase_q  <= PHASE_IDX_W'(p);
          operand_gain_q   <= pending_phase[p].gain;
          operand_offset_q <= pending_phase[p].offset;
        end
      end
    end
  end

  // |OFFSET * GAIN| stays below 2^24, so the signed product fits OFS_TERM_W bits.
  assign product = OFS_TERM_W'(operand_offset_q) * $signed({1'b0, operand_gain_q});

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!rst_n) begin
        pending_ofs[p] <= '0;
      end else if (operand_valid_q && operand_phase_q == PHASE_IDX_W'(p)) begin
        pending_ofs[p] <= product;
      end
    end
  end

  // Knee marks: written before a copy, loaded at that commit's activation
  logic [NUM_PHASES-1:0] knee_mark_q;
  logic [NUM_PHASES-1:0] knee_pending_q;
  logic [NUM_PHASES-1:0] knee_load_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      knee_mark_q <= '0;
      knee_pending_q <= '0;
      knee_load_q <= '0;
    end else begin
      knee_load_q <= '0;
      if (commit) begin
        knee_pending_q <= knee_mark_q;
        knee_mark_q <= knee_write;
      end else begin
        knee_mark_q <= knee_mark_q | knee_write;
        if (activate) begin
          knee_load_q <= knee_pending_q;
          knee_pending_q <= '0;
        end
      end
    end
  end

  assign knee_load = knee_load_q;

  // Active set
  cfg_t                         active_q;
  phase_cfg_t                   active_phase_q[NUM_PHASES];
  logic signed [OFS_TERM_W-1:0] ofs_term_q    [NUM_PHASES];
  logic        [   RECIP_W-1:0] recip_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= CFG_RESET;
      recip_q  <= RECIP_RESET;
      for (int p = 0; p < NUM_PHASES; p++) begin
        active_phase_q[p] <= PHASE_RESET;
        ofs_term_q[p] <= '0;
      end
    end else if (activate) begin
      active_q <= pending;
      recip_q <= recip_result;
      active_phase_q <= pending_phase;
      ofs_term_q <= pending_ofs;
    end
  end

  assign active = active_q;
  assign active_phase = active_phase_q;
  assign ofs_term = ofs_term_q;
  assign period_recip = recip_q;

endmodule
