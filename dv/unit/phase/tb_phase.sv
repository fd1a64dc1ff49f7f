// fg_phase unit testbench: one environment per build, picked with +PHASES=N
module tb_phase;

  int phases_sel;
  logic [4:0] pick;

  initial begin
    if (!$value$plusargs("PHASES=%d", phases_sel)) phases_sel = 6;
    pick = '0;
    case (phases_sel)
      1: pick[0] = 1'b1;
      2: pick[1] = 1'b1;
      5: pick[2] = 1'b1;
      8: pick[3] = 1'b1;
      6: pick[4] = 1'b1;
      default: begin
        $display("FAIL tb_phase: no build with %0d phases", phases_sel);
        $fatal(1);
      end
    endcase
  end

  tb_phase_env #(
      .NUM_PHASES  (1),
      .SAMPLE_WIDTH(8)
  ) env_1 (
      .enable(pick[0])
  );
  tb_phase_env #(
      .NUM_PHASES  (2),
      .SAMPLE_WIDTH(10)
  ) env_2 (
      .enable(pick[1])
  );
  tb_phase_env #(
      .NUM_PHASES  (5),
      .SAMPLE_WIDTH(12)
  ) env_5 (
      .enable(pick[2])
  );
  tb_phase_env #(
      .NUM_PHASES  (8),
      .SAMPLE_WIDTH(12)
  ) env_8 (
      .enable(pick[3])
  );
  tb_phase_env #(
      .NUM_PHASES  (6),
      .SAMPLE_WIDTH(10)
  ) env_6 (
      .enable(pick[4])
  );

endmodule
