// Assertions on the saturation detector's requests, readbacks and lane input
module fg_satdet_checker
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6,
    parameter int NUM_LANES = 2,
    parameter int SLOTS = 8,
    parameter int VOUT_W = 14
) (
    input logic              clk,
    input logic              rst_n,
    input logic [SLOT_W-1:0] slot,
    input logic              vin_valid,

    input logic [ERR_SCALE_W-1:0] err_scale,
    input logic                   near_ref,
    input logic                   count_fall,
    input logic [     VOUT_W-1:0] reference,
    input logic                   err_ceiling,
    input logic                   sagged,
    input logic [     VOUT_W-1:0] vout,
    input logic [     VOUT_W-1:0] off_vout,
    input logic [     VOUT_W-1:0] err_vout,

    input logic                   lane_valid[NUM_LANES],
    input logic                   lane_drop [NUM_LANES],
    input logic [PHASE_IDX_W-1:0] lane_phase[NUM_LANES],
    input tag_t                   lane_tag  [NUM_LANES],

    input logic [SLOTS-1:0] start,
    input logic [CYC_W-1:0] cyc      [SLOTS],
    input logic [SLOTS-1:0] knee_load,

    input logic        [    SLOTS-1:0] req,
    input logic        [    CYC_W-1:0] req_cyc  [SLOTS],
    input logic        [    SLOTS-1:0] confirm,
    input logic        [    SLOTS-1:0] peak_mode,
    input logic signed [CUR_MAX_W-1:0] knee     [SLOTS],
    input logic signed [   BASE_W-1:0] corr     [SLOTS]
);

  // A confirmation needs four post-blanking samples of a cycle that started
  // at least four clocks after a Vin code
  localparam int ARM_CLOCKS = 26;

  // The error rule takes ERR_SCALE six clocks before the start
  localparam int ERR_RULE_CLOCKS = 7;

  // The newest sample's ceiling flag reaches the stage-3 Vout three clocks later
  localparam int CEILING_CLOCKS = 3;

  // Knee after a reset
  localparam logic signed [CUR_MAX_W-1:0] KNEE_RESET = phase_cfg_reset().knee_init;

  logic [CYC_W-1:0] cyc_now[NUM_PHASES];
  logic [NUM_PHASES-1:0] pre_open;
  logic [15:0] asked[NUM_PHASES];
  logic [NUM_PHASES-1:0] sample_pb;
  logic [CYC_W-1:0] sample_cyc[NUM_PHASES];
  logic [PRECHECK_LAT-1:0] started[NUM_PHASES];
  logic [5:0] since_vin;
  logic [SLOT_W-1:0] slot_lane;
  logic ready;
  logic [NUM_PHASES-1:0] peak_q;
  logic [NUM_PHASES-1:0] confirm_q;
  logic [NUM_PHASES-1:0] load_q;
  logic signed [CUR_MAX_W-1:0] knee_q[NUM_PHASES];
  logic signed [BASE_W-1:0] corr_q[NUM_PHASES];
  logic [ERR_RULE_CLOCKS-1:0] scale_zero;
  logic [CEILING_CLOCKS-1:0] ceiling_line;

  assign slot_lane = slot + 1'b1;

  // ERR_SCALE zero in each of the last seven clocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_zero <= '0;
    end else begin
      scale_zero <= {scale_zero[ERR_RULE_CLOCKS-2:0], err_scale == '0};
    end
  end

  // With ERR_SCALE zero the slopes keep the reference rule: Vout is the
  // reference and the fall is counted only in the window
  assert property (@(posedge clk) disable iff (!rst_n)
      &scale_zero |-> vout == reference && off_vout == reference && count_fall == near_ref)
  else $error("error rule acting with ERR_SCALE zero");

  // A low sample at the code ceiling takes Vout as zero for the rise, three
  // clocks on, while the fall's multiplier keeps the sample's own Vout
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ceiling_line <= '0;
    end else begin
      ceiling_line <= {ceiling_line[CEILING_CLOCKS-2:0], err_ceiling};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      ceiling_line[CEILING_CLOCKS-1] && sagged |-> vout == '0 && off_vout == err_vout)
  else $error("error rule took a Vout above zero from a sample at the code ceiling");

  // Post-blanking samples of the previous clock, per phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_pb <= '0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        sample_cyc[p] <= '0;
      end
    end else begin
      sample_pb <= '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (lane_valid[l] && lane_tag[l].on && !lane_tag[l].blanked
              && lane_phase[l] == PHASE_IDX_W'(p)) begin
            sample_pb[p]  <= 1'b1;
            sample_cyc[p] <= lane_tag[l].cyc;
          end
        end
      end
    end
  end

  // Readbacks of the previous clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      peak_q[p] <= peak_mode[p];
      confirm_q[p] <= confirm[p];
      load_q[p] <= knee_load[p];
      knee_q[p] <= knee[p];
      corr_q[p] <= corr[p];
    end
  end

  // Cycle ids that already requested, and starts of the last clocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_vin <= '0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        asked[p]   <= '0;
        started[p] <= '0;
        cyc_now[p] <= '0;
      end
      pre_open <= '0;
    end else begin
      if (vin_valid && since_vin == '0) begin
        since_vin <= 6'd1;
      end else if (since_vin != '0 && since_vin != '1) begin
        since_vin <= since_vin + 1'b1;
      end
      for (int p = 0; p < NUM_PHASES; p++) begin
        started[p] <= {started[p][PRECHECK_LAT-2:0], start[p]};
        if (start[p]) begin
          cyc_now[p]  <= cyc[p] + 1'b1;
          pre_open[p] <= 1'b0;
        end else if (started[p][PRECHECK_LAT-2]) begin
          pre_open[p] <= 1'b1;
        end
        if (start[p]) begin
          asked[p][cyc[p]+1'b1] <= 1'b0;
        end
        if (req[p]) begin
          asked[p][req_cyc[p]] <= 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    logic signed [CUR_MAX_W-1:0] knee_p;
    logic signed [BASE_W-1:0] corr_p;

    assign knee_p = knee[p];
    assign corr_p = corr[p];

    // One request per cycle
    assert property (@(posedge clk) disable iff (!rst_n) req[p] |-> !asked[p][req_cyc[p]])
    else $error("phase %0d: second request for cycle %0d", p, req_cyc[p]);

    // A request carries its sample's cycle, or the current cycle from the
    // pre-check's earliest clock on
    assert property (@(posedge clk) disable iff (!rst_n)
        req[p] |-> (sample_pb[p] && sample_cyc[p] == req_cyc[p])
        || (pre_open[p] && cyc_now[p] == req_cyc[p]))
    else $error("phase %0d: request for cycle %0d matches no sample", p, req_cyc[p]);

    // Slope confirmations only once Vin has armed the tests
    assert property (@(posedge clk) disable iff (!rst_n) confirm[p] |-> since_vin >= 6'(ARM_CLOCKS))
    else $error("phase %0d: confirmation before the slope tests were armed", p);

    // Mode changes at the start and when it is chosen
    assert property (@(posedge clk) disable iff (!rst_n)
        ready && peak_mode[p] != peak_q[p] |-> started[p][0] || started[p][4])
    else $error("phase %0d: mode changed mid-cycle", p);

    // Correction changes only at its update after a start
    assert property (@(posedge clk) disable iff (!rst_n)
        ready && corr_p != corr_q[p] |-> started[p][3])
    else $error("phase %0d: correction changed outside its update", p);

    // Knee changes after a confirmation or a load
    assert property (@(posedge clk) disable iff (!rst_n)
        ready && knee_p != knee_q[p] |-> confirm_q[p] || load_q[p])
    else $error("phase %0d: knee changed without a confirmation or load", p);

    // A reset edge leaves the reset value of KNEE_INIT in the knee
    assert property (@(posedge clk) disable iff (!rst_n) !ready |-> knee_p == KNEE_RESET)
    else $error("phase %0d: knee %0d after reset", p, knee_p);

    // Floor of the seed in the knee after a reset or a load
    logic signed [CUR_MAX_W-1:0] floor_p;
    logic floor_known;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        floor_known <= 1'b0;
        floor_p <= '0;
      end else if (!floor_known || load_q[p]) begin
        floor_known <= 1'b1;
        floor_p <= knee_p - (knee_p >>> 2);
      end
    end

    // Learning never lowers the knee below the floor
    assert property (@(posedge clk) disable iff (!rst_n)
        floor_known && !load_q[p] && knee_p < knee_q[p] |-> knee_p >= floor_p)
    else $error("phase %0d: knee %0d learned below its floor %0d", p, knee_p, floor_p);
  end

  // Lane input: one phase per slot, in the slot its samples are due in
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) !(lane_valid[l] && lane_drop[l]))
    else $error("lane %0d: valid and drop together", l);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[l] || lane_drop[l] |->
        lane_phase[l] == PHASE_IDX_W'(l * LANE_PHASES) + PHASE_IDX_W'(slot_lane))
    else $error("lane %0d: phase %0d out of its slot", l, lane_phase[l]);
  end

endmodule

bind fg_satdet fg_satdet_checker #(
    .NUM_PHASES(NUM_PHASES),
    .NUM_LANES (NUM_LANES),
    .SLOTS     (SLOTS),
    .VOUT_W    (REF_W)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot       (slot),
    .vin_valid  (vin_valid),
    .err_scale  (cfg.active.err_scale),
    .near_ref   (near_ref_q),
    .count_fall (count_fall),
    .reference  (ref_q),
    .err_ceiling(err_ceil_q),
    .sagged     (sagged_e3),
    .vout       (vout_pick),
    .off_vout   (off_pick),
    .err_vout   (vout_e3),
    .lane_valid (lane.valid),
    .lane_drop  (lane.drop),
    .lane_phase (lane.phase),
    .lane_tag   (lane.tag),
    .start      (start),
    .cyc        (cyc),
    .knee_load  (knee_load),
    .req        (req),
    .req_cyc    (req_cyc),
    .confirm    (confirm),
    .peak_mode  (peak_mode),
    .knee       (knee),
    .corr       (corr)
);
