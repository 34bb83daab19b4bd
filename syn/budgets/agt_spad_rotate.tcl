# The write instance rotates the granted client's request, whose payload
# reaches agt_spad at 1,760 ps, and a register takes the result
if { ![info exists port_reference] } { set port_reference {} }

set rotate_in [get_ports {data_i amount_i}]
set_input_delay -max 1870 -clock core_clock {*}$port_reference $rotate_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $rotate_in

set rotate_out [get_ports data_o]
set_output_delay -max 100 -clock core_clock {*}$port_reference $rotate_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $rotate_out
