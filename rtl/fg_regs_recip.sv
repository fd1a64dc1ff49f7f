// Restoring divider for floor(2^32 / PERIOD), one quotient bit per clock
module fg_regs_recip
  import fg_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  logic [PERIOD_W-1:0] divisor,
    output logic [ RECIP_W-1:0] quotient
);

  localparam int STEP_W = $clog2(RECIP_W + 1);

  // The dividend is a single one at bit 32, so the partial remainder starts at
  // 2^(32 - RECIP_W) and only zeros shift in. This needs a divisor above 64,
  // which the PERIOD clamp guarantees.
  localparam logic [PERIOD_W-1:0] FIRST_REMAINDER = PERIOD_W'(1 << (RECIP_SHIFT - RECIP_W));

  logic [PERIOD_W-1:0] remainder_q;
  logic [ RECIP_W-1:0] quotient_q;
  logic [  STEP_W-1:0] steps_q;
  logic [  PERIOD_W:0] shifted;
  logic [  PERIOD_W:0] difference;

  assign shifted = {remainder_q, 1'b0};
  assign difference = shifted - {1'b0, divisor};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remainder_q <= '0;
      quotient_q  <= '0;
      steps_q     <= '0;
    end else if (start) begin
      remainder_q <= FIRST_REMAINDER;
      quotient_q  <= '0;
      steps_q     <= STEP_W'(RECIP_W);
    end else if (steps_q != '0) begin
      steps_q <= steps_q - 1'b1;
      if (!difference[PERIOD_W]) begin
        remainder_q <= difference[PERIOD_W-1:0];
        quotient_q  <= {quotient_q[RECIP_W-2:0], 1'b1};
      end else begin
        remainder_q <= shifted[PERIOD_W-1:0];
        quotient_q  <= {quotient_q[RECIP_W-2:0], 1'b0};
      end
    end
  end

  assign quotient = quotient_q;

endmodule
