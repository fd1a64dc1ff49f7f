// Sequencer invariants, bound into fg_seq
module fg_seq_checker
  import fg_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input seq_state_e                state,
    input logic                      run,
    input kill_e                     kill,
    input logic       [  VREF_W-1:0] vref,
    input logic                      pgood,
    input logic                      restart,
    input logic                      brake,
    input logic                      enable,
    input logic       [HICCUP_W-1:0] hiccup_time
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic stopped;

  assign stopped = (state == SEQ_OFF) || (state == SEQ_FAULT_WAIT) || (state == SEQ_LATCHED);

  a_kill_in_fault :
  assert property ((state == SEQ_FAULT_WAIT || state == SEQ_LATCHED) |-> kill != KILL_NONE)
  else $error("no kill in state %0d", state);

  a_run_state :
  assert property (run == (state == SEQ_SOFT_START || state == SEQ_RUN))
  else $error("run %0d in state %0d", run, state);

  // Only the brake kills while running, and only in run with the timed low side
  a_run_kill_brake :
  assert property (run && kill != KILL_NONE |-> brake && state == SEQ_RUN && kill == KILL_LS_TIME)
  else $error("kill %0d in state %0d without the brake", kill, state);

  a_brake_run :
  assert property (brake |-> state == SEQ_RUN && kill == KILL_LS_TIME)
  else $error("brake in state %0d with kill %0d", state, kill);

  // An ended OVP discharge stays ended until the state leaves the fault
  logic faulted;

  assign faulted = (state == SEQ_FAULT_WAIT) || (state == SEQ_LATCHED);

  // A discharge still running at the end of the stop is cut in the first clock after it
  a_idle_no_kill :
  assert property (state == SEQ_OFF || state == SEQ_PREBIAS |-> kill == KILL_NONE || ($past(
      rst_n
  ) && $past(
      faulted
  ) && $past(
      kill
  ) == KILL_LS_TIME && kill == KILL_LS_OFF))
  else $error("kill %0d in state %0d", kill, state);

  a_stop_end_cut :
  assert property ($past(
      rst_n
  ) && !faulted && $past(
      faulted
  ) && $past(
      kill
  ) == KILL_LS_TIME |-> kill == KILL_LS_OFF)
  else $error("discharge runs on into state %0d", state);

  // Discharge time bound
  localparam int DISCHARGE_MAX = 512;

  int unsigned discharge_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n || !faulted || kill != KILL_LS_TIME) begin
      discharge_clocks <= 0;
    end else begin
      discharge_clocks <= discharge_clocks + 1;
    end
  end

  a_discharge_bound :
  assert property (faulted && kill == KILL_LS_TIME |-> discharge_clocks < DISCHARGE_MAX)
  else $error("discharge longer than %0d clocks", DISCHARGE_MAX);

  a_discharge_ended :
  assert property ($past(
      rst_n
  ) && faulted && $past(
      faulted
  ) && $past(
      kill
  ) == KILL_LS_OFF |-> kill == KILL_LS_OFF)
  else $error("discharge resumed in state %0d", state);

  // Hiccup wait against the HICCUP_TIME of each clock
  int unsigned waited;
  int unsigned wait_limit;

  assign wait_limit = 256 * hiccup_time;

  always_ff @(posedge clk) begin
    if (!rst_n || state != SEQ_FAULT_WAIT) begin
      waited <= 1;
    end else begin
      waited <= waited + 1;
    end
  end

  a_hiccup_end :
  assert property (state == SEQ_FAULT_WAIT && waited >= wait_limit |=> state != SEQ_FAULT_WAIT)
  else $error("fault wait past %0d clocks", $past(wait_limit));

  a_hiccup_hold :
  assert property (state == SEQ_FAULT_WAIT && waited < wait_limit && enable
                   |=> state == SEQ_FAULT_WAIT)
  else $error("fault wait ended after %0d of %0d clocks", $past(waited), $past(wait_limit));

  a_vref_zero :
  assert property (stopped |-> vref == '0)
  else $error("reference %0d while stopped", vref);

  // One code per clock at most, except the drop to zero on a stop
  a_vref_step :
  assert property ($past(
      rst_n
  ) && $changed(
      vref
  ) && !stopped |-> (vref == $past(
      vref
  ) + 1'b1) || (vref == $past(
      vref
  ) - 1'b1))
  else $error("reference jumped from %0d to %0d", $past(vref), vref);

  a_pgood_run :
  assert property (pgood |-> state == SEQ_RUN)
  else $error("pgood outside run");

  a_restart :
  assert property (restart |-> state == SEQ_PREBIAS && $past(state) != SEQ_PREBIAS)
  else $error("restart without a pre-bias entry");

  // Cover points
  c_prebias_to_soft_start :
  cover property ($past(rst_n) && $past(state) == SEQ_PREBIAS && state == SEQ_SOFT_START);

  c_soft_start_to_run :
  cover property ($past(rst_n) && $past(state) == SEQ_SOFT_START && state == SEQ_RUN);

  c_kill_timed_low :
  cover property (kill == KILL_LS_TIME);

  c_kill_low_off :
  cover property (kill == KILL_LS_OFF);

  c_discharge_end :
  cover property ($past(
      rst_n
  ) && faulted && $past(
      faulted
  ) && $past(
      kill
  ) == KILL_LS_TIME && kill == KILL_LS_OFF);

  c_brake_release :
  cover property ($past(rst_n) && $fell(brake) && state == SEQ_RUN);

  c_hiccup_restart :
  cover property (restart);

  c_latched :
  cover property ($past(rst_n) && $past(state) != SEQ_LATCHED && state == SEQ_LATCHED);

  c_pgood :
  cover property ($past(rst_n) && $rose(pgood));

  c_vref_down_in_run :
  cover property ($past(
      rst_n
  ) && state == SEQ_RUN && $past(
      state
  ) == SEQ_RUN && vref < $past(
      vref
  ));

endmodule

bind fg_seq fg_seq_checker u_fg_seq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_q),
    .run(run_q),
    .kill(kill_q),
    .vref(vref_q),
    .pgood(pgood_q),
    .restart(restart_q),
    .brake(brake_q),
    .enable(cfg.enable),
    .hiccup_time(cfg.active.hiccup_time)
);
