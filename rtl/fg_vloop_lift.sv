// Ramp lift of the voltage loop. While a reference ramp in run charges the output capacitor, a
// light load no longer drives the valley current negative, so the body diode of the high side
// stops adding to the pulses. The first sample of the ramp therefore lifts the history by the gap
// between the ideal duty of the reference and the history, at most the duty of DT_LH, and the
// first sample after the ramp takes the same lift back. Each lift is taken by the next sample
// that does not hold the history, because a holding sample would lose it.
module fg_vloop_lift
  import fg_pkg::*;
  import fg_vloop_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        running,
    input  logic                        start,
    input  logic                        decide,
    input  logic                        measure,
    input  logic                        bound,
    input  logic                        settle,
    input  logic signed [      V_W-1:0] v_last,
    input  logic        [FF_STEP_W-1:0] ff_step,
           fg_cfg_if.sink               cfg,
           fg_seq_if.sink               seq,
    output logic signed [   LIFT_W-1:0] lift_taken
);

  // Both products are split in two partial products of a 13-bit slice each
  localparam int SPLIT = 13;
  localparam int LEVEL_W = VREF_W + FF_STEP_W;
  localparam int SHARE_W = DT_W + RECIP_W;
  localparam int GAP_W = LEVEL_W + 2;
  localparam logic [SHARE_W-1:0] LIFT_MAX = SHARE_W'(64'h7FFF_FFFF);

  logic ramping;

  assign ramping = seq.state == SEQ_RUN && seq.vref != cfg.active.vref_target;

  // Ideal duty of the reference and duty of DT_LH, both in 2^-32 duty
  logic use_q;
  logic ramp_q;
  logic rise_q;
  logic [VREF_W+SPLIT-1:0] level_high;
  logic [VREF_W+SPLIT-1:0] level_low;
  logic [DT_W+SPLIT-1:0] share_high;
  logic [DT_W+SPLIT-1:0] share_low;
  logic [LEVEL_W-1:0] level;
  logic [SHARE_W-1:0] share;

  always_ff @(posedge clk) begin
    if (start) begin
      use_q      <= cfg.active.lift_en;
      ramp_q     <= ramping;
      rise_q     <= seq.vref < cfg.active.vref_target;
      level_high <= (VREF_W + SPLIT)'(seq.vref) * (VREF_W + SPLIT)'(ff_step[FF_STEP_W-1:SPLIT]);
      level_low  <= (VREF_W + SPLIT)'(seq.vref) * (VREF_W + SPLIT)'(ff_step[SPLIT-1:0]);
      share_high <= (DT_W + SPLIT)'(cfg.active.dt_lh) *
          (DT_W + SPLIT)'(cfg.period_recip[RECIP_W-1:SPLIT]);
      share_low  <= (DT_W + SPLIT)'(cfg.active.dt_lh) * (DT_W + SPLIT)'(cfg.period_recip[SPLIT-1:0]);
    end
    level <= (LEVEL_W'(level_high) << SPLIT) + LEVEL_W'(level_low);
    share <= (SHARE_W'(share_high) << SPLIT) + SHARE_W'(share_low);
  end

  // Gap to the ideal duty, clamped to the share and to 2^31 - 1
  logic signed [GAP_W-1:0] gap;
  logic [SHARE_W-1:0] limit;
  logic [SHARE_W-1:0] size;

  assign limit = (share < LIFT_MAX) ? share : LIFT_MAX;

  always_ff @(posedge clk) begin
    if (measure) begin
      gap <= GAP_W'(level) - GAP_W'(v_last);
    end
    if (bound) begin
      if (gap < 0) begin
        size <= '0;
      end else if (gap > $signed(GAP_W'(limit))) begin
        size <= limit;
      end else begin
        size <= SHARE_W'(gap);
      end
    end
  end

  // Ramp state, the lift in force and the one the next sample takes
  logic held;
  logic first;
  logic last;
  logic signed [LIFT_W-1:0] kept;
  logic signed [LIFT_W-1:0] pending;

  always_ff @(posedge clk) begin
    if (!rst_n || !running || seq.state != SEQ_RUN || !cfg.active.lift_en) begin
      held    <= 1'b0;
      first   <= 1'b0;
      last    <= 1'b0;
      kept    <= '0;
      pending <= '0;
    end else begin
      // A sample that holds the history leaves the pending lift for the next one
      if (decide) begin
        pending <= '0;
      end
      if (decide && use_q) begin
        first <= ramp_q && !held;
        last  <= !ramp_q && held;
        held  <= ramp_q;
      end
      if (settle && first) begin
        first   <= 1'b0;
        kept    <= rise_q ? LIFT_W'(size) : -LIFT_W'(size);
        pending <= rise_q ? LIFT_W'(size) : -LIFT_W'(size);
      end
      if (settle && last) begin
        last    <= 1'b0;
        kept    <= '0;
        pending <= -kept;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      lift_taken <= '0;
    end else if (start) begin
      lift_taken <= pending;
    end
  end

endmodule
