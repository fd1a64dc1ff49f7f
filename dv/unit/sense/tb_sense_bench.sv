// One build of fg_sense with its ADC model, PWM stub and reference model
module tb_sense_bench
  import fg_pkg::*;
#(
    parameter int BUILD_ID = 0,
    parameter int NUM_PHASES = 6,
    parameter int SAMPLE_WIDTH = 10
) (
    input logic clk
);

  localparam int NUM_LANES = num_lanes(NUM_PHASES);
  localparam int CUR_W = SAMPLE_WIDTH + 2;
  localparam longint CUR_MAX = (longint'(1) << (CUR_W - 1)) - 1;
  localparam longint CUR_MIN = -(longint'(1) << (CUR_W - 1));
  localparam int CODE_MAX = (1 << SAMPLE_WIDTH) - 1;
  localparam int GAIN_MAX = (1 << GAIN_W) - 1;
  localparam int OFFSET_MAX = (1 << (OFFSET_W - 1)) - 1;
  localparam int OFFSET_MIN = -(1 << (OFFSET_W - 1));
  localparam int MAX_REPORTS = 12;

  // DUT
  logic                               rst_n;
  logic [             NUM_PHASES-1:0] isense_strobe;
  logic [             NUM_PHASES-1:0] isense_valid;
  logic [NUM_PHASES*SAMPLE_WIDTH-1:0] isense_code;

  fg_cfg_if #(.NUM_PHASES(NUM_PHASES)) cfg_bus ();
  fg_pwm_if #(.NUM_PHASES(NUM_PHASES)) pwm_bus ();
  fg_lane_if #(
      .NUM_LANES(NUM_LANES),
      .CUR_W(CUR_W)
  ) lane_bus ();
  fg_stat_if #(.NUM_PHASES(NUM_PHASES)) stat_bus ();

  fg_sense #(
      .NUM_PHASES  (NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .isense_strobe(isense_strobe),
      .isense_valid(isense_valid),
      .isense_code(isense_code),
      .cfg(cfg_bus.sink),
      .pwm(pwm_bus.sink),
      .lane(lane_bus.source),
      .stat(stat_bus.sense)
  );

  // Unused PWM outputs
  assign pwm_bus.master = '0;
  assign pwm_bus.wrap = 1'b0;
  assign pwm_bus.ton_valid = '0;
  assign pwm_bus.report_valid = '0;
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_pwm_idle
    assign pwm_bus.ton[p] = '0;
    assign pwm_bus.report[p] = '0;
  end

  // Test knobs
  bit running;
  string test_name;
  string report_name;
  longint budget;
  int drop_permille;  // ADC skips a conversion, per mille
  int spurious_permille;  // ADC valid with nothing due, per mille per clock and phase
  int cfg_change_permille;  // gain or offset change, per mille per clock
  int blank_change_permille;
  int corner_permille;  // corner codes and trims, per mille
  int ton_long_permille;
  int gap_max;
  int adc_latency;
  longint now;

  function automatic bit chance(input int permille);
    return $urandom_range(999, 0) < permille;
  endfunction

  // Clock count, and the watchdog on the test's budget
  always @(posedge clk) begin
    if (running) begin
      now <= now + 1;
      if (now > budget) begin
        $display("FAIL %s: clock budget of %0d exceeded", report_name, budget);
        $fatal(1);
      end
    end
  end

  // PWM stub
  typedef enum int {
    PWM_GAP,
    PWM_START,
    PWM_DEAD,
    PWM_ON
  } pwm_state_e;

  pwm_state_e             pwm_state[NUM_PHASES];
  int                     pwm_count[NUM_PHASES];
  int                     pwm_ton  [NUM_PHASES];
  logic       [CYC_W-1:0] stub_cyc [NUM_PHASES];

  function automatic int pick_ton();
    int roll;
    roll = int'($urandom_range(999, 0));
    if (roll < 100) return 0;
    if (roll < 300) return int'($urandom_range(8, 1));
    if (roll < 300 + ton_long_permille) return int'($urandom_range(700, 120));
    return int'($urandom_range(100, 9));
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!rst_n || !running) begin
        pwm_state[p] = PWM_GAP;
        pwm_count[p] = int'($urandom_range(40, 0));
        stub_cyc[p]  = '0;
        pwm_bus.start[p] <= 1'b0;
        pwm_bus.hs[p] <= 1'b0;
        pwm_bus.hs_rise[p] <= 1'b0;
        pwm_bus.cyc[p] <= '0;
        continue;
      end

      pwm_bus.start[p]   <= 1'b0;
      pwm_bus.hs_rise[p] <= 1'b0;
      case (pwm_state[p])
        PWM_GAP: begin
          if (pwm_count[p] == 0) begin
            pwm_bus.start[p] <= 1'b1;
            pwm_state[p] = PWM_START;
          end else begin
            pwm_count[p]--;
          end
        end
        PWM_START: begin
          stub_cyc[p] = stub_cyc[p] + 1'b1;
          pwm_bus.cyc[p] <= stub_cyc[p];
          pwm_count[p] = int'($urandom_range(12, DT_MIN)) - 1;
          pwm_ton[p]   = pick_ton();
          pwm_state[p] = PWM_DEAD;
        end
        PWM_DEAD: begin
          if (pwm_count[p] != 0) begin
            pwm_count[p]--;
          end else if (pwm_ton[p] > 0) begin
            pwm_bus.hs[p] <= 1'b1;
            pwm_bus.hs_rise[p] <= 1'b1;
            pwm_count[p] = pwm_ton[p] - 1;
            pwm_state[p] = PWM_ON;
          end else begin
            pwm_count[p] = int'($urandom_range(gap_max, 0));
            pwm_state[p] = PWM_GAP;
          end
        end
        default: begin
          if (pwm_count[p] != 0) begin
            pwm_count[p]--;
          end else begin
            pwm_bus.hs[p] <= 1'b0;
            pwm_count[p] = int'($urandom_range(gap_max, 0));
            pwm_state[p] = PWM_GAP;
          end
        end
      endcase
    end
  end

  // ADC model: answers each strobe after adc_latency clocks, with gaps and spurious valids
  logic [SAMPLE_WIDTH-1:0] adc_return[NUM_PHASES][longint];

  function automatic logic [SAMPLE_WIDTH-1:0] pick_code();
    int roll;
    roll = int'($urandom_range(999, 0));
    if (roll < corner_permille / 2) return '0;
    if (roll < corner_permille) return CODE_MAX[SAMPLE_WIDTH-1:0];
    return SAMPLE_WIDTH'($urandom);
  endfunction

  always @(negedge clk) begin
    if (running) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (isense_strobe[p] === 1'b1 && !chance(drop_permille)) begin
          adc_return[p][now+longint'(adc_latency)] = pick_code();
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (running && adc_return[p].exists(now + 1)) begin
        isense_valid[p] <= 1'b1;
        isense_code[p*SAMPLE_WIDTH+:SAMPLE_WIDTH] <= adc_return[p][now+1];
        adc_return[p].delete(now + 1);
      end else if (running && chance(spurious_permille)) begin
        isense_valid[p] <= 1'b1;
        isense_code[p*SAMPLE_WIDTH+:SAMPLE_WIDTH] <= pick_code();
      end else begin
        isense_valid[p] <= 1'b0;
        isense_code[p*SAMPLE_WIDTH+:SAMPLE_WIDTH] <= SAMPLE_WIDTH'($urandom);
      end
    end
  end

  // Settings, standing in for the register block
  function automatic int pick_gain();
    case ($urandom_range(
        7, 0
    ))
      0: return 0;
      1: return GAIN_MAX;
      2: return 'h800;
      default: return int'($urandom_range(GAIN_MAX, 0));
    endcase
  endfunction

  function automatic int pick_offset();
    case ($urandom_range(
        7, 0
    ))
      0: return OFFSET_MIN;
      1: return OFFSET_MAX;
      2: return 0;
      default: return int'($urandom_range(OFFSET_MAX - OFFSET_MIN, 0)) + OFFSET_MIN;
    endcase
  endfunction

  function automatic int pick_blank();
    case ($urandom_range(
        5, 0
    ))
      0: return 0;
      1: return 1;
      2: return (1 << BLANK_W) - 1;
      default: return int'($urandom_range(40, 2));
    endcase
  endfunction

  cfg_t       active_setting;
  phase_cfg_t phase_setting  [NUM_PHASES];

  always @(posedge clk) begin
    if (running) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (chance(cfg_change_permille)) begin
          phase_setting[p].gain   = GAIN_W'(pick_gain());
          phase_setting[p].offset = OFFSET_W'(pick_offset());
        end
      end
      if (chance(blank_change_permille)) begin
        active_setting.blank = BLANK_W'(pick_blank());
      end
    end

    cfg_bus.active <= active_setting;
    for (int p = 0; p < NUM_PHASES; p++) begin
      cfg_bus.phase[p] <= phase_setting[p];
      cfg_bus.ofs_term[p] <= OFS_TERM_W'($signed(
          phase_setting[p].offset
      ) * $signed(
          {1'b0, phase_setting[p].gain}
      ));
    end
  end

  // Reference model
  typedef struct {
    bit     valid;
    bit     drop;
    int     phase;
    int     code;
    int     lat;
    longint current;
    tag_t   tag;
  } lane_event_t;

  localparam int DEPTH = 4;

  lane_event_t                  expected     [     DEPTH] [NUM_LANES];
  logic        [NUM_PHASES-1:0] expected_err [     DEPTH];
  logic        [NUM_PHASES-1:0] expected_drop[     DEPTH];

  bit                           armed;
  longint                       slot_count;
  bit          [NUM_PHASES-1:0] model_strobe;
  bit          [NUM_PHASES-1:0] strobe_back1;
  bit          [NUM_PHASES-1:0] strobe_back2;
  bit          [NUM_PHASES-1:0] strobe_back3;
  int                           strobe_lat   [NUM_PHASES];
  bit                           hs_prev      [NUM_PHASES];
  longint                       rise_clock   [NUM_PHASES];
  int                           strobe_count [NUM_PHASES];
  int                           blank_latched[NUM_PHASES];
  tag_t                         due_tag      [NUM_PHASES] [longint];
  int                           due_lat      [NUM_PHASES] [longint];

  // Results
  int                           errors;
  longint n_samples, n_drops, n_errs, n_dut_drops, n_dut_errs;
  longint n_blanked, n_post_blank, n_idx_top, n_pos_sat, n_neg_sat, n_resets, n_floor;
  longint n_by_lat[ADC_LAT_MAX+1];

  function automatic longint trim(input int code, input int gain, input int offset);
    longint num;
    num = longint'(code) * gain - longint'(offset) * gain + 1024;
    return num >>> 11;
  endfunction

  function automatic int mod4(input int value);
    return ((value % 4) + 4) % 4;
  endfunction

  function automatic void report(input string what);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("[%0d] mismatch: %s", now, what);
    end
  endfunction

  function automatic void clear_model();
    for (int p = 0; p < NUM_PHASES; p++) begin
      due_tag[p].delete();
      due_lat[p].delete();
      strobe_count[p] = 0;
      blank_latched[p] = 0;
      hs_prev[p] = 1'b0;
    end
    model_strobe = '0;
    strobe_back1 = '0;
    strobe_back2 = '0;
    strobe_back3 = '0;
    slot_count   = 0;
  endfunction

  always @(negedge clk) begin
    if (running) begin
      longint k;
      int s;
      int lat;

      k   = now;
      s   = int'(k % longint'(DEPTH));
      lat = int'(cfg_bus.active.adc_lat);

      if (armed) begin
        // Strobes
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (isense_strobe[p] !== model_strobe[p]) begin
            report($sformatf(
                   "phase %0d strobe %b, expected %b", p, isense_strobe[p], model_strobe[p]));
          end
        end

        // Trim of the events whose valid was in the previous clock
        for (int l = 0; l < NUM_LANES; l++) begin
          lane_event_t e;
          e = expected[(s+2)%DEPTH][l];
          if (e.valid) begin
            longint x;
            x = trim(
              e.code,
              int'(cfg_bus.phase[e.phase].gain),
              int'($signed(
                  cfg_bus.phase[e.phase].offset))
            );
            if (x > CUR_MAX) begin
              x = CUR_MAX;
              n_pos_sat++;
            end else if (x < CUR_MIN) begin
              x = CUR_MIN;
              n_neg_sat++;
            end
            expected[(s+2)%DEPTH][l].current = x;
          end
        end

        // Lane outputs and event pulses of this clock
        for (int l = 0; l < NUM_LANES; l++) begin
          lane_event_t e;
          logic [PHASE_IDX_W-1:0] phase;
          logic signed [CUR_W-1:0] current;
          tag_t tag;
          e = expected[s][l];
          phase = (e.valid || e.drop) ? PHASE_IDX_W'(e.phase) : '0;
          current = e.valid ? CUR_W'(e.current) : '0;
          tag = (e.valid || e.drop) ? e.tag : '0;
          if (lane_bus.valid[l] !== e.valid || lane_bus.drop[l] !== e.drop
              || lane_bus.phase[l] !== phase || lane_bus.current[l] !== current
              || lane_bus.tag[l] !== tag) begin
            report($sformatf(
                   "lane %0d valid %b drop %b phase %0d current %0d tag %h, expected %b %b %0d %0d %h",
                   l,
                   lane_bus.valid[l],
                   lane_bus.drop[l],
                   lane_bus.phase[l],
                   lane_bus.current[l],
                   lane_bus.tag[l],
                   e.valid,
                   e.drop,
                   phase,
                   current,
                   tag
                   ));
          end
          if (e.valid) begin
            n_samples++;
            n_by_lat[e.lat]++;
            if (e.tag.on && e.tag.blanked) n_blanked++;
            if (e.tag.on && !e.tag.blanked) n_post_blank++;
            if (e.tag.idx == 31) n_idx_top++;
          end
          expected[s][l] = '{default: 0};
        end
        if (stat_bus.sample_err !== expected_err[s] || stat_bus.sample_drop !== expected_drop[s]) begin
          report($sformatf(
                 "sample_err %b sample_drop %b, expected %b %b",
                 stat_bus.sample_err,
                 stat_bus.sample_drop,
                 expected_err[s],
                 expected_drop[s]
                 ));
        end
        n_errs += $countones(expected_err[s]);
        n_drops += $countones(expected_drop[s]);
        n_dut_errs += $countones(stat_bus.sample_err);
        n_dut_drops += $countones(stat_bus.sample_drop);
        expected_err[s]  = '0;
        expected_drop[s] = '0;
      end

      if (!rst_n) begin
        // Everything in flight is abandoned, and lanes read zero from the next clock
        clear_model();
        for (int d = 1; d < DEPTH; d++) begin
          for (int l = 0; l < NUM_LANES; l++) begin
            expected[(s+d)%DEPTH][l] = '{default: 0};
          end
          expected_err[(s+d)%DEPTH]  = '0;
          expected_drop[(s+d)%DEPTH] = '0;
        end
        if (!armed) begin
          for (int l = 0; l < NUM_LANES; l++) begin
            expected[s][l] = '{default: 0};
          end
          expected_err[s]  = '0;
          expected_drop[s] = '0;
        end
        armed = 1'b1;
      end else if (armed) begin
        // Tags at the strobe, and conversions made due
        for (int p = 0; p < NUM_PHASES; p++) begin
          bit   hs;
          tag_t tag;
          hs = pwm_bus.hs[p];
          if (pwm_bus.hs_rise[p] !== (hs && !hs_prev[p])) begin
            report($sformatf("stub phase %0d hs_rise out of step", p));
          end
          if (hs && !hs_prev[p]) begin
            rise_clock[p]   = k;
            strobe_count[p] = 0;
          end
          tag.cyc = pwm_bus.cyc[p];
          tag.on = hs;
          tag.blanked = hs && (k - rise_clock[p] < longint'(blank_latched[p]));
          tag.idx = hs ? IDX_W'((strobe_count[p] > 31) ? 31 : strobe_count[p]) : '0;
          if (model_strobe[p]) begin
            due_tag[p][k+longint'(strobe_lat[p])] = tag;
            due_lat[p][k+longint'(strobe_lat[p])] = strobe_lat[p];
            if (hs) strobe_count[p]++;
          end
          if (!hs) strobe_count[p] = 0;
          if (pwm_bus.start[p]) blank_latched[p] = int'(cfg_bus.active.blank);
          hs_prev[p] = hs;
        end

        // Valids at the ports against the due conversions
        for (int p = 0; p < NUM_PHASES; p++) begin
          bit due;
          bit valid;
          int l;
          int o;
          l = p / LANE_PHASES;
          o = int'((k + 3) % longint'(DEPTH));
          due = due_tag[p].exists(k);
          valid = (isense_valid[p] === 1'b1);
          if (due && (expected[o][l].valid || expected[o][l].drop)) begin
            report($sformatf("model: two phases due on lane %0d", l));
          end
          if (due && valid) begin
            lane_event_t e;
            e = '{default: 0};
            e.valid = 1'b1;
            e.phase = p;
            e.code = int'(isense_code[p*SAMPLE_WIDTH+:SAMPLE_WIDTH]);
            e.tag = due_tag[p][k];
            e.lat = due_lat[p][k];
            // An on-time conversion at code zero is tagged as blanked
            if (e.tag.on && e.code == 0) begin
              if (!e.tag.blanked) n_floor++;
              e.tag.blanked = 1'b1;
            end
            expected[o][l] = e;
          end else if (due) begin
            lane_event_t e;
            e = '{default: 0};
            e.drop = 1'b1;
            e.phase = p;
            e.tag = due_tag[p][k];
            expected[o][l] = e;
            expected_drop[o][p] = 1'b1;
          end else if (valid) begin
            expected_err[o][p] = 1'b1;
          end
          if (due) begin
            due_tag[p].delete(k);
            due_lat[p].delete(k);
          end
        end

        // Strobes of the next clock
        strobe_back3 = strobe_back2;
        strobe_back2 = strobe_back1;
        strobe_back1 = model_strobe;
        for (int p = 0; p < NUM_PHASES; p++) begin
          bit slot_match;
          slot_match = int'((slot_count + 1) % 4) == mod4(p - lat);
          model_strobe[p] = slot_match && !strobe_back1[p] && !strobe_back2[p] && !strobe_back3[p];
          strobe_lat[p] = lat;
        end
        slot_count++;
      end
    end
  end

  // Sequences
  task automatic reset_for(input int clocks);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
    n_resets++;
  endtask

  task automatic set_latency(input int lat);
    active_setting.adc_lat = ADC_LAT_W'(lat);
    adc_latency = lat;
  endtask

  task automatic run_for(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  task automatic random_resets(input int clocks);
    int left;
    left = clocks;
    while (left > 0) begin
      int gap;
      int len;
      gap = int'($urandom_range(600, 20));
      len = int'($urandom_range(8, 1));
      run_for(gap);
      reset_for(len);
      left -= gap + len + 1;
    end
  endtask

  task automatic sweep_latency(input bit with_reset, input int clocks);
    int order[$];
    for (int lat = ADC_LAT_MIN; lat <= ADC_LAT_MAX; lat++) order.push_back(lat);
    for (int lat = ADC_LAT_MAX - 1; lat >= ADC_LAT_MIN; lat -= 3) order.push_back(lat);
    foreach (order[i]) begin
      if (with_reset) begin
        reset_for(int'($urandom_range(4, 1)));
      end
      @(posedge clk);
      set_latency(order[i]);
      run_for(clocks);
    end
  endtask

  function automatic string check_activity();
    if (n_samples < 100) return $sformatf("only %0d samples checked", n_samples);
    if (n_dut_drops != n_drops || n_dut_errs != n_errs) begin
      return $sformatf("counts: drops %0d errors %0d, expected %0d %0d", n_dut_drops, n_dut_errs,
                       n_drops, n_errs);
    end
    if (drop_permille > 0 && n_drops == 0) return "no dropped sample was exercised";
    if (spurious_permille > 0 && n_errs == 0) return "no sample error was exercised";
    if (n_blanked == 0 || n_post_blank == 0)
      return "blanked and post-blanking samples not both seen";
    if (test_name == "corners" && n_floor == 0)
      return "no post-blanking conversion at code zero";
    if (test_name == "lat_sweep" || test_name == "lat_reset") begin
      for (int lat = ADC_LAT_MIN; lat <= ADC_LAT_MAX; lat++) begin
        if (n_by_lat[lat] == 0) return $sformatf("no sample at ADC_LAT %0d", lat);
      end
    end
    if (test_name == "corners") begin
      if (n_pos_sat == 0) return "no positive saturation";
      if (SAMPLE_WIDTH < 12 && n_neg_sat == 0) return "no negative saturation";
    end
    if (test_name == "blanking" && n_idx_top == 0) return "index never reached 31";
    if (test_name == "reset_mid" && n_resets < 10) return "too few resets";
    return "";
  endfunction

  initial begin
    int build;
    string why;

    running = 1'b0;
    rst_n = 1'b0;
    now = 0;
    isense_valid = '0;
    isense_code = '0;
    active_setting = '0;
    cfg_bus.period_recip = '0;
    cfg_bus.commit_armed = 1'b0;
    cfg_bus.next_period = '0;
    cfg_bus.activate = 1'b0;
    cfg_bus.knee_load = '0;
    cfg_bus.enable = 1'b0;
    cfg_bus.shed_clear = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      phase_setting[p] = '0;
      phase_setting[p].gain = 'h800;
    end
    active_setting.blank = 7'd12;
    active_setting.adc_lat = 5'd4;
    adc_latency = 4;

    if (!$value$plusargs("BUILD=%d", build)) build = 0;
    if (build == BUILD_ID) begin
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
      report_name = (BUILD_ID == 0) ? test_name :
          $sformatf("%s_p%0dw%0d", test_name, NUM_PHASES, SAMPLE_WIDTH);
      drop_permille = 40;
      spurious_permille = 4;
      cfg_change_permille = 4;
      blank_change_permille = 2;
      corner_permille = 60;
      ton_long_permille = 100;
      gap_max = 60;
      $display("build %0d: NUM_PHASES %0d SAMPLE_WIDTH %0d, test %s", BUILD_ID, NUM_PHASES,
               SAMPLE_WIDTH, test_name);

      case (test_name)
        "smoke": begin
          budget = 12000;
          drop_permille = 0;
          spurious_permille = 0;
          cfg_change_permille = 0;
          blank_change_permille = 0;
          corner_permille = 0;
        end
        "traffic": budget = 52000;
        "lat_sweep": budget = 50000;
        "lat_reset": budget = 40000;
        "corners": begin
          budget = 22000;
          corner_permille = 700;
          cfg_change_permille = 30;
        end
        "blanking": begin
          budget = 32000;
          blank_change_permille = 20;
          ton_long_permille = 500;
        end
        "reset_mid": budget = 42000;
        "random_init": budget = 16000;
        default: begin
          $display("FAIL %s: unknown test", report_name);
          $fatal(1);
        end
      endcase

      if (test_name != "smoke") begin
        set_latency(int'($urandom_range(ADC_LAT_MAX, ADC_LAT_MIN)));
        for (int p = 0; p < NUM_PHASES; p++) begin
          phase_setting[p].gain   = GAIN_W'(pick_gain());
          phase_setting[p].offset = OFFSET_W'(pick_offset());
        end
      end

      $display("budget %0d clocks", budget);
      running = 1'b1;
      reset_for(test_name == "random_init" ? 1 : 5);
      case (test_name)
        "smoke": run_for(10000);
        "traffic": run_for(50000);
        "lat_sweep": sweep_latency(1'b0, 800);
        "lat_reset": sweep_latency(1'b1, 650);
        "corners": run_for(20000);
        "blanking": run_for(30000);
        "reset_mid": random_resets(40000);
        default: run_for(14000);
      endcase
      run_for(8);

      why = check_activity();
      if (why == "" && dut.u_fg_sense_checker.failures != 0) begin
        why = $sformatf("%0d assertion failures", dut.u_fg_sense_checker.failures);
      end
      if (why == "" && errors != 0) why = $sformatf("%0d mismatches", errors);
      $display("samples %0d drops %0d errors %0d resets %0d blanked %0d saturated %0d/%0d floor %0d",
               n_samples, n_drops, n_errs, n_resets, n_blanked, n_pos_sat, n_neg_sat, n_floor);
      if (why == "") begin
        $display("PASS %s", report_name);
        $finish;
      end else begin
        $display("FAIL %s: %s", report_name, why);
        $fatal(1);
      end
    end
  end

endmodule
