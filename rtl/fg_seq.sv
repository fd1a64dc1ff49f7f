// Sequencer and protection.
// A small state machine walks the converter from OFF through pre-bias and soft
// start to run, ramping the reference DAC code one step at a time. In soft start
// and run the debounced OVP, UVP and OCP checks and the saturation fault from
// phase management kill the gates on the next edge and lead to a hiccup wait or,
// once the retries are used up, to the latched state. The soft-start ramp slows
// down near the target, and in run a load release brakes the phases with the
// OVP kind of kill until the output turns down.
module fg_seq
  import fg_pkg::*;
#(
    parameter int NUM_PHASES   = 6,
    parameter int SAMPLE_WIDTH = 10
) (
    input logic clk,
    input logic rst_n,

    output logic [VREF_W-1:0] vref_code,
    output logic              pgood,

    fg_cfg_if.sink   cfg,
    fg_loop_if.sink  loop,
    fg_lane_if.sink  lane,
    fg_phase_if.sink phases,
    fg_seq_if.source seq,
    fg_stat_if.seq   stat
);

  localparam int NUM_LANES = num_lanes(NUM_PHASES);
  localparam int CUR_W = SAMPLE_WIDTH + 2;
  localparam int CMP_W = CUR_MAX_W + 1;
  localparam int ERR_CMP_W = VERR_W + 1;
  localparam int WAIT_W = HICCUP_W + 8;
  localparam int TAPER_STEPS = 4;
  localparam int TAPER_START = 128;
  localparam int TAPER_W = $clog2(TAPER_STEPS + 1);
  localparam int STRETCH_W = INTERVAL_W + TAPER_STEPS;

  seq_state_e                   state_q;
  seq_state_e                   state_next;
  kill_e                        kill_q;
  logic                         run_q;
  logic                         restart_q;
  logic       [     VREF_W-1:0] vref_q;
  logic       [  STRETCH_W-1:0] ramp_count;
  logic       [     WAIT_W-1:0] wait_count;
  logic       [    RETRY_W-1:0] retry_q;
  logic       [      DEB_W-1:0] ovp_run;
  logic       [      DEB_W-1:0] uvp_run;
  logic       [      DEB_W-1:0] ocp_run     [NUM_PHASES];
  logic       [       PG_W-1:0] pg_run;
  logic                         pgood_q;
  logic       [FAULT_KINDS-1:0] fault_q;
  logic       [PHASE_IDX_W-1:0] ocp_phase_q;

  // Debounce counts of zero act as one
  function automatic logic [DEB_W-1:0] debounce(input logic [DEB_W-1:0] count);
    return (count == '0) ? DEB_W'(1) : count;
  endfunction

  logic protect;
  logic in_run;

  assign protect = (state_q == SEQ_SOFT_START) || (state_q == SEQ_RUN);
  assign in_run  = state_q == SEQ_RUN;

  // -------------------------------------------------------------------------
  // Voltage checks on accepted error samples
  // -------------------------------------------------------------------------

  logic signed [ERR_CMP_W-1:0] err;
  logic                        ovp_hit;
  logic                        uvp_hit;
  logic                        pg_inside;
  logic                        ovp_fault;
  logic                        uvp_fault;

  assign err = ERR_CMP_W'(loop.err);
  assign ovp_hit = err <= -$signed(ERR_CMP_W'(cfg.active.ovp_th));
  assign uvp_hit = err >= $signed(ERR_CMP_W'(cfg.active.uvp_th));
  assign pg_inside = (err <= $signed(
      ERR_CMP_W'(cfg.active.pg_win)
  )) && (err >= -$signed(
      ERR_CMP_W'(cfg.active.pg_win)
  ));
  assign ovp_fault = protect && loop.err_valid && ovp_hit && (ovp_run + 1'b1 >= {1'b0, debounce(
      cfg.active.vdeb
  )});
  assign uvp_fault = in_run && loop.err_valid && uvp_hit && (uvp_run + 1'b1 >= {1'b0, debounce(
      cfg.active.vdeb
  )});

  always_ff @(posedge clk) begin
    if (!rst_n || !protect) begin
      ovp_run <= '0;
    end else if (loop.err_valid) begin
      if (!ovp_hit) ovp_run <= '0;
      else if (ovp_run != '1) ovp_run <= ovp_run + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !in_run) begin
      uvp_run <= '0;
    end else if (loop.err_valid) begin
      if (!uvp_hit) uvp_run <= '0;
      else if (uvp_run != '1) uvp_run <= uvp_run + 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Load-release brake
  // -------------------------------------------------------------------------

  // An error that crosses RELEASE_TH in run, from inside the pgood window, marks a load release.
  // We hold every high side off until the error turns, because the loop's own answer comes
  // several samples too late and every pulse still started in that time adds to the
  // overshoot. The brake lets go just past the peak, when the inductor currents are back near
  // the load. With the low sides on, the output filter rings, so the brake also lets go when
  // the error samples stop and after a fixed longest hold, either of which would otherwise let
  // the ring pull the output far below the target.
  localparam int BRAKE_HYST = 2;
  localparam int BRAKE_GAP = 32;
  localparam int BRAKE_HOLD = 2048;
  localparam int QUIET_W = $clog2(BRAKE_GAP);
  localparam int AGE_W = $clog2(BRAKE_HOLD);

  logic                        brake_q;
  logic                        brake_d;
  logic                        brake_armed;
  logic                        brake_hit;
  logic                        brake_turn;
  logic                        brake_timeout;
  logic signed [ERR_CMP_W-1:0] brake_peak;
  logic        [  QUIET_W-1:0] brake_quiet;
  logic        [    AGE_W-1:0] brake_age;

  assign brake_hit = cfg.active.release_th != '0 && err <= -$signed(
      ERR_CMP_W'(cfg.active.release_th)
  );
  assign brake_turn = err >= brake_peak + ERR_CMP_W'(BRAKE_HYST);
  assign brake_timeout = (!loop.err_valid && brake_quiet == QUIET_W'(BRAKE_GAP - 1))
                      || brake_age == AGE_W'(BRAKE_HOLD - 1);

  always_comb begin
    brake_d = brake_q;
    if (state_next != SEQ_RUN) begin
      brake_d = 1'b0;
    end else if (brake_q) begin
      brake_d = !brake_timeout && !(loop.err_valid && brake_turn);
    end else if (loop.err_valid) begin
      brake_d = brake_armed && brake_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      brake_q <= 1'b0;
    end else begin
      brake_q <= brake_d;
    end
  end

  // The sample that releases the brake was taken while it was engaged, so it does not arm it
  // again. A release inside the pgood window would otherwise re-engage on the next sample
  // past RELEASE_TH and chatter through a slow ramp down.
  always_ff @(posedge clk) begin
    if (!rst_n || state_next != SEQ_RUN || brake_d) begin
      brake_armed <= 1'b0;
    end else if (loop.err_valid && in_run && pg_inside && !brake_q) begin
      brake_armed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !brake_q) begin
      brake_quiet <= '0;
      brake_age   <= '0;
    end else begin
      brake_quiet <= loop.err_valid ? '0 : brake_quiet + 1'b1;
      brake_age   <= brake_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (loop.err_valid && (!brake_q || err < brake_peak)) begin
      brake_peak <= err;
    end
  end

  // -------------------------------------------------------------------------
  // Overcurrent on post-blanking samples
  // -------------------------------------------------------------------------

  logic signed [      CMP_W-1:0] ocp_limit;
  logic        [ NUM_PHASES-1:0] ocp_sample;
  logic        [ NUM_PHASES-1:0] ocp_over;
  logic        [ NUM_PHASES-1:0] ocp_trip;
  logic                          ocp_fault;
  logic        [PHASE_IDX_W-1:0] ocp_first;

  logic signed [      CUR_W-1:0] lane_current[NUM_LANES];

  assign ocp_limit = CMP_W'($signed(cfg.active.ocp_limit));

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign lane_current[l] = lane.current[l];
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_ocp
    localparam int L = p / LANE_PHASES;

    assign ocp_sample[p] = lane.valid[L] && (lane.phase[L] == PHASE_IDX_W'(p))
                        && lane.tag[L].on && !lane.tag[L].blanked;
    assign ocp_over[p] = CMP_W'(lane_current[L]) >= ocp_limit;
    assign ocp_trip[p] = protect && ocp_sample[p] && ocp_over[p]
                      && (ocp_run[p] + 1'b1 >= {1'b0, debounce(
        cfg.active.ocp_deb
    )});

    always_ff @(posedge clk) begin
      if (!rst_n || !protect) begin
        ocp_run[p] <= '0;
      end else if (ocp_sample[p]) begin
        if (!ocp_over[p]) ocp_run[p] <= '0;
        else if (ocp_run[p] != '1) ocp_run[p] <= ocp_run[p] + 1'b1;
      end
    end
  end

  assign ocp_fault = |ocp_trip;

  always_comb begin
    ocp_first = '0;
    for (int p = NUM_PHASES - 1; p >= 0; p--) begin
      if (ocp_trip[p]) ocp_first = PHASE_IDX_W'(p);
    end
  end

  // -------------------------------------------------------------------------
  // End of the OVP discharge
  // -------------------------------------------------------------------------

  // Error samples are left out because one converted before the reference settled at zero
  // reads far below the output. The time bound keeps a sense that never reads NEG_LIMIT from
  // ringing the output down through the low sides.
  localparam int DISCHARGE_MAX = 512;
  localparam int DISCHARGE_W = $clog2(DISCHARGE_MAX);

  logic        [DISCHARGE_W-1:0] discharge_count;
  logic                          discharge_timeout;
  logic signed [      CMP_W-1:0] neg_limit;
  logic        [ NUM_PHASES-1:0] neg_hit;
  logic                          discharge_end;

  assign neg_limit = CMP_W'($signed(cfg.active.neg_limit));

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_neg
    localparam int L = p / LANE_PHASES;

    assign neg_hit[p] = lane.valid[L] && (lane.phase[L] == PHASE_IDX_W'(p))
                     && phases.mask[p] && CMP_W'(lane_current[L]) <= neg_limit;
  end

  assign discharge_timeout = discharge_count == DISCHARGE_W'(DISCHARGE_MAX - 1);
  assign discharge_end = discharge_timeout || (|neg_hit);

  // -------------------------------------------------------------------------
  // State machine
  // -------------------------------------------------------------------------

  logic [FAULT_KINDS-1:0] fault_now;
  logic                   any_fault;
  logic                   ramp_done;
  logic                   wait_done;
  logic                   start_ok;

  assign fault_now[FAULT_OVP] = ovp_fault;
  assign fault_now[FAULT_UVP] = uvp_fault;
  assign fault_now[FAULT_OCP] = ocp_fault;
  assign fault_now[FAULT_SAT] = protect && phases.sat_fault;
  assign any_fault = |fault_now;

  // Pre-bias ramps towards its own top. With PRE_TRACK it climbs past the target up to the OVP
  // level, so an output precharged above the target starts switching at its own level and soft
  // start brings it down along the ramp instead of the loop doing it in one step in run.
  logic [  VREF_W:0] prebias_sum;
  logic [VREF_W-1:0] prebias_top;
  logic [VREF_W-1:0] ramp_aim;
  logic              at_aim;

  assign prebias_sum = {1'b0, cfg.active.vref_target} + {{(VREF_W - PROT_TH_W - 1) {1'b0}},
                                                         cfg.active.ovp_th, 2'b00};
  assign prebias_top = !cfg.active.pre_track ? cfg.active.vref_target
                     : prebias_sum[VREF_W] ? '1 : prebias_sum[VREF_W-1:0];
  assign ramp_aim = (state_q == SEQ_PREBIAS) ? prebias_top : cfg.active.vref_target;
  assign at_aim = vref_q == ramp_aim;

  assign ramp_done = vref_q == cfg.active.vref_target;
  assign start_ok = (vref_q == prebias_top) || (loop.err_valid && !loop.err[VERR_W-1]);
  // The wait ends on a compare against the live HICCUP_TIME, so a commit that lowers it below
  // the clocks already waited ends the wait at once instead of leaving the count to wrap
  assign wait_done = wait_count >= {cfg.active.hiccup_time, 8'h00};

  always_comb begin
    state_next = state_q;
    if (!cfg.enable) begin
      state_next = SEQ_OFF;
    end else begin
      unique case (state_q)
        SEQ_OFF:        state_next = SEQ_PREBIAS;
        SEQ_PREBIAS:    if (start_ok) state_next = SEQ_SOFT_START;
        SEQ_SOFT_START, SEQ_RUN: begin
          if (any_fault)
            state_next = (retry_q < cfg.active.retry_max) ? SEQ_FAULT_WAIT : SEQ_LATCHED;
          else if (ramp_done) state_next = SEQ_RUN;
        end
        SEQ_FAULT_WAIT: if (wait_done) state_next = SEQ_PREBIAS;
        SEQ_LATCHED:    state_next = SEQ_LATCHED;
        default:        state_next = SEQ_OFF;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= SEQ_OFF;
      run_q     <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      state_q   <= state_next;
      run_q     <= (state_next == SEQ_SOFT_START) || (state_next == SEQ_RUN);
      restart_q <= (state_next == SEQ_PREBIAS) && (state_q != SEQ_PREBIAS);
    end
  end

  // Kill kind of the first fault in priority order, held until the restart. The brake uses
  // the OVP kind, so the low sides keep discharging the output while it is engaged.
  logic stopping;
  logic stopped;

  assign stopping = state_next == SEQ_FAULT_WAIT || state_next == SEQ_LATCHED;
  assign stopped  = state_q == SEQ_FAULT_WAIT || state_q == SEQ_LATCHED;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_q <= KILL_NONE;
    end else if (!stopping) begin
      // A discharge still running when the stop ends is cut at once, so no low side stays on
      // into PREBIAS or OFF until its phase parks
      if (stopped && kill_q == KILL_LS_TIME) begin
        kill_q <= KILL_LS_OFF;
      end else begin
        kill_q <= brake_d ? KILL_LS_TIME : KILL_NONE;
      end
    end else if (!stopped) begin
      kill_q <= fault_now[FAULT_OVP] ? KILL_LS_TIME : KILL_LS_OFF;
    end else if (kill_q == KILL_LS_TIME && discharge_end) begin
      kill_q <= KILL_LS_OFF;
    end
  end

  // Discharge time
  always_ff @(posedge clk) begin
    if (!rst_n || !stopped || kill_q != KILL_LS_TIME) begin
      discharge_count <= '0;
    end else begin
      discharge_count <= discharge_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state_next == SEQ_OFF) begin
      retry_q <= '0;
    end else if (state_next == SEQ_FAULT_WAIT && state_q != SEQ_FAULT_WAIT) begin
      retry_q <= retry_q + 1'b1;
    end
  end

  // Clocks of FAULT_WAIT, the present one included
  always_ff @(posedge clk) begin
    if (!rst_n || state_q != SEQ_FAULT_WAIT) wait_count <= WAIT_W'(1);
    else wait_count <= wait_count + 1'b1;
  end

  // Fault pulses are dropped when EN falls in the same clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q     <= '0;
      ocp_phase_q <= '0;
    end else begin
      fault_q <= cfg.enable ? fault_now : '0;
      if (cfg.enable && ocp_fault) ocp_phase_q <= ocp_first;
    end
  end

  // -------------------------------------------------------------------------
  // Reference ramp
  // -------------------------------------------------------------------------

  logic [STRETCH_W-1:0] interval;
  logic                 ramping;

  function automatic logic ramp_state(input seq_state_e state);
    return (state == SEQ_PREBIAS) || (state == SEQ_SOFT_START) || (state == SEQ_RUN);
  endfunction

  // Soft-start taper. The ramp's charging current stops at once when the
  // reference arrives, and at short periods the duty that holds an unloaded
  // rail is far below the one that carried that current, so the rail would
  // climb while the integrator catches up. We double the interval at 128, 64,
  // 32 and 16 codes from the target (with SS_TAPER) to let the current die away
  // in steps. The stretch is taken from the previous clock's reference to keep
  // the distance subtract off the step path.
  logic [ VREF_W-1:0] distance;
  logic [TAPER_W-1:0] taper_q;

  function automatic logic [TAPER_W-1:0] taper_of(input logic [VREF_W-1:0] codes);
    taper_of = '0;
    for (int k = 1; k <= TAPER_STEPS; k++) begin
      if (codes <= VREF_W'(TAPER_START >> (k - 1))) taper_of = TAPER_W'(k);
    end
  endfunction

  assign distance = (vref_q > cfg.active.vref_target) ? vref_q - cfg.active.vref_target
                                                     : cfg.active.vref_target - vref_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taper_q <= '0;
    end else begin
      taper_q <= cfg.active.ss_taper ? taper_of(distance) : '0;
    end
  end

  // The ramp holds at zero in the clock that enters pre-bias, so the first
  // step comes exactly one interval after the entry. The taper acts in soft
  // start only, because the gates are still off in pre-bias.
  always_comb begin
    unique case (state_q)
      SEQ_RUN:        interval = STRETCH_W'(cfg.active.dvfs_interval);
      SEQ_SOFT_START: interval = STRETCH_W'(cfg.active.ss_interval) << taper_q;
      default:        interval = STRETCH_W'(cfg.active.ss_interval);
    endcase
  end
  assign ramping = ramp_state(state_q) && ramp_state(state_next);

  always_ff @(posedge clk) begin
    if (!rst_n || !ramping) begin
      vref_q     <= '0;
      ramp_count <= '0;
    end else if (at_aim) begin
      ramp_count <= '0;
    end else if ({1'b0, ramp_count} + 1'b1 >= {1'b0, interval}) begin
      ramp_count <= '0;
      if (vref_q < ramp_aim) vref_q <= vref_q + 1'b1;
      else vref_q <= vref_q - 1'b1;
    end else begin
      ramp_count <= ramp_count + 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Power good
  // -------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || !in_run || state_next != SEQ_RUN) begin
      pg_run  <= '0;
      pgood_q <= 1'b0;
    end else if (loop.err_valid) begin
      if (!pg_inside) begin
        pg_run  <= '0;
        pgood_q <= 1'b0;
      end else begin
        if (pg_run != '1) pg_run <= pg_run + 1'b1;
        if ({1'b0, pg_run} + 1'b1 >= {1'b0, cfg.active.pg_deb}) pgood_q <= 1'b1;
      end
    end
  end

  // Outputs
  assign vref_code        = vref_q;
  assign pgood            = pgood_q;
  assign seq.state        = state_q;
  assign seq.run          = run_q;
  assign seq.kill         = kill_q;
  assign seq.vref         = vref_q;
  assign seq.restart      = restart_q;
  assign stat.fault       = fault_q;
  assign stat.ocp_phase   = ocp_phase_q;
  assign stat.pgood       = pgood_q;
  assign stat.retry_count = retry_q;
  assign stat.brake       = brake_q;

endmodule
