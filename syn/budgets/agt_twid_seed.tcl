# Seed lane of agt_twid. Its operands, issue and side-band go straight into
# the lane's operand registers in agt_twid. The pass fields come out of the
# set generator's pass_info.
if { ![info exists port_reference] } { set port_reference {} }

set degree_in [get_ports {log_n_i run_i}]
set_input_delay -max 350 -clock core_clock {*}$port_reference $degree_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $degree_in

set pass_in [get_ports high_bits_i]
set_input_delay -max 640 -clock core_clock {*}$port_reference $pass_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $pass_in

set roots_in [get_ports roots_i]
set_input_delay -max 520 -clock core_clock {*}$port_reference $roots_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $roots_in

# The step follows the end of a block in the set generator
set step_in [get_ports step_i]
set_input_delay -max 940 -clock core_clock {*}$port_reference $step_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $step_in

set lane_out [get_ports {a_o b_o issue_o side_o}]
set_output_delay -max 100 -clock core_clock {*}$port_reference $lane_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $lane_out

# A ready parity lets the set generator issue its next block
set ready_out [get_ports ready_o]
set_output_delay -max 620 -clock core_clock {*}$port_reference $ready_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $ready_out
