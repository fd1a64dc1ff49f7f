// Fault log: pending bits per source, an eight-entry FIFO and the time stamp.
// Sources raise pending bits, and the highest-priority one is pushed each clock,
// so faults of one clock are all logged over the following clocks.
module fg_regs_log
  import fg_pkg::*;
#(
    parameter int NUM_PHASES = 6
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [FAULT_KINDS-1:0] fault,
    input  logic [PHASE_IDX_W-1:0] ocp_phase,
    input  logic [ NUM_PHASES-1:0] shed_event,
    input  logic                   pop,
    output logic [ APB_DATA_W-1:0] head,
    output logic [            3:0] count,
    output logic                   overflow
);

  localparam int SOURCES = FAULT_KINDS + NUM_PHASES;
  localparam int PTR_W = $clog2(LOG_DEPTH);
  localparam int TIME_W = 32;
  localparam logic [3:0] NO_PHASE = 4'hF;

  // Free-running time base
  logic [TIME_W-1:0] time_q;

  always_ff @(posedge clk) begin
    if (!rst_n) time_q <= '0;
    else time_q <= time_q + 1'b1;
  end

  // Pending bits, faults first, then sheds by phase
  logic [    SOURCES-1:0] pending_q;
  logic [    SOURCES-1:0] raise;
  logic [    SOURCES-1:0] pick;
  logic [PHASE_IDX_W-1:0] ocp_phase_q;

  assign raise = {shed_event, fault};

  always_comb begin
    pick = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (pending_q[s]) pick = SOURCES'(1) << s;
    end
  end

  // A source raised again in its own push clock stays pending for a second entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q   <= '0;
      ocp_phase_q <= '0;
    end else begin
      pending_q <= (pending_q & ~pick) | raise;
      if (fault[FAULT_OCP] && (!pending_q[FAULT_OCP] || pick[FAULT_OCP])) begin
        ocp_phase_q <= ocp_phase;
      end
    end
  end

  // Entry of the picked source
  logic [APB_DATA_W-1:0] entry;

  always_comb begin
    entry = '0;
    entry[STAMP_W-1:0] = time_q[TIME_W-1-:STAMP_W];
    if (pick[FAULT_OVP]) begin
      entry[31:24] = {CAUSE_OVP, NO_PHASE};
    end else if (pick[FAULT_UVP]) begin
      entry[31:24] = {CAUSE_UVP, NO_PHASE};
    end else if (pick[FAULT_OCP]) begin
      entry[31:24] = {CAUSE_OCP, 4'(ocp_phase_q)};
    end else if (pick[FAULT_SAT]) begin
      entry[31:24] = {CAUSE_SAT_FAULT, NO_PHASE};
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (pick[FAULT_KINDS+p]) entry[31:24] = {CAUSE_SHED, 4'(p)};
      end
    end
  end

  // FIFO
  logic [APB_DATA_W-1:0] mem_q   [LOG_DEPTH];
  logic [     PTR_W-1:0] write_q;
  logic [     PTR_W-1:0] read_q;
  logic [       PTR_W:0] count_q;
  logic                  push;
  logic                  pop_ok;
  logic                  accept;

  assign push = |pending_q;
  assign pop_ok = pop && count_q != '0;
  assign accept = push && (count_q != (PTR_W + 1)'(LOG_DEPTH) || pop_ok);
  assign overflow = push && !accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (accept) write_q <= write_q + 1'b1;
      if (pop_ok) read_q <= read_q + 1'b1;
      count_q <= count_q + (PTR_W + 1)'(accept) - (PTR_W + 1)'(pop_ok);
    end
  end

  // Entries are data only; the count says which of them are valid.
  always_ff @(posedge clk) begin
    if (accept) mem_q[write_q] <= entry;
  end

  assign head  = count_q != '0 ? mem_q[read_q] : '0;
  assign count = 4'(count_q);

endmodule
