# 400 MHz, ports registered on both sides in the real design
current_design $::env(DESIGN_NAME)

set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk_i]

set inputs [all_inputs -no_clocks]
set_input_delay -max 500 -clock core_clock $inputs
set_input_delay -min 50 -clock core_clock $inputs
set_output_delay -max 500 -clock core_clock [all_outputs]
set_output_delay -min 50 -clock core_clock [all_outputs]

# The asynchronous reset is one unbuffered net until placement builds its
# buffer tree, so it is not timed before then. The layout flow drops this
# exception before clock tree synthesis (syn/pnr_cts.tcl), and from there the
# reset is timed as recovery and removal. A lane without a reset has no port.
set reset_port [get_ports -quiet rst_ni]
if { [llength $reset_port] > 0 } {
  set_false_path -from $reset_port
}
