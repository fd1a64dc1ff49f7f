// APB4 register block. Software writes the programmed settings here and
// fg_regs_commit turns them into the active set at a master wrap. We also keep
// the sticky status, interrupt, event counters and fault log, and read back the
// state of the other units through a mux that is decoded in the setup phase.
module fg_regs
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6,
    parameter int SAMPLE_WIDTH = 10,
    parameter int WINDOW = 6
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic            [  APB_ADDR_W-1:0] paddr,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic            [  APB_DATA_W-1:0] pwdata,
    input  logic            [APB_DATA_W/8-1:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes carry no meaning for this slave.
    input  logic            [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               pready,
    output logic            [  APB_DATA_W-1:0] prdata,
    output logic                               pslverr,
    output logic                               irq,
           fg_cfg_if.source                    cfg,
           fg_stat_if.regs                     stat,
           fg_pwm_if.sink                      pwm,
           fg_trunc_if.sink                    trunc,
           fg_loop_if.sink                     loop,
           fg_phase_if.sink                    phases,
           fg_seq_if.sink                      seq
);

  localparam int CUR_W = SAMPLE_WIDTH + 2;
  localparam int WORD_W = 6;
  localparam int PHASE_WORD_W = 3;
  localparam int NUM_COUNTERS = 6;
  localparam int DROP_W = 8;
  localparam int LOG_COUNT_W = 4;
  localparam cfg_t CFG_RESET = cfg_reset(NUM_PHASES);
  localparam phase_cfg_t PHASE_RESET = phase_cfg_reset();

  // Word indices of the global block
  localparam logic [WORD_W-1:0] W_ID = ADDR_ID[7:2];
  localparam logic [WORD_W-1:0] W_CTRL = ADDR_CTRL[7:2];
  localparam logic [WORD_W-1:0] W_COMMIT = ADDR_COMMIT[7:2];
  localparam logic [WORD_W-1:0] W_STATUS = ADDR_STATUS[7:2];
  localparam logic [WORD_W-1:0] W_IRQ_EN = ADDR_IRQ_EN[7:2];
  localparam logic [WORD_W-1:0] W_STATE = ADDR_STATE[7:2];
  localparam logic [WORD_W-1:0] W_FAULT_LOG = ADDR_FAULT_LOG[7:2];
  localparam logic [WORD_W-1:0] W_LOG_STATUS = ADDR_LOG_STATUS[7:2];
  localparam logic [WORD_W-1:0] W_SHED = ADDR_SHED[7:2];
  localparam logic [WORD_W-1:0] W_DUTY = ADDR_DUTY[7:2];
  localparam logic [WORD_W-1:0] W_PERIOD = ADDR_PERIOD[7:2];
  localparam logic [WORD_W-1:0] W_DEADTIME = ADDR_DEADTIME[7:2];
  localparam logic [WORD_W-1:0] W_ON_LIMITS = ADDR_ON_LIMITS[7:2];
  localparam logic [WORD_W-1:0] W_MAX_ON = ADDR_MAX_ON[7:2];
  localparam logic [WORD_W-1:0] W_SENSE = ADDR_SENSE[7:2];
  localparam logic [WORD_W-1:0] W_PHASE_CFG = ADDR_PHASE_CFG[7:2];
  localparam logic [WORD_W-1:0] W_SAT_CFG = ADDR_SAT_CFG[7:2];
  localparam logic [WORD_W-1:0] W_KNEE_MARGIN = ADDR_KNEE_MARGIN[7:2];
  localparam logic [WORD_W-1:0] W_BASE_BOUND = ADDR_BASE_BOUND[7:2];
  localparam logic [WORD_W-1:0] W_VREF_SCALE = ADDR_VREF_SCALE[7:2];
  localparam logic [WORD_W-1:0] W_VLOOP_CFG = ADDR_VLOOP_CFG[7:2];
  localparam logic [WORD_W-1:0] W_NL_GAIN = ADDR_NL_GAIN[7:2];
  localparam logic [WORD_W-1:0] W_DUTY_MAX = ADDR_DUTY_MAX[7:2];
  localparam logic [WORD_W-1:0] W_ADD_TH = ADDR_ADD_TH[7:2];
  localparam logic [WORD_W-1:0] W_DROP_TH = ADDR_DROP_TH[7:2];
  localparam logic [WORD_W-1:0] W_BALANCE = ADDR_BALANCE[7:2];
  localparam logic [WORD_W-1:0] W_PHASE_TIMING = ADDR_PHASE_TIMING[7:2];
  localparam logic [WORD_W-1:0] W_VREF_TARGET = ADDR_VREF_TARGET[7:2];
  localparam logic [WORD_W-1:0] W_SLEW = ADDR_SLEW[7:2];
  localparam logic [WORD_W-1:0] W_VPROT = ADDR_VPROT[7:2];
  localparam logic [WORD_W-1:0] W_OCP = ADDR_OCP[7:2];
  localparam logic [WORD_W-1:0] W_HICCUP = ADDR_HICCUP[7:2];
  localparam logic [WORD_W-1:0] W_PGOOD = ADDR_PGOOD[7:2];
  localparam logic [WORD_W-1:0] W_SAT_MARGIN = ADDR_SAT_MARGIN[7:2];
  localparam logic [WORD_W-1:0] W_DISCHARGE = ADDR_DISCHARGE[7:2];
  localparam logic [WORD_W-1:0] W_PRECHECK = ADDR_PRECHECK[7:2];
  localparam logic [WORD_W-1:0] W_CNT_FIRST = ADDR_CNT_SAMPLE_ERR[7:2];
  localparam logic [WORD_W-1:0] W_COEF_A = ADDR_COEF_A[7:2];
  localparam logic [WORD_W-1:0] W_COEF_B = ADDR_COEF_B[7:2];
  localparam logic [WORD_W-1:0] W_BAL_KI = ADDR_BAL_KI[7:2];
  localparam int COEF_WORDS = 6;
  localparam logic [WORD_W-1:0] W_CNT_LAST = W_CNT_FIRST + WORD_W'(NUM_COUNTERS - 1);
  localparam logic [WORD_W-1:0] W_COEF_A_LAST = W_COEF_A + WORD_W'(COEF_WORDS - 1);
  localparam logic [WORD_W-1:0] W_COEF_B_LAST = W_COEF_B + WORD_W'(COEF_WORDS - 1);

  // Word indices of a phase block
  localparam logic [PHASE_WORD_W-1:0] PW_GAIN = PH_GAIN[4:2];
  localparam logic [PHASE_WORD_W-1:0] PW_OFFSET = PH_OFFSET[4:2];
  localparam logic [PHASE_WORD_W-1:0] PW_INV_L = PH_INV_L[4:2];
  localparam logic [PHASE_WORD_W-1:0] PW_KNEE_INIT = PH_KNEE_INIT[4:2];
  localparam logic [PHASE_WORD_W-1:0] PW_KNEE = PH_KNEE[4:2];
  localparam logic [PHASE_WORD_W-1:0] PW_BASE = PH_BASE[4:2];
  localparam logic [PHASE_WORD_W-1:0] PW_AVG_TRIM = PH_AVG_TRIM[4:2];
  localparam logic [PHASE_WORD_W-1:0] PW_COUNT = PH_COUNT[4:2];

  typedef struct packed {
    logic                   hit;
    logic                   read_only;
    logic                   in_phase;
    logic [PHASE_IDX_W-1:0] phase;
    logic [WORD_W-1:0]      word;
  } decode_t;

  function automatic logic global_mapped(input logic [WORD_W-1:0] word);
    if (word <= W_DUTY) return 1'b1;
    if (word >= W_PERIOD && word <= W_PGOOD) return 1'b1;
    if (word == W_SAT_MARGIN) return 1'b1;
    if (word == W_DISCHARGE) return 1'b1;
    if (word == W_PRECHECK) return 1'b1;
    if (word >= W_CNT_FIRST && word <= W_CNT_LAST) return 1'b1;
    if (word >= W_COEF_A && word <= W_COEF_A_LAST) return 1'b1;
    if (word >= W_COEF_B && word <= W_COEF_B_LAST) return 1'b1;
    if (word == W_BAL_KI) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic global_read_only(input logic [WORD_W-1:0] word);
    return word == W_ID || word == W_STATE || word == W_FAULT_LOG ||
        word == W_LOG_STATUS || word == W_DUTY;
  endfunction

  function automatic decode_t decode(input logic [APB_ADDR_W-1:0] addr);
    decode_t d;
    d.word = addr[7:2];
    d.phase = addr[7:5];
    d.in_phase = addr[11:8] == 4'h1;
    if (addr[1:0] != 2'b00) begin
      d.hit = 1'b0;
    end else if (addr[11:8] == 4'h0) begin
      d.hit = global_mapped(addr[7:2]);
    end else if (d.in_phase) begin
      d.hit = 32'(addr[7:5]) < NUM_PHASES;
    end else begin
      d.hit = 1'b0;
    end
    if (d.in_phase) begin
      d.read_only = addr[4:2] == PW_KNEE || addr[4:2] == PW_BASE || addr[4:2] == PW_AVG_TRIM;
    end else begin
      d.read_only = global_read_only(addr[7:2]);
    end
    return d;
  endfunction

  function automatic coef_set_t coef_write(input coef_set_t set, input int index,
                                           input logic [COEF_W-1:0] value);
    coef_set_t s;
    s = set;
    case (index)
      0: s.b0 = value;
      1: s.b1 = value;
      2: s.b2 = value;
      3: s.a1 = value;
      4: s.a2 = value;
      default: s.a3 = value;
    endcase
    return s;
  endfunction

  function automatic logic [LOG_COUNT_W-1:0] popcount(input logic [NUM_PHASES-1:0] bits);
    logic [LOG_COUNT_W-1:0] n;
    n = '0;
    for (int p = 0; p < NUM_PHASES; p++) n = n + LOG_COUNT_W'(bits[p]);
    return n;
  endfunction

  function automatic logic [COUNT_W-1:0] saturating_add(input logic [COUNT_W-1:0] count,
                                                        input logic [LOG_COUNT_W-1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(step);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // The decode flop holds no state and loads in reset too. An access whose setup
  // phase fell in reset then still completes in the first clock after it.
  decode_t dec_q;

  always_ff @(posedge clk) begin
    dec_q <= decode(paddr);
  end

  // Access phase
  logic                  access;
  logic                  strobed;
  logic                  commit_busy;
  logic                  access_error;
  logic                  write_fire;
  logic                  read_fire;
  logic [APB_DATA_W-1:0] byte_mask;
  logic                  commit_armed;

  assign access = psel & penable & rst_n;
  assign strobed = |pstrb;
  assign byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign commit_busy = !dec_q.in_phase && dec_q.word == W_COMMIT && pstrb[0] && pwdata[0] &&
      commit_armed;

  // A write with no strobe set touches nothing and is never an error.
  always_comb begin
    if (pwrite) access_error = strobed && (!dec_q.hit || dec_q.read_only || commit_busy);
    else access_error = !dec_q.hit;
  end

  assign write_fire = access && pwrite && strobed && !access_error;
  assign read_fire = access && !pwrite && !access_error;
  assign pready = access;
  assign pslverr = access && access_error;

  logic global_write;
  logic phase_write;

  assign global_write = write_fire && !dec_q.in_phase;
  assign phase_write  = write_fire && dec_q.in_phase;

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_word,
                                                  input logic [APB_DATA_W-1:0] new_word,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // Only bytes 0 and 1 reach a current field, so a write that strobes neither keeps it and a
  // reset value of 0x1FFF still reads as written
  function automatic logic [CUR_MAX_W-1:0] current_field(input logic [CUR_MAX_W-1:0] held,
                                                         input logic [CUR_W-1:0] merged,
                                                         input logic [1:0] strobe_low);
    return (strobe_low == 2'b00) ? held : CUR_MAX_W'($signed(merged));
  endfunction

  // Live controls
  logic                ctrl_en_q;
  logic [STATUS_W-1:0] irq_en_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_en_q <= 1'b0;
      irq_en_q  <= '0;
    end else if (global_write) begin
      if (dec_q.word == W_CTRL && pstrb[0]) ctrl_en_q <= pwdata[0];
      if (dec_q.word == W_IRQ_EN) begin
        irq_en_q <= (irq_en_q & ~byte_mask[STATUS_W-1:0]) |
            (pwdata[STATUS_W-1:0] & byte_mask[STATUS_W-1:0]);
      end
    end
  end

  // Programmed set
  cfg_t                        prog_q;
  cfg_t                        prog_d;
  phase_cfg_t                  prog_phase_q[NUM_PHASES];
  phase_cfg_t                  prog_phase_d[NUM_PHASES];
  logic       [NUM_PHASES-1:0] knee_write;
  logic       [APB_DATA_W-1:0] global_view [ 2**WORD_W];
  logic       [APB_DATA_W-1:0] phase_view  [MAX_PHASES] [2**PHASE_WORD_W];

  always_comb begin
    logic [APB_DATA_W-1:0] word;

    prog_d = prog_q;
    prog_phase_d = prog_phase_q;
    knee_write = '0;
    word = '0;

    if (global_write) begin
      case (dec_q.word)
        W_PERIOD: begin
          word = merge(global_view[W_PERIOD], pwdata, byte_mask);
          prog_d.period = word[PERIOD_W-1:0];
        end
        W_DEADTIME: begin
          word = merge(global_view[W_DEADTIME], pwdata, byte_mask);
          prog_d.dt_lh = word[DT_W-1:0];
          prog_d.dt_hl = word[8+:DT_W];
        end
        W_ON_LIMITS: begin
          word = merge(global_view[W_ON_LIMITS], pwdata, byte_mask);
          prog_d.min_on = word[MIN_ON_W-1:0];
          prog_d.min_off = word[8+:MIN_OFF_W];
        end
        W_MAX_ON: begin
          word = merge(global_view[W_MAX_ON], pwdata, byte_mask);
          prog_d.max_on = word[TON_W-1:0];
        end
        W_SENSE: begin
          word = merge(global_view[W_SENSE], pwdata, byte_mask);
          prog_d.blank = word[BLANK_W-1:0];
          prog_d.adc_lat = word[8+:ADC_LAT_W];
        end
        W_PHASE_CFG: begin
          word              = merge(global_view[W_PHASE_CFG], pwdata, byte_mask);
          prog_d.phase_en   = word[MAX_PHASES-1:0];
          prog_d.min_phases = word[11:8];
          prog_d.auto_phase = word[12];
          prog_d.bal_en     = word[13];
        end
        W_SAT_CFG: begin
          word                 = merge(global_view[W_SAT_CFG], pwdata, byte_mask);
          prog_d.ratio         = word[RATIO_W-1:0];
          prog_d.curv_min      = word[8+:CURV_W];
          prog_d.persist       = word[16+:PERSIST_W];
          prog_d.peak_backstop = word[19];
          prog_d.knee_shift    = word[20+:SHIFT_W];
          prog_d.base_shift    = word[24+:SHIFT_W];
        end
        W_KNEE_MARGIN: begin
          word = merge(global_view[W_KNEE_MARGIN], pwdata, byte_mask);
          prog_d.knee_margin = current_field(prog_q.knee_margin, word[CUR_W-1:0], pstrb[1:0]);
        end
        W_BASE_BOUND: begin
          word = merge(global_view[W_BASE_BOUND], pwdata, byte_mask);
          prog_d.base_bound = word[BASE_W-1:0];
        end
        W_VREF_SCALE: begin
          word = merge(global_view[W_VREF_SCALE], pwdata, byte_mask);
          prog_d.vref_scale = word[VREF_SCALE_W-1:0];
        end
        W_VLOOP_CFG: begin
          word             = merge(global_view[W_VLOOP_CFG], pwdata, byte_mask);
          prog_d.coef_sel  = word[0];
          prog_d.nl_en     = word[1];
          prog_d.nl_use_b  = word[2];
          prog_d.nl_thresh = word[15:8];
          prog_d.aw_shift  = word[18:16];
          prog_d.ff_en     = word[3];
          prog_d.lead_en   = word[4];
          prog_d.err_avg   = word[7:5];
          prog_d.lift_en = word[24];
        end
        W_NL_GAIN: begin
          word = merge(global_view[W_NL_GAIN], pwdata, byte_mask);
          prog_d.nl_gain = word[NL_GAIN_W-1:0];
        end
        W_DUTY_MAX: begin
          word = merge(global_view[W_DUTY_MAX], pwdata, byte_mask);
          prog_d.duty_max = word[DUTY_W-1:0];
        end
        W_ADD_TH: begin
          word = merge(global_view[W_ADD_TH], pwdata, byte_mask);
          prog_d.add_th = current_field(prog_q.add_th, word[CUR_W-1:0], pstrb[1:0]);
        end
        W_DROP_TH: begin
          word = merge(global_view[W_DROP_TH], pwdata, byte_mask);
          prog_d.drop_th = current_field(prog_q.drop_th, word[CUR_W-1:0], pstrb[1:0]);
        end
        W_BALANCE: begin
          word = merge(global_view[W_BALANCE], pwdata, byte_mask);
          prog_d.bal_gain = word[BAL_GAIN_W-1:0];
          prog_d.avg_shift = word[8+:SHIFT_W];
          prog_d.bal_shift = word[11+:BAL_SHIFT_W];
          prog_d.trim_max = word[16+:TRIM_W-1];
        end
        W_PHASE_TIMING: begin
          word              = merge(global_view[W_PHASE_TIMING], pwdata, byte_mask);
          prog_d.dwell      = word[DWELL_W-1:0];
          prog_d.shed_count = word[8+:SHED_CNT_W];
        end
        W_VREF_TARGET: begin
          word = merge(global_view[W_VREF_TARGET], pwdata, byte_mask);
          prog_d.vref_target = word[VREF_W-1:0];
        end
        W_SLEW: begin
          word = merge(global_view[W_SLEW], pwdata, byte_mask);
          prog_d.ss_interval = word[INTERVAL_W-1:0];
          prog_d.dvfs_interval = word[16+:INTERVAL_W];
        end
        W_VPROT: begin
          word = merge(global_view[W_VPROT], pwdata, byte_mask);
          prog_d.ovp_th = word[PROT_TH_W-1:0];
          prog_d.uvp_th = word[8+:PROT_TH_W];
          prog_d.vdeb = word[16+:DEB_W];
          prog_d.release_th = word[20+:PROT_TH_W];
          prog_d.ss_taper = word[28];
          prog_d.pre_track = word[29];
        end
        W_OCP: begin
          word = merge(global_view[W_OCP], pwdata, byte_mask);
          prog_d.ocp_limit = current_field(prog_q.ocp_limit, word[CUR_W-1:0], pstrb[1:0]);
          prog_d.ocp_deb = word[16+:DEB_W];
        end
        W_HICCUP: begin
          word = merge(global_view[W_HICCUP], pwdata, byte_mask);
          prog_d.hiccup_time = word[HICCUP_W-1:0];
          prog_d.retry_max = word[16+:RETRY_W];
        end
        W_PGOOD: begin
          word = merge(global_view[W_PGOOD], pwdata, byte_mask);
          prog_d.pg_win = word[PG_W-1:0];
          prog_d.pg_deb = word[8+:PG_W];
        end
        W_BAL_KI: begin
          word = merge(global_view[W_BAL_KI], pwdata, byte_mask);
          prog_d.bal_ki = word[BAL_GAIN_W-1:0];
        end
        W_SAT_MARGIN: begin
          word = merge(global_view[W_SAT_MARGIN], pwdata, byte_mask);
          prog_d.slope_margin = word[MARGIN_W-1:0];
          prog_d.fit = word[8+:FIT_W];
        end
        W_PRECHECK: begin
          word = merge(global_view[W_PRECHECK], pwdata, byte_mask);
          prog_d.diode = word[VIN_W-1:0];
          prog_d.err_scale = word[16+:ERR_SCALE_W];
        end
        W_DISCHARGE: begin
          word = merge(global_view[W_DISCHARGE], pwdata, byte_mask);
          prog_d.neg_limit = current_field(prog_q.neg_limit, word[CUR_W-1:0], pstrb[1:0]);
        end
        default: begin
          for (int k = 0; k < COEF_WORDS; k++) begin
            if (dec_q.word == W_COEF_A + WORD_W'(k)) begin
              word = merge(global_view[W_COEF_A+WORD_W'(k)], pwdata, byte_mask);
              prog_d.coef_a = coef_write(prog_q.coef_a, k, word[COEF_W-1:0]);
            end
            if (dec_q.word == W_COEF_B + WORD_W'(k)) begin
              word = merge(global_view[W_COEF_B+WORD_W'(k)], pwdata, byte_mask);
              prog_d.coef_b = coef_write(prog_q.coef_b, k, word[COEF_W-1:0]);
            end
          end
        end
      endcase
    end

    for (int p = 0; p < NUM_PHASES; p++) begin
      if (phase_write && dec_q.phase == PHASE_IDX_W'(p)) begin
        case (dec_q.word[PHASE_WORD_W-1:0])
          PW_GAIN: begin
            word = merge(phase_view[p][PW_GAIN], pwdata, byte_mask);
            prog_phase_d[p].gain = word[GAIN_W-1:0];
          end
          PW_OFFSET: begin
            word = merge(phase_view[p][PW_OFFSET], pwdata, byte_mask);
            prog_phase_d[p].offset = word[OFFSET_W-1:0];
          end
          PW_INV_L: begin
            word = merge(phase_view[p][PW_INV_L], pwdata, byte_mask);
            prog_phase_d[p].inv_l = word[INV_L_W-1:0];
          end
          PW_KNEE_INIT: begin
            word = merge(phase_view[p][PW_KNEE_INIT], pwdata, byte_mask);
            prog_phase_d[p].knee_init =
                current_field(prog_phase_q[p].knee_init, word[CUR_W-1:0], pstrb[1:0]);
            knee_write[p] = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prog_q <= CFG_RESET;
      for (int p = 0; p < NUM_PHASES; p++) prog_phase_q[p] <= PHASE_RESET;
    end else begin
      prog_q <= prog_d;
      prog_phase_q <= prog_phase_d;
    end
  end

  // Commit, preparation and the active set
  logic                         commit_write;
  cfg_t                         active;
  phase_cfg_t                   active_phase [NUM_PHASES];
  logic signed [OFS_TERM_W-1:0] ofs_term     [NUM_PHASES];
  logic        [   RECIP_W-1:0] period_recip;
  logic        [  PERIOD_W-1:0] next_period;
  logic                         activate;
  logic        [NUM_PHASES-1:0] knee_load;
  logic                         cfg_err;

  assign commit_write = global_write && dec_q.word == W_COMMIT && pstrb[0] && pwdata[0];

  fg_regs_commit #(
      .NUM_PHASES(NUM_PHASES)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .prog(prog_q),
      .prog_next(prog_d),
      .prog_phase(prog_phase_q),
      .commit(commit_write),
      .knee_write(knee_write),
      .wrap(pwm.wrap),
      .active(active),
      .active_phase(active_phase),
      .ofs_term(ofs_term),
      .period_recip(period_recip),
      .armed(commit_armed),
      .next_period(next_period),
      .activate(activate),
      .knee_load(knee_load),
      .cfg_err(cfg_err)
  );

  assign cfg.active = active;
  assign cfg.period_recip = period_recip;
  assign cfg.commit_armed = commit_armed;
  assign cfg.next_period = next_period;
  assign cfg.activate = activate;
  assign cfg.knee_load = knee_load;
  assign cfg.enable = ctrl_en_q;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase_out
    assign cfg.phase[p] = active_phase[p];
    assign cfg.ofs_term[p] = ofs_term[p];
  end

  // The phase unit holds the shed bits. We clear them in the write's own access
  // clock, so a shed in that clock is set after the clear and wins.
  assign cfg.shed_clear = (global_write && dec_q.word == W_SHED && pstrb[0]) ?
      pwdata[NUM_PHASES-1:0] : '0;

  // Event counters
  logic [    COUNT_W-1:0] count_q      [NUM_COUNTERS];
  logic [LOG_COUNT_W-1:0] count_step   [NUM_COUNTERS];
  logic [    COUNT_W-1:0] trunc_count_q[  NUM_PHASES];
  logic [     DROP_W-1:0] drop_count_q [  NUM_PHASES];

  assign count_step[0] = popcount(stat.sample_err);
  assign count_step[1] = popcount(stat.stale);
  assign count_step[2] = popcount(stat.defer);
  assign count_step[3] = popcount(stat.start_drop);
  assign count_step[4] = popcount(stat.late);
  assign count_step[5] = LOG_COUNT_W'(stat.verr_early);

  // A clearing write still counts the events of its own clock.
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      if (!rst_n) begin
        count_q[k] <= '0;
      end else if (global_write && dec_q.word == W_CNT_FIRST + WORD_W'(k) && |pstrb[1:0]) begin
        count_q[k] <= COUNT_W'(count_step[k]);
      end else begin
        count_q[k] <= saturating_add(count_q[k], count_step[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!rst_n) begin
        trunc_count_q[p] <= '0;
        drop_count_q[p]  <= '0;
      end else begin
        if (phase_write && dec_q.phase == PHASE_IDX_W'(p) &&
            dec_q.word[PHASE_WORD_W-1:0] == PW_COUNT && |pstrb[1:0]) begin
          trunc_count_q[p] <= COUNT_W'(stat.trunc[p]);
        end else if (stat.trunc[p] && trunc_count_q[p] != '1) begin
          trunc_count_q[p] <= trunc_count_q[p] + 1'b1;
        end
        if (phase_write && dec_q.phase == PHASE_IDX_W'(p) &&
            dec_q.word[PHASE_WORD_W-1:0] == PW_COUNT && pstrb[2]) begin
          drop_count_q[p] <= DROP_W'(stat.sample_drop[p]);
        end else if (stat.sample_drop[p] && drop_count_q[p] != '1) begin
          drop_count_q[p] <= drop_count_q[p] + 1'b1;
        end
      end
    end
  end

  // Fault log
  logic                   log_pop;
  logic [ APB_DATA_W-1:0] log_head;
  logic [LOG_COUNT_W-1:0] log_count;
  logic                   log_overflow;

  assign log_pop = read_fire && !dec_q.in_phase && dec_q.word == W_FAULT_LOG;

  fg_regs_log #(
      .NUM_PHASES(NUM_PHASES)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .fault(stat.fault),
      .ocp_phase(stat.ocp_phase),
      .shed_event(stat.shed_event),
      .pop(log_pop),
      .head(log_head),
      .count(log_count),
      .overflow(log_overflow)
  );

  // Status and interrupt
  logic [STATUS_W-1:0] status_q;
  logic [STATUS_W-1:0] status_set;
  logic [STATUS_W-1:0] status_clear;
  logic                pgood_q;

  always_comb begin
    status_set = '0;
    status_set[ST_CFG_ERR] = cfg_err;
    status_set[ST_SAMPLE_DROP] = |stat.sample_drop;
    status_set[ST_SAMPLE_ERR] = |stat.sample_err;
    status_set[ST_VERR_EARLY] = stat.verr_early;
    status_set[ST_STALE] = |stat.stale;
    status_set[ST_DEFER] = |stat.defer;
    status_set[ST_START_DROP] = |stat.start_drop;
    status_set[ST_LATE] = |stat.late;
    status_set[ST_TRUNC] = |stat.trunc;
    status_set[ST_SHED] = |stat.shed_event;
    status_set[ST_OVP] = stat.fault[FAULT_OVP];
    status_set[ST_UVP] = stat.fault[FAULT_UVP];
    status_set[ST_OCP] = stat.fault[FAULT_OCP];
    status_set[ST_SAT_FAULT] = stat.fault[FAULT_SAT];
    status_set[ST_LOG_OVF] = log_overflow;
    status_set[ST_PGOOD_FALL] = pgood_q && !stat.pgood;
  end

  assign status_clear = (global_write && dec_q.word == W_STATUS) ?
      pwdata[STATUS_W-1:0] & byte_mask[STATUS_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
      pgood_q  <= 1'b0;
      irq      <= 1'b0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
      pgood_q  <= stat.pgood;
      irq      <= |(status_q & irq_en_q);
    end
  end

  // Read views
  always_comb begin
    global_view = '{default: '0};
    global_view[W_ID] = {ID_VERSION, 4'h0, 4'(WINDOW), 4'(SAMPLE_WIDTH), 4'(NUM_PHASES), ID_CODE};
    global_view[W_CTRL] = 32'(ctrl_en_q);
    global_view[W_COMMIT] = 32'(commit_armed);
    global_view[W_STATUS] = 32'(status_q);
    global_view[W_IRQ_EN] = 32'(irq_en_q);
    global_view[W_STATE] = {
      commit_armed,
      stat.vin_seen,
      loop.nl_active,
      stat.pgood,
      stat.retry_count,
      MAX_PHASES'(phases.shed),
      MAX_PHASES'(phases.mask),
      4'h0,
      stat.brake,
      seq.state
    };
    global_view[W_FAULT_LOG] = log_head;
    global_view[W_LOG_STATUS] = 32'(log_count);
    global_view[W_SHED] = 32'(phases.shed);
    global_view[W_DUTY] = 32'(loop.duty);

    global_view[W_PERIOD] = 32'(prog_q.period);
    global_view[W_DEADTIME] = {18'h0, prog_q.dt_hl, 2'h0, prog_q.dt_lh};
    global_view[W_ON_LIMITS] = {16'h0, prog_q.min_off, prog_q.min_on};
    global_view[W_MAX_ON] = 32'(prog_q.max_on);
    global_view[W_SENSE] = {19'h0, prog_q.adc_lat, 1'b0, prog_q.blank};
    global_view[W_PHASE_CFG] = {
      18'h0, prog_q.bal_en, prog_q.auto_phase, prog_q.min_phases, prog_q.phase_en
    };
    global_view[W_SAT_CFG] = {
      5'h0,
      prog_q.base_shift,
      1'b0,
      prog_q.knee_shift,
      prog_q.peak_backstop,
      prog_q.persist,
      prog_q.curv_min,
      prog_q.ratio
    };
    global_view[W_KNEE_MARGIN] = 32'(prog_q.knee_margin);
    global_view[W_BASE_BOUND] = 32'(prog_q.base_bound);
    global_view[W_VREF_SCALE] = 32'(prog_q.vref_scale);
    global_view[W_VLOOP_CFG] = {
      7'h0,
      prog_q.lift_en,
      5'h0,
      prog_q.aw_shift,
      prog_q.nl_thresh,
      prog_q.err_avg,
      prog_q.lead_en,
      prog_q.ff_en,
      prog_q.nl_use_b,
      prog_q.nl_en,
      prog_q.coef_sel
    };
    global_view[W_NL_GAIN] = 32'(prog_q.nl_gain);
    global_view[W_DUTY_MAX] = 32'(prog_q.duty_max);
    global_view[W_ADD_TH] = 32'(prog_q.add_th);
    global_view[W_DROP_TH] = 32'(prog_q.drop_th);
    global_view[W_BALANCE] = {
      5'h0, prog_q.trim_max, 3'h0, prog_q.bal_shift, prog_q.avg_shift, prog_q.bal_gain
    };
    global_view[W_PHASE_TIMING] = {16'h0, prog_q.shed_count, prog_q.dwell};
    global_view[W_VREF_TARGET] = 32'(prog_q.vref_target);
    global_view[W_SLEW] = {prog_q.dvfs_interval, prog_q.ss_interval};
    global_view[W_VPROT] = {
      2'h0,
      prog_q.pre_track,
      prog_q.ss_taper,
      prog_q.release_th,
      prog_q.vdeb,
      prog_q.uvp_th,
      prog_q.ovp_th
    };
    global_view[W_OCP] = {12'h0, prog_q.ocp_deb, 2'h0, prog_q.ocp_limit};
    global_view[W_HICCUP] = {12'h0, prog_q.retry_max, prog_q.hiccup_time};
    global_view[W_PGOOD] = {16'h0, prog_q.pg_deb, prog_q.pg_win};
    global_view[W_BAL_KI] = 32'(prog_q.bal_ki);
    global_view[W_SAT_MARGIN] = {20'h0, prog_q.fit, prog_q.slope_margin};
    global_view[W_DISCHARGE] = 32'(prog_q.neg_limit);
    global_view[W_PRECHECK] = {8'h0, prog_q.err_scale, 4'h0, prog_q.diode};

    for (int k = 0; k < NUM_COUNTERS; k++) global_view[W_CNT_FIRST+WORD_W'(k)] = 32'(count_q[k]);
    global_view[W_COEF_A+0] = 32'($unsigned(prog_q.coef_a.b0));
    global_view[W_COEF_A+1] = 32'($unsigned(prog_q.coef_a.b1));
    global_view[W_COEF_A+2] = 32'($unsigned(prog_q.coef_a.b2));
    global_view[W_COEF_A+3] = 32'($unsigned(prog_q.coef_a.a1));
    global_view[W_COEF_A+4] = 32'($unsigned(prog_q.coef_a.a2));
    global_view[W_COEF_A+5] = 32'($unsigned(prog_q.coef_a.a3));
    global_view[W_COEF_B+0] = 32'($unsigned(prog_q.coef_b.b0));
    global_view[W_COEF_B+1] = 32'($unsigned(prog_q.coef_b.b1));
    global_view[W_COEF_B+2] = 32'($unsigned(prog_q.coef_b.b2));
    global_view[W_COEF_B+3] = 32'($unsigned(prog_q.coef_b.a1));
    global_view[W_COEF_B+4] = 32'($unsigned(prog_q.coef_b.a2));
    global_view[W_COEF_B+5] = 32'($unsigned(prog_q.coef_b.a3));
  end

  always_comb begin
    phase_view = '{default: '0};
    for (int p = 0; p < NUM_PHASES; p++) begin
      phase_view[p][PW_GAIN] = 32'(prog_phase_q[p].gain);
      phase_view[p][PW_OFFSET] = 32'($unsigned(prog_phase_q[p].offset));
      phase_view[p][PW_INV_L] = 32'(prog_phase_q[p].inv_l);
      phase_view[p][PW_KNEE_INIT] = 32'($unsigned(prog_phase_q[p].knee_init));
      phase_view[p][PW_KNEE] = 32'($unsigned(trunc.knee[p]));
      phase_view[p][PW_BASE] = 32'($unsigned(stat.base_corr[p]));
      phase_view[p][PW_AVG_TRIM] = {4'h0, phases.trim[p], 2'h0, stat.avg[p]};
      phase_view[p][PW_COUNT] = {8'h0, drop_count_q[p], trunc_count_q[p]};
    end
  end

  // Read data
  always_comb begin
    if (!read_fire) prdata = '0;
    else if (dec_q.in_phase) prdata = phase_view[dec_q.phase][dec_q.word[PHASE_WORD_W-1:0]];
    else prdata = global_view[dec_q.word];
  end

endmodule
