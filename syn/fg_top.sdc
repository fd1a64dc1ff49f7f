# Timing constraints of fg_top, ASAP7 units (ps)

set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# External interfaces are registered on the other side with a short local route
set inputs [get_ports {rst_n paddr* psel penable pwrite pwdata* pstrb* pprot* isense_valid* isense_code* verr_valid verr_code* vin_valid vin_code*}]
set_input_delay -max 600 -clock clk $inputs
set_input_delay -min 50 -clock clk $inputs
set_output_delay -max 600 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

set_load 2 [all_outputs]
