# Slot state to agt_cmd, whose acquire follows it within the cycle
if { ![info exists port_reference] } { set port_reference {} }

set slot_info [get_ports slot_info_o]
set_output_delay -max 1900 -clock core_clock {*}$port_reference $slot_info
set_output_delay -min 50 -clock core_clock {*}$port_reference $slot_info

set acquire [get_ports acquire_valid_i]
set_input_delay -max 1700 -clock core_clock {*}$port_reference $acquire
set_input_delay -min 50 -clock core_clock {*}$port_reference $acquire
