# Block and twiddle set handshakes, ready within the cycle of their valids
if { ![info exists port_reference] } { set port_reference {} }

set valid_ports [get_ports {blk_valid_i blk_info_i set_valid_i}]
set_input_delay -max 600 -clock core_clock {*}$port_reference $valid_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $valid_ports

set ready_ports [get_ports {blk_ready_o set_ready_o}]
set_output_delay -max 900 -clock core_clock {*}$port_reference $ready_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $ready_ports

# The write slot's release comes from agt_perm's grant path
set slot_free [get_ports slot_free_i]
set_input_delay -max 2000 -clock core_clock {*}$port_reference $slot_free
set_input_delay -min 50 -clock core_clock {*}$port_reference $slot_free
