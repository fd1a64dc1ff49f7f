// PWM position and per-pulse reports from fg_dpwm
interface fg_pwm_if #(
    parameter int NUM_PHASES = 6
);
  import fg_pkg::*;

  // Master counter; wrap is high in its last clock
  // The master count is read by the checkers and testbenches only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PERIOD_W-1:0]   master;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  wrap;

  // Per phase
  logic [NUM_PHASES-1:0] start;
  logic [CYC_W-1:0]      cyc       [NUM_PHASES];
  logic [NUM_PHASES-1:0] hs;
  logic [NUM_PHASES-1:0] hs_rise;
  logic [NUM_PHASES-1:0] ton_valid;
  logic [TON_W-1:0]      ton       [NUM_PHASES];
  logic [NUM_PHASES-1:0] report_valid;
  pwm_report_t           report    [NUM_PHASES];

  modport source(
      output master,
      output wrap,
      output start,
      output cyc,
      output hs,
      output hs_rise,
      output ton_valid,
      output ton,
      output report_valid,
      output report
  );

  modport sink(
      input master,
      input wrap,
      input start,
      input cyc,
      input hs,
      input hs_rise,
      input ton_valid,
      input ton,
      input report_valid,
      input report
  );
endinterface
