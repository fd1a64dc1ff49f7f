// Assertions on one phase's pre-check
module fg_satdet_phase_checker
  import fg_pkg::*;
#(
    parameter int MODE_W = 9
) (
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input logic [  DT_W-1:0] dt_lh,
    input logic              slope,
    input logic [MODE_W-1:0] slope_min,
    input logic              precheck
);

  localparam int COUNT_W = 12;
  localparam logic [COUNT_W-1:0] COUNT_TOP = '1;

  logic [COUNT_W-1:0] since_start;
  logic [  DT_W-1:0] dt_lh_q;
  logic signed [COUNT_W+1:0] left_on;

  // Clocks since the start and the cycle's DT_LH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_start <= COUNT_TOP;
      dt_lh_q <= '0;
    end else if (start) begin
      since_start <= '0;
      dt_lh_q <= dt_lh;
    end else if (since_start != COUNT_TOP) begin
      since_start <= since_start + 1'b1;
    end
  end

  // A request from this clock is raised in the next and leaves
  // since_start + 1 - DT_LH clocks of hs_on
  assign left_on = $signed({2'b00, since_start}) + 1 - $signed({{(COUNT_W + 2 - DT_W) {1'b0}}, dt_lh_q});

  assert property (@(posedge clk) disable iff (!rst_n)
      precheck && slope && since_start != COUNT_TOP |-> left_on < $signed({{(COUNT_W + 2 - MODE_W) {1'b0}}, slope_min}))
  else $error("slope-mode pre-check left %0d clocks, slope mode from %0d", left_on, slope_min);

endmodule

bind fg_satdet_phase fg_satdet_phase_checker #(
    .MODE_W(MODE_W)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .dt_lh    (active.dt_lh),
    .slope    (newest_q.slope),
    .slope_min(slope_min_q),
    .precheck (precheck)
);
