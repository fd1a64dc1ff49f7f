// Shared widths, register map, settings and constant tables
package fg_pkg;

  // The register map, latencies and formats serve the testbenches and the register header
  // as well, so not every constant is read by the RTL.
  /* verilator lint_off UNUSEDPARAM */

  // Build limits
  localparam int MAX_PHASES = 8;
  localparam int LANE_PHASES = 4;
  localparam int PHASE_IDX_W = 3;
  localparam int SLOT_W = 2;

  // Port widths
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int VERR_W = 9;
  localparam int VIN_W = 12;
  localparam int VREF_W = 12;

  // Trimmed current: signed, two bits wider than the widest sample
  localparam int MAX_SAMPLE_W = 12;
  localparam int CUR_MAX_W = MAX_SAMPLE_W + 2;

  // Timing fields, in clocks
  localparam int PERIOD_W = 11;
  localparam int TON_W = PERIOD_W;
  localparam int DT_W = 6;
  localparam int MIN_ON_W = 8;
  localparam int MIN_OFF_W = 8;
  localparam int BLANK_W = 7;
  localparam int ADC_LAT_W = 5;
  localparam int CYC_W = 4;
  localparam int IDX_W = 5;

  localparam int PERIOD_MIN = 112;
  localparam int PERIOD_MAX = 1500;
  localparam int DT_MIN = 4;
  localparam int ADC_LAT_MIN = 1;
  localparam int ADC_LAT_MAX = 31;

  // Duty and loop formats
  localparam int DUTY_W = 16;  // unsigned Q0.16
  localparam int TRIM_W = 12;  // signed, duty LSB
  localparam int TON_FRAC_W = 4;
  localparam int DITHER_W = 4;
  localparam int RECIP_W = 26;  // floor(2^32 / PERIOD)
  localparam int AW_SHIFT_W = 3;
  localparam int RECIP_SHIFT = 32;
  localparam int COEF_W = 24;
  localparam int B_COEF_FRAC = 28;  // b_k in units of 2^-28 duty per error LSB
  localparam int A_COEF_FRAC = 22;  // a_k in units of 2^-22
  localparam int HIST_FRAC = 32;  // history and accumulator in units of 2^-32 duty
  localparam int HIST_W = 36;
  localparam int NL_GAIN_W = 16;

  // Sense trim
  localparam int GAIN_W = 12;  // unsigned Q1.11
  localparam int GAIN_FRAC = 11;
  localparam int OFFSET_W = 13;  // signed sample codes
  localparam int OFS_TERM_W = OFFSET_W + GAIN_W;

  // Detection formats
  localparam int RATIO_W = 8;  // unsigned Q4.4
  localparam int CURV_W = 8;  // unsigned Q4.4, LSB per sample squared
  localparam int MARGIN_W = 8;  // unsigned Q4.4, LSB per sample
  localparam int FIT_W = 4;  // longest slope fit, samples
  localparam int SLOPE_W = 18;  // signed Q13.4, LSB per sample
  localparam int SLOPE_FRAC = 4;
  localparam int INV_L_W = 16;
  localparam int INV_L_SHIFT = 12;
  localparam int VREF_SCALE_W = 12;  // unsigned Q2.10
  localparam int VREF_SCALE_FRAC = 10;
  localparam int ERR_SCALE_W = 8;  // unsigned Q4.4, reference codes per error LSB
  localparam int ERR_SCALE_FRAC = 4;
  localparam int BASE_W = 16;  // baseline and correction, Q.4
  localparam int PERSIST_W = 3;
  localparam int SHIFT_W = 3;

  // Phase management and sequencing fields
  localparam int DWELL_W = 8;
  localparam int SHED_CNT_W = 8;
  localparam int BAL_GAIN_W = 8;
  localparam int BAL_SHIFT_W = 2;
  localparam int INTERVAL_W = 16;
  localparam int PROT_TH_W = 8;
  localparam int DEB_W = 4;
  localparam int HICCUP_W = 16;
  localparam int RETRY_W = 4;
  localparam int PG_W = 8;
  localparam int COUNT_W = 16;
  localparam int STAMP_W = 24;
  localparam int LOG_DEPTH = 8;

  // Fixed latencies, in clocks
  localparam int PREP_CLOCKS = 32;  // commit copy to earliest activation
  localparam int TRUNC_LAT = 5;  // port valid to hs_on low
  localparam int EXP_SLOPE_LAT = 4;  // vin valid or vref change to expected slope
  localparam int PRECHECK_LAT = 6;  // start to the peak-mode pre-check request
  localparam int VLOOP_LAT = 6;  // accepted error valid to the duty command

  // Register map (byte addresses)
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_EN = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAULT_LOG = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_STATUS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHED = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_DUTY = 12'h024;

  localparam logic [APB_ADDR_W-1:0] ADDR_PERIOD = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_DEADTIME = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_ON_LIMITS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAX_ON = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SENSE = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_PHASE_CFG = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_SAT_CFG = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_KNEE_MARGIN = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_BASE_BOUND = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_VREF_SCALE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_VLOOP_CFG = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_NL_GAIN = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_DUTY_MAX = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADD_TH = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_DROP_TH = 12'h078;
  localparam logic [APB_ADDR_W-1:0] ADDR_BALANCE = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PHASE_TIMING = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_VREF_TARGET = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLEW = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_VPROT = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_OCP = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_HICCUP = 12'h094;
  localparam logic [APB_ADDR_W-1:0] ADDR_PGOOD = 12'h098;
  localparam logic [APB_ADDR_W-1:0] ADDR_SAT_MARGIN = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] ADDR_DISCHARGE = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRECHECK = 12'h0BC;

  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_SAMPLE_ERR = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_STALE = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_DEFER = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_START_DROP = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_LATE = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_VERR_EARLY = 12'h0B4;

  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_A = 12'h0C0;  // B0 B1 B2 A1 A2 A3
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_B = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] ADDR_BAL_KI = 12'h0D8;

  localparam logic [APB_ADDR_W-1:0] ADDR_PHASE_BASE = 12'h100;
  localparam int PHASE_STRIDE = 'h20;
  localparam logic [4:0] PH_GAIN = 5'h00;
  localparam logic [4:0] PH_OFFSET = 5'h04;
  localparam logic [4:0] PH_INV_L = 5'h08;
  localparam logic [4:0] PH_KNEE_INIT = 5'h0C;
  localparam logic [4:0] PH_KNEE = 5'h10;
  localparam logic [4:0] PH_BASE = 5'h14;
  localparam logic [4:0] PH_AVG_TRIM = 5'h18;
  localparam logic [4:0] PH_COUNT = 5'h1C;

  localparam logic [7:0] ID_CODE = 8'h46;
  localparam logic [7:0] ID_VERSION = 8'h01;

  // STATUS bits
  typedef enum int unsigned {
    ST_CFG_ERR     = 0,
    ST_SAMPLE_DROP = 1,
    ST_SAMPLE_ERR  = 2,
    ST_VERR_EARLY  = 3,
    ST_STALE       = 4,
    ST_DEFER       = 5,
    ST_START_DROP  = 6,
    ST_LATE        = 7,
    ST_TRUNC       = 8,
    ST_SHED        = 9,
    ST_OVP         = 10,
    ST_UVP         = 11,
    ST_OCP         = 12,
    ST_SAT_FAULT   = 13,
    ST_LOG_OVF     = 14,
    ST_PGOOD_FALL  = 15
  } status_bit_e;
  localparam int STATUS_W = 16;

  // Fault log causes; zero reads as an empty log
  typedef enum logic [3:0] {
    CAUSE_NONE      = 4'd0,
    CAUSE_OVP       = 4'd1,
    CAUSE_UVP       = 4'd2,
    CAUSE_OCP       = 4'd3,
    CAUSE_SAT_FAULT = 4'd4,
    CAUSE_SHED      = 4'd5
  } cause_e;

  // Fault kinds, in fault-log priority order
  typedef enum int unsigned {
    FAULT_OVP = 0,
    FAULT_UVP = 1,
    FAULT_OCP = 2,
    FAULT_SAT = 3
  } fault_e;
  localparam int FAULT_KINDS = 4;

  // Sequencer states
  typedef enum logic [2:0] {
    SEQ_OFF        = 3'd0,
    SEQ_PREBIAS    = 3'd1,
    SEQ_SOFT_START = 3'd2,
    SEQ_RUN        = 3'd3,
    SEQ_FAULT_WAIT = 3'd4,
    SEQ_LATCHED    = 3'd5
  } seq_state_e;

  // Kill kinds
  typedef enum logic [1:0] {
    KILL_NONE    = 2'd0,
    KILL_LS_OFF  = 2'd1,  // UVP, OCP, saturation fault: low side stays off
    KILL_LS_TIME = 2'd2   // OVP: low side through the normal DT_HL timer
  } kill_e;

  // Compensator coefficient set: b in 2^-28 duty per LSB, a in 2^-22
  typedef struct packed {
    logic signed [COEF_W-1:0] b0;
    logic signed [COEF_W-1:0] b1;
    logic signed [COEF_W-1:0] b2;
    logic signed [COEF_W-1:0] a1;
    logic signed [COEF_W-1:0] a2;
    logic signed [COEF_W-1:0] a3;
  } coef_set_t;

  // Global settings of one register set
  typedef struct packed {
    // PWM
    logic [PERIOD_W-1:0]  period;
    logic [DT_W-1:0]      dt_lh;
    logic [DT_W-1:0]      dt_hl;
    logic [MIN_ON_W-1:0]  min_on;
    logic [MIN_OFF_W-1:0] min_off;
    logic [TON_W-1:0]     max_on;
    // Sense
    logic [BLANK_W-1:0]   blank;
    logic [ADC_LAT_W-1:0] adc_lat;
    // Phases
    logic [MAX_PHASES-1:0] phase_en;
    logic [3:0]            min_phases;
    logic                  auto_phase;
    logic                  bal_en;
    // Detection
    logic [RATIO_W-1:0]         ratio;
    logic [CURV_W-1:0]          curv_min;
    logic [PERSIST_W-1:0]       persist;
    logic                       peak_backstop;
    logic [SHIFT_W-1:0]         knee_shift;
    logic [SHIFT_W-1:0]         base_shift;
    logic [CUR_MAX_W-1:0]       knee_margin;
    logic [BASE_W-1:0]          base_bound;
    logic [VREF_SCALE_W-1:0]    vref_scale;
    logic [MARGIN_W-1:0]        slope_margin;
    logic [FIT_W-1:0]           fit;
    logic [VIN_W-1:0]           diode;
    logic [ERR_SCALE_W-1:0]     err_scale;
    // Voltage loop
    logic                  coef_sel;
    logic                  nl_en;
    logic                  nl_use_b;
    logic [7:0]            nl_thresh;
    logic [NL_GAIN_W-1:0]  nl_gain;
    logic [DUTY_W-1:0]     duty_max;
    coef_set_t             coef_a;
    coef_set_t             coef_b;
    logic [AW_SHIFT_W-1:0] aw_shift;
    logic                  ff_en;
    logic                  lead_en;
    logic [2:0]            err_avg;
    logic                  lift_en;
    // Phase management
    logic [CUR_MAX_W-1:0]  add_th;
    logic [CUR_MAX_W-1:0]  drop_th;
    logic [BAL_GAIN_W-1:0] bal_gain;
    logic [SHIFT_W-1:0]    avg_shift;
    logic [TRIM_W-2:0]     trim_max;
    logic [DWELL_W-1:0]    dwell;
    logic [SHED_CNT_W-1:0] shed_count;
    logic [BAL_GAIN_W-1:0] bal_ki;
    logic [BAL_SHIFT_W-1:0] bal_shift;
    // Sequencing and protection
    logic [VREF_W-1:0]     vref_target;
    logic [INTERVAL_W-1:0] ss_interval;
    logic [INTERVAL_W-1:0] dvfs_interval;
    logic [PROT_TH_W-1:0]  ovp_th;
    logic [PROT_TH_W-1:0]  uvp_th;
    logic [DEB_W-1:0]      vdeb;
    logic [PROT_TH_W-1:0]  release_th;
    logic                  ss_taper;
    logic                  pre_track;
    logic [CUR_MAX_W-1:0]  ocp_limit;
    logic [DEB_W-1:0]      ocp_deb;
    logic [CUR_MAX_W-1:0]  neg_limit;
    logic [HICCUP_W-1:0]   hiccup_time;
    logic [RETRY_W-1:0]    retry_max;
    logic [PG_W-1:0]       pg_win;
    logic [PG_W-1:0]       pg_deb;
  } cfg_t;

  // Per-phase settings
  typedef struct packed {
    logic [GAIN_W-1:0]           gain;
    logic signed [OFFSET_W-1:0]  offset;
    logic [INV_L_W-1:0]          inv_l;
    logic signed [CUR_MAX_W-1:0] knee_init;
  } phase_cfg_t;

  // Register reset values of one settings set
  function automatic cfg_t cfg_reset(input int phases);
    cfg_t c;
    c = '0;
    c.period = PERIOD_W'(450);
    c.dt_lh = DT_W'(8);
    c.dt_hl = DT_W'(8);
    c.min_on = MIN_ON_W'(4);
    c.min_off = MIN_OFF_W'(8);
    c.max_on = TON_W'(1500);
    c.blank = BLANK_W'(12);
    c.adc_lat = ADC_LAT_W'(4);
    c.phase_en = MAX_PHASES'((1 << phases) - 1);
    c.min_phases = 4'd1;
    c.ratio = RATIO_W'('h18);
    c.curv_min = CURV_W'('h04);
    c.persist = PERSIST_W'(2);
    c.knee_shift = SHIFT_W'(2);
    c.base_shift = SHIFT_W'(3);
    c.base_bound = BASE_W'('h0100);
    c.vref_scale = VREF_SCALE_W'('h400);
    c.slope_margin = MARGIN_W'('h18);
    c.nl_thresh = 8'd64;
    c.aw_shift = AW_SHIFT_W'(3);
    c.duty_max = DUTY_W'('hE000);
    c.add_th = CUR_MAX_W'('h1FFF);
    c.avg_shift = SHIFT_W'(4);
    c.trim_max = (TRIM_W - 1)'(256);
    c.dwell = DWELL_W'(8);
    c.ss_interval = INTERVAL_W'(64);
    c.dvfs_interval = INTERVAL_W'(64);
    c.ovp_th = PROT_TH_W'(64);
    c.uvp_th = PROT_TH_W'(64);
    c.vdeb = DEB_W'(4);
    c.ocp_limit = CUR_MAX_W'('h1FFF);
    c.ocp_deb = DEB_W'(4);
    c.hiccup_time = HICCUP_W'(1024);
    c.retry_max = RETRY_W'(3);
    c.pg_win = PG_W'(16);
    c.pg_deb = PG_W'(16);
    return c;
  endfunction

  function automatic phase_cfg_t phase_cfg_reset();
    phase_cfg_t c;
    c.gain = GAIN_W'('h800);
    c.offset = '0;
    c.inv_l = '0;
    c.knee_init = CUR_MAX_W'('h1FFF);
    return c;
  endfunction

  // Sample tag: PWM position of its phase at the conversion strobe
  typedef struct packed {
    logic [CYC_W-1:0] cyc;
    logic             on;       // hs_on high at the strobe
    logic             blanked;  // within BLANK clocks of the high-side turn-on
    logic [IDX_W-1:0] idx;      // strobes since the high-side turn-on, saturating
  } tag_t;

  // End-of-pulse report of one phase
  typedef struct packed {
    logic [CYC_W-1:0] cyc;
    logic [TON_W-1:0] ton_cmd;  // after clamp and dither
    logic [TON_W-1:0] ton_dlv;  // clocks hs_on was high
    logic             trunc;    // ended or cancelled by a truncation request
  } pwm_report_t;

  // Least-squares weights, newest sample last: slope w_k = 2k - (m - 1)
  function automatic int slope_weight(input int m, input int k);
    return 2 * k - (m - 1);
  endfunction

  // Slope normalizer N_m = m (m^2 - 1) / 6
  function automatic int slope_norm(input int m);
    return m * (m * m - 1) / 6;
  endfunction

  // Quadratic weights per window size, oldest first
  /* verilator lint_off UNUSEDSIGNAL */  // k is below eight
  function automatic int curv_weight(input int m, input int k);
    int table4[4] = '{1, -1, -1, 1};
    int table5[5] = '{2, -1, -2, -1, 2};
    int table6[6] = '{5, -1, -4, -4, -1, 5};
    int table7[7] = '{5, 0, -3, -4, -3, 0, 5};
    int table8[8] = '{7, 1, -3, -5, -5, -3, 1, 7};
    case (m)
      4: return table4[k];
      5: return table5[k];
      6: return table6[k];
      7: return table7[k];
      default: return table8[k];
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Quadratic normalizer: sum of q_k k^2
  function automatic int curv_norm(input int m);
    case (m)
      4: return 4;
      5: return 14;
      6: return 56;
      7: return 84;
      default: return 168;
    endcase
  endfunction

  // Ratio-test margin weight, round(16 sqrt(10 / N_m))
  function automatic int margin_weight(input int m);
    case (m)
      4: return 16;
      5: return 11;
      6: return 9;
      7: return 7;
      default: return 6;
    endcase
  endfunction

  // round(16 * 2^16 / N_m) for the Q.4 slope readout
  localparam int SLOPE_RECIP_SHIFT = 16;
  function automatic int slope_recip(input int m);
    case (m)
      4: return 104858;
      5: return 52429;
      6: return 29959;
      7: return 18725;
      default: return 12483;
    endcase
  endfunction

  // round(2^16 / n) for n active phases, n = 1 to 8
  // Whole-cycle sample counts: floor(2^30 / N) for N = floor(PERIOD / 4)
  localparam int SAMPLES_W = PERIOD_W - 2;
  localparam int SAMPLE_RECIP_MIN = PERIOD_MIN / 4;
  typedef logic [RECIP_W-1:0] sample_recip_table_t[2**SAMPLES_W];

  function automatic sample_recip_table_t sample_recip_table();
    sample_recip_table_t table_value;
    for (int n = 0; n < 2 ** SAMPLES_W; n++) begin
      if (n < SAMPLE_RECIP_MIN) table_value[n] = '0;
      else table_value[n] = RECIP_W'((64'd1 << 30) / n);
    end
    return table_value;
  endfunction

  localparam sample_recip_table_t SAMPLE_RECIP = sample_recip_table();

  // Balance gain scale: floor(2^17 / (2i + 1)) for the top seven Vin bits i,
  // zero below code 32 so that the balance holds until Vin telemetry arrives
  localparam int VIN_INDEX_W = 7;
  localparam int VIN_RECIP_W = 17;
  typedef logic [VIN_RECIP_W-1:0] vin_recip_table_t[2**VIN_INDEX_W];

  function automatic vin_recip_table_t vin_recip_table();
    vin_recip_table_t table_value;
    table_value[0] = '0;
    for (int i = 1; i < 2 ** VIN_INDEX_W; i++) begin
      table_value[i] = VIN_RECIP_W'((64'd1 << 17) / (2 * i + 1));
    end
    return table_value;
  endfunction

  localparam vin_recip_table_t VIN_RECIP = vin_recip_table();

  localparam int COUNT_RECIP_W = 17;
  function automatic logic [COUNT_RECIP_W-1:0] count_recip(input logic [3:0] n);
    case (n)
      4'd1: return 17'd65536;
      4'd2: return 17'd32768;
      4'd3: return 17'd21845;
      4'd4: return 17'd16384;
      4'd5: return 17'd13107;
      4'd6: return 17'd10923;
      4'd7: return 17'd9362;
      4'd8: return 17'd8192;
      default: return 17'd0;
    endcase
  endfunction

  function automatic int num_lanes(input int phases);
    return (phases + LANE_PHASES - 1) / LANE_PHASES;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
