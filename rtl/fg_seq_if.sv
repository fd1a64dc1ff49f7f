// Run state, kill and reference code from fg_seq
interface fg_seq_if;
  import fg_pkg::*;

  seq_state_e        state;
  logic              run;
  kill_e             kill;
  logic [VREF_W-1:0] vref;
  logic              restart;

  modport source(
      output state,
      output run,
      output kill,
      output vref,
      output restart
  );

  modport sink(
      input state,
      input run,
      input kill,
      input vref,
      input restart
  );
endinterface
