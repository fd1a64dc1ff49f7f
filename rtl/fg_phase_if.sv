// Phase set, interleave offsets and balance trims from fg_phase
interface fg_phase_if #(
    parameter int NUM_PHASES = 6
);
  import fg_pkg::*;

  // Changes only on the wrap edge
  logic [NUM_PHASES-1:0]    mask;
  logic [PERIOD_W-1:0]      offset [NUM_PHASES];
  logic [3:0]               count;

  logic signed [TRIM_W-1:0] trim   [NUM_PHASES];
  logic [NUM_PHASES-1:0]    shed;
  logic                     sat_fault;

  modport source(
      output mask,
      output offset,
      output count,
      output trim,
      output shed,
      output sat_fault
  );

  modport sink(
      input mask,
      input offset,
      input count,
      input trim,
      input shed,
      input sat_fault
  );
endinterface
