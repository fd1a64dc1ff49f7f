// Events and read-back values from the units to fg_regs
interface fg_stat_if #(
    parameter int NUM_PHASES = 6
);
  import fg_pkg::*;

  // fg_sense
  logic [NUM_PHASES-1:0]       sample_drop;
  logic [NUM_PHASES-1:0]       sample_err;

  // fg_satdet
  logic signed [BASE_W-1:0]    base_corr [NUM_PHASES];
  logic                        vin_seen;

  // fg_dpwm
  logic [NUM_PHASES-1:0]       stale;
  logic [NUM_PHASES-1:0]       defer;
  logic [NUM_PHASES-1:0]       start_drop;
  logic [NUM_PHASES-1:0]       late;
  logic [NUM_PHASES-1:0]       trunc;

  // fg_vloop
  logic                        verr_early;

  // fg_phase
  logic [NUM_PHASES-1:0]       shed_event;
  logic signed [CUR_MAX_W-1:0] avg       [NUM_PHASES];

  // fg_seq: one-clock fault pulses, bit order of fault_e
  logic [FAULT_KINDS-1:0]      fault;
  logic [PHASE_IDX_W-1:0]      ocp_phase;
  logic                        pgood;
  logic [RETRY_W-1:0]          retry_count;
  logic                        brake;

  modport regs(
      input sample_drop,
      input sample_err,
      input base_corr,
      input vin_seen,
      input stale,
      input defer,
      input start_drop,
      input late,
      input trunc,
      input verr_early,
      input shed_event,
      input avg,
      input fault,
      input ocp_phase,
      input pgood,
      input retry_count,
      input brake
  );

  modport sense(output sample_drop, output sample_err);
  modport satdet(output base_corr, output vin_seen);
  modport dpwm(output stale, output defer, output start_drop, output late, output trunc);
  modport vloop(output verr_early);
  modport phase(output shed_event, output avg);
  modport seq(output fault, output ocp_phase, output pgood, output retry_count, output brake);
endinterface
