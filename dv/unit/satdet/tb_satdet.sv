// Unit bench of the saturation detector; +BUILD selects the build that runs
module tb_satdet;

  logic  clk = 1'b0;
  string build_name;

  always #5 clk = ~clk;

  initial begin
    if ($value$plusargs("BUILD=%s", build_name)) begin
      if (build_name != "b0" && build_name != "b1" && build_name != "b2" && build_name != "b3"
          && build_name != "b4") begin
        $display("FAIL unknown build %s", build_name);
        $fatal(1);
      end
    end
  end

  // Default build, one lane of one phase, two full lanes, a partial lane, the small corner
  tb_satdet_env #(
      .NUM_PHASES(6),
      .SAMPLE_WIDTH(10),
      .WINDOW(6),
      .NAME("b0")
  ) u_b0 (
      .clk_free(clk)
  );

  tb_satdet_env #(
      .NUM_PHASES(1),
      .SAMPLE_WIDTH(10),
      .WINDOW(4),
      .NAME("b1")
  ) u_b1 (
      .clk_free(clk)
  );

  tb_satdet_env #(
      .NUM_PHASES(8),
      .SAMPLE_WIDTH(12),
      .WINDOW(8),
      .NAME("b2")
  ) u_b2 (
      .clk_free(clk)
  );

  tb_satdet_env #(
      .NUM_PHASES(5),
      .SAMPLE_WIDTH(8),
      .WINDOW(6),
      .NAME("b3")
  ) u_b3 (
      .clk_free(clk)
  );

  tb_satdet_env #(
      .NUM_PHASES(2),
      .SAMPLE_WIDTH(8),
      .WINDOW(4),
      .NAME("b4")
  ) u_b4 (
      .clk_free(clk)
  );

endmodule
