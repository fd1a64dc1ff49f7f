// Master frame against the active period, where fg_regs and fg_dpwm meet
module fg_frame_checker
  import fg_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [PERIOD_W-1:0] master,
    input logic                wrap,
    input logic [PERIOD_W-1:0] period
);

  // A new active set lands on a wrap edge, so every frame is exactly PERIOD
  // clocks and the set is first used with the master counter at zero.
  ap_master_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) master < period);

  ap_wrap_at_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n) wrap == (master == period - 1'b1));

endmodule

bind fg_top fg_frame_checker u_fg_frame_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .master(pwm_bus.master),
    .wrap  (pwm_bus.wrap),
    .period(cfg_bus.active.period)
);
