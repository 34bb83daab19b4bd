# Prefetcher, fed by the read ports' misses and grants late in the cycle
if { ![info exists port_reference] } { set port_reference {} }

set abort_ports [get_ports job_abort_i]
set_input_delay -max 400 -clock core_clock {*}$port_reference $abort_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $abort_ports

set unit_ports [get_ports {mode_i job_end_valid_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $unit_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $unit_ports

# Misses and grants come out of the read port's lookup after its drop checks
set miss_valid [get_ports miss_valid_i]
set_input_delay -max 2000 -clock core_clock {*}$port_reference $miss_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $miss_valid

set prefetch_ready [get_ports pf_ready_i]
set_input_delay -max 2120 -clock core_clock {*}$port_reference $prefetch_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $prefetch_ready

# Requests from the queue registers, which the read port grants within the
# cycle
set request_ports [get_ports {pf_valid_o pf_o}]
set_output_delay -max 2050 -clock core_clock {*}$port_reference $request_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_ports

# Only testbenches read the drop and hit events
set event_ports [get_ports {drop_o hit_degree_o}]
set_output_delay -max 100 -clock core_clock {*}$port_reference $event_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $event_ports
