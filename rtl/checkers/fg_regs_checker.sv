// Protocol and shadow-set invariants of fg_regs
module fg_regs_checker
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic                         pready,
    input logic                         pslverr,
    input logic        [APB_DATA_W-1:0] prdata,
    input logic                         irq,
    input logic        [  STATUS_W-1:0] status_q,
    input logic        [  STATUS_W-1:0] irq_en_q,
    input logic                         commit_armed,
    input logic                         commit_write,
    input logic                         activate,
    input logic                         wrap,
    input cfg_t                         active,
    input phase_cfg_t                   active_phase[NUM_PHASES],
    input logic signed [OFS_TERM_W-1:0] ofs_term    [NUM_PHASES],
    input logic        [   RECIP_W-1:0] period_recip,
    input logic        [           3:0] log_count
);

  // APB slave outputs
  ap_ready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable && rst_n);

  ap_ready_every_access :
  assert property (@(posedge clk) psel && penable && rst_n |-> pready);

  ap_error_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  ap_rdata_zero_outside_read :
  assert property (@(posedge clk) !(pready && !pwrite) |-> prdata == '0);

  ap_rdata_zero_on_error :
  assert property (@(posedge clk) pslverr |-> prdata == '0);

  // Commit in flight
  ap_commit_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_write |-> !commit_armed);

  ap_armed_until_activation :
  assert property (@(posedge clk) disable iff (!rst_n) commit_armed && !activate |=> commit_armed);

  ap_activation_clears_armed :
  assert property (@(posedge clk) disable iff (!rst_n) activate |=> !commit_armed);

  ap_activation_on_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) activate |-> commit_armed && wrap);

  // Shadow values move only on an activation edge
  ap_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !activate |=> $stable(
      active
  ) && $stable(
      period_recip
  ));

  // Per-phase copies held by hand, because $stable of a bound unpacked array element
  // is sampled late by one of the simulators.
  logic activate_q;
  logic rst_q;

  always_ff @(posedge clk) begin
    activate_q <= activate;
    rst_q <= rst_n;
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    phase_cfg_t                   phase_q;
    logic signed [OFS_TERM_W-1:0] ofs_q;

    always_ff @(posedge clk) begin
      phase_q <= active_phase[p];
      ofs_q   <= ofs_term[p];
    end

    ap_phase_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_q && !activate_q |-> active_phase[p] == phase_q && ofs_term[p] == ofs_q);
  end

  // Fault log and interrupt
  ap_log_count :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= 4'(LOG_DEPTH));

  ap_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(status_q & irq_en_q)
  ));

  // Cover points
  c_slave_error :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_write);

  c_wrap_before_ready :
  cover property (@(posedge clk) disable iff (!rst_n) commit_armed && wrap && !activate);

  c_activate :
  cover property (@(posedge clk) disable iff (!rst_n) activate);

  c_write_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pwrite && !pslverr && commit_armed);

  c_log_full :
  cover property (@(posedge clk) disable iff (!rst_n) log_count == 4'(LOG_DEPTH));

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

endmodule

bind fg_regs fg_regs_checker #(
    .NUM_PHASES(NUM_PHASES)
) u_fg_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .pslverr(pslverr),
    .prdata(prdata),
    .irq(irq),
    .status_q(status_q),
    .irq_en_q(irq_en_q),
    .commit_armed(commit_armed),
    .commit_write(commit_write),
    .activate(activate),
    .wrap(pwm.wrap),
    .active(active),
    .active_phase(active_phase),
    .ofs_term(ofs_term),
    .period_recip(period_recip),
    .log_count(log_count)
);
