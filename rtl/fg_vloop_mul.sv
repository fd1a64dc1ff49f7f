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

  // We cut x in two and y in three, so that each partial product is at most 15x13 bits,
  // because 18x18 pieces missed the clock at the slow corner.
  localparam int XL_W = 14;
  localparam int XH_W = X_W - XL_W;
  localparam int Y0_W = 12;
  localparam int Y1_W = 12;
  localparam int Y2_W = Y_W - Y0_W - Y1_W;
  localparam int PP_W = XL_W + Y0_W + 2;
  localparam int P_W = X_W + Y_W;
  localparam int MID_W = PP_W + 2;
  localparam int TOP_W = P_W - Y0_W - Y1_W;

  // Operand registers
  logic signed [X_W-1:0] x_q;
  logic signed [Y_W-1:0] y_q;

  always_ff @(posedge clk) begin
    x_q <= x;
    y_q <= y;
  end

  // Partial products
  logic signed [  XL_W:0] x_low;
  logic signed [XH_W-1:0] x_high;
  logic signed [  Y0_W:0] y_low;
  logic signed [  Y1_W:0] y_mid;
  logic signed [Y2_W-1:0] y_high;

  assign x_low  = {1'b0, x_q[XL_W-1:0]};
  assign x_high = x_q[X_W-1:XL_W];
  assign y_low  = {1'b0, y_q[Y0_W-1:0]};
  assign y_mid  = {1'b0, y_q[Y0_W+Y1_W-1:Y0_W]};
  assign y_high = y_q[Y_W-1:Y0_W+Y1_W];

  logic signed [PP_W-1:0] pp_ll;
  logic signed [PP_W-1:0] pp_lm;
  logic signed [PP_W-1:0] pp_lh;
  logic signed [PP_W-1:0] pp_hl;
  logic signed [PP_W-1:0] pp_hm;
  logic signed [PP_W-1:0] pp_hh;

  always_ff @(posedge clk) begin
    pp_ll <= PP_W'(x_low) * PP_W'(y_low);
    pp_lm <= PP_W'(x_low) * PP_W'(y_mid);
    pp_lh <= PP_W'(x_low) * PP_W'(y_high);
    pp_hl <= PP_W'(x_high) * PP_W'(y_low);
    pp_hm <= PP_W'(x_high) * PP_W'(y_mid);
    pp_hh <= PP_W'(x_high) * PP_W'(y_high);
  end

  // Columns from bit 12 and from bit 24
  logic signed [MID_W-1:0] mid_sum;
  logic signed [TOP_W-1:0] top_sum;
  logic [Y0_W-1:0] low_bits;

  always_ff @(posedge clk) begin
    mid_sum  <= MID_W'(pp_ll >>> Y0_W) + MID_W'(pp_lm) + (MID_W'(pp_hl) <<< (XL_W - Y0_W));
    top_sum  <= TOP_W'(pp_lh) + (TOP_W'(pp_hm) <<< (XL_W - Y1_W)) + (TOP_W'(pp_hh) <<< XL_W);
    low_bits <= pp_ll[Y0_W-1:0];
  end

  // Top column with the carry of the middle one
  always_ff @(posedge clk) begin
    product <= {top_sum + TOP_W'(mid_sum >>> Y1_W), mid_sum[Y1_W-1:0], low_bits};
  end

endmodule
