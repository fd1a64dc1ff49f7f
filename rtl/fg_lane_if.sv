// Trimmed sample lanes, one per group of four phases
interface fg_lane_if #(
    parameter int NUM_LANES = 2,
    parameter int CUR_W = 12
);
  import fg_pkg::*;

  logic                    valid   [NUM_LANES];
  logic                    drop    [NUM_LANES];
  logic [PHASE_IDX_W-1:0]  phase   [NUM_LANES];
  logic signed [CUR_W-1:0] current [NUM_LANES];
  tag_t                    tag     [NUM_LANES];

  modport source(
      output valid,
      output drop,
      output phase,
      output current,
      output tag
  );

  modport sink(
      input valid,
      input drop,
      input phase,
      input current,
      input tag
  );
endinterface
