// Forging-VRC top: seven units joined by interfaces, flat ports only
module fg_top
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6,
    parameter int SAMPLE_WIDTH = 10,
    parameter int WINDOW = 6
) (
    input  logic                               clk,
    input  logic                               rst_n,

    // APB4
    input  logic [APB_ADDR_W-1:0]              paddr,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic [APB_DATA_W-1:0]              pwdata,
    input  logic [APB_DATA_W/8-1:0]            pstrb,
    input  logic [2:0]                         pprot,
    output logic                               pready,
    output logic [APB_DATA_W-1:0]              prdata,
    output logic                               pslverr,

    // Current ADCs, phase p at bits [p*SAMPLE_WIDTH +: SAMPLE_WIDTH]
    output logic [NUM_PHASES-1:0]              isense_strobe,
    input  logic [NUM_PHASES-1:0]              isense_valid,
    input  logic [NUM_PHASES*SAMPLE_WIDTH-1:0] isense_code,

    // Error ADC, Vref minus Vout
    input  logic                               verr_valid,
    input  logic [VERR_W-1:0]                  verr_code,

    // Vin telemetry
    input  logic                               vin_valid,
    input  logic [VIN_W-1:0]                   vin_code,

    // Reference DAC
    output logic [VREF_W-1:0]                  vref_code,

    // Gate enables
    output logic [NUM_PHASES-1:0]              hs_on,
    output logic [NUM_PHASES-1:0]              ls_on,

    // Status
    output logic                               irq,
    output logic                               pgood
);

  localparam int NUM_LANES = num_lanes(NUM_PHASES);
  localparam int CUR_W = SAMPLE_WIDTH + 2;

  // Unit connections
  fg_cfg_if #(.NUM_PHASES(NUM_PHASES)) cfg_bus ();
  fg_stat_if #(.NUM_PHASES(NUM_PHASES)) stat_bus ();
  fg_lane_if #(
      .NUM_LANES(NUM_LANES),
      .CUR_W(CUR_W)
  ) lane_bus ();
  fg_pwm_if #(.NUM_PHASES(NUM_PHASES)) pwm_bus ();
  fg_trunc_if #(.NUM_PHASES(NUM_PHASES)) trunc_bus ();
  fg_loop_if loop_bus ();
  fg_phase_if #(.NUM_PHASES(NUM_PHASES)) phase_bus ();
  fg_seq_if seq_bus ();

  fg_regs #(
      .NUM_PHASES(NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .WINDOW(WINDOW)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg_bus.source),
      .stat(stat_bus.regs),
      .pwm(pwm_bus.sink),
      .trunc(trunc_bus.sink),
      .loop(loop_bus.sink),
      .phases(phase_bus.sink),
      .seq(seq_bus.sink)
  );

  fg_sense #(
      .NUM_PHASES(NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_sense (
      .clk(clk),
      .rst_n(rst_n),
      .isense_strobe(isense_strobe),
      .isense_valid(isense_valid),
      .isense_code(isense_code),
      .cfg(cfg_bus.sink),
      .pwm(pwm_bus.sink),
      .lane(lane_bus.source),
      .stat(stat_bus.sense)
  );

  fg_satdet #(
      .NUM_PHASES(NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .WINDOW(WINDOW)
  ) u_satdet (
      .clk(clk),
      .rst_n(rst_n),
      .vin_valid(vin_valid),
      .vin_code(vin_code),
      .verr_valid(verr_valid),
      .verr_code(verr_code),
      .cfg(cfg_bus.sink),
      .lane(lane_bus.sink),
      .pwm(pwm_bus.sink),
      .seq(seq_bus.sink),
      .trunc(trunc_bus.source),
      .stat(stat_bus.satdet)
  );

  fg_vloop #(
      .NUM_PHASES(NUM_PHASES)
  ) u_vloop (
      .clk(clk),
      .rst_n(rst_n),
      .verr_valid(verr_valid),
      .verr_code(verr_code),
      .vin_valid(vin_valid),
      .vin_code(vin_code),
      .cfg(cfg_bus.sink),
      .pwm(pwm_bus.sink),
      .phases(phase_bus.sink),
      .seq(seq_bus.sink),
      .loop(loop_bus.source),
      .stat(stat_bus.vloop)
  );

  fg_phase #(
      .NUM_PHASES(NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .vin_valid(vin_valid),
      .vin_index(vin_code[VIN_W-1-:VIN_INDEX_W]),
      .cfg(cfg_bus.sink),
      .lane(lane_bus.sink),
      .pwm(pwm_bus.sink),
      .loop(loop_bus.sink),
      .seq(seq_bus.sink),
      .phases(phase_bus.source),
      .stat(stat_bus.phase)
  );

  fg_dpwm #(
      .NUM_PHASES(NUM_PHASES)
  ) u_dpwm (
      .clk(clk),
      .rst_n(rst_n),
      .hs_on(hs_on),
      .ls_on(ls_on),
      .cfg(cfg_bus.sink),
      .loop(loop_bus.sink),
      .phases(phase_bus.sink),
      .trunc(trunc_bus.sink),
      .seq(seq_bus.sink),
      .pwm(pwm_bus.source),
      .stat(stat_bus.dpwm)
  );

  fg_seq #(
      .NUM_PHASES(NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .vref_code(vref_code),
      .pgood(pgood),
      .cfg(cfg_bus.sink),
      .loop(loop_bus.sink),
      .lane(lane_bus.sink),
      .phases(phase_bus.sink),
      .seq(seq_bus.source),
      .stat(stat_bus.seq)
  );

endmodule
