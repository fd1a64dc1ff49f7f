# Timing constraints of one fg_top unit laid out alone, ASAP7 units (ps)

set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Unit outputs are register outputs and must settle within 400 ps of the edge, so the
# unit that reads one keeps the rest of the period. The clock uncertainty makes every
# output hold for 50 ps after the edge, which is what the inputs of the reader assume.
set register_budget 400
set_input_delay -max $register_budget -clock clk [all_inputs -no_clocks]
set_input_delay -min 50 -clock clk [all_inputs -no_clocks]
set_output_delay -max [expr {$clock_period - $register_budget}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# Exception: four unit outputs are not registered, and each gets a later budget that its
# own sources leave room for. cfg.activate (fg_regs) gates pwm.wrap, and loop.ready
# (fg_vloop) gates seq.state and seq.restart, so both must settle within 800 ps.
# pwm.start (fg_dpwm) compares phases.offset and gates loop.ready, and cfg.shed_clear
# (fg_regs) decodes an APB write, so these two get half the period.
proc set_port_budget {patterns arrival} {
  set period [get_property [get_clocks clk] period]
  foreach port [get_ports -quiet $patterns] {
    if {[get_property $port direction] eq "output"} {
      set_output_delay -max [expr {$period - $arrival}] -clock clk $port
    } else {
      set_input_delay -max $arrival -clock clk $port
    }
  }
}
set_port_budget {cfg.activate loop.ready} [expr {2 * $register_budget}]
set_port_budget {pwm.start* cfg.shed_clear*} [expr {$clock_period / 2}]

# Ports of the unit that are ports of fg_top keep the budgets of the top
set top_inputs [get_ports -quiet {rst_n paddr* psel penable pwrite pwdata* pstrb* pprot*
  isense_valid* isense_code* verr_valid verr_code* vin_valid vin_code*}]
set top_outputs [get_ports -quiet {pready prdata* pslverr isense_strobe* vref_code* hs_on*
  ls_on* irq pgood}]
if {[llength $top_inputs] > 0} {
  set_input_delay -max 600 -clock clk $top_inputs
  set_input_delay -min 50 -clock clk $top_inputs
}
if {[llength $top_outputs] > 0} {
  set_output_delay -max 600 -clock clk $top_outputs
  set_output_delay -min 50 -clock clk $top_outputs
}

set_load 2 [all_outputs]
