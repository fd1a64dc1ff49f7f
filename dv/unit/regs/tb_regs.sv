// Unit testbench of fg_regs
`timescale 1ns / 1ps

module tb_regs;
  import fg_pkg::*;
  import regs_model_pkg::*;

  parameter int NUM_PHASES = 6;
  parameter int SAMPLE_WIDTH = 10;
  parameter int WINDOW = 6;

  localparam int MAX_ERRORS = 10;
  localparam int CUR_W = SAMPLE_WIDTH + 2;

  // DUT ports
  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic [  APB_ADDR_W-1:0] paddr = '0;
  logic                    psel = 1'b0;
  logic                    penable = 1'b0;
  logic                    pwrite = 1'b0;
  logic [  APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [             2:0] pprot = '0;
  logic                    pready;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pslverr;
  logic                    irq;

  fg_cfg_if #(.NUM_PHASES(NUM_PHASES)) cfg_bus ();
  fg_stat_if #(.NUM_PHASES(NUM_PHASES)) stat_bus ();
  fg_pwm_if #(.NUM_PHASES(NUM_PHASES)) pwm_bus ();
  fg_trunc_if #(.NUM_PHASES(NUM_PHASES)) trunc_bus ();
  fg_loop_if loop_bus ();
  fg_phase_if #(.NUM_PHASES(NUM_PHASES)) phase_bus ();
  fg_seq_if seq_bus ();

  fg_regs #(
      .NUM_PHASES(NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .WINDOW(WINDOW)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg_bus.source),
      .stat(stat_bus.regs),
      .pwm(pwm_bus.sink),
      .trunc(trunc_bus.sink),
      .loop(loop_bus.sink),
      .phases(phase_bus.sink),
      .seq(seq_bus.sink)
  );

  always #5 clk = ~clk;

  regs_model model;
  string test_name;
  string report_name;
  longint clocks;
  longint budget;
  int errors;
  bit checking;

  // Last access phase seen
  logic [APB_DATA_W-1:0] last_rdata;
  logic last_error;

  // Background stimulus knobs
  int wrap_period;
  int master;
  int event_percent;
  int fault_percent;
  int readback_percent;
  bit sticky_shed_model;
  logic [NUM_PHASES-1:0] shed_sticky;

  // One-clock additions to the random events
  bit force_next;
  logic [FAULT_KINDS-1:0] force_fault;
  logic [NUM_PHASES-1:0] force_shed;

  // Observed activation clocks and knee loads
  longint activate_clock;
  int activate_count;
  logic [NUM_PHASES-1:0] knee_loads_seen;

  function automatic logic [NUM_PHASES-1:0] random_bits(int percent);
    logic [NUM_PHASES-1:0] v;
    for (int p = 0; p < NUM_PHASES; p++) v[p] = ($urandom_range(99) < percent);
    return v;
  endfunction

  function automatic void fail(string reason);
    errors++;
    $display("ERROR clock %0d: %s", clocks, reason);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL %s: %s", report_name, reason);
      $fatal(1);
    end
  endfunction

  // Inputs of this clock for the model
  function automatic inputs_t sample_inputs();
    inputs_t in;
    in.rst_n = rst_n;
    in.psel = psel;
    in.penable = penable;
    in.pwrite = pwrite;
    in.paddr = paddr;
    in.pwdata = pwdata;
    in.pstrb = pstrb;
    in.wrap = pwm_bus.wrap;
    in.sample_drop = 8'(stat_bus.sample_drop);
    in.sample_err = 8'(stat_bus.sample_err);
    in.stale = 8'(stat_bus.stale);
    in.defer = 8'(stat_bus.defer);
    in.start_drop = 8'(stat_bus.start_drop);
    in.late = 8'(stat_bus.late);
    in.trunc = 8'(stat_bus.trunc);
    in.shed_event = 8'(stat_bus.shed_event);
    in.verr_early = stat_bus.verr_early;
    in.fault = stat_bus.fault;
    in.ocp_phase = stat_bus.ocp_phase;
    in.pgood = stat_bus.pgood;
    in.retry_count = stat_bus.retry_count;
    in.brake = stat_bus.brake;
    in.vin_seen = stat_bus.vin_seen;
    for (int p = 0; p < 8; p++) begin
      in.knee[p] = '0;
      in.base_corr[p] = '0;
      in.avg[p] = '0;
      in.trim[p] = '0;
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      in.knee[p] = trunc_bus.knee[p];
      in.base_corr[p] = stat_bus.base_corr[p];
      in.avg[p] = stat_bus.avg[p];
      in.trim[p] = phase_bus.trim[p];
    end
    in.mask = 8'(phase_bus.mask);
    in.shed = 8'(phase_bus.shed);
    in.state = seq_bus.state;
    in.nl_active = loop_bus.nl_active;
    in.duty = loop_bus.duty;
    return in;
  endfunction

  // Compare every output with the model for the inputs of this clock
  task automatic compare(const ref inputs_t in);
    comb_t expected;
    cfg_t  expected_cfg;
    expected = model.outputs(in);

    if (pready !== expected.pready)
      fail($sformatf("pready %b, expected %b", pready, expected.pready));
    if (pslverr !== expected.pslverr)
      fail($sformatf("pslverr %b, expected %b at 0x%03h", pslverr, expected.pslverr, in.paddr));
    if (prdata !== expected.prdata)
      fail($sformatf("prdata 0x%08h, expected 0x%08h at 0x%03h", prdata, expected.prdata, in.paddr
           ));
    if (!checking) return;

    if (cfg_bus.activate !== expected.activate)
      fail($sformatf("activate %b, expected %b", cfg_bus.activate, expected.activate));
    if (cfg_bus.shed_clear !== NUM_PHASES'(expected.shed_clear))
      fail($sformatf("shed_clear 0x%0h, expected 0x%0h", cfg_bus.shed_clear, expected.shed_clear));
    if (irq !== model.irq) fail($sformatf("irq %b, expected %b", irq, model.irq));
    if (cfg_bus.enable !== model.ctrl_en) fail("enable differs");
    if (cfg_bus.commit_armed !== model.armed)
      fail($sformatf("commit_armed %b, expected %b", cfg_bus.commit_armed, model.armed));
    if (model.armed && cfg_bus.next_period !== model.next_period())
      fail($sformatf("next_period %0d, expected %0d", cfg_bus.next_period, model.next_period()));
    if (cfg_bus.knee_load !== NUM_PHASES'(model.knee_load))
      fail($sformatf("knee_load 0x%0h, expected 0x%0h", cfg_bus.knee_load, model.knee_load));
    expected_cfg = model.active_cfg();
    if (cfg_bus.active !== expected_cfg)
      fail($sformatf("active set\n  dut   %h\n  model %h", cfg_bus.active, expected_cfg));
    if (cfg_bus.period_recip !== model.act_recip)
      fail($sformatf("period_recip %0d, expected %0d", cfg_bus.period_recip, model.act_recip));
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (cfg_bus.phase[p] !== model.active_phase(p))
        fail($sformatf(
             "phase %0d settings %h, expected %h", p, cfg_bus.phase[p], model.active_phase(p)));
      if (cfg_bus.ofs_term[p] !== OFS_TERM_W'(model.act_ofs[p]))
        fail($sformatf("ofs_term %0d: %0d, expected %0d", p, cfg_bus.ofs_term[p], model.act_ofs[p]
             ));
    end
  endtask

  // Background events and readbacks of this clock
  function automatic void drive_background();
    pwm_bus.wrap = rst_n && master == wrap_period - 1;
    master = (!rst_n || master >= wrap_period - 1) ? 0 : master + 1;

    stat_bus.sample_drop = random_bits(event_percent);
    stat_bus.sample_err = random_bits(event_percent);
    stat_bus.stale = random_bits(event_percent);
    stat_bus.defer = random_bits(event_percent);
    stat_bus.start_drop = random_bits(event_percent);
    stat_bus.late = random_bits(event_percent);
    stat_bus.trunc = random_bits(event_percent);
    stat_bus.verr_early = $urandom_range(99) < event_percent;
    stat_bus.shed_event = random_bits(fault_percent);
    for (int k = 0; k < FAULT_KINDS; k++) stat_bus.fault[k] = $urandom_range(99) < fault_percent;
    stat_bus.ocp_phase = PHASE_IDX_W'($urandom_range(NUM_PHASES - 1));
    if ($urandom_range(99) < readback_percent) begin
      stat_bus.pgood = $urandom_range(1);
      stat_bus.retry_count = RETRY_W'($urandom);
      stat_bus.brake = 1'($urandom);
      stat_bus.vin_seen = $urandom_range(1);
      for (int p = 0; p < NUM_PHASES; p++) begin
        trunc_bus.knee[p] = CUR_MAX_W'($urandom);
        stat_bus.base_corr[p] = BASE_W'($urandom);
        stat_bus.avg[p] = CUR_MAX_W'($urandom);
        phase_bus.trim[p] = TRIM_W'($urandom);
      end
      phase_bus.mask = NUM_PHASES'($urandom);
      seq_bus.state = seq_state_e'($urandom_range(5));
      loop_bus.nl_active = $urandom_range(1);
      loop_bus.duty = DUTY_W'($urandom);
      if (!sticky_shed_model) phase_bus.shed = NUM_PHASES'($urandom);
    end
    if (sticky_shed_model) phase_bus.shed = shed_sticky;
    if (force_next) begin
      stat_bus.fault = stat_bus.fault | force_fault;
      stat_bus.shed_event = stat_bus.shed_event | force_shed;
      stat_bus.ocp_phase = PHASE_IDX_W'(NUM_PHASES - 1);
      force_next = 1'b0;
    end
  endfunction

  // Per-clock work: stimulus after the rising edge, checks and the model before the next one.
  // The test thread changes its inputs 1 ns after the edge, the background 2 ns after it.
  always @(posedge clk) begin
    #2;
    drive_background();
  end

  always @(negedge clk) begin
    inputs_t in;
    in = sample_inputs();
    compare(in);
    if (psel && penable) begin
      last_rdata = prdata;
      last_error = pslverr;
    end
    if (cfg_bus.activate === 1'b1 && rst_n) begin
      activate_clock = clocks;
      activate_count++;
    end
    if (rst_n) knee_loads_seen |= cfg_bus.knee_load;
    if (sticky_shed_model) begin
      if (!rst_n) shed_sticky = '0;
      else shed_sticky = (shed_sticky & ~cfg_bus.shed_clear) | stat_bus.shed_event;
    end
    model.step(in);
    if (!rst_n) checking = 1'b1;
  end

  task automatic tick();
    @(posedge clk);
    #1;
    clocks++;
    if (clocks > budget) begin
      $display("FAIL %s: clock budget of %0d exceeded", report_name, budget);
      $fatal(1);
    end
  endtask

  task automatic idle(int n);
    repeat (n) tick();
  endtask

  task automatic quiet();
    event_percent = 0;
    fault_percent = 0;
  endtask

  // APB transfers
  task automatic apb_access(logic write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                            logic [3:0] strb);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'($urandom);
    pstrb = write ? strb : 4'($urandom);
    tick();
    penable = 1'b1;
    tick();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'($urandom);
    paddr = 12'($urandom);
    pwdata = 32'($urandom);
    pstrb = 4'($urandom);
  endtask

  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    apb_access(1'b1, addr, data, strb);
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    apb_access(1'b0, addr, '0, '0);
    data = last_rdata;
  endtask

  task automatic expect_read(logic [APB_ADDR_W-1:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== value)
      fail($sformatf("%s: read 0x%08h at 0x%03h, expected 0x%08h", what, data, addr, value));
  endtask

  task automatic reset_dut(int n = 4);
    rst_n = 1'b0;
    idle(n);
    rst_n = 1'b1;
  endtask

  // Commit and wait for its activation
  task automatic commit_and_wait();
    int limit;
    apb_write(ADDR_COMMIT, 32'h1);
    limit = 0;
    while (model.armed && limit < 100000) begin
      tick();
      limit++;
    end
    tick();
  endtask

  function automatic logic [APB_ADDR_W-1:0] phase_reg(int p, logic [4:0] offset);
    return APB_ADDR_W'(ADDR_PHASE_BASE + PHASE_STRIDE * p + offset);
  endfunction

  // Address pool for random traffic
  logic [APB_ADDR_W-1:0] mapped[$];

  function automatic void build_address_pool();
    mapped.delete();
    for (int a = 0; a < 'h200; a += 4) begin
      if (model.kind(APB_ADDR_W'(a)) != K_NONE) mapped.push_back(APB_ADDR_W'(a));
    end
  endfunction

  function automatic logic [APB_ADDR_W-1:0] random_address();
    int r = $urandom_range(99);
    if (r < 80) return mapped[$urandom_range(mapped.size()-1)];
    if (r < 90) return APB_ADDR_W'($urandom);
    return mapped[$urandom_range(mapped.size()-1)] | APB_ADDR_W'($urandom_range(1, 3));
  endfunction

  task automatic random_access();
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    addr = random_address();
    if ($urandom_range(9) == 0) addr = ADDR_FAULT_LOG;
    data = $urandom;
    if ($urandom_range(3) == 0) data = data & 32'h0000_00FF;
    strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
    if (addr == ADDR_COMMIT && $urandom_range(1)) data[0] = 1'b1;
    apb_access(1'($urandom_range(1)), addr, data, strb);
    idle($urandom_range(0, 2) == 0 ? $urandom_range(1, 5) : 0);
  endtask

  // Reset values of every register
  task automatic test_reset_values();
    logic [31:0] expected[logic [APB_ADDR_W-1:0]];
    quiet();
    readback_percent = 0;
    idle(3);
    expected[ADDR_ID] = 32'h0100_0046 | (NUM_PHASES << 8) | (SAMPLE_WIDTH << 12) | (WINDOW << 16);
    expected[ADDR_PERIOD] = 450;
    expected[ADDR_DEADTIME] = 'h0808;
    expected[ADDR_ON_LIMITS] = 'h0804;
    expected[ADDR_MAX_ON] = 1500;
    expected[ADDR_SENSE] = 'h040C;
    expected[ADDR_PHASE_CFG] = 'h100 | ((1 << NUM_PHASES) - 1);
    expected[ADDR_SAT_CFG] = 'h0322_0418;
    expected[ADDR_BASE_BOUND] = 'h100;
    expected[ADDR_VREF_SCALE] = 'h400;
    expected[ADDR_VLOOP_CFG] = 'h34000;
    expected[ADDR_DUTY_MAX] = 'hE000;
    expected[ADDR_ADD_TH] = 'h1FFF;
    expected[ADDR_BALANCE] = 'h0100_0400;
    expected[ADDR_PHASE_TIMING] = 8;
    expected[ADDR_SLEW] = 'h0040_0040;
    expected[ADDR_VPROT] = 'h4_4040;
    expected[ADDR_OCP] = 'h4_1FFF;
    expected[ADDR_HICCUP] = 'h3_0400;
    expected[ADDR_PGOOD] = 'h1010;
    expected[ADDR_SAT_MARGIN] = 'h18;
    expected[ADDR_PRECHECK] = 0;
    expected[ADDR_DISCHARGE] = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      expected[phase_reg(p, PH_GAIN)] = 'h800;
      expected[phase_reg(p, PH_KNEE_INIT)] = 'h1FFF;
    end
    for (int a = 0; a < 'h300; a += 4) begin
      logic [APB_ADDR_W-1:0] addr = APB_ADDR_W'(a);
      if (model.kind(
              addr
          ) == K_RW || model.kind(
              addr
          ) == K_COUNTER || addr == ADDR_CTRL || addr == ADDR_COMMIT || addr == ADDR_STATUS ||
              addr == ADDR_IRQ_EN || addr == ADDR_ID) begin
        expect_read(addr, expected.exists(addr) ? expected[addr] : 0, "reset value");
        if (last_error) fail($sformatf("error on mapped 0x%03h", addr));
      end else begin
        apb_read(addr, last_rdata);
        if (model.kind(addr) == K_NONE && !last_error)
          fail($sformatf("no error on unmapped 0x%03h", addr));
      end
    end
    for (int a = 1; a < 'h40; a++) if (a % 4 != 0) apb_read(APB_ADDR_W'(a), last_rdata);
  endtask

  // Every access type, byte strobes and errors
  task automatic test_access();
    logic [31:0] data;
    event_percent = 3;
    fault_percent = 0;
    readback_percent = 20;
    for (int round = 0; round < 4; round++) begin
      foreach (mapped[i]) begin
        data = $urandom;
        apb_write(mapped[i], data, 4'($urandom));
        apb_write(mapped[i], ~data, 4'hF);
        apb_read(mapped[i], data);
        apb_write(mapped[i], data, 4'h0);
        apb_read(mapped[i], data);
      end
    end

    // Errors: unaligned, unmapped, read-only and absent phases
    for (int k = 0; k < 200; k++) begin
      logic [APB_ADDR_W-1:0] addr = APB_ADDR_W'($urandom);
      apb_access(1'($urandom_range(1)), addr, $urandom, 4'($urandom));
    end
    for (int p = NUM_PHASES; p < 8; p++) begin
      apb_write(phase_reg(p, PH_GAIN), 'h123);
      if (!last_error) fail("write to an absent phase accepted");
      apb_read(phase_reg(p, PH_KNEE), data);
      if (!last_error) fail("read of an absent phase accepted");
    end
    foreach (mapped[i]) begin
      if (model.kind(mapped[i]) == K_RO || model.kind(mapped[i]) == K_POP) begin
        apb_write(mapped[i], $urandom, 4'hF);
        if (!last_error) fail($sformatf("read-only write accepted at 0x%03h", mapped[i]));
        apb_write(mapped[i], $urandom, 4'h0);
        if (last_error) fail($sformatf("no-strobe write flagged at 0x%03h", mapped[i]));
      end
    end
    apb_write(12'h041, 32'h1, 4'hF);
    if (!last_error) fail("unaligned write accepted");
    apb_write(12'h300, 32'h1, 4'h0);
    if (last_error) fail("no-strobe write to an unmapped address flagged");
  endtask

  // Commit at every clock position of the frame
  task automatic test_commit_timing();
    int periods[4] = '{7, 31, 33, 96};
    longint copy_clock;
    longint expected_clock;
    quiet();
    readback_percent = 0;
    foreach (periods[i]) begin
      wrap_period = periods[i];
      for (int position = 0; position < wrap_period; position++) begin
        apb_write(ADDR_PERIOD, 112 + $urandom_range(1388));
        apb_write(phase_reg($urandom_range(NUM_PHASES - 1), PH_OFFSET), $urandom);
        // The COMMIT access phase lands on the chosen master position
        while (master != (position + wrap_period - 1) % wrap_period) tick();
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b1;
        paddr = ADDR_COMMIT;
        pwdata = 32'h1;
        pstrb = 4'h1;
        tick();
        penable = 1'b1;
        copy_clock = clocks;
        // The first wrap whose clock is at least PREP_CLOCKS after the copy clock
        begin
          int m = position;
          longint c = copy_clock;
          while (!(m == wrap_period - 1 && c - copy_clock >= PREP_CLOCKS)) begin
            m = (m + 1) % wrap_period;
            c++;
          end
          expected_clock = c;
        end
        activate_count = 0;
        tick();
        psel = 1'b0;
        penable = 1'b0;
        if (last_error) fail("commit refused");
        // A second commit while armed is refused
        if (expected_clock - clocks > 3) begin
          apb_write(ADDR_COMMIT, 32'h1, 4'h1);
          if (!last_error) fail("second commit accepted while in flight");
        end
        while (clocks <= expected_clock + 1) tick();
        if (activate_count != 1 || activate_clock != expected_clock)
          fail($sformatf(
               "period %0d position %0d: activation at %0d (%0d seen), expected %0d",
               wrap_period,
               position,
               activate_clock,
               activate_count,
               expected_clock
               ));
      end
    end
  endtask

  // Clamps and CFG_ERR
  task automatic test_clamps();
    int edges_period[] = '{0, 1, 111, 112, 113, 450, 1499, 1500, 1501, 2047};
    int edges_small[] = '{0, 1, 3, 4, 5, 8, 63};
    int edges_byte[] = '{0, 1, 2, 4, 8, 100, 254, 255};
    logic [31:0] data;
    quiet();
    wrap_period = 5;
    for (int k = 0; k < 250; k++) begin
      int period = edges_period[$urandom_range(edges_period.size()-1)];
      if ($urandom_range(1)) period = $urandom_range(2047);
      apb_write(ADDR_PERIOD, period);
      apb_write(ADDR_DEADTIME, edges_small[$urandom_range(edges_small.size()-1
                )] | (edges_small[$urandom_range(edges_small.size()-1)] << 8));
      apb_write(ADDR_ON_LIMITS, edges_byte[$urandom_range(edges_byte.size()-1
                )] | (edges_byte[$urandom_range(edges_byte.size()-1)] << 8));
      case ($urandom_range(
          3
      ))
        0: apb_write(ADDR_MAX_ON, $urandom_range(2047));
        1: apb_write(ADDR_MAX_ON, $urandom_range(8));
        2: apb_write(ADDR_MAX_ON, period + $urandom_range(2) - 1);
        default: apb_write(ADDR_MAX_ON, 1500);
      endcase
      apb_write(ADDR_SENSE, $urandom_range(3) == 0 ? 0 : $urandom);
      apb_write(ADDR_PHASE_CFG, $urandom_range(3) == 0 ? ($urandom & 32'hFFFF_FF00) : $urandom);
      apb_write(ADDR_SAT_CFG, $urandom);
      // About a third of the sets are legal as written
      if ($urandom_range(2) == 0) begin
        period = $urandom_range(112, 1500);
        apb_write(ADDR_PERIOD, period);
        apb_write(ADDR_DEADTIME, $urandom_range(4, 20) | ($urandom_range(4, 20) << 8));
        apb_write(ADDR_ON_LIMITS, $urandom_range(1, 30) | ($urandom_range(1, 30) << 8));
        apb_write(ADDR_MAX_ON, $urandom_range(30, period));
        apb_write(ADDR_SENSE, $urandom_range(1, 31) << 8 | $urandom_range(127));
        apb_write(ADDR_PHASE_CFG, $urandom_range(1, (1 << NUM_PHASES) - 1) | ($urandom_range(
                  1, NUM_PHASES) << 8) | ($urandom_range(3) << 12));
        apb_write(ADDR_SAT_CFG, ($urandom & 32'h07F8_FFFF) | ($urandom_range(1, 4) << 16));
      end
      apb_write(ADDR_STATUS, 32'h1);
      commit_and_wait();
      apb_read(ADDR_STATUS, data);
      // The programmed set keeps what was written
      apb_read(ADDR_PERIOD, data);
      if (data != period) fail($sformatf("programmed PERIOD %0d, written %0d", data, period));
    end
    if (model.clamp_copies == 0 || model.clamp_copies == model.copies)
      fail("clamp mix not exercised");
  endtask

  // W1C against a hardware set, and the interrupt
  task automatic test_status();
    logic [31:0] data;
    quiet();
    readback_percent = 10;
    apb_write(ADDR_IRQ_EN, 32'hFFFF);
    for (int k = 0; k < 400; k++) begin
      event_percent = $urandom_range(0, 30);
      fault_percent = $urandom_range(0, 5);
      if ($urandom_range(3) == 0) apb_write(ADDR_IRQ_EN, $urandom, 4'($urandom));
      apb_write(ADDR_STATUS, $urandom, 4'($urandom));
      apb_write(ADDR_STATUS, 32'hFFFF);
      idle($urandom_range(0, 3));
      stat_bus.pgood = 1'b1;
      idle(1);
    end
    // Same-clock set and clear, bit by bit
    quiet();
    for (int b = 1; b < 10; b++) begin
      apb_write(ADDR_STATUS, 32'hFFFF);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = ADDR_STATUS;
      pwdata = 32'hFFFF;
      pstrb = 4'h3;
      tick();
      penable = 1'b1;
      event_percent = 100;
      fault_percent = 100;
      tick();
      quiet();
      psel = 1'b0;
      penable = 1'b0;
      apb_read(ADDR_STATUS, data);
      if (data[ST_SAT_FAULT:ST_SAMPLE_DROP] != '1)
        fail($sformatf("set lost to a same-clock clear: 0x%04h", data));
    end
  endtask

  // Counters: clear against increment, and saturation
  task automatic test_counters();
    logic [31:0] data;
    quiet();
    readback_percent = 0;
    for (int k = 0; k < 300; k++) begin
      logic [APB_ADDR_W-1:0] addr;
      if ($urandom_range(1)) addr = APB_ADDR_W'(ADDR_CNT_SAMPLE_ERR + 4 * $urandom_range(5));
      else addr = phase_reg($urandom_range(NUM_PHASES - 1), PH_COUNT);
      event_percent = $urandom_range(0, 60);
      apb_write(addr, $urandom, 4'($urandom));
      apb_read(addr, data);
    end
    // Events in the clearing clock are counted
    quiet();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = ADDR_CNT_STALE;
    pwdata = 0;
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    event_percent = 100;
    tick();
    quiet();
    psel = 1'b0;
    penable = 1'b0;
    expect_read(ADDR_CNT_STALE, NUM_PHASES, "count in the clearing clock");

    // Saturation
    event_percent = 100;
    idle(65536 + 10);
    quiet();
    expect_read(ADDR_CNT_SAMPLE_ERR, 32'hFFFF, "saturated counter");
    expect_read(ADDR_CNT_VERR_EARLY, 32'hFFFF, "saturated counter");
    expect_read(phase_reg(0, PH_COUNT), 32'h00FF_FFFF, "saturated phase count");
  endtask

  // Fault log: priority, pop with push, overflow
  task automatic test_log();
    logic [31:0] data;
    quiet();
    readback_percent = 0;
    // Every source in one clock is logged in priority order
    force_fault = '1;
    force_shed = '1;
    force_next = 1'b1;
    idle(20);
    for (int s = 0; s < FAULT_KINDS + NUM_PHASES && s < LOG_DEPTH; s++) begin
      int cause[4] = '{1, 2, 3, 4};
      apb_read(ADDR_FAULT_LOG, data);
      if (s < FAULT_KINDS && data[31:28] != cause[s])
        fail($sformatf("entry %0d cause %0d", s, data[31:28]));
      if (s >= FAULT_KINDS && (data[31:28] != 5 || data[27:24] != s - FAULT_KINDS))
        fail($sformatf("entry %0d: 0x%08h", s, data));
    end
    while (model.log_q.size() > 0) apb_read(ADDR_FAULT_LOG, data);
    apb_read(ADDR_FAULT_LOG, data);
    if (data != 0) fail("empty log read nonzero");
    if (FAULT_KINDS + NUM_PHASES > LOG_DEPTH && !model.status[ST_LOG_OVF])
      fail("overflow not flagged");

    // Random pushes against pops
    for (int k = 0; k < 600; k++) begin
      fault_percent = $urandom_range(0, 20);
      if ($urandom_range(2) == 0) apb_read(ADDR_FAULT_LOG, data);
      else if ($urandom_range(1)) apb_read(ADDR_LOG_STATUS, data);
      else idle($urandom_range(1, 4));
    end
    quiet();
    if (model.overflows == 0) fail("no overflow exercised");
    if (model.full_push_pops == 0) fail("no push and pop of a full log in one clock");
  endtask

  // Shed bits: clear against a new shed
  task automatic test_shed();
    logic [31:0] data;
    quiet();
    readback_percent  = 0;
    sticky_shed_model = 1'b1;
    for (int k = 0; k < 300; k++) begin
      fault_percent = $urandom_range(0, 30);
      apb_write(ADDR_SHED, $urandom, 4'($urandom));
      apb_read(ADDR_SHED, data);
    end
    quiet();
    force_fault = '0;
    force_shed  = '1;
    force_next  = 1'b1;
    idle(1);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = ADDR_SHED;
    pwdata = 32'hFF;
    pstrb = 4'h1;
    tick();
    penable = 1'b1;
    force_shed = NUM_PHASES'(1);
    force_next = 1'b1;
    tick();
    psel = 1'b0;
    penable = 1'b0;
    expect_read(ADDR_SHED, 1, "new shed wins over the clear");
    sticky_shed_model = 1'b0;
  endtask

  // Knee marks and their load at activation
  task automatic test_knee_load();
    quiet();
    readback_percent = 0;
    for (int k = 0; k < 40; k++) begin
      wrap_period = $urandom_range(3, 60);
      for (int p = 0; p < NUM_PHASES; p++) begin
        if ($urandom_range(1)) apb_write(phase_reg(p, PH_KNEE_INIT), $urandom, 4'($urandom));
      end
      apb_write(ADDR_COMMIT, 32'h1);
      // Writes while armed belong to the next commit
      for (int p = 0; p < NUM_PHASES; p++) begin
        if ($urandom_range(3) == 0) apb_write(phase_reg(p, PH_KNEE_INIT), $urandom);
      end
      while (model.armed) tick();
      idle(2);
    end
    if (model.knee_loads == 0) fail("no knee load seen");
  endtask

  // A current field after a write, worked out from the register map alone. Only bytes 0 and
  // 1 reach the field, so a write that strobes neither keeps it, the reset value included.
  function automatic logic [31:0] current_write(logic [31:0] old_word, logic [31:0] data,
                                                logic [3:0] strb, logic [31:0] other_fields);
    logic [31:0] mask;
    logic [31:0] merged;
    logic [13:0] field;
    mask   = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    merged = (old_word & ~mask) | (data & mask);
    field  = old_word[13:0];
    if (strb[1:0] != 2'b00) field = 14'($signed(merged[CUR_W-1:0]));
    return (merged & other_fields) | 32'(field);
  endfunction

  // Current fields under every strobe pattern, from their reset values on
  task automatic test_current_strobes();
    logic [APB_ADDR_W-1:0] field_addr[$];
    logic [31:0] other_fields[$];
    logic [31:0] expected[$];
    logic [NUM_PHASES-1:0] marked;
    logic [31:0] data;
    logic [3:0] strb;
    int pick;
    quiet();
    readback_percent = 0;

    field_addr = '{ADDR_KNEE_MARGIN, ADDR_ADD_TH, ADDR_DROP_TH, ADDR_OCP, ADDR_DISCHARGE};
    other_fields = '{32'h0, 32'h0, 32'h0, 32'h000F_0000, 32'h0};
    expected = '{32'h0, 32'h1FFF, 32'h0, 32'h0004_1FFF, 32'h0};
    for (int p = 0; p < NUM_PHASES; p++) begin
      field_addr.push_back(phase_reg(p, PH_KNEE_INIT));
      other_fields.push_back(32'h0);
      expected.push_back(32'h1FFF);
    end

    // High bytes alone leave the reset values, and a KNEE_INIT write still marks its phase
    marked = '0;
    foreach (field_addr[i]) begin
      strb = (i % 2 == 0 || field_addr[i] == ADDR_OCP) ? 4'h4 : 4'h8;
      data = (field_addr[i] == ADDR_OCP) ? 32'h0002_0000 : 32'hFFFF_FFFF;
      apb_write(field_addr[i], data, strb);
      expected[i] = current_write(expected[i], data, strb, other_fields[i]);
      expect_read(field_addr[i], expected[i], "current field after a high-byte write");
      if (i >= 5) marked[i-5] = 1'b1;
    end
    if (expected[1] != 32'h1FFF || expected[3] != 32'h0002_1FFF)
      fail("reference of the high-byte writes");
    knee_loads_seen = '0;
    commit_and_wait();
    idle(2);
    if (cfg_bus.active.ocp_limit !== 14'h1FFF || cfg_bus.active.add_th !== 14'h1FFF)
      fail($sformatf(
           "active OCP_LIMIT 0x%04h and ADD_TH 0x%04h after high-byte writes",
           cfg_bus.active.ocp_limit,
           cfg_bus.active.add_th
           ));
    if (cfg_bus.active.ocp_deb !== DEB_W'(2)) fail("OCP_DEB not written by byte 2");
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (cfg_bus.phase[p].knee_init !== 14'h1FFF)
        fail($sformatf(
             "phase %0d active KNEE_INIT 0x%04h after a high-byte write",
             p,
             cfg_bus.phase[p].knee_init
             ));
    end
    if (knee_loads_seen !== marked)
      fail($sformatf(
           "knee loads 0x%0h after high-byte writes, expected 0x%0h", knee_loads_seen, marked));

    // Random strobes and data on every current field
    for (int k = 0; k < 600; k++) begin
      pick = $urandom_range(field_addr.size() - 1);
      strb = 4'($urandom);
      data = $urandom;
      if ($urandom_range(3) == 0) data[CUR_W-1] = 1'b1;
      apb_write(field_addr[pick], data, strb);
      if (strb != 4'h0)
        expected[pick] = current_write(expected[pick], data, strb, other_fields[pick]);
      expect_read(field_addr[pick], expected[pick], "current field after a random write");
      if ($urandom_range(49) == 0) commit_and_wait();
    end
  endtask

  // Reset in mid-traffic, then an access in the first clock after reset
  task automatic test_reset_mid();
    logic [31:0] data;
    readback_percent = 20;
    for (int k = 0; k < 60; k++) begin
      event_percent = 10;
      fault_percent = 5;
      wrap_period   = $urandom_range(3, 80);
      repeat ($urandom_range(1, 30)) random_access();
      // Assert reset inside a transfer
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'($urandom_range(1));
      paddr = random_address();
      pwdata = $urandom;
      pstrb = 4'hF;
      tick();
      penable = $urandom_range(1);
      rst_n   = 1'b0;
      tick();
      idle($urandom_range(0, 3));
      // Setup phase during reset, access phase in the first clock after it
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'($urandom_range(1));
      paddr = mapped[$urandom_range(mapped.size()-1)];
      pwdata = $urandom;
      pstrb = 4'hF;
      tick();
      rst_n   = 1'b1;
      penable = 1'b1;
      tick();
      if (!last_error && model.kind(paddr) == K_NONE) fail("unmapped access after reset");
      psel = 1'b0;
      penable = 1'b0;
      apb_read(ADDR_PERIOD, data);
    end
  endtask

  // Everything at once
  task automatic test_random(int transfers);
    readback_percent = 10;
    for (int k = 0; k < transfers; k++) begin
      if (k % 200 == 0) begin
        event_percent = $urandom_range(0, 20);
        fault_percent = $urandom_range(0, 3);
        wrap_period   = $urandom_range(2, 120);
      end
      random_access();
    end
  endtask

  initial begin
    test_name = "random";
    void'($value$plusargs("TEST=%s", test_name));
    report_name = test_name;
    void'($value$plusargs("NAME=%s", report_name));
    model = new(NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    build_address_pool();
    clocks = 0;
    errors = 0;
    checking = 1'b0;
    wrap_period = 40;
    master = 0;
    event_percent = 0;
    fault_percent = 0;
    readback_percent = 100;
    sticky_shed_model = 1'b0;
    shed_sticky = '0;
    force_next = 1'b0;
    force_fault = '0;
    force_shed = '0;
    knee_loads_seen = '0;
    stat_bus.pgood = 1'b0;
    stat_bus.brake = 1'b0;
    phase_bus.shed = '0;

    case (test_name)
      "reset_values": budget = 3000;
      "access": budget = 40000;
      "commit_timing": budget = 40000;
      "clamps": budget = 60000;
      "status": budget = 30000;
      "counters": budget = 100000;
      "log": budget = 10000;
      "shed": budget = 10000;
      "knee_load": budget = 10000;
      "current_strobes": budget = 60000;
      "reset_mid": budget = 20000;
      "rand_init": budget = 20000;
      default: budget = 200000;
    endcase

    reset_dut(3);

    case (test_name)
      "reset_values": test_reset_values();
      "access": test_access();
      "commit_timing": test_commit_timing();
      "clamps": test_clamps();
      "status": test_status();
      "counters": test_counters();
      "log": test_log();
      "shed": test_shed();
      "knee_load": test_knee_load();
      "current_strobes": test_current_strobes();
      "reset_mid": test_reset_mid();
      "rand_init": test_random(1500);
      "random": test_random(20000);
      default: begin
        $display("FAIL %s: unknown test", report_name);
        $fatal(1);
      end
    endcase
    idle(4);

    if (model.copies == 0 && test_name inside {"commit_timing", "clamps", "knee_load", "random",
                                                "current_strobes"})
      fail("no commit was made");
    if (errors != 0) begin
      $display("FAIL %s: %0d mismatches", report_name, errors);
      $fatal(1);
    end
    $display("%0d clocks, %0d commits (%0d clamped), %0d log pushes, %0d overflows", clocks,
             model.copies, model.clamp_copies, model.pushes, model.overflows);
    $display("PASS %s", report_name);
    $finish;
  end

endmodule
