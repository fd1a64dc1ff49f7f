// PWM phase with its start delayed one clock, for equivalence runs
module fg_dpwm_phase_flat
  import fg_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        hit,
    input  logic                        enable,
    input  logic                        in_mask,
    input  kill_e                       kill,
    input  logic        [   DUTY_W-1:0] duty,
    input  logic signed [   TRIM_W-1:0] trim,
    input  logic        [ PERIOD_W-1:0] period,
    input  logic        [     DT_W-1:0] dt_lh,
    input  logic        [     DT_W-1:0] dt_hl,
    input  logic        [ MIN_ON_W-1:0] min_on,
    input  logic        [MIN_OFF_W-1:0] min_off,
    input  logic        [    TON_W-1:0] max_on,
    input  logic                        trunc_req,
    input  logic        [    CYC_W-1:0] trunc_cyc,
    output logic                        hs_on,
    output logic                        ls_on,
    output logic                        start_q,
    output logic        [    CYC_W-1:0] cyc,
    output logic                        hs_rise,
    output logic                        ton_valid,
    output logic        [    TON_W-1:0] ton,
    output logic                        report_valid,
    output pwm_report_t                 report,
    output logic                        stale,
    output logic                        late,
    output logic                        defer,
    output logic                        start_drop,
    output logic                        truncated
);

  // Every matched net cuts the partitions, so start itself is compared one clock late. That
  // keeps the start pipeline in the same partition as the state that gates it.
  logic phase_start;

  always_ff @(posedge clk) begin
    start_q <= phase_start;
  end

  fg_dpwm_phase u_phase (
      .clk         (clk),
      .rst_n       (rst_n),
      .hit         (hit),
      .enable      (enable),
      .in_mask     (in_mask),
      .kill        (kill),
      .duty        (duty),
      .trim        (trim),
      .period      (period),
      .dt_lh       (dt_lh),
      .dt_hl       (dt_hl),
      .min_on      (min_on),
      .min_off     (min_off),
      .max_on      (max_on),
      .trunc_req   (trunc_req),
      .trunc_cyc   (trunc_cyc),
      .hs_on       (hs_on),
      .ls_on       (ls_on),
      .start       (phase_start),
      .cyc         (cyc),
      .hs_rise     (hs_rise),
      .ton_valid   (ton_valid),
      .ton         (ton),
      .report_valid(report_valid),
      .report      (report),
      .stale       (stale),
      .late        (late),
      .defer       (defer),
      .start_drop  (start_drop),
      .truncated   (truncated)
  );
endmodule
