# 400 MHz, ports registered on both sides in the real design
current_design $::env(DESIGN_NAME)

set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk_i]

set inputs [all_inputs -no_clocks]
set_input_delay -max 500 -clock core_clock $inputs
set_input_delay -min 50 -clock core_clock $inputs
set_output_delay -max 500 -clock core_clock [all_outputs]
set_output_delay -min 50 -clock core_clock [all_outputs]

# The asynchronous reset is not timed before placement
set_false_path -from [get_ports rst_ni]
