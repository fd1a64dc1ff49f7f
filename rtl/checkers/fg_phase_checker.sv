// Phase set invariants, bound into fg_phase
module fg_phase_checker
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6,
    parameter int AVG_W = 20,
    parameter int AVG_LAT = 7
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         wrap,
    input logic                         run,
    input logic                         activate,
    input logic        [  PERIOD_W-1:0] period,
    input logic        [NUM_PHASES-1:0] mask,
    input logic        [NUM_PHASES-1:0] shed,
    input logic        [NUM_PHASES-1:0] shed_clear,
    input logic        [NUM_PHASES-1:0] plan,
    input logic        [NUM_PHASES-1:0] shed_blocked,
    input logic        [NUM_PHASES-1:0] shed_request,
    input logic        [NUM_PHASES-1:0] shed_mark,
    input logic        [NUM_PHASES-1:0] shed_take,
    input logic        [           3:0] count,
    input logic        [  PERIOD_W-1:0] offset      [NUM_PHASES],
    input logic signed [     AVG_W-1:0] average     [NUM_PHASES],
    input logic signed [    TRIM_W-1:0] trim        [NUM_PHASES]
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Mask, count and offsets move only on a wrap edge
  a_mask_on_wrap :
  assert property ($past(rst_n) && $changed(mask) |-> $past(wrap))
  else $error("phase mask changed off a wrap edge");

  a_count_matches :
  assert property (count == 4'($countones(mask)))
  else $error("phase count %0d does not match mask %b", count, mask);

  // Never an empty set while switching
  a_count_running :
  assert property (run |-> count != '0)
  else $error("no active phase while running");

  // An empty set is never loaded
  a_plan_kept :
  assert property (plan != '0)
  else $error("empty phase plan");

  a_mask_kept :
  assert property (mask != '0)
  else $error("empty phase mask");

  // A shed phase stays out until software clears its bit
  a_shed_out :
  assert property ((shed & mask) == '0)
  else $error("shed phase in the mask: shed %b mask %b", shed, mask);

  // Explicit history for the offsets, because $past of an unpacked port
  // element reads zero in Verilator 5.052.
  logic                  wrap_before;
  logic                  rst_before;
  logic                  run_before;
  logic                  activate_before;
  logic [  PERIOD_W-1:0] period_before;
  logic [  PERIOD_W-1:0] step_before;
  logic [NUM_PHASES-1:0] mask_before;
  logic                  moving_edge;

  always_ff @(posedge clk) begin
    wrap_before     <= wrap;
    rst_before      <= rst_n;
    run_before      <= run;
    activate_before <= activate;
    period_before   <= period;
    step_before     <= (period >> 7) + 1'b1;
    mask_before     <= mask;
  end

  // A wrap edge on which phases may only leave the mask, activations that keep
  // the period included
  assign moving_edge = rst_before && wrap_before && run_before &&
      !(activate_before && period != period_before) && (mask & ~mask_before) == '0;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    logic [PERIOD_W-1:0] phase_offset;
    logic [PERIOD_W-1:0] offset_before;

    assign phase_offset = offset[p];

    always_ff @(posedge clk) offset_before <= phase_offset;

    a_offset_on_wrap :
    assert property (rst_before && (phase_offset != offset_before) |-> wrap_before)
    else $error("offset of phase %0d changed off a wrap edge", p);

    a_offset_step :
    assert property (moving_edge && mask_before[p] && mask[p] |->
        (phase_offset <= offset_before + step_before) && (offset_before <= phase_offset + step_before))
    else
      $error(
          "offset of phase %0d moved from %0d to %0d on one edge", p, offset_before, phase_offset
      );

    a_shed_set :
    assert property ($past(rst_n) && $rose(shed[p]) |-> $past(wrap))
    else $error("shed bit %0d set off a wrap edge", p);

    a_shed_cleared :
    assert property ($past(rst_n) && $fell(shed[p]) |-> $past(shed_clear[p]))
    else $error("shed bit %0d cleared without a clear", p);

    // Marks come from a run at SHED_COUNT and leave by a take or a stop. The
    // shed of a taken phase also clears a mark made before it reached the plan.
    a_mark_set :
    assert property ($past(rst_n) && $rose(shed_mark[p]) |-> $past(shed_request[p]))
    else $error("shed mark %0d set without a run at SHED_COUNT", p);

    // The release is registered beside the mark, because one simulator samples
    // a combinational $past operand after the edge
    logic mark_release;
    logic mark_release_q;

    assign mark_release = shed_take[p] || !run || shed_blocked[p];

    always_ff @(posedge clk) begin
      mark_release_q <= mark_release;
    end

    a_mark_held :
    assert property ($past(rst_n) && $fell(shed_mark[p]) |-> mark_release_q)
    else $error("shed mark %0d lost without a take or a stop", p);

    a_take_run :
    assert property (shed_take[p] |-> wrap && run)
    else $error("shed mark %0d taken off a running wrap clock", p);

    // An average moves only for a cycle that ended while its phase was active
    logic [  AVG_W-1:0] phase_average;
    logic [  AVG_W-1:0] average_before;
    logic [AVG_LAT-1:0] mask_history;
    logic [  AVG_LAT:0] rst_history;

    assign phase_average = average[p];

    always_ff @(posedge clk) begin
      average_before <= phase_average;
      mask_history   <= {mask_history[AVG_LAT-2:0], mask[p]};
      rst_history    <= {rst_history[AVG_LAT-1:0], rst_n};
    end

    // A phase out of the mask, or any phase outside run, loses its trim
    logic signed [TRIM_W-1:0] phase_trim;
    logic                     parked_before;

    assign phase_trim = trim[p];

    always_ff @(posedge clk) parked_before <= !mask[p] || !run;

    a_parked_trim :
    assert property (rst_before && parked_before |-> phase_trim == '0)
    else $error("phase %0d kept trim %0d out of the mask or outside run", p, phase_trim);

    a_parked_average :
    assert property (&rst_history && (phase_average != average_before) |-> mask_history[AVG_LAT-1])
    else $error("average of phase %0d moved for a cycle that ended out of the mask", p);
  end

  // Cover points
  c_phase_add :
  cover property ($past(rst_n) && run && $past(run) && count > $past(count));

  c_phase_drop :
  cover property ($past(rst_n) && run && $past(run) && count < $past(count));

  c_one_phase_running :
  cover property (run && count == 4'd1);

  c_all_phases_running :
  cover property (run && count == 4'(NUM_PHASES));

  c_shed :
  cover property ($past(rst_n) && (shed & ~$past(shed)) != '0);

  c_shed_cleared :
  cover property ((shed & shed_clear) != '0);

  c_mark_held :
  cover property (run && (shed_mark & ~shed_request) != '0);

  c_trim_nonzero :
  cover property (run && trim[0] != '0);

endmodule

bind fg_phase fg_phase_checker #(
    .NUM_PHASES(NUM_PHASES),
    .AVG_W(AVG_W)
) u_fg_phase_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wrap(pwm.wrap),
    .run(seq.run),
    .activate(cfg.activate),
    .period(cfg.active.period),
    .mask(mask_q),
    .shed(shed_q),
    .shed_clear(cfg.shed_clear),
    .plan(plan_mask),
    .shed_blocked(shed_q | plan_shed),
    .shed_request(shed_request),
    .shed_mark(shed_mark),
    .shed_take(shed_take),
    .count(count_q),
    .offset(offset_q),
    .average(average),
    .trim(trim_q)
);
