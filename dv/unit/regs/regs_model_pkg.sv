// Clock-level reference model of the register block, written from the register map
package regs_model_pkg;
  import fg_pkg::*;

  typedef bit [11:0] addr_t;
  typedef bit [31:0] word_t;

  // Inputs of one clock, as seen at the unit's ports
  typedef struct {
    bit        rst_n;
    bit        psel;
    bit        penable;
    bit        pwrite;
    addr_t     paddr;
    word_t     pwdata;
    bit [3:0]  pstrb;
    bit        wrap;
    bit [7:0]  sample_drop;
    bit [7:0]  sample_err;
    bit [7:0]  stale;
    bit [7:0]  defer;
    bit [7:0]  start_drop;
    bit [7:0]  late;
    bit [7:0]  trunc;
    bit [7:0]  shed_event;
    bit        verr_early;
    bit [3:0]  fault;
    bit [2:0]  ocp_phase;
    bit        pgood;
    bit [3:0]  retry_count;
    bit        brake;
    bit        vin_seen;
    bit [13:0] knee[8];
    bit [15:0] base_corr[8];
    bit [13:0] avg[8];
    bit [11:0] trim[8];
    bit [7:0]  mask;
    bit [7:0]  shed;
    bit [2:0]  state;
    bit        nl_active;
    bit [15:0] duty;
  } inputs_t;

  // Combinational outputs of one clock
  typedef struct {
    bit       pready;
    bit       pslverr;
    word_t    prdata;
    bit       activate;
    bit [7:0] shed_clear;
  } comb_t;

  typedef enum {
    K_NONE,
    K_RO,
    K_RW,
    K_COMMIT,
    K_W1C,
    K_POP,
    K_COUNTER,
    K_COUNT
  } kind_e;

  localparam addr_t A_ID = 'h000;
  localparam addr_t A_CTRL = 'h004;
  localparam addr_t A_COMMIT = 'h008;
  localparam addr_t A_STATUS = 'h00C;
  localparam addr_t A_IRQ_EN = 'h010;
  localparam addr_t A_STATE = 'h014;
  localparam addr_t A_LOG = 'h018;
  localparam addr_t A_LOG_STATUS = 'h01C;
  localparam addr_t A_SHED = 'h020;
  localparam addr_t A_DUTY = 'h024;

  class regs_model;
    int num_phases;
    int sample_width;
    int window;
    int cur_w;

    // Settings words: programmed, pending, active
    word_t prog[addr_t];
    word_t pend[addr_t];
    word_t act[addr_t];
    word_t field_mask[addr_t];
    bit is_current[addr_t];

    bit [25:0] pend_recip;
    bit [25:0] act_recip;
    int pend_ofs[8];
    int act_ofs[8];

    bit armed;
    longint copy_clock;
    longint now;

    bit ctrl_en;
    bit [15:0] irq_en;
    bit [15:0] status;
    bit irq;
    bit pgood_prev;
    bit [15:0] counter[6];
    bit [15:0] trunc_count[8];
    bit [7:0] drop_count[8];

    bit [7:0] knee_mark;
    bit [7:0] knee_pend;
    bit [7:0] knee_load;

    // Fault log
    word_t log_q[$];
    bit [11:0] log_pending;
    bit [2:0] ocp_phase_held;
    bit [31:0] time_count;

    // Statistics for the tests
    int copies;
    int activations;
    int clamp_copies;
    int overflows;
    int pushes;
    int full_push_pops;
    int knee_loads;

    function new(int phases, int width, int win);
      num_phases = phases;
      sample_width = width;
      window = win;
      cur_w = width + 2;
      build_map();
      reset();
    endfunction

    function bit [7:0] built();
      return 8'((1 << num_phases) - 1);
    endfunction

    function addr_t phase_addr(int p, int offset);
      return addr_t'('h100 + 'h20 * p + offset);
    endfunction

    // Writable bits and reset words of the shadowed registers
    function void add(addr_t a, word_t mask, word_t reset_word, bit current = 0);
      field_mask[a] = mask;
      prog[a] = reset_word;
      is_current[a] = current;
    endfunction

    function void build_map();
      field_mask.delete();
      prog.delete();
      is_current.delete();
      add('h040, 'h7FF, 450);
      add('h044, 'h3F3F, 'h0808);
      add('h048, 'hFFFF, 'h0804);
      add('h04C, 'h7FF, 1500);
      add('h050, 'h1F7F, 'h040C);
      add('h054, 'h3FFF, 'h100 | built());
      add('h058, 'h077F_FFFF, 'h0322_0418);
      add('h05C, 'h3FFF, 0, 1);
      add('h060, 'hFFFF, 'h100);
      add('h064, 'hFFF, 'h400);
      add('h068, 'h107FFFF, 'h34000);
      add('h06C, 'hFFFF, 0);
      add('h070, 'hFFFF, 'hE000);
      add('h074, 'h3FFF, 'h1FFF, 1);
      add('h078, 'h3FFF, 0, 1);
      add('h07C, 'h07FF_1FFF, 'h0100_0400);
      add('h080, 'hFFFF, 8);
      add('h084, 'hFFF, 0);
      add('h088, 'hFFFF_FFFF, 'h0040_0040);
      add('h08C, 'h3FFF_FFFF, 'h4_4040);
      add('h090, 'hF_3FFF, 'h4_1FFF, 1);
      add('h094, 'hF_FFFF, 'h3_0400);
      add('h098, 'hFFFF, 'h1010);
      add('h0D8, 'hFF, 0);
      add('h09C, 'hFFF, 'h18);
      add('h0B8, 'h3FFF, 0, 1);
      add('h0BC, 'hFF_0FFF, 0);
      for (int k = 0; k < 6; k++) begin
        add(addr_t'('h0C0 + 4 * k), 'hFF_FFFF, 0);
        add(addr_t'('h0E0 + 4 * k), 'hFF_FFFF, 0);
      end
      for (int p = 0; p < num_phases; p++) begin
        add(phase_addr(p, 'h0), 'hFFF, 'h800);
        add(phase_addr(p, 'h4), 'h1FFF, 0);
        add(phase_addr(p, 'h8), 'hFFFF, 0);
        add(phase_addr(p, 'hC), 'h3FFF, 'h1FFF, 1);
      end
    endfunction

    function void reset();
      build_map();
      pend = prog;
      act = prog;
      act_recip = 26'((64'd1 << 32) / 450);
      pend_recip = act_recip;
      for (int p = 0; p < 8; p++) begin
        act_ofs[p] = 0;
        pend_ofs[p] = 0;
        trunc_count[p] = 0;
        drop_count[p] = 0;
      end
      armed = 0;
      copy_clock = 0;
      now = 0;
      ctrl_en = 0;
      irq_en = 0;
      status = 0;
      irq = 0;
      pgood_prev = 0;
      foreach (counter[k]) counter[k] = 0;
      knee_mark = 0;
      knee_pend = 0;
      knee_load = 0;
      log_q.delete();
      log_pending = 0;
      ocp_phase_held = 0;
      time_count = 0;
    endfunction

    // Address map
    function kind_e kind(addr_t a);
      int p;
      int offset;
      if (a[1:0] != 0) return K_NONE;
      if (a < 'h100) begin
        case (a)
          A_ID, A_STATE, A_LOG_STATUS, A_DUTY: return K_RO;
          A_CTRL, A_IRQ_EN: return K_RW;
          A_COMMIT: return K_COMMIT;
          A_STATUS, A_SHED: return K_W1C;
          A_LOG: return K_POP;
          default: ;
        endcase
        if (a >= 'h0A0 && a <= 'h0B4) return K_COUNTER;
        if (field_mask.exists(a)) return K_RW;
        return K_NONE;
      end
      if (a >= 'h200) return K_NONE;
      p = (a - 'h100) / 'h20;
      offset = (a - 'h100) % 'h20;
      if (p >= num_phases) return K_NONE;
      if (offset <= 'hC) return K_RW;
      if (offset == 'h1C) return K_COUNT;
      return K_RO;
    endfunction

    function word_t byte_mask(bit [3:0] strb);
      word_t m = 0;
      for (int b = 0; b < 4; b++) if (strb[b]) m[8*b+:8] = 8'hFF;
      return m;
    endfunction

    function bit [13:0] sign_extend_current(word_t v);
      bit [13:0] r = v[13:0];
      for (int i = cur_w; i < 14; i++) r[i] = v[cur_w-1];
      return r;
    endfunction

    function word_t state_word(const ref inputs_t in);
      return {
        armed,
        in.vin_seen,
        in.nl_active,
        in.pgood,
        in.retry_count,
        in.shed & built(),
        in.mask & built(),
        4'b0,
        in.brake,
        in.state
      };
    endfunction

    function word_t read_word(addr_t a, const ref inputs_t in);
      int p;
      int offset;
      case (a)
        A_ID: return 32'h0100_0046 | (num_phases << 8) | (sample_width << 12) | (window << 16);
        A_CTRL: return 32'(ctrl_en);
        A_COMMIT: return 32'(armed);
        A_STATUS: return 32'(status);
        A_IRQ_EN: return 32'(irq_en);
        A_STATE: return state_word(in);
        A_LOG: return log_q.size() > 0 ? log_q[0] : 0;
        A_LOG_STATUS: return log_q.size();
        A_SHED: return 32'(in.shed & built());
        A_DUTY: return 32'(in.duty);
        default: ;
      endcase
      if (a >= 'h0A0 && a <= 'h0B4) return 32'(counter[(a-'h0A0)/4]);
      if (prog.exists(a)) return prog[a];
      p = (a - 'h100) / 'h20;
      offset = (a - 'h100) % 'h20;
      case (offset)
        'h10: return 32'(in.knee[p]);
        'h14: return 32'(in.base_corr[p]);
        'h18: return {4'b0, in.trim[p], 2'b0, in.avg[p]};
        'h1C: return {8'b0, drop_count[p], trunc_count[p]};
        default: return 0;
      endcase
    endfunction

    // Access decision of this clock
    function void decide(const ref inputs_t in, output bit access, output bit error,
                         output bit write_fire, output bit read_fire);
      kind_e k = kind(in.paddr);
      bit strobed = in.pstrb != 0;
      access = in.rst_n && in.psel && in.penable;
      if (in.pwrite) begin
        error = strobed && (k == K_NONE || k == K_RO || k == K_POP ||
            (k == K_COMMIT && in.pstrb[0] && in.pwdata[0] && armed));
      end else begin
        error = k == K_NONE;
      end
      write_fire = access && in.pwrite && strobed && !error;
      read_fire  = access && !in.pwrite && !error;
    endfunction

    function comb_t outputs(const ref inputs_t in);
      comb_t c;
      bit access, error, write_fire, read_fire;
      decide(in, access, error, write_fire, read_fire);
      c.pready = access;
      c.pslverr = access && error;
      c.prdata = read_fire ? read_word(in.paddr, in) : 0;
      c.activate = in.rst_n && armed && in.wrap && (now - copy_clock >= 32);
      c.shed_clear = (write_fire && in.paddr == A_SHED && in.pstrb[0]) ?
          in.pwdata[7:0] & built() : 0;
      return c;
    endfunction

    // Clamps at the copy; returns whether anything changed
    function bit clamp_copy();
      int period, dt_lh, dt_hl, min_on, min_off, max_on, adc_lat, min_phases, persist;
      bit [7:0] phase_en;
      word_t original[addr_t];
      bit changed = 0;

      original = pend;
      period = pend['h040] & 'h7FF;
      dt_lh = pend['h044] & 'h3F;
      dt_hl = (pend['h044] >> 8) & 'h3F;
      min_on = pend['h048] & 'hFF;
      min_off = (pend['h048] >> 8) & 'hFF;
      max_on = pend['h04C] & 'h7FF;
      adc_lat = (pend['h050] >> 8) & 'h1F;
      phase_en = pend['h054][7:0];
      min_phases = (pend['h054] >> 8) & 'hF;
      persist = (pend['h058] >> 16) & 'h7;

      if (period < 112) period = 112;
      if (period > 1500) period = 1500;
      if (dt_lh < 4) dt_lh = 4;
      if (dt_hl < 4) dt_hl = 4;
      if (min_on == 0) min_on = 1;
      if (min_off == 0) min_off = 1;
      if (period - dt_lh - dt_hl - min_off < min_on) begin
        dt_lh   = 8;
        dt_hl   = 8;
        min_off = 8;
        min_on  = 4;
      end
      if (max_on < min_on) max_on = min_on;
      if (adc_lat == 0) adc_lat = 1;
      phase_en = phase_en & built();
      if (phase_en == 0) phase_en = 1;
      if (min_phases < 1) min_phases = 1;
      if (min_phases > num_phases) min_phases = num_phases;
      if (persist < 1) persist = 1;
      if (persist > 4) persist = 4;

      pend['h040] = period;
      pend['h044] = dt_lh | (dt_hl << 8);
      pend['h048] = min_on | (min_off << 8);
      pend['h04C] = max_on;
      pend['h050] = (pend['h050] & 'h7F) | (adc_lat << 8);
      pend['h054] = (pend['h054] & 'h3000) | (min_phases << 8) | phase_en;
      pend['h058] = (pend['h058] & ~32'h7_0000) | (persist << 16);
      foreach (original[a]) if (original[a] != pend[a]) changed = 1;
      return changed;
    endfunction

    // One clock edge
    function void step(const ref inputs_t in);
      bit access, error, write_fire, read_fire;
      bit activate;
      bit copy;
      bit [15:0] set_bits, clear_bits;
      bit [11:0] raise, pick;
      bit push, pop, accept;
      word_t entry;
      word_t m;
      bit [7:0] next_knee_load;
      int pick_index;
      int ones;

      if (!in.rst_n) begin
        reset();
        return;
      end

      decide(in, access, error, write_fire, read_fire);
      m = byte_mask(in.pstrb);
      activate = armed && in.wrap && (now - copy_clock >= 32);
      copy = write_fire && in.paddr == A_COMMIT && in.pstrb[0] && in.pwdata[0];
      set_bits = 0;
      clear_bits = 0;

      // Fault log
      raise = {in.shed_event & built(), in.fault};
      pick = 0;
      pick_index = -1;
      for (int s = 0; s < 12; s++) begin
        if (log_pending[s]) begin
          pick[s] = 1;
          pick_index = s;
          break;
        end
      end
      push = pick_index >= 0;
      pop = read_fire && in.paddr == A_LOG && log_q.size() > 0;
      accept = push && (log_q.size() < 8 || pop);
      if (push) begin
        case (pick_index)
          0: entry = {4'd1, 4'hF, time_count[31:8]};
          1: entry = {4'd2, 4'hF, time_count[31:8]};
          2: entry = {4'd3, 1'b0, ocp_phase_held, time_count[31:8]};
          3: entry = {4'd4, 4'hF, time_count[31:8]};
          default: entry = {4'd5, 4'(pick_index - 4), time_count[31:8]};
        endcase
        pushes++;
      end
      if (push && !accept) begin
        set_bits[14] = 1;
        overflows++;
      end
      if (in.fault[2] && (!log_pending[2] || pick[2])) ocp_phase_held = in.ocp_phase;
      if (push && pop && log_q.size() == 8) full_push_pops++;
      if (pop) void'(log_q.pop_front());
      if (accept) log_q.push_back(entry);
      log_pending = (log_pending & ~pick) | raise;
      time_count++;

      // Status sources
      set_bits[1] = in.sample_drop != 0;
      set_bits[2] = in.sample_err != 0;
      set_bits[3] = in.verr_early;
      set_bits[4] = in.stale != 0;
      set_bits[5] = in.defer != 0;
      set_bits[6] = in.start_drop != 0;
      set_bits[7] = in.late != 0;
      set_bits[8] = in.trunc != 0;
      set_bits[9] = in.shed_event != 0;
      set_bits[13:10] = in.fault;
      set_bits[15] = pgood_prev && !in.pgood;
      pgood_prev = in.pgood;

      // Interrupt from the state before this edge
      irq = |(status & irq_en);

      // Counters
      begin
        bit [7:0] sources[6];
        bit clear;
        sources[0] = in.sample_err;
        sources[1] = in.stale;
        sources[2] = in.defer;
        sources[3] = in.start_drop;
        sources[4] = in.late;
        sources[5] = 8'(in.verr_early);
        for (int k = 0; k < 6; k++) begin
          ones  = $countones(sources[k]);
          clear = write_fire && in.paddr == addr_t'('h0A0 + 4 * k) && in.pstrb[1:0] != 0;
          if (clear) counter[k] = 16'(ones);
          else if (counter[k] + ones > 'hFFFF) counter[k] = 'hFFFF;
          else counter[k] = 16'(counter[k] + ones);
        end
      end
      for (int p = 0; p < num_phases; p++) begin
        bit count_write = write_fire && in.paddr == phase_addr(p, 'h1C);
        if (count_write && in.pstrb[1:0] != 0) trunc_count[p] = 16'(in.trunc[p]);
        else if (in.trunc[p] && trunc_count[p] != 'hFFFF) trunc_count[p]++;
        if (count_write && in.pstrb[2]) drop_count[p] = 8'(in.sample_drop[p]);
        else if (in.sample_drop[p] && drop_count[p] != 'hFF) drop_count[p]++;
      end

      // Register writes
      if (write_fire) begin
        case (in.paddr)
          A_CTRL:   if (in.pstrb[0]) ctrl_en = in.pwdata[0];
          A_IRQ_EN: irq_en = 16'((irq_en & ~m) | (in.pwdata & m));
          A_STATUS: clear_bits = 16'(in.pwdata & m);
          default:  ;
        endcase
        if (prog.exists(in.paddr)) begin
          word_t v = (prog[in.paddr] & ~m) | (in.pwdata & m);
          v &= field_mask[in.paddr];
          // A current field changes only when byte 0 or 1 is strobed
          if (is_current[in.paddr]) begin
            if (in.pstrb[1:0] != 0) v = (v & ~32'h3FFF) | sign_extend_current(v);
            else v = (v & ~32'h3FFF) | (prog[in.paddr] & 32'h3FFF);
          end
          prog[in.paddr] = v;
          for (int p = 0; p < num_phases; p++) begin
            if (in.paddr == phase_addr(p, 'hC)) knee_mark[p] = 1;
          end
        end
      end

      // Commit copy and activation
      next_knee_load = 0;
      if (copy) begin
        pend = prog;
        if (clamp_copy()) begin
          set_bits[0] = 1;
          clamp_copies++;
        end
        pend_recip = 26'((64'd1 << 32) / (pend['h040] & 'h7FF));
        for (int p = 0; p < num_phases; p++) begin
          int offset = int'($signed(pend[phase_addr(p, 'h4)][12:0]));
          int gain = int'(pend[phase_addr(p, 'h0)][11:0]);
          pend_ofs[p] = offset * gain;
        end
        knee_pend = knee_mark;
        knee_mark = 0;
        armed = 1;
        copy_clock = now;
        copies++;
      end else if (activate) begin
        act = pend;
        act_recip = pend_recip;
        act_ofs = pend_ofs;
        next_knee_load = knee_pend;
        knee_pend = 0;
        armed = 0;
        activations++;
      end
      knee_load = next_knee_load;
      knee_loads += $countones(knee_load);

      status = (status & ~clear_bits) | set_bits;
      now++;
    endfunction

    // Active settings as the units see them
    function cfg_t active_cfg();
      cfg_t c;
      c = '0;
      c.period = act['h040][10:0];
      c.dt_lh = act['h044][5:0];
      c.dt_hl = act['h044][13:8];
      c.min_on = act['h048][7:0];
      c.min_off = act['h048][15:8];
      c.max_on = act['h04C][10:0];
      c.blank = act['h050][6:0];
      c.adc_lat = act['h050][12:8];
      c.phase_en = act['h054][7:0];
      c.min_phases = act['h054][11:8];
      c.auto_phase = act['h054][12];
      c.bal_en = act['h054][13];
      c.ratio = act['h058][7:0];
      c.curv_min = act['h058][15:8];
      c.persist = act['h058][18:16];
      c.peak_backstop = act['h058][19];
      c.knee_shift = act['h058][22:20];
      c.base_shift = act['h058][26:24];
      c.knee_margin = act['h05C][13:0];
      c.base_bound = act['h060][15:0];
      c.vref_scale = act['h064][11:0];
      c.coef_sel = act['h068][0];
      c.nl_en = act['h068][1];
      c.nl_use_b = act['h068][2];
      c.nl_thresh = act['h068][15:8];
      c.aw_shift = act['h068][18:16];
      c.ff_en = act['h068][3];
      c.lead_en = act['h068][4];
      c.err_avg = act['h068][7:5];
      c.lift_en = act['h068][24];
      c.nl_gain = act['h06C][15:0];
      c.duty_max = act['h070][15:0];
      c.add_th = act['h074][13:0];
      c.drop_th = act['h078][13:0];
      c.bal_gain = act['h07C][7:0];
      c.avg_shift = act['h07C][10:8];
      c.bal_shift = act['h07C][12:11];
      c.trim_max = act['h07C][26:16];
      c.dwell = act['h080][7:0];
      c.shed_count = act['h080][15:8];
      c.bal_ki = act['h0D8][7:0];
      c.vref_target = act['h084][11:0];
      c.ss_interval = act['h088][15:0];
      c.dvfs_interval = act['h088][31:16];
      c.ovp_th = act['h08C][7:0];
      c.uvp_th = act['h08C][15:8];
      c.vdeb = act['h08C][19:16];
      c.release_th = act['h08C][27:20];
      c.ss_taper = act['h08C][28];
      c.pre_track = act['h08C][29];
      c.ocp_limit = act['h090][13:0];
      c.ocp_deb = act['h090][19:16];
      c.hiccup_time = act['h094][15:0];
      c.retry_max = act['h094][19:16];
      c.pg_win = act['h098][7:0];
      c.pg_deb = act['h098][15:8];
      c.slope_margin = act['h09C][7:0];
      c.fit = act['h09C][11:8];
      c.diode = act['h0BC][11:0];
      c.err_scale = act['h0BC][23:16];
      c.neg_limit = act['h0B8][13:0];
      c.coef_a.b0 = act['h0C0][23:0];
      c.coef_a.b1 = act['h0C4][23:0];
      c.coef_a.b2 = act['h0C8][23:0];
      c.coef_a.a1 = act['h0CC][23:0];
      c.coef_a.a2 = act['h0D0][23:0];
      c.coef_a.a3 = act['h0D4][23:0];
      c.coef_b.b0 = act['h0E0][23:0];
      c.coef_b.b1 = act['h0E4][23:0];
      c.coef_b.b2 = act['h0E8][23:0];
      c.coef_b.a1 = act['h0EC][23:0];
      c.coef_b.a2 = act['h0F0][23:0];
      c.coef_b.a3 = act['h0F4][23:0];
      return c;
    endfunction

    function phase_cfg_t active_phase(int p);
      phase_cfg_t c;
      c.gain = act[phase_addr(p, 'h0)][11:0];
      c.offset = act[phase_addr(p, 'h4)][12:0];
      c.inv_l = act[phase_addr(p, 'h8)][15:0];
      c.knee_init = act[phase_addr(p, 'hC)][13:0];
      return c;
    endfunction

    function bit [10:0] next_period();
      return pend['h040][10:0];
    endfunction
  endclass

endpackage
