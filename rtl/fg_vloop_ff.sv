// Reference feed-forward of the voltage loop. A serial divider refreshes the duty per
// reference code from the held Vin every 32 clocks, and every step of the reference while the
// loop runs adds or takes one such step from a saturating sum. The loop takes the sum with each
// accepted sample and raises its history by it. The step itself also serves the ramp lift.
module fg_vloop_ff
  import fg_pkg::*;
  import fg_vloop_pkg::*;
#(
    parameter int SUM_W = 32
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      running,
    input  logic                      preload_begin,
    input  logic                      start,
    input  logic                      vin_valid_q,
    input  logic          [VIN_W-1:0] vin_code_q,
    input  logic                      vin_seen,
    input  logic          [VIN_W-1:0] vin_held,
           fg_cfg_if.sink             cfg,
           fg_seq_if.sink             seq,
    output logic signed   [    SUM_W-1:0] ff_taken,
    output logic          [FF_STEP_W-1:0] ff_step
);

  // Divider and sum widths, 2^-32 duty per reference code
  localparam int FF_COUNT_W = 5;
  localparam int FF_NUM_W = VREF_SCALE_W + 16;
  localparam int FF_SUM_W = SUM_W;
  localparam logic [FF_COUNT_W-1:0] FF_DIVIDE_LAST = 5'd28;
  localparam logic signed [FF_SUM_W:0] FF_SUM_MAX = (FF_SUM_W + 1)'(64'h7FFF_FFFF);
  localparam logic signed [FF_SUM_W:0] FF_SUM_MIN = -(FF_SUM_W + 1)'(64'h8000_0000);

  // Duty per reference code, 64 floor(VREF_SCALE * 2^16 / VIN), from a serial divider that
  // takes new operands every 32 clocks. A missing or zero Vin gives no feed-forward.
  logic [FF_COUNT_W-1:0] ff_count;
  logic [FF_NUM_W-1:0] ff_num;
  logic [VIN_W-1:0] ff_den;
  logic ff_den_ok;
  logic [VIN_W-1:0] ff_rem;
  logic [FF_NUM_W-1:0] ff_quot;
  logic [VIN_W+1:0] ff_trial;

  assign ff_trial = {1'b0, ff_rem, ff_num[FF_NUM_W-1]} - (VIN_W + 2)'(ff_den);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ff_count  <= '0;
      ff_den_ok <= 1'b0;
      ff_step   <= '0;
    end else begin
      ff_count <= ff_count + 1'b1;
      if (ff_count == '0) begin
        ff_den_ok <= (vin_seen || vin_valid_q) && (vin_valid_q ? vin_code_q : vin_held) != '0;
        if (!ff_den_ok) begin
          ff_step <= '0;
        end else if (ff_quot[FF_NUM_W-1:FF_QUOT_W] != '0) begin
          ff_step <= {{FF_QUOT_W{1'b1}}, {FF_STEP_SHIFT{1'b0}}};
        end else begin
          ff_step <= {ff_quot[FF_QUOT_W-1:0], {FF_STEP_SHIFT{1'b0}}};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ff_count == '0) begin
      ff_num  <= {cfg.active.vref_scale, 16'h0000};
      ff_den  <= vin_valid_q ? vin_code_q : vin_held;
      ff_rem  <= '0;
      ff_quot <= '0;
    end else if (ff_count <= FF_DIVIDE_LAST) begin
      ff_num  <= ff_num << 1;
      ff_rem  <= ff_trial[VIN_W+1] ? {ff_rem[VIN_W-2:0], ff_num[FF_NUM_W-1]} : ff_trial[VIN_W-1:0];
      ff_quot <= {ff_quot[FF_NUM_W-2:0], !ff_trial[VIN_W+1]};
    end
  end

  // Reference steps since the last sample. The first soft-start clock is left out, because
  // the preload already holds its reference.
  logic [VREF_W-1:0] vref_last;
  logic ramp_up;
  logic ramp_down;
  logic signed [FF_SUM_W:0] ff_next;
  logic signed [FF_SUM_W-1:0] ff_pending;

  assign ramp_up   = cfg.active.ff_en && running && !preload_begin && seq.vref > vref_last;
  assign ramp_down = cfg.active.ff_en && running && !preload_begin && seq.vref < vref_last;

  always_comb begin
    ff_next = start ? '0 : (FF_SUM_W + 1)'(ff_pending);
    if (ramp_up) begin
      ff_next = ff_next + (FF_SUM_W + 1)'(ff_step);
    end else if (ramp_down) begin
      ff_next = ff_next - (FF_SUM_W + 1)'(ff_step);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vref_last <= '0;
    end else begin
      vref_last <= seq.vref;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      ff_pending <= '0;
    end else if (ff_next > FF_SUM_MAX) begin
      ff_pending <= FF_SUM_W'(FF_SUM_MAX);
    end else if (ff_next < FF_SUM_MIN) begin
      ff_pending <= FF_SUM_W'(FF_SUM_MIN);
    end else begin
      ff_pending <= FF_SUM_W'(ff_next);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      ff_taken <= ff_pending;
    end
  end

endmodule
