# Partition fit and base, which agt_cmd_disp uses in its issue decision
if { ![info exists port_reference] } { set port_reference {} }

# Registers of agt_cmd_disp and agt_cmd_end
set request [get_ports {pages_i align_i free_valid_i}]
set_input_delay -max 250 -clock core_clock {*}$port_reference $request
set_input_delay -min 50 -clock core_clock {*}$port_reference $request

set fit [get_ports fit_o]
set_output_delay -max 1200 -clock core_clock $fit
set_output_delay -min 50 -clock core_clock $fit

# The base also takes a compare and a subtract in agt_cmd_disp
set base [get_ports base_o]
set_output_delay -max 1300 -clock core_clock $base
set_output_delay -min 50 -clock core_clock $base
