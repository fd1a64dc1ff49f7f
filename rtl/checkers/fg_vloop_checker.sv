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
    input logic              err_valid,
    input logic              verr_early
);

  localparam int GAP = 16;

  // The command is clamped with the DUTY_MAX of the accepted clock
  duty_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) duty_update |-> duty <= $past(
      duty_max_now, VLOOP_LAT
  ))
  else $error("duty %0d above DUTY_MAX", duty);

  duty_changes_with_update :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(duty) |-> duty_update)
  else $error("duty changed without duty_update");

  duty_zero_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !running |=> duty == '0)
  else $error("duty not zero while the loop is stopped");

  samples_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |=> !err_valid [* (GAP - 1)])
  else $error("accepted error samples closer than %0d clocks", GAP);

  accept_or_early :
  assert property (@(posedge clk) disable iff (!rst_n) !(err_valid && verr_early))
  else $error("one error valid both accepted and counted early");

endmodule

bind fg_vloop fg_vloop_checker u_vloop_checker (
    .clk(clk),
    .rst_n(rst_n),
    .running(running),
    .duty_max_now(cfg.active.duty_max),
    .duty(duty_q),
    .duty_update(duty_update_q),
    .err_valid(err_valid_q),
    .verr_early(verr_early_q)
);
