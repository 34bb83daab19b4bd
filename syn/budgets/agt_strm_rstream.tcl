# Read stream engine, whose block requests and head follow the job
# lifecycle and the slot state within the cycle
if { ![info exists port_reference] } { set port_reference {} }

set abort_ports [get_ports job_abort_i]
set_input_delay -max 400 -clock core_clock {*}$port_reference $abort_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $abort_ports

set end_ports [get_ports {job_end_valid_i job_end_i landed_i err_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $end_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $end_ports

set open_ports [get_ports open_i]
set_input_delay -max 700 -clock core_clock {*}$port_reference $open_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $open_ports

# The start follows the opening's room check in agt_strm_share
set start_ports [get_ports start_i]
set_input_delay -max 1700 -clock core_clock {*}$port_reference $start_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $start_ports

# Read port answers, as for the load streams
set ready_ports [get_ports dm_ready_i]
set_input_delay -max 1970 -clock core_clock {*}$port_reference $ready_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $ready_ports

set slot_valid [get_ports dm_slot_valid_i]
set_input_delay -max 1955 -clock core_clock {*}$port_reference $slot_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $slot_valid

set slot_ports [get_ports dm_slot_i]
set_input_delay -max 2120 -clock core_clock {*}$port_reference $slot_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $slot_ports

set request_valid [get_ports dm_valid_o]
set_output_delay -max 1750 -clock core_clock {*}$port_reference $request_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_valid

# The head goes through the pull port select of agt_strm_rpool
set head_valid [get_ports head_valid_o]
set_output_delay -max 1600 -clock core_clock {*}$port_reference $head_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $head_valid

# The cap feeds the room sum of agt_strm_share, whose answer reaches
# open_ready_o of agt_strm
set cap_ports [get_ports cap_o]
set_output_delay -max 2100 -clock core_clock {*}$port_reference $cap_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $cap_ports

# The idle flags are ORed per job slot on the way to agt_strm_share
set idle_ports [get_ports idle_o]
set_output_delay -max 2100 -clock core_clock {*}$port_reference $idle_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $idle_ports

set sweep_ports [get_ports sweep_o]
set_output_delay -max 2050 -clock core_clock {*}$port_reference $sweep_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $sweep_ports
