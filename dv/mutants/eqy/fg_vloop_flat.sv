// Voltage loop with flat ports, for equivalence runs
module fg_vloop_flat
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  verr_valid,
    input  logic                     [VERR_W-1:0] verr_code,
    input  logic                                  vin_valid,
    input  logic                     [ VIN_W-1:0] vin_code,
    input  cfg_t                                  cfg_active,
    input  logic                     [RECIP_W-1:0] period_recip,
    input  logic                     [NUM_PHASES-1:0] pwm_start,
    input  logic                     [NUM_PHASES-1:0] report_valid,
    input  pwm_report_t [NUM_PHASES-1:0]          report,
    input  logic                     [NUM_PHASES-1:0] phase_mask,
    input  logic                     [3:0]        phase_count,
    input  seq_state_e                            seq_state,
    input  logic                     [VREF_W-1:0] seq_vref,
    input  logic                                  seq_restart,
    output logic                     [DUTY_W-1:0] duty,
    output logic                                  duty_update,
    output logic                                  err_valid,
    output logic signed              [VERR_W-1:0] err,
    output logic                                  nl_active,
    output logic                                  add_all,
    output logic                                  ready,
    output logic                                  verr_early
);

  fg_cfg_if #(.NUM_PHASES(NUM_PHASES)) cfg ();
  fg_pwm_if #(.NUM_PHASES(NUM_PHASES)) pwm ();
  fg_phase_if #(.NUM_PHASES(NUM_PHASES)) phases ();
  fg_seq_if seq ();
  fg_loop_if loop ();
  fg_stat_if #(.NUM_PHASES(NUM_PHASES)) stat ();

  assign cfg.active = cfg_active;
  assign cfg.period_recip = period_recip;
  assign pwm.start = pwm_start;
  assign pwm.report_valid = report_valid;
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_report
    assign pwm.report[p] = report[p];
  end
  assign phases.mask = phase_mask;
  assign phases.count = phase_count;
  assign seq.state = seq_state;
  assign seq.vref = seq_vref;
  assign seq.restart = seq_restart;

  fg_vloop #(
      .NUM_PHASES(NUM_PHASES)
  ) u_vloop (
      .clk       (clk),
      .rst_n     (rst_n),
      .verr_valid(verr_valid),
      .verr_code (verr_code),
      .vin_valid (vin_valid),
      .vin_code  (vin_code),
      .cfg       (cfg.sink),
      .pwm       (pwm.sink),
      .phases    (phases.sink),
      .seq       (seq.sink),
      .loop      (loop.source),
      .stat      (stat.vloop)
  );

  assign duty = loop.duty;
  assign duty_update = loop.duty_update;
  assign err_valid = loop.err_valid;
  assign err = loop.err;
  assign nl_active = loop.nl_active;
  assign add_all = loop.add_all;
  assign ready = loop.ready;
  assign verr_early = stat.verr_early;
endmodule
