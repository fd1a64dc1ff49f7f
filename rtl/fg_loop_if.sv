// Voltage loop outputs: duty command, accepted error samples, fast add
interface fg_loop_if;
  import fg_pkg::*;

  logic        [DUTY_W-1:0] duty;
  // Marks a new command for the checkers and testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     duty_update;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     err_valid;
  logic signed [VERR_W-1:0] err;
  logic                     nl_active;
  logic                     add_all;
  logic                     ready;

  modport source(
      output duty,
      output duty_update,
      output err_valid,
      output err,
      output nl_active,
      output add_all,
      output ready
  );

  modport sink(
      input duty,
      input duty_update,
      input err_valid,
      input err,
      input nl_active,
      input add_all,
      input ready
  );
endinterface
