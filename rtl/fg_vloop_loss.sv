// Pending losses of the voltage loop. Each report of an active phase gives the loss of its
// newest pulse in duty, less the part that a positive trim asked for, and the report counts the
// least newest loss over the active phases as its phase's pending loss. A sample that reaches
// the compensator takes every pending loss, shifted by AW_SHIFT, and their sum is ready four
// clocks later. An engaged sample, or one under the release brake, takes none.
module fg_vloop_loss
  import fg_pkg::*;
  import fg_vloop_pkg::*;
#(
    parameter int NUM_PHASES = 6
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    running,
    input  logic                    start,
    input  logic                    engage,
           fg_cfg_if.sink           cfg,
           fg_pwm_if.sink           pwm,
           fg_phase_if.sink         phases,
           fg_seq_if.sink           seq,
    output logic [LOSS_TOTAL_W-1:0] loss_total
);

  localparam int RECIP_DROP = RECIP_W - CYCLE_RECIP_W;
  localparam int PAIR_W = LOSS_W + 1;
  localparam int QUAD_W = LOSS_W + 2;
  localparam int TRIM_SCALE = 8;  // duty LSB 2^-16 to loss units 2^-24

  // Each phase keeps the reciprocal of the period it started its cycle with, so a report
  // that comes after a period commit is still converted with its own period, and the trim
  // that the PWM added to the command at that start
  logic [CYCLE_RECIP_W-1:0] cycle_recip[NUM_PHASES];
  logic [TRIM_W-2:0] cycle_trim[NUM_PHASES];

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!rst_n) begin
        cycle_recip[p] <= '0;
        cycle_trim[p]  <= '0;
      end else if (pwm.start[p]) begin
        cycle_recip[p] <= CYCLE_RECIP_W'(cfg.period_recip >> RECIP_DROP);
        cycle_trim[p]  <= phases.trim[p][TRIM_W-1] ? '0 : phases.trim[p][TRIM_W-2:0];
      end
    end
  end

  // Lost clocks of each report, then their duty less the positive trim's part
  logic [NUM_PHASES-1:0] lost_valid;
  logic [TON_W-1:0] lost[NUM_PHASES];
  logic [CYCLE_RECIP_W-1:0] lost_recip[NUM_PHASES];
  logic [TRIM_W-2:0] lost_trim[NUM_PHASES];
  logic [NUM_PHASES-1:0] loss_valid;
  logic [LOSS_W-1:0] loss[NUM_PHASES];
  logic [LOSS_W-1:0] loss_trim[NUM_PHASES];

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!rst_n || !running) begin
        lost_valid[p] <= 1'b0;
        loss_valid[p] <= 1'b0;
      end else begin
        lost_valid[p] <= pwm.report_valid[p] && phases.mask[p];
        loss_valid[p] <= lost_valid[p];
      end
      lost[p]       <= (pwm.report[p].ton_cmd > pwm.report[p].ton_dlv) ?
          pwm.report[p].ton_cmd - pwm.report[p].ton_dlv : '0;
      lost_recip[p] <= cycle_recip[p];
      lost_trim[p] <= cycle_trim[p];
      loss[p] <= LOSS_W'(lost[p]) * LOSS_W'(lost_recip[p]);
      loss_trim[p] <= LOSS_W'(lost_trim[p]) << TRIM_SCALE;
    end
  end

  // Newest loss of each phase, kept until its next report and cleared while the phase is
  // out of the mask, so an added phase counts as uncut until it has been cut
  logic [LOSS_W-1:0] newest[NUM_PHASES];
  logic [NUM_PHASES-1:0] landed;
  logic [LOSS_W:0] net[NUM_PHASES];

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      net[p] = {1'b0, loss[p]} - {1'b0, loss_trim[p]};
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!rst_n || !running) begin
        newest[p] <= '0;
        landed[p] <= 1'b0;
      end else begin
        landed[p] <= loss_valid[p];
        if (loss_valid[p]) begin
          newest[p] <= net[p][LOSS_W] ? '0 : net[p][LOSS_W-1:0];
        end else if (!phases.mask[p]) begin
          newest[p] <= '0;
        end
      end
    end
  end

  // Least newest loss over the active phases, one compare level per clock. The top bit marks
  // a slot with no active phase, which loses every compare.
  localparam int CANDIDATE_W = LOSS_W + 1;

  function automatic logic [CANDIDATE_W-1:0] least(input logic [CANDIDATE_W-1:0] a,
                                                   input logic [CANDIDATE_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  logic [CANDIDATE_W-1:0] candidate[MAX_PHASES];
  logic [CANDIDATE_W-1:0] least_pair[MAX_PHASES/2];
  logic [CANDIDATE_W-1:0] least_quad[MAX_PHASES/4];
  logic [CANDIDATE_W-1:0] least_all;
  logic [NUM_PHASES-1:0] landed_pair;
  logic [NUM_PHASES-1:0] landed_quad;
  logic [NUM_PHASES-1:0] count_valid;
  logic [LOSS_W-1:0] counted;

  always_comb begin
    for (int p = 0; p < MAX_PHASES; p++) begin
      candidate[p] = {1'b1, LOSS_W'(0)};
      if (p < NUM_PHASES) begin
        if (phases.mask[p]) begin
          candidate[p] = {1'b0, newest[p]};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < MAX_PHASES / 2; k++) begin
      least_pair[k] <= least(candidate[2*k], candidate[2*k+1]);
    end
    for (int k = 0; k < MAX_PHASES / 4; k++) begin
      least_quad[k] <= least(least_pair[2*k], least_pair[2*k+1]);
    end
    least_all <= least(least_quad[0], least_quad[1]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      landed_pair <= '0;
      landed_quad <= '0;
      count_valid <= '0;
    end else begin
      landed_pair <= landed;
      landed_quad <= landed_pair;
      count_valid <= landed_quad;
    end
  end

  assign counted = least_all[LOSS_W] ? '0 : least_all[LOSS_W-1:0];

  // Pending loss per phase. A newer report replaces the older one, so a long gap in the error
  // samples lowers the history by one cycle of each phase at most. An engaged sample drops
  // them, because part of its command was the nonlinear term, which the history never held.
  // A sample taken under the sequencer's release brake drops them too, because the pulses
  // that the brake cut were cut on purpose and the load has not changed the duty it needs.
  logic [LOSS_W-1:0] pending[NUM_PHASES];
  logic [LOSS_W-1:0] taken  [MAX_PHASES];
  logic              braked;

  assign braked = seq.kill != KILL_NONE;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!rst_n || !running || start) begin
        pending[p] <= '0;
      end else if (count_valid[p]) begin
        pending[p] <= counted;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < MAX_PHASES; p++) begin
      if (p >= NUM_PHASES || !start || engage || braked) begin
        taken[p] <= '0;
      end else begin
        taken[p] <= (count_valid[p] ? counted : pending[p]) >> cfg.active.aw_shift;
      end
    end
  end

  // Sum of the taken losses, one add level per clock
  logic [PAIR_W-1:0] pair_sum[MAX_PHASES/2];
  logic [QUAD_W-1:0] quad_sum[MAX_PHASES/4];

  always_ff @(posedge clk) begin
    for (int k = 0; k < MAX_PHASES / 2; k++) begin
      pair_sum[k] <= PAIR_W'(taken[2*k]) + PAIR_W'(taken[2*k+1]);
    end
    for (int k = 0; k < MAX_PHASES / 4; k++) begin
      quad_sum[k] <= QUAD_W'(pair_sum[2*k]) + QUAD_W'(pair_sum[2*k+1]);
    end
    loss_total <= LOSS_TOTAL_W'(quad_sum[0]) + LOSS_TOTAL_W'(quad_sum[1]);
  end

endmodule
