# Timing constraints of fg_top on ASAP7 (ps), for synthesis and layout

set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold compares launch and capture on the same clock edge, where jitter cancels, and
# the layout times the skew of the propagated tree itself, so hold keeps 20 ps for
# variation along the tree
set_clock_uncertainty -hold 20 [get_clocks clk]

# Board interfaces are registered on the far side after a short route, so each
# port gets 600 ps of the period outside the block and holds 50 ps past the edge
set board_max 600
set board_min 50
set_input_delay -max $board_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $board_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $board_max -clock clk [all_outputs]
set_output_delay -min $board_min -clock clk [all_outputs]

set_load 2 [all_outputs]
