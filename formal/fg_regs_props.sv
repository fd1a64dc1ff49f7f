// Formal properties of the commit path, bound into fg_regs_commit
module fg_regs_props
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic commit,
    input logic wrap,
    input logic activate,
    input logic armed,

    input cfg_t                         copy,
    input phase_cfg_t                   prog_phase   [NUM_PHASES],
    input cfg_t                         pending,
    input phase_cfg_t                   pending_phase[NUM_PHASES],
    input cfg_t                         active,
    input phase_cfg_t                   active_phase [NUM_PHASES],
    input logic signed [OFS_TERM_W-1:0] ofs_term     [NUM_PHASES],
    input logic        [   RECIP_W-1:0] period_recip,

    input logic [$clog2(PREP_CLOCKS + 1)-1:0] prep_q
);

  localparam int PREP_W = $clog2(PREP_CLOCKS + 1);
  localparam int AGE_W = PREP_W + 1;
  localparam int PHASE_SET_W = NUM_PHASES * ($bits(phase_cfg_t) + OFS_TERM_W);
  localparam int PHASE_CFG_W = NUM_PHASES * $bits(phase_cfg_t);

  // A set as the commit clamps leave it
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

  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  // Our own view of the commit in flight: clocks since the copy edge
  logic own_armed;
  logic [AGE_W-1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_armed <= 1'b0;
      age <= '0;
    end else if (commit) begin
      own_armed <= 1'b1;
      age <= AGE_W'(1);
    end else begin
      if (activate) own_armed <= 1'b0;
      if (age != '1) age <= age + 1'b1;
    end
  end

  // What the last copy edge took
  logic [PHASE_CFG_W-1:0] prog_phases;
  logic [PHASE_CFG_W-1:0] pending_phases;
  logic [PHASE_CFG_W-1:0] active_phases;
  logic [PHASE_CFG_W-1:0] own_phases;
  cfg_t own_copy;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      prog_phases[p*$bits(phase_cfg_t)+:$bits(phase_cfg_t)] = prog_phase[p];
      pending_phases[p*$bits(phase_cfg_t)+:$bits(phase_cfg_t)] = pending_phase[p];
      active_phases[p*$bits(phase_cfg_t)+:$bits(phase_cfg_t)] = active_phase[p];
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      own_copy   <= copy;
      own_phases <= prog_phases;
    end
  end

  // The active set as it was one clock before
  logic [PHASE_SET_W-1:0] phase_set;
  logic [PHASE_SET_W-1:0] phase_set_before;
  cfg_t active_before;
  logic [RECIP_W-1:0] recip_before;
  logic rst_before;
  logic activate_before;

  always_comb begin
    phase_set = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      phase_set[p*($bits(phase_cfg_t)+OFS_TERM_W)+:$bits(phase_cfg_t)+OFS_TERM_W] = {
          active_phase[p], ofs_term[p]};
    end
  end

  always_ff @(posedge clk) begin
    phase_set_before <= phase_set;
    active_before <= active;
    recip_before <= period_recip;
    rst_before <= rst_n;
    activate_before <= activate;
  end

  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      // (4) the active set moves only on the edge that ends an activation clock
      if (rst_before && !activate_before) begin
        assert (active == active_before);
        assert (period_recip == recip_before);
        assert (phase_set == phase_set_before);
      end

      // The set that activates is the one copied at the commit
      if (rst_before && activate_before) begin
        assert (active == own_copy);
        assert (active_phases == own_phases);
      end

      // Activation on the first wrap at least PREP_CLOCKS after the copy
      if (activate) assert (armed && wrap);
      if (activate) assert (age >= AGE_W'(PREP_CLOCKS));
      if (armed && wrap && age >= AGE_W'(PREP_CLOCKS)) assert (activate);

      // COMMIT reads one from the clock after the copy to the activation clock
      if (commit) assert (!armed);
      assert (armed == own_armed);

      // The active set is always one that the clamps allow
      assert (legal(active));

      // Helpers that make the proof inductive
      assert (legal(pending));
      if (commit) assert (legal(copy));
      if (own_armed) begin
        assert (age != '0);
        assert (pending == own_copy && pending_phases == own_phases);
      end
      if (armed) begin
        assert (32'(prep_q) == ((32'(age) < PREP_CLOCKS) ? 32'(age) : PREP_CLOCKS));
      end else begin
        assert (prep_q == '0);
      end
    end
  end

  // Reachability of a commit, its copy and its activation on a wrap. The flags hold once
  // set, so the cover task finds every event from its last steps, and it fails on any
  // cover it can't reach, so the asserts above can't hold for want of a commit.
  logic seen_commit = 1'b0;
  logic seen_copy = 1'b0;
  logic seen_activate = 1'b0;
  logic seen_change = 1'b0;

  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      if (commit) seen_commit <= 1'b1;
      if (own_armed && age == AGE_W'(1) && armed) seen_copy <= 1'b1;
      if (activate && wrap && own_armed && age >= AGE_W'(PREP_CLOCKS)) seen_activate <= 1'b1;
      if (rst_before && activate_before && active != active_before) seen_change <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    cover (seen_commit);
    cover (seen_copy);
    cover (seen_activate);
    cover (seen_change);
  end

endmodule

bind fg_regs_commit fg_regs_props #(
    .NUM_PHASES(NUM_PHASES)
) u_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .commit       (commit),
    .wrap         (wrap),
    .activate     (activate),
    .armed        (armed),
    .copy         (copy),
    .prog_phase   (prog_phase),
    .pending      (pending),
    .pending_phase(pending_phase),
    .active       (active),
    .active_phase (active_phase),
    .ofs_term     (ofs_term),
    .period_recip (period_recip),
    .prep_q       (prep_q)
);
