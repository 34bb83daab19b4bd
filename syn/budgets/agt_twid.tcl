# Twiddle job intake, and the order and set handshakes into the ring
if { ![info exists port_reference] } { set port_reference {} }

set job_ports [get_ports job_i]
set_input_delay -max 600 -clock core_clock {*}$port_reference $job_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $job_ports

set job_ready [get_ports job_ready_o]
set_output_delay -max 900 -clock core_clock {*}$port_reference $job_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $job_ready

set ring_valid [get_ports {order_valid_o order_o set_valid_o}]
set_output_delay -max 1900 -clock core_clock {*}$port_reference $ring_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $ring_valid

set ring_ready [get_ports {order_ready_i set_ready_i}]
set_input_delay -max 1700 -clock core_clock {*}$port_reference $ring_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $ring_ready
