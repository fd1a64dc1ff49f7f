// Unit testbench of fg_sense; +BUILD picks the build that runs
module tb_sense #(
    parameter int NUM_PHASES   = 6,
    parameter int SAMPLE_WIDTH = 10
);

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Build 0 follows the top parameters; the others cover the phase counts and widths
  tb_sense_bench #(
      .BUILD_ID(0),
      .NUM_PHASES(NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_build0 (
      .clk(clk)
  );

  tb_sense_bench #(
      .BUILD_ID(1),
      .NUM_PHASES(1),
      .SAMPLE_WIDTH(8)
  ) u_build1 (
      .clk(clk)
  );

  tb_sense_bench #(
      .BUILD_ID(2),
      .NUM_PHASES(5),
      .SAMPLE_WIDTH(12)
  ) u_build2 (
      .clk(clk)
  );

  tb_sense_bench #(
      .BUILD_ID(3),
      .NUM_PHASES(8),
      .SAMPLE_WIDTH(8)
  ) u_build3 (
      .clk(clk)
  );

  tb_sense_bench #(
      .BUILD_ID(4),
      .NUM_PHASES(8),
      .SAMPLE_WIDTH(12)
  ) u_build4 (
      .clk(clk)
  );

  tb_sense_bench #(
      .BUILD_ID(5),
      .NUM_PHASES(4),
      .SAMPLE_WIDTH(10)
  ) u_build5 (
      .clk(clk)
  );

endmodule
