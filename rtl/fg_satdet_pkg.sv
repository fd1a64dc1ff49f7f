// Types shared by the saturation detector modules
package fg_satdet_pkg;
  import fg_pkg::*;

  localparam int EXP_W = 15;  // expected slope, Q.4, at most 32767
  localparam int BOUND_W = BASE_W - 1;  // correction bound, kept inside the signed range
  localparam int RB_W = RATIO_W + BASE_W + 1;  // RATIO times baseline, plus the margin term
  localparam int MT_W = MARGIN_W + 5;  // SLOPE_MARGIN times its window weight
  localparam int LIMIT_W = CUR_MAX_W + 1;  // KNEE - KNEE_MARGIN
  localparam int CORR_FRAC_W = 7;  // fraction bits of the correction below Q.4
  localparam logic [CORR_FRAC_W-1:0] CORR_HALF = 7'd64;  // half of Q.4, in those bits
  localparam int STEP_INT_W = 20;  // correction after an early slope, before the clamp, Q.4
  localparam int STEP_W = STEP_INT_W + CORR_FRAC_W;  // the same in 1/128 of Q.4
  localparam int PRE_SHIFT = INV_L_SHIFT - 2;  // pre-check slopes keep two more fraction bits
  localparam int FINE_W = EXP_W + 2;  // pre-check slopes, 1/256 LSB per clock
  localparam int DEAD_W = VIN_W + DT_W + INV_L_W - PRE_SHIFT;  // dead-time fall, 1/256 LSB
  localparam int FALL_CLK_W = 7;  // 1 + DT_LH + ADC_LAT

  // What one switching cycle of a phase latched at its start, and what it did
  typedef struct packed {
    logic                      valid;
    logic [CYC_W-1:0]          cyc;
    logic                      armed;        // a Vin code was seen before the start
    logic                      slope;        // slope mode
    logic                      peak;         // peak test enabled
    logic                      req;          // the cycle raised its request
    logic                      teach;        // early slope may teach the correction
    logic signed [LIMIT_W-1:0] limit;
    logic [EXP_W-1:0]          expected;
    logic [FINE_W-1:0]         rise_fine;    // expected slope for the pre-check, floored
    logic                      rise_up;      // and whether it was rounded down
    logic [FINE_W-1:0]         off_slope;    // fall while the low side conducts
    logic [DEAD_W-1:0]         dead_fall;    // extra fall through the body diode in DT_LH
    logic [FALL_CLK_W-1:0]     fall_clocks;  // strobe-to-rise clocks beyond the sample's age
    logic                      settled;      // no activation since the previous start
    logic [FALL_CLK_W-2:0]     lag;          // 3 + ADC_LAT, from a strobe to the lane
    logic                      in_window;    // fall counted: in the window or under the error rule
    logic                      ceiling;      // started at the error code ceiling, so no teaching
    logic [BASE_W-1:0]         base;
    logic [RB_W-1:0]           ratio_base;
    logic [RATIO_W-1:0]        ratio;
    logic [MARGIN_W-1:0]       margin;
    logic [FIT_W-1:0]          fit;
    logic [CURV_W-1:0]         curv_min;
    logic [PERSIST_W-1:0]      persist;
    logic                      backstop;
    logic [SHIFT_W-1:0]        knee_shift;
    logic [SHIFT_W-1:0]        base_shift;
    logic [BOUND_W-1:0]        base_bound;
  } cycle_t;

endpackage
