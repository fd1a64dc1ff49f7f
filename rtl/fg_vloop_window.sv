// Error window of the voltage loop. The last 16 accepted errors and the running sums of the
// newest 1, 2, 4, 8 and 16 of them are kept, so the mean of the last 2^ERR_AVG errors in 1/16
// LSB is ready in the clock of the sample itself.
module fg_vloop_window
  import fg_pkg::*;
  import fg_vloop_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     running,
    input  logic                     start,
    input  logic signed [VERR_W-1:0] code,
           fg_cfg_if.sink            cfg,
    output logic signed [MEAN_W-1:0] mean_now
);

  localparam int WIN_DEPTH = 16;
  localparam int WIN_SUM_W = VERR_W + AVG_MAX;

  logic signed [VERR_W-1:0] window[WIN_DEPTH];
  logic signed [WIN_SUM_W-1:0] window_sum[AVG_MAX+1];
  logic signed [WIN_SUM_W-1:0] window_next[AVG_MAX+1];
  logic [2:0] avg_shift;

  assign avg_shift = (cfg.active.err_avg > 3'(AVG_MAX)) ? 3'(AVG_MAX) : cfg.active.err_avg;

  always_comb begin
    for (int k = 0; k <= AVG_MAX; k++) begin
      window_next[k] = window_sum[k] + WIN_SUM_W'(code) - WIN_SUM_W'(window[(1<<k)-1]);
    end
    mean_now = '0;
    for (int k = 0; k <= AVG_MAX; k++) begin
      if (avg_shift == 3'(k)) begin
        mean_now = MEAN_W'(window_next[k] <<< (AVG_MAX - k));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      for (int i = 0; i < WIN_DEPTH; i++) begin
        window[i] <= '0;
      end
      for (int k = 0; k <= AVG_MAX; k++) begin
        window_sum[k] <= '0;
      end
    end else if (start) begin
      window[0] <= code;
      for (int i = 1; i < WIN_DEPTH; i++) begin
        window[i] <= window[i-1];
      end
      window_sum <= window_next;
    end
  end

endmodule
