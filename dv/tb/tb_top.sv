// Top-level testbench: the DUT, clock, reset and the per-clock port snapshot
`timescale 1ps / 1ps

module tb_top;
  import fg_pkg::*;
  import fg_tb_pkg::*;
  import fg_model_pkg::*;

  parameter int NUM_PHASES = 6;
  parameter int SAMPLE_WIDTH = 10;
  parameter int WINDOW = 6;

  // 450 MHz
  localparam int HALF_PERIOD = 1111;
  localparam int SNAP_DELAY = 500;

  logic clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  fg_tb_if bus (.clk(clk));

  logic [NUM_PHASES-1:0] isense_strobe;
  logic [NUM_PHASES-1:0] isense_valid;
  logic [NUM_PHASES*SAMPLE_WIDTH-1:0] isense_code;
  logic [NUM_PHASES-1:0] hs_on;
  logic [NUM_PHASES-1:0] ls_on;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    assign isense_valid[p] = bus.isense_valid[p];
    assign isense_code[p*SAMPLE_WIDTH+:SAMPLE_WIDTH] = bus.isense_code[p][SAMPLE_WIDTH-1:0];
  end
  assign bus.isense_strobe = 8'(isense_strobe);
  assign bus.hs_on = 8'(hs_on);
  assign bus.ls_on = 8'(ls_on);

  fg_top #(
      .NUM_PHASES(NUM_PHASES),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .WINDOW(WINDOW)
  ) u_dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .paddr(bus.paddr),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .pwdata(bus.pwdata),
      .pstrb(bus.pstrb),
      .pprot(bus.pprot),
      .pready(bus.pready),
      .prdata(bus.prdata),
      .pslverr(bus.pslverr),
      .isense_strobe(isense_strobe),
      .isense_valid(isense_valid),
      .isense_code(isense_code),
      .verr_valid(bus.verr_valid),
      .verr_code(bus.verr_code),
      .vin_valid(bus.vin_valid),
      .vin_code(bus.vin_code),
      .vref_code(bus.vref_code),
      .hs_on(hs_on),
      .ls_on(ls_on),
      .irq(bus.irq),
      .pgood(bus.pgood)
  );

  fg_scoreboard sb;
  fg_test_base test;
  longint cycle;
  bit reset_edge;
  int port_errors;
  string port_first_error;

  // Running digest of the ports, one line per clock with +PORT_DIGEST=FILE
  longint unsigned port_digest = 64'hCBF2_9CE4_8422_2325;
  int digest_fd;

  function automatic longint unsigned digest_mix(longint unsigned digest, longint unsigned value);
    return (digest ^ value) * 64'h0000_0100_0000_01B3;
  endfunction

  function automatic longint unsigned digest_snap(longint unsigned digest, fg_port_snap_t snap);
    digest = digest_mix(digest, {snap.rst_n, snap.psel, snap.penable, snap.pwrite, snap.pstrb,
                                 snap.paddr, snap.pready, snap.pslverr, snap.irq, snap.pgood});
    digest = digest_mix(digest, {snap.pwdata, snap.prdata});
    digest = digest_mix(digest, {snap.isense_strobe, snap.isense_valid, snap.hs_on, snap.ls_on});
    digest = digest_mix(digest, {snap.verr_valid, snap.verr_code, snap.vin_valid, snap.vin_code,
                                 snap.vref_code});
    for (int p = 0; p < 8; p++) digest = digest_mix(digest, 64'(snap.isense_code[p]));
    return digest;
  endfunction

  function automatic void port_error(string msg);
    port_errors++;
    if (port_first_error == "") port_first_error = msg;
    if (port_errors <= 10) $display("[%0t] ports: %s", $time, msg);
  endfunction

  // Snapshot of clock t, taken after the inputs of clock t have settled
  always @(negedge clk) begin : sample_ports
    fg_port_snap_t snap;
    #SNAP_DELAY;
    snap.cycle = cycle;
    snap.rst_n = bus.rst_n;
    snap.paddr = bus.paddr;
    snap.psel = bus.psel;
    snap.penable = bus.penable;
    snap.pwrite = bus.pwrite;
    snap.pwdata = bus.pwdata;
    snap.pstrb = bus.pstrb;
    snap.pready = bus.pready;
    snap.prdata = bus.prdata;
    snap.pslverr = bus.pslverr;
    snap.isense_strobe = bus.isense_strobe;
    snap.isense_valid = bus.isense_valid;
    for (int p = 0; p < 8; p++) snap.isense_code[p] = (p < NUM_PHASES) ? bus.isense_code[p] : '0;
    snap.verr_valid = bus.verr_valid;
    snap.verr_code = bus.verr_code;
    snap.vin_valid = bus.vin_valid;
    snap.vin_code = bus.vin_code;
    snap.vref_code = bus.vref_code;
    snap.hs_on = bus.hs_on;
    snap.ls_on = bus.ls_on;
    snap.irq = bus.irq;
    snap.pgood = bus.pgood;
    if (sb != null) sb.sample(snap);
    port_digest = digest_snap(port_digest, snap);
    if (digest_fd != 0) $fdisplay(digest_fd, "%0d %016h", cycle, port_digest);

    // Reset behaviour at the ports
    if (bus.rst_n !== 1'b1 && cycle > 0 &&
        (bus.pready !== 1'b0 || bus.prdata !== '0 || bus.pslverr !== 1'b0))
      port_error($sformatf("APB outputs not low in reset clock %0d", cycle));
    if (reset_edge &&
        (bus.hs_on !== '0 || bus.ls_on !== '0 || bus.isense_strobe !== '0 ||
         bus.vref_code !== '0 || bus.irq !== 1'b0 || bus.pgood !== 1'b0))
      port_error($sformatf("outputs not low in clock %0d after a reset edge", cycle));
    reset_edge = (bus.rst_n !== 1'b1);
    cycle++;
  end

  initial begin : main
    string test_name;
    string digest_path;
    int mismatches;

    if ($value$plusargs("PORT_DIGEST=%s", digest_path)) begin
      digest_fd = $fopen(digest_path, "w");
      if (digest_fd == 0) $fatal(1, "cannot open %s", digest_path);
    end
    sb = new(NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regulate";
    test = create_test(test_name);
    if (test == null) begin
      $display("FAIL %s: no such test", test_name);
      $fatal(1, "unknown test");
    end
    test.connect(bus, NUM_PHASES, SAMPLE_WIDTH, WINDOW);
    test.sb = sb;
    test.env.mon.sb = sb;
    dump_sb = sb;
    dump_open($sformatf(
              "phases %0d width %0d window %0d test %s", NUM_PHASES, SAMPLE_WIDTH, WINDOW, test_name
              ));
    test.run();
    mismatches = sb.report();
    $display("port digest %016h over %0d clocks", port_digest, cycle);
    if (digest_fd != 0) $fclose(digest_fd);
    if (port_errors != 0) test.fail({"port check: ", port_first_error});
    if (mismatches != 0) test.fail($sformatf("scoreboard reported %0d mismatches", mismatches));
    if (test.failed) begin
      $display("FAIL %s: %s", test_name, test.reason);
      $fatal(1, "test failed");
    end
    $display("PASS %s", test_name);
    $finish;
  end
endmodule
