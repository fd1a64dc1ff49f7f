// Gate-level stand-in for fg_top: the synthesized netlist under the RTL's name
module fg_top
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6,
    parameter int SAMPLE_WIDTH = 10,
    parameter int WINDOW = 6
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [             APB_ADDR_W-1:0] paddr,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic [             APB_DATA_W-1:0] pwdata,
    input  logic [           APB_DATA_W/8-1:0] pstrb,
    input  logic [                        2:0] pprot,
    output logic                               pready,
    output logic [             APB_DATA_W-1:0] prdata,
    output logic                               pslverr,
    output logic [             NUM_PHASES-1:0] isense_strobe,
    input  logic [             NUM_PHASES-1:0] isense_valid,
    input  logic [NUM_PHASES*SAMPLE_WIDTH-1:0] isense_code,
    input  logic                               verr_valid,
    input  logic [                 VERR_W-1:0] verr_code,
    input  logic                               vin_valid,
    input  logic [                  VIN_W-1:0] vin_code,
    output logic [                 VREF_W-1:0] vref_code,
    output logic [             NUM_PHASES-1:0] hs_on,
    output logic [             NUM_PHASES-1:0] ls_on,
    output logic                               irq,
    output logic                               pgood
);

  // The netlist carries no parameters, so the testbench must ask for the build it was made for
  initial begin
    if (NUM_PHASES != `FG_GATES_PHASES || SAMPLE_WIDTH != `FG_GATES_SAMPLE_WIDTH ||
        WINDOW != `FG_GATES_WINDOW)
      $fatal(
          1,
          "netlist build p%0d s%0d w%0d, testbench asks for p%0d s%0d w%0d",
          `FG_GATES_PHASES,
          `FG_GATES_SAMPLE_WIDTH,
          `FG_GATES_WINDOW,
          NUM_PHASES,
          SAMPLE_WIDTH,
          WINDOW
      );
  end

  // Every control output must be known from the first clock after the first reset edge,
  // although no register of the netlist starts known
  logic reset_seen = 1'b0;
  int   reset_clocks = 0;
  int   unknown_clocks = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen   <= 1'b1;
      reset_clocks <= reset_clocks + 1;
    end
  end

  always @(negedge clk) begin
    if (reset_seen && $isunknown(
            {hs_on, ls_on, isense_strobe, vref_code, irq, pgood, pready}
        )) begin
      unknown_clocks++;
      if (unknown_clocks <= 5)
        $error(
            "control output unknown after reset: hs_on %b ls_on %b isense_strobe %b vref_code %h irq %b pgood %b pready %b",
            hs_on,
            ls_on,
            isense_strobe,
            vref_code,
            irq,
            pgood,
            pready
        );
    end
  end

  final begin
    if (!reset_seen) $error("the netlist never saw a reset");
    else
      $display(
          "gate level: %0d reset clocks, control outputs unknown in %0d clocks after the first",
          reset_clocks,
          unknown_clocks
      );
  end

  fg_top_gates u_gates (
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
      .isense_strobe(isense_strobe),
      .isense_valid(isense_valid),
      .isense_code(isense_code),
      .verr_valid(verr_valid),
      .verr_code(verr_code),
      .vin_valid(vin_valid),
      .vin_code(vin_code),
      .vref_code(vref_code),
      .hs_on(hs_on),
      .ls_on(ls_on),
      .irq(irq),
      .pgood(pgood)
  );

endmodule
