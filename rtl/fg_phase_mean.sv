// Mean of up to eight phase values, taken from the values of the wrap clock. The values are
// added in pairs at the wrap and then one add level per clock, and the total is scaled by the
// reciprocal of the phase count in two partial products, so the mean is out five clocks after
// the wrap. Values of unused slots must be zero.
module fg_phase_mean
  import fg_pkg::*;
#(
    parameter  int VALUE_W = 20,
    localparam int MEAN_W  = VALUE_W + 2
) (
    input  logic                            clk,
    input  logic                            load,
    input  logic signed [      VALUE_W-1:0] values[8],
    input  logic        [COUNT_RECIP_W-1:0] recip,
    output logic signed [       MEAN_W-1:0] mean
);

  localparam int PAIR_W = VALUE_W + 1;
  localparam int QUAD_W = VALUE_W + 2;
  localparam int SUM_W = VALUE_W + 3;
  localparam int SUM_HI_W = SUM_W - 8;
  localparam int HI_PROD_W = SUM_HI_W + COUNT_RECIP_W + 1;
  localparam int LO_PROD_W = 8 + COUNT_RECIP_W;

  logic        [COUNT_RECIP_W-1:0] recip_q;
  logic signed [       PAIR_W-1:0] pair_sum [4];
  logic signed [       QUAD_W-1:0] quad_sum [2];
  logic signed [        SUM_W-1:0] total;
  logic signed [     SUM_HI_W-1:0] total_hi;
  logic signed [    HI_PROD_W-1:0] mean_hi;
  logic        [    LO_PROD_W-1:0] mean_lo;

  assign total_hi = total[SUM_W-1:8];

  // Snapshot of the wrap clock
  always_ff @(posedge clk) begin
    if (load) begin
      recip_q <= recip;
      for (int i = 0; i < 4; i++) begin
        pair_sum[i] <= PAIR_W'(values[2*i]) + PAIR_W'(values[2*i+1]);
      end
    end
  end

  // Sum and scale
  always_ff @(posedge clk) begin
    quad_sum[0] <= QUAD_W'(pair_sum[0]) + QUAD_W'(pair_sum[1]);
    quad_sum[1] <= QUAD_W'(pair_sum[2]) + QUAD_W'(pair_sum[3]);
    total       <= SUM_W'(quad_sum[0]) + SUM_W'(quad_sum[1]);
    mean_hi     <= HI_PROD_W'(total_hi) * $signed({1'b0, recip_q});
    mean_lo     <= total[7:0] * recip_q;
    mean        <= MEAN_W'((mean_hi + $signed(HI_PROD_W'(mean_lo >> 8))) >>> 8);
  end

endmodule
