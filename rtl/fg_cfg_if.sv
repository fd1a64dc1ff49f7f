// Active settings from the register block to every unit
interface fg_cfg_if #(
    parameter int NUM_PHASES = 6
);
  import fg_pkg::*;

  cfg_t                    active;
  phase_cfg_t              phase         [NUM_PHASES];
  logic signed [OFS_TERM_W-1:0] ofs_term [NUM_PHASES];
  logic [RECIP_W-1:0]      period_recip;

  // Commit in flight: the period that its activation brings
  logic                    commit_armed;
  logic [PERIOD_W-1:0]     next_period;

  // High in the wrap clock whose closing edge activates a commit
  logic                    activate;
  logic [NUM_PHASES-1:0]   knee_load;

  // Live controls
  logic                    enable;
  logic [NUM_PHASES-1:0]   shed_clear;

  modport source(
      output active,
      output phase,
      output ofs_term,
      output period_recip,
      output commit_armed,
      output next_period,
      output activate,
      output knee_load,
      output enable,
      output shed_clear
  );

  modport sink(
      input active,
      input phase,
      input ofs_term,
      input period_recip,
      input commit_armed,
      input next_period,
      input activate,
      input knee_load,
      input enable,
      input shed_clear
  );
endinterface
