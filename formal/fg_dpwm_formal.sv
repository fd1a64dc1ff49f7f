// Two phases with every input free
module fg_dpwm_formal
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 2
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  cfg_t                            active,
    input  logic  [             DUTY_W-1:0] duty,
    input  logic  [         NUM_PHASES-1:0] mask,
    input  logic  [NUM_PHASES*PERIOD_W-1:0] offsets,
    input  logic  [  NUM_PHASES*TRIM_W-1:0] trims,
    input  logic  [         NUM_PHASES-1:0] req,
    input  logic  [   NUM_PHASES*CYC_W-1:0] req_cycs,
    input  logic                            run,
    input  logic                            soft_start,
    input  logic                            ready,
    input  kill_e                           kill,
    output logic  [         NUM_PHASES-1:0] hs_on,
    output logic  [         NUM_PHASES-1:0] ls_on
);

  fg_cfg_if #(.NUM_PHASES(NUM_PHASES)) cfg_bus ();
  fg_loop_if loop_bus ();
  fg_phase_if #(.NUM_PHASES(NUM_PHASES)) phase_bus ();
  fg_trunc_if #(.NUM_PHASES(NUM_PHASES)) trunc_bus ();
  fg_seq_if seq_bus ();
  fg_pwm_if #(.NUM_PHASES(NUM_PHASES)) pwm_bus ();
  fg_stat_if #(.NUM_PHASES(NUM_PHASES)) stat_bus ();

  assign cfg_bus.active = active;
  assign loop_bus.duty = duty;
  assign loop_bus.ready = ready;
  assign phase_bus.mask = mask;
  assign trunc_bus.req = req;
  assign seq_bus.run = run;
  assign seq_bus.kill = kill;
  assign seq_bus.state = soft_start ? SEQ_SOFT_START : SEQ_RUN;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_flat
    assign phase_bus.offset[p] = offsets[p*PERIOD_W+:PERIOD_W];
    assign phase_bus.trim[p] = trims[p*TRIM_W+:TRIM_W];
    assign trunc_bus.req_cyc[p] = req_cycs[p*CYC_W+:CYC_W];
  end

  fg_dpwm #(
      .NUM_PHASES(NUM_PHASES)
  ) u_dpwm (
      .clk   (clk),
      .rst_n (rst_n),
      .hs_on (hs_on),
      .ls_on (ls_on),
      .cfg   (cfg_bus.sink),
      .loop  (loop_bus.sink),
      .phases(phase_bus.sink),
      .trunc (trunc_bus.sink),
      .seq   (seq_bus.sink),
      .pwm   (pwm_bus.source),
      .stat  (stat_bus.dpwm)
  );

endmodule
