// Truncation requests and per-cycle detection results from fg_satdet
interface fg_trunc_if #(
    parameter int NUM_PHASES = 6
);
  import fg_pkg::*;

  logic [NUM_PHASES-1:0]       req;
  logic [CYC_W-1:0]            req_cyc  [NUM_PHASES];

  // Read by the checkers and testbenches, not by another unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PHASES-1:0]       confirm;
  logic [NUM_PHASES-1:0]       peak_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [CUR_MAX_W-1:0] knee     [NUM_PHASES];

  modport source(
      output req,
      output req_cyc,
      output confirm,
      output peak_mode,
      output knee
  );

  modport sink(
      input req,
      input req_cyc,
      input confirm,
      input peak_mode,
      input knee
  );
endinterface
