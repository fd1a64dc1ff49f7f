// Widths and preload steps shared by the voltage loop modules
package fg_vloop_pkg;
  import fg_pkg::*;

  // History values and the preloaded history sums
  localparam int V_W = 34;  // every stored history value lies in [-2^32, 2^32)
  localparam int FIRST_COEF_W = COEF_W + 2;
  localparam int LOW_COEF_W = A_COEF_FRAC - (HIST_FRAC - DUTY_W);
  localparam int HIGH_COEF_W = COEF_W - LOW_COEF_W;
  localparam int HIGH_SUM_W = HIGH_COEF_W + 2;
  localparam int LOW_TERM_W = DUTY_W;
  localparam int LOW_SUM_W = LOW_TERM_W + 2;

  // Reference feed-forward step, 64 times a 20-bit quotient
  localparam int FF_QUOT_W = 20;
  localparam int FF_STEP_SHIFT = 6;
  localparam int FF_STEP_W = FF_QUOT_W + FF_STEP_SHIFT;

  // Mean of the error window, in 1/16 LSB
  localparam int AVG_MAX = 4;
  localparam int MEAN_W = VERR_W + AVG_MAX;

  // Pending losses, in 2^-24 duty: lost clocks times RECIP / 256 of the reported cycle
  localparam int CYCLE_RECIP_W = RECIP_W - 8;
  localparam int LOSS_W = TON_W + CYCLE_RECIP_W;
  localparam int LOSS_TOTAL_W = LOSS_W + 3;

  // Ramp lift, signed, at most 2^31 - 1 either way
  localparam int LIFT_W = 32;

  // Preload steps, counted in clocks after the first clock of soft start. The divider takes
  // one quotient bit per clock in steps 1 to 16, and the history products of both sets land
  // by the fourth clock of the first sample, when its u[n] reads them.
  localparam int PRE_STEP_W = 5;
  localparam logic [PRE_STEP_W-1:0] PRE_DIVIDE_LAST = 5'd16;
  localparam logic [PRE_STEP_W-1:0] PRE_CLAMP = 5'd17;
  localparam logic [PRE_STEP_W-1:0] PRE_ISSUE_A = 5'd18;
  localparam logic [PRE_STEP_W-1:0] PRE_ISSUE_B = 5'd19;
  localparam logic [PRE_STEP_W-1:0] PRE_LOW_PAIR = 5'd19;
  localparam logic [PRE_STEP_W-1:0] PRE_LOW_SUM = 5'd20;
endpackage
