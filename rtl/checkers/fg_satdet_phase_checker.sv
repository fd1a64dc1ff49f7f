// Assertions on one phase's pre-check and learned knee
module fg_satdet_phase_checker
  import fg_pkg::*;
#(
    parameter int MODE_W = 9
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        start,
    input logic        [     DT_W-1:0] dt_lh,
    input logic                        slope,
    input logic        [   MODE_W-1:0] slope_min,
    input logic                        precheck,
    input logic signed [CUR_MAX_W-1:0] knee,
    input logic signed [CUR_MAX_W-1:0] knee_floor,
    input logic signed [CUR_MAX_W-1:0] knee_ceiling
);

  localparam int COUNT_W = 12;
  localparam logic [COUNT_W-1:0] COUNT_TOP = '1;

  logic [COUNT_W-1:0] since_start;
  logic [DT_W-1:0] dt_lh_q;
  logic signed [COUNT_W+1:0] clocks;
  logic signed [COUNT_W+1:0] dead;
  logic signed [COUNT_W+1:0] shortest;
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
  assign clocks = (COUNT_W + 2)'(since_start);
  assign dead = (COUNT_W + 2)'(dt_lh_q);
  assign shortest = (COUNT_W + 2)'(slope_min);
  assign left_on = clocks + 1 - dead;

  assert property (@(posedge clk) disable iff (!rst_n)
      precheck && slope && since_start != COUNT_TOP |-> left_on < shortest)
  else $error("slope-mode pre-check left %0d clocks, slope mode from %0d", left_on, slope_min);

  // Learning keeps the knee between its floor and the loaded value
  assert property (@(posedge clk) disable iff (!rst_n)
      knee_floor <= knee_ceiling |-> knee <= knee_ceiling && knee >= knee_floor)
  else $error("knee %0d outside %0d to %0d", knee, knee_floor, knee_ceiling);

endmodule

bind fg_satdet_phase fg_satdet_phase_checker #(
    .MODE_W(MODE_W)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .dt_lh       (active.dt_lh),
    .slope       (newest_q.slope),
    .slope_min   (slope_min_q),
    .precheck    (precheck),
    .knee        (knee_q),
    .knee_floor  (floor_q),
    .knee_ceiling(ceiling_q)
);
