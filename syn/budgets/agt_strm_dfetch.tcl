# Descriptor fetch reads, which the read port grants late in the cycle
if { ![info exists port_reference] } { set port_reference {} }

set fetch_ready [get_ports ar_ready_i]
set_input_delay -max 2100 -clock core_clock {*}$port_reference $fetch_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $fetch_ready

# The R valid passes the ID range check of agt_strm first
set read_valid [get_ports r_valid_i]
set_input_delay -max 600 -clock core_clock {*}$port_reference $read_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $read_valid

# The read port checks the address against the write port's outstanding
# writes and grants it within the cycle
set fetch_ports [get_ports {ar_valid_o ar_o}]
set_output_delay -max 2050 -clock core_clock {*}$port_reference $fetch_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $fetch_ports
