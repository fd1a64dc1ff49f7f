// Strobe and lane invariants of fg_sense
module fg_sense_checker
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6,
    parameter int NUM_LANES  = num_lanes(NUM_PHASES)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [NUM_PHASES-1:0]                  isense_strobe,
    input logic [NUM_PHASES-1:0]                  isense_valid,
    input logic [ NUM_LANES-1:0]                  lane_valid,
    input logic [ NUM_LANES-1:0]                  lane_drop,
    input logic [ NUM_LANES-1:0][PHASE_IDX_W-1:0] lane_phase,
    input logic [NUM_PHASES-1:0]                  sample_drop,
    input logic [NUM_PHASES-1:0]                  sample_err
);

  // Failures seen, for the testbench's verdict
  int unsigned failures;

  initial failures = 0;

  // Strobes are low in reset and in the first clock after it
  strobe_reset_low :
  assert property (@(posedge clk) !rst_n |=> isense_strobe == '0)
  else begin
    failures++;
    $error("fg_sense_checker: %m");
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    valid_drop_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) !(lane_valid[l] && lane_drop[l]))
    else begin
      failures++;
      $error("fg_sense_checker: %m");
    end

    lane_own_phases :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lane_valid[l] || lane_drop[l])
        |-> (32'(lane_phase[l]) / LANE_PHASES == l && 32'(lane_phase[l]) < NUM_PHASES))
    else begin
      failures++;
      $error("fg_sense_checker: %m");
    end
  end

  // Antecedents that span clocks name rst_n, because disable iff looks at its current value
  // and misses an attempt that starts in the last clock of a reset.
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    localparam int L = p / LANE_PHASES;
    localparam logic [PHASE_IDX_W-1:0] P = PHASE_IDX_W'(unsigned'(p));

    logic on_lane;
    logic marker;

    assign on_lane = lane_valid[L] && lane_phase[L] == P;
    assign marker  = lane_drop[L] && lane_phase[L] == P;

    strobe_one_per_four :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && isense_strobe[p] |=> !isense_strobe[p] [* 3])
    else begin
      failures++;
      $error("fg_sense_checker: %m");
    end

    // Every valid is either on the lane or counted as an error, three clocks later
    valid_accounted :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && isense_valid[p] |-> ##3 (sample_err[p] ^ on_lane))
    else begin
      failures++;
      $error("fg_sense_checker: %m");
    end

    lane_latency :
    assert property (@(posedge clk) disable iff (!rst_n) on_lane |-> $past(isense_valid[p], 3))
    else begin
      failures++;
      $error("fg_sense_checker: %m");
    end

    marker_without_valid :
    assert property (@(posedge clk) disable iff (!rst_n) marker |-> !$past(isense_valid[p], 3))
    else begin
      failures++;
      $error("fg_sense_checker: %m");
    end

    drop_pulse_with_marker :
    assert property (@(posedge clk) disable iff (!rst_n) sample_drop[p] == marker)
    else begin
      failures++;
      $error("fg_sense_checker: %m");
    end

    error_after_valid :
    assert property (@(posedge clk) disable iff (!rst_n) sample_err[p] |-> $past(
        isense_valid[p], 3
    ))
    else begin
      failures++;
      $error("fg_sense_checker: %m");
    end

    lane_one_per_four :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && (on_lane || marker) |=> !(on_lane || marker) [* 3])
    else begin
      failures++;
      $error("fg_sense_checker: %m");
    end
  end

  // Cover points
  c_sample_drop :
  cover property (@(posedge clk) disable iff (!rst_n) sample_drop != '0);

  c_sample_error :
  cover property (@(posedge clk) disable iff (!rst_n) sample_err != '0);

  c_lanes_together :
  cover property (@(posedge clk) disable iff (!rst_n) lane_valid == '1 && NUM_LANES > 1);

endmodule

bind fg_sense fg_sense_checker #(
    .NUM_PHASES(NUM_PHASES)
) u_fg_sense_checker (
    .clk(clk),
    .rst_n(rst_n),
    .isense_strobe(isense_strobe),
    .isense_valid(isense_valid),
    .lane_valid(lane_valid_q),
    .lane_drop(lane_drop_q),
    .lane_phase(lane_phase_q),
    .sample_drop(drop_q),
    .sample_err(err_q)
);
