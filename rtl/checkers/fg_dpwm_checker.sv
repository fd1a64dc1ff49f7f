// Gate-drive and cycle invariants of one PWM phase
module fg_dpwm_checker
  import fg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  hit,
    input logic  pending,
    input logic  enable,
    input logic  in_mask,
    input kill_e kill,

    input logic [ PERIOD_W-1:0] period,
    input logic [     DT_W-1:0] dt_lh,
    input logic [     DT_W-1:0] dt_hl,
    input logic [ MIN_ON_W-1:0] min_on,
    input logic [MIN_OFF_W-1:0] min_off,
    input logic [    TON_W-1:0] max_on,

    input logic             trunc_req,
    input logic [CYC_W-1:0] trunc_cyc,

    input logic                    hs_on,
    input logic                    ls_on,
    input logic                    start,
    input logic        [CYC_W-1:0] cyc,
    input logic                    hs_rise,
    input logic                    ton_valid,
    input logic        [TON_W-1:0] ton,
    input logic                    report_valid,
          pwm_report_t             report,

    // Cycle shadow
    input logic signed [   DUTY_W+1:0] sum_l,
    input logic        [ PERIOD_W-1:0] period_l,
    input logic        [     DT_W-1:0] dt_lh_l,
    input logic        [     DT_W-1:0] dt_hl_l,
    input logic        [ MIN_ON_W-1:0] min_on_l,
    input logic        [MIN_OFF_W-1:0] min_off_l,
    input logic        [    TON_W-1:0] ub_l
);

  localparam int RUN_W = TON_W + 1;

  // Failures are also counted so that a testbench can end on a FAIL line
  int unsigned failures = 0;

  function automatic void failed(string name);
    failures++;
    $error("%m: %s", name);
  endfunction

  // Run lengths before the current clock
  logic [RUN_W-1:0] low_run;
  logic [RUN_W-1:0] high_run;
  logic [RUN_W-1:0] since_high;
  logic [RUN_W-1:0] high_in_cycle;
  logic [1:0] open_cycles;
  logic high_since_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_run <= '0;
      high_run <= '0;
      since_high <= '0;
      high_in_cycle <= '0;
      open_cycles <= '0;
      high_since_low <= 1'b0;
    end else begin
      high_since_low <= ls_on ? 1'b0 : (high_since_low || hs_on);
      low_run <= (hs_on || ls_on) ? '0 : (&low_run ? low_run : low_run + 1'b1);
      high_run <= hs_on ? high_run + 1'b1 : '0;
      since_high <= hs_on ? '0 : (&since_high ? since_high : since_high + 1'b1);
      if (start) begin
        high_in_cycle <= '0;
      end else if (hs_on) begin
        high_in_cycle <= high_in_cycle + 1'b1;
      end
      open_cycles <= open_cycles + 2'(start) - 2'(report_valid);
    end
  end

  // Shoot-through and dead time
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !(hs_on && ls_on))
  else failed("a_no_overlap");

  a_dead_before_high :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(hs_on) |-> low_run >= RUN_W'(dt_lh_l))
  else failed("a_dead_before_high");

  // DT_HL from the last high clock, unless hs_on has not risen since ls_on fell
  a_dead_before_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ls_on
  ) |-> since_high >= RUN_W'(dt_hl_l) || !high_since_low)
  else failed("a_dead_before_low");

  a_dead_min :
  assert property (@(posedge clk) disable iff (!rst_n) dt_lh_l >= DT_W'(DT_MIN) && dt_hl_l >= DT_W'(DT_MIN))
  else failed("a_dead_min");

  // On-time bound and truncation
  a_on_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hs_on |-> high_run < RUN_W'(ub_l))
  else failed("a_on_bound");

  a_trunc_cut :
  assert property (@(posedge clk) disable iff (!rst_n) trunc_req && trunc_cyc == cyc |=> !hs_on)
  else failed("a_trunc_cut");

  // Kill
  a_kill_high :
  assert property (@(posedge clk) disable iff (!rst_n) kill != KILL_NONE |=> !hs_on)
  else failed("a_kill_high");

  a_kill_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill != KILL_NONE && (kill != KILL_LS_TIME || !in_mask) |=> !ls_on)
  else failed("a_kill_low");

  a_kill_no_rise :
  assert property (@(posedge clk) disable iff (!rst_n) kill != KILL_NONE |=> !$rose(
      ls_on
  ) || in_mask)
  else failed("a_kill_no_rise");

  // Starts
  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> kill == KILL_NONE && enable)
  else failed("a_start_allowed");

  a_start_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> hit || pending)
  else failed("a_start_on_hit");

  // Only a start from the low-side time with D + T <= 0 keeps ls_on
  a_start_low_side :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !hs_on && ls_on == ($past(
      ls_on
  ) && sum_l <= 0))
  else failed("a_start_low_side");

  a_held_no_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && ls_on ##1 sum_l <= 0 |-> ##2 ton_valid && ton == '0)
  else failed("a_held_no_high");

  a_cycle_step :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> cyc == $past(cyc) + 1'b1)
  else failed("a_cycle_step");

  a_cycle_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !start |=> $stable(cyc))
  else failed("a_cycle_hold");

  // Shadow is loaded at the start and held until the next one
  a_shadow_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !start |=> $stable(
      {sum_l, period_l, dt_lh_l, dt_hl_l, min_on_l, min_off_l, ub_l}
  ))
  else failed("a_shadow_hold");

  a_shadow_load :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> period_l == $past(
      period
  ) && min_on_l == $past(
      min_on
  ) && min_off_l == $past(
      min_off
  ))
  else failed("a_shadow_load");

  // Dead times raised to DT_MIN, and the on-time bound of the settings at the start
  function automatic logic [DT_W-1:0] dead(input logic [DT_W-1:0] setting);
    return (setting < DT_W'(DT_MIN)) ? DT_W'(DT_MIN) : setting;
  endfunction

  function automatic logic [TON_W-1:0] on_bound(
      input logic [PERIOD_W-1:0] p, input logic [DT_W-1:0] lh, input logic [DT_W-1:0] hl,
      input logic [MIN_OFF_W-1:0] off, input logic [TON_W-1:0] on_max);
    int room;
    room = int'(p) - int'(dead(lh)) - int'(dead(hl)) - int'(off);
    if (room <= 0) return '0;
    if (int'(on_max) < room) return on_max;
    return TON_W'(room);
  endfunction

  a_shadow_timing :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> dt_lh_l == dead(
      $past(dt_lh)
  ) && dt_hl_l == dead(
      $past(dt_hl)
  ) && ub_l == on_bound(
      $past(period), $past(dt_lh), $past(dt_hl), $past(min_off), $past(max_on)
  ))
  else failed("a_shadow_timing");

  a_bound_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ub_l == '0 || 32'(ub_l) + 32'(dt_lh_l) + 32'(dt_hl_l) + 32'(min_off_l) <= 32'(period_l))
  else failed("a_bound_room");

  // On-time
  a_ton_timing :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ##3 ton_valid)
  else failed("a_ton_timing");

  a_ton_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ton_valid |-> ton <= ub_l)
  else failed("a_ton_bound");

  a_ton_skip :
  assert property (@(posedge clk) disable iff (!rst_n) ton_valid && sum_l <= 0 |-> ton == '0)
  else failed("a_ton_skip");

  a_rise_flag :
  assert property (@(posedge clk) disable iff (!rst_n) hs_rise == (hs_on && !$past(hs_on)))
  else failed("a_rise_flag");

  // Reports
  a_report_once :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> open_cycles == 2'd1)
  else failed("a_report_once");

  a_report_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> open_cycles == 2'(report_valid))
  else failed("a_report_before_start");

  a_report_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid |-> RUN_W'(report.ton_dlv) == high_in_cycle && report.ton_dlv <= report.ton_cmd)
  else failed("a_report_delivered");

  a_report_low :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> !hs_on)
  else failed("a_report_low");

  a_report_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> report.cyc == cyc)
  else failed("a_report_cycle");

  a_report_full :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid && !report.trunc && $past(
      kill
  ) == KILL_NONE && $past(
      kill, 2
  ) == KILL_NONE |-> report.ton_dlv == report.ton_cmd)
  else failed("a_report_full");

  // Cover points
  c_trunc_cut :
  cover property (@(posedge clk) disable iff (!rst_n) trunc_req && trunc_cyc == cyc && hs_on);

  c_trunc_stale :
  cover property (@(posedge clk) disable iff (!rst_n) trunc_req && trunc_cyc != cyc);

  c_report_trunc :
  cover property (@(posedge clk) disable iff (!rst_n) report_valid && report.trunc);

  c_deferred_start :
  cover property (@(posedge clk) disable iff (!rst_n) start && pending && !hit);

  c_skip_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) ton_valid && ton == '0);

  c_on_bound :
  cover property (@(posedge clk) disable iff (!rst_n) ton_valid && ton != '0 && ton == ub_l);

  c_kill_high :
  cover property (@(posedge clk) disable iff (!rst_n) kill != KILL_NONE && hs_on);

  c_held_late :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(ls_on) && !high_since_low);

  c_kill_low_timed :
  cover property (@(posedge clk) disable iff (!rst_n) kill == KILL_LS_TIME && in_mask && ls_on);

endmodule

bind fg_dpwm_phase fg_dpwm_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .hit         (hit),
    .pending     (pending),
    .enable      (enable),
    .in_mask     (in_mask),
    .kill        (kill),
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
    .start       (start),
    .cyc         (cyc),
    .hs_rise     (hs_rise),
    .ton_valid   (ton_valid),
    .ton         (ton),
    .report_valid(report_valid),
    .report      (report),
    .sum_l       (sum_l),
    .period_l    (period_l),
    .dt_lh_l     (dt_lh_l),
    .dt_hl_l     (dt_hl_l),
    .min_on_l    (min_on_l),
    .min_off_l   (min_off_l),
    .ub_l        (ub_l)
);
