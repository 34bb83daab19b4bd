# Room check of a read stream opening, answered within the cycle
if { ![info exists port_reference] } { set port_reference {} }

# Stream state from registers in the load streams and the read engines
set state_ports [get_ports {active_i over_narrow_i job_open_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $state_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $state_ports

set cap_ports [get_ports cap_i]
set_input_delay -max 420 -clock core_clock {*}$port_reference $cap_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $cap_ports

# The opening from agt_cmd, whose valid is gated by the payload's write bit
set open_valid [get_ports open_valid_i]
set_input_delay -max 750 -clock core_clock {*}$port_reference $open_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $open_valid

set open_ports [get_ports {open_job_i open_cap_i}]
set_input_delay -max 700 -clock core_clock {*}$port_reference $open_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $open_ports

# A load completion granted by agt_strm_ctrl
set done_fire [get_ports done_fire_i]
set_input_delay -max 1100 -clock core_clock {*}$port_reference $done_fire
set_input_delay -min 50 -clock core_clock {*}$port_reference $done_fire

# The room joins agt_strm_rpool's ready, which leaves agt_strm by 1,600 ps,
# so 60 ps are left for that gate, the unit's select and the wire
set room_ports [get_ports open_room_o]
set_output_delay -max 960 -clock core_clock {*}$port_reference $room_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $room_ports

# Limits that the load streams use within the cycle
set limit_ports [get_ports {boost_o admit_o narrow_o}]
set_output_delay -max 2100 -clock core_clock {*}$port_reference $limit_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $limit_ports
