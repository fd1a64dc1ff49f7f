// Interleaved counter PWM: one master counter and a sequencer per phase.
// Phase p starts when the master counter meets its interleave offset while it
// is in the active mask, the sequencer runs, the loop has its first command out
// and no kill is asserted. Each sequencer then owns its gate enables for one
// switching cycle.
module fg_dpwm
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6
) (
    input logic clk,
    input logic rst_n,

    output logic [NUM_PHASES-1:0] hs_on,
    output logic [NUM_PHASES-1:0] ls_on,

    fg_cfg_if.sink   cfg,
    fg_loop_if.sink  loop,
    fg_phase_if.sink phases,
    fg_trunc_if.sink trunc,
    fg_seq_if.sink   seq,
    fg_pwm_if.source pwm,
    fg_stat_if.dpwm  stat
);

  // Master counter
  logic [PERIOD_W-1:0] master;
  logic [PERIOD_W-1:0] master_next;
  logic wrap;

  // The compare is >= so that a shorter period never leaves the counter stranded
  assign master_next = wrap ? '0 : master + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      master <= '0;
      wrap   <= 1'b0;
    end else begin
      master <= master_next;
      wrap   <= master_next >= cfg.active.period - 1'b1;
    end
  end

  assign pwm.master = master;
  assign pwm.wrap   = wrap;

  // Phase sequencers
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    fg_dpwm_phase u_phase (
        .clk         (clk),
        .rst_n       (rst_n),
        .hit         (master == phases.offset[p]),
        .enable      (phases.mask[p] && seq.run && loop.ready),
        .in_mask     (phases.mask[p]),
        .soft_start  (seq.state == SEQ_SOFT_START),
        .kill        (seq.kill),
        .duty        (loop.duty),
        .trim        (phases.trim[p]),
        .period      (cfg.active.period),
        .dt_lh       (cfg.active.dt_lh),
        .dt_hl       (cfg.active.dt_hl),
        .min_on      (cfg.active.min_on),
        .min_off     (cfg.active.min_off),
        .max_on      (cfg.active.max_on),
        .trunc_req   (trunc.req[p]),
        .trunc_cyc   (trunc.req_cyc[p]),
        .hs_on       (hs_on[p]),
        .ls_on       (ls_on[p]),
        .start       (pwm.start[p]),
        .cyc         (pwm.cyc[p]),
        .hs_rise     (pwm.hs_rise[p]),
        .ton_valid   (pwm.ton_valid[p]),
        .ton         (pwm.ton[p]),
        .report_valid(pwm.report_valid[p]),
        .report      (pwm.report[p]),
        .stale       (stat.stale[p]),
        .late        (stat.late[p]),
        .defer       (stat.defer[p]),
        .start_drop  (stat.start_drop[p]),
        .truncated   (stat.trunc[p])
    );
  end

  assign pwm.hs = hs_on;

endmodule
