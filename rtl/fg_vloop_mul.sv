// Pipelined signed multiplier of the voltage loop, one product per clock
module fg_vloop_mul #(
    parameter int X_W = 27,
    parameter int Y_W = 35
) (
    input  logic                          clk,
    input  logic signed [        X_W-1:0] x,
    input  logic signed [        Y_W-1:0] y,
    output logic signed [X_W + Y_W - 1:0] product
);

  // Operands split at bit 17, so each piece fits an 18x18 signed multiply
  localparam int LOW_W = 17;
  localparam int X_HIGH_W = X_W - LOW_W;
  localparam int Y_HIGH_W = Y_W - LOW_W;
  localparam int P_W = X_W + Y_W;
  localparam int TOP_W = P_W - 2 * LOW_W;

  // Operand registers
  logic signed [X_W-1:0] x_q;
  logic signed [Y_W-1:0] y_q;

  always_ff @(posedge clk) begin
    x_q <= x;
    y_q <= y;
  end

  // Partial products
  logic signed [LOW_W:0] x_low;
  logic signed [LOW_W:0] y_low;
  logic signed [X_HIGH_W-1:0] x_high;
  logic signed [Y_HIGH_W-1:0] y_high;

  assign x_low  = {1'b0, x_q[LOW_W-1:0]};
  assign y_low  = {1'b0, y_q[LOW_W-1:0]};
  assign x_high = x_q[X_W-1:LOW_W];
  assign y_high = y_q[Y_W-1:LOW_W];

  logic [2*LOW_W-1:0] pp_ll;
  logic signed [LOW_W+Y_HIGH_W:0] pp_lh;
  logic signed [LOW_W+X_HIGH_W:0] pp_hl;
  logic signed [X_HIGH_W+Y_HIGH_W-1:0] pp_hh;

  always_ff @(posedge clk) begin
    pp_ll <= x_low * y_low;
    pp_lh <= x_low * y_high;
    pp_hl <= x_high * y_low;
    pp_hh <= x_high * y_high;
  end

  // Middle column and the top operands
  logic [LOW_W+1:0] mid_sum;
  logic [LOW_W-1:0] low_bits;
  logic signed [TOP_W-1:0] top_lh;
  logic signed [TOP_W-1:0] top_hl;
  logic signed [TOP_W-1:0] top_hh;

  always_ff @(posedge clk) begin
    mid_sum  <= (LOW_W + 2)'(pp_ll[2*LOW_W-1:LOW_W])
              + (LOW_W + 2)'(pp_lh[LOW_W-1:0])
              + (LOW_W + 2)'(pp_hl[LOW_W-1:0]);
    low_bits <= pp_ll[LOW_W-1:0];
    top_lh <= TOP_W'(pp_lh >>> LOW_W);
    top_hl <= TOP_W'(pp_hl >>> LOW_W);
    top_hh <= TOP_W'(pp_hh);
  end

  // Top column with the carry of the middle one
  always_ff @(posedge clk) begin
    product <= {
      top_hh + top_lh + top_hl + TOP_W'(mid_sum[LOW_W+1:LOW_W]), mid_sum[LOW_W-1:0], low_bits
    };
  end

endmodule
