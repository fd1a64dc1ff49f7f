// Voltage loop invariants, bound into every fg_vloop
module fg_vloop_checker
  import fg_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              running,
    input logic [DUTY_W-1:0] duty_max_now,
    input logic [DUTY_W-1:0] duty,
    input logic              duty_update,
    input logic              ready,
    input logic              err_valid,
    input logic              verr_early,
    input logic              accept,
    input logic              loaded,
    input logic              preload_ready,
    input logic [DUTY_W-1:0] preload_duty,
    input logic [DUTY_W-1:0] preload_max,
    input logic              busy,
    input logic              hold_history,
    input logic [      33:0] v_last,
    input logic [      33:0] v_prev,
    input logic              ff_waiting,
    input logic              lift_allowed,
    input logic              lift_held,
    input logic [      31:0] lift_kept,
    input logic [      31:0] lift_pending
);

  localparam int GAP = 16;

  // The command is clamped with the DUTY_MAX of the accepted clock
  duty_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) duty_update |-> duty <= $past(
      duty_max_now, VLOOP_LAT
  ))
  else $error("duty %0d above DUTY_MAX", duty);

  duty_changes_with_update :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      duty
  ) |-> duty_update)
  else $error("duty changed without duty_update");

  duty_zero_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !running |=> duty == '0)
  else $error("duty not zero while the loop is stopped");

  // Ready
  ready_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) !running |-> !ready)
  else $error("loop ready while the loop is stopped");

  ready_rises_with_command :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      ready
  ) && ready |-> duty_update)
  else $error("loop ready without a new command");

  ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) ready && running |=> ready || !running)
  else $error("loop ready fell while the loop runs");

  samples_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |=> !err_valid [* (GAP - 1)])
  else $error("accepted error samples closer than %0d clocks", GAP);

  accept_or_early :
  assert property (@(posedge clk) disable iff (!rst_n) !(err_valid && verr_early))
  else $error("one error valid both accepted and counted early");

  // Preload
  preload_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) preload_ready |-> preload_duty <= preload_max)
  else $error("preload duty %0d above DUTY_MAX %0d", preload_duty, preload_max);

  // A sample taken while the history is still loading gives no command, unless a stop in
  // between clears the duty
  preload_holds_commands :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && running && !loaded |-> ##VLOOP_LAT (!duty_update || !$past(
      running
  )))
  else $error("a sample taken before the preload reached the duty");

  // A held sample leaves the history alone
  history_held :
  assert property (@(posedge clk) disable iff (!rst_n) busy && hold_history && running |=> $stable(
      v_last
  ) && $stable(
      v_prev
  ))
  else $error("history changed on a held sample");

  ff_cleared_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !running |=> !ff_waiting)
  else $error("feed-forward pending while the loop is stopped");

  // Cover points
  c_history_held :
  cover property (@(posedge clk) disable iff (!rst_n) busy && !$past(hold_history) && hold_history);

  c_ff_taken :
  cover property (@(posedge clk) disable iff (!rst_n) accept && running && loaded && ff_waiting);

  c_duty_at_max :
  cover property (@(posedge clk) disable iff (!rst_n) duty_update && duty == $past(
      duty_max_now, VLOOP_LAT
  ));

  c_duty_floor :
  cover property (@(posedge clk) disable iff (!rst_n) running && duty_update && duty == '0);

  c_ready_rise :
  cover property (@(posedge clk) disable iff (!rst_n) !$past(ready) && ready);

  c_verr_early :
  cover property (@(posedge clk) disable iff (!rst_n) verr_early);

  c_sample_before_preload :
  cover property (@(posedge clk) disable iff (!rst_n) accept && running && !loaded);

  c_preload_at_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      preload_ready && preload_duty == preload_max && preload_max != '0);

  // Ramp lift, gone in the clock after a clock outside RUN or with LIFT_EN clear
  lift_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) !lift_allowed |=> !lift_held &&
      lift_kept == '0 && lift_pending == '0)
  else $error("ramp lift kept outside RUN");

  lift_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) lift_kept != 32'h8000_0000 &&
      lift_pending != 32'h8000_0000)
  else $error("ramp lift beyond 2^31 - 1");

endmodule

bind fg_vloop fg_vloop_checker u_vloop_checker (
    .clk(clk),
    .rst_n(rst_n),
    .running(running),
    .duty_max_now(cfg.active.duty_max),
    .duty(duty_q),
    .duty_update(duty_update_q),
    .ready(ready_q && running),
    .err_valid(err_valid_q),
    .verr_early(verr_early_q),
    .accept(accept),
    .loaded(loaded),
    .preload_ready(preloading && pre_step == PRE_ISSUE_A),
    .preload_duty(u_preload.preload_duty),
    .preload_max(u_preload.preload_max),
    .busy(busy),
    .hold_history(hold_history),
    .v_last(v_last),
    .v_prev(v_prev),
    .ff_waiting(u_ff.ff_pending != '0),
    .lift_allowed(running && seq.state == SEQ_RUN && cfg.active.lift_en),
    .lift_held(u_lift.held),
    .lift_kept(u_lift.kept),
    .lift_pending(u_lift.pending)
);
