// Register block and PWM at two phases, joined by the active set and the wrap
module fg_shadow_formal
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 2
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [             2:0] pprot,

    // Other units, all free
    input logic  [             DUTY_W-1:0] duty,
    input logic                            ready,
    input logic                            nl_active,
    input logic  [         NUM_PHASES-1:0] mask,
    input logic  [NUM_PHASES*PERIOD_W-1:0] offsets,
    input logic  [  NUM_PHASES*TRIM_W-1:0] trims,
    input logic  [         NUM_PHASES-1:0] shed,
    input logic  [         NUM_PHASES-1:0] req,
    input logic  [   NUM_PHASES*CYC_W-1:0] req_cycs,
    input logic                            run,
    input kill_e                           kill,
    input logic  [         NUM_PHASES-1:0] sample_drop,
    input logic  [         NUM_PHASES-1:0] sample_err,
    input logic  [         NUM_PHASES-1:0] shed_event,
    input logic                            verr_early,
    input logic  [        FAULT_KINDS-1:0] fault,
    input logic                            pgood_in,

    output logic [NUM_PHASES-1:0] hs_on,
    output logic [NUM_PHASES-1:0] ls_on,
    output logic                  irq
);

  fg_cfg_if #(.NUM_PHASES(NUM_PHASES)) cfg_bus ();
  fg_stat_if #(.NUM_PHASES(NUM_PHASES)) stat_bus ();
  fg_pwm_if #(.NUM_PHASES(NUM_PHASES)) pwm_bus ();
  fg_trunc_if #(.NUM_PHASES(NUM_PHASES)) trunc_bus ();
  fg_loop_if loop_bus ();
  fg_phase_if #(.NUM_PHASES(NUM_PHASES)) phase_bus ();
  fg_seq_if seq_bus ();

  // Free inputs onto the buses
  assign loop_bus.duty = duty;
  assign loop_bus.ready = ready;
  assign loop_bus.nl_active = nl_active;
  assign phase_bus.mask = mask;
  assign phase_bus.shed = shed;
  assign trunc_bus.req = req;
  assign seq_bus.run = run;
  assign seq_bus.kill = kill;
  assign seq_bus.state = SEQ_OFF;
  assign stat_bus.sample_drop = sample_drop;
  assign stat_bus.sample_err = sample_err;
  assign stat_bus.shed_event = shed_event;
  assign stat_bus.verr_early = verr_early;
  assign stat_bus.fault = fault;
  assign stat_bus.ocp_phase = '0;
  assign stat_bus.pgood = pgood_in;
  assign stat_bus.retry_count = '0;
  assign stat_bus.vin_seen = 1'b0;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_flat
    assign phase_bus.offset[p] = offsets[p*PERIOD_W+:PERIOD_W];
    assign phase_bus.trim[p] = trims[p*TRIM_W+:TRIM_W];
    assign trunc_bus.req_cyc[p] = req_cycs[p*CYC_W+:CYC_W];
    assign trunc_bus.knee[p] = '0;
    assign stat_bus.base_corr[p] = '0;
    assign stat_bus.avg[p] = '0;
  end

  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

  fg_regs #(
      .NUM_PHASES(NUM_PHASES)
  ) u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg_bus.source),
      .stat   (stat_bus.regs),
      .pwm    (pwm_bus.sink),
      .trunc  (trunc_bus.sink),
      .loop   (loop_bus.sink),
      .phases (phase_bus.sink),
      .seq    (seq_bus.sink)
  );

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

  // Reset in the first clock
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

`ifdef FG_COVER
  // The cover task lets the bus act only in the opening clocks and holds the other units
  // idle. A commit there still activates at the first wrap, 450 clocks on, and the
  // solver has nothing left to choose over that stretch.
  localparam int OPENING_CLOCKS = 16;
  logic [$clog2(OPENING_CLOCKS+1)-1:0] opening = '0;

  always_ff @(posedge clk) begin
    if (opening != OPENING_CLOCKS) opening <= opening + 1'b1;
  end

  always_comb begin
    if (initialized) assume (rst_n);
    if (opening == OPENING_CLOCKS) assume (!psel);
    assume (duty == '0 && !ready && !nl_active && mask == '0 && offsets == '0);
    assume (trims == '0 && shed == '0 && req == '0 && req_cycs == '0 && !run);
    assume (kill == KILL_NONE && sample_drop == '0 && sample_err == '0);
    assume (shed_event == '0 && !verr_early && fault == '0 && !pgood_in);
  end
`endif

  // (4) every frame is exactly the active PERIOD, so a set activated on a
  // wrap edge is first used with the master counter at zero
  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      assert (pwm_bus.master < cfg_bus.active.period);
      assert (pwm_bus.wrap == (pwm_bus.master == cfg_bus.active.period - 1'b1));
    end
  end

endmodule
