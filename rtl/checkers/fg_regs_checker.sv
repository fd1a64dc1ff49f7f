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
    input cfg_t                         copy,
    input phase_cfg_t                   prog_phase  [NUM_PHASES],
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

  ap_armed_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_write |=> commit_armed);

  ap_idle_until_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_armed && !commit_write |=> !commit_armed);

  // Clocks since the copy edge, held at its top value
  localparam int AGE_W = $clog2(PREP_CLOCKS + 1) + 1;

  logic [AGE_W-1:0] commit_age;

  always_ff @(posedge clk) begin
    if (!rst_n) commit_age <= '0;
    else if (commit_write) commit_age <= AGE_W'(1);
    else if (commit_age != '1) commit_age <= commit_age + 1'b1;
  end

  ap_activation_after_prep :
  assert property (@(posedge clk) disable iff (!rst_n) activate |-> commit_age >= AGE_W'(PREP_CLOCKS));

  ap_activation_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_armed && wrap && commit_age >= AGE_W'(PREP_CLOCKS) |-> activate);

  // The active set is the one copied at the commit, whatever was written since
  cfg_t copy_q;

  always_ff @(posedge clk) begin
    if (commit_write) copy_q <= copy;
  end

  ap_active_from_commit :
  assert property (@(posedge clk) disable iff (!rst_n) activate |=> active == copy_q);

  // Every active set is one that the commit clamps allow
  function automatic logic legal(input cfg_t c);
    logic [MAX_PHASES-1:0] built;
    built = MAX_PHASES'((1 << NUM_PHASES) - 1);
    return c.period >= PERIOD_W'(PERIOD_MIN) && c.period <= PERIOD_W'(PERIOD_MAX) &&
        c.dt_lh >= DT_W'(DT_MIN) && c.dt_hl >= DT_W'(DT_MIN) &&
        c.min_on != '0 && c.min_off != '0 && c.adc_lat != '0 &&
        c.max_on >= TON_W'(c.min_on) &&
        32'(c.dt_lh) + 32'(c.dt_hl) + 32'(c.min_on) + 32'(c.min_off) <= 32'(c.period) &&
        c.phase_en != '0 && (c.phase_en & ~built) == '0 &&
        c.min_phases != '0 && 32'(c.min_phases) <= NUM_PHASES &&
        c.persist != '0 && c.persist <= PERSIST_W'(4);
  endfunction

  ap_active_legal :
  assert property (@(posedge clk) disable iff (!rst_n) legal(active));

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
    phase_cfg_t                   phase_copy_q;

    always_ff @(posedge clk) begin
      phase_q <= active_phase[p];
      ofs_q   <= ofs_term[p];
      if (commit_write) phase_copy_q <= prog_phase[p];
    end

    ap_phase_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_q && !activate_q |-> active_phase[p] == phase_q && ofs_term[p] == ofs_q);

    ap_phase_from_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_q && activate_q |-> active_phase[p] == phase_copy_q);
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

  c_activate_new_set :
  cover property (@(posedge clk) disable iff (!rst_n) activate ##1 active != $past(active));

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
    .copy(u_commit.copy),
    .prog_phase(prog_phase_q),
    .active(active),
    .active_phase(active_phase),
    .ofs_term(ofs_term),
    .period_recip(period_recip),
    .log_count(log_count)
);
