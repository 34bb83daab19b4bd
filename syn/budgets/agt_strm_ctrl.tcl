# Task routing and completion grants, decided within the cycle
if { ![info exists port_reference] } { set port_reference {} }

# Tasks from agt_cmd, as the agt_strm budget gives them
set task_ports [get_ports {task_valid_i task_i}]
set_input_delay -max 600 -clock core_clock {*}$port_reference $task_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $task_ports

set task_ready [get_ports task_ready_o]
set_output_delay -max 900 -clock core_clock {*}$port_reference $task_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $task_ready

# Stream state and completion valids, from registers in the streams
set stream_ports [get_ports {load_ready_i store_idle_i load_done_valid_i store_done_valid_i done_ready_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $stream_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $stream_ports

# Starts and completion readies, taken by the streams at 1,050 ps
set grant_ports [get_ports {load_start_o store_start_o load_done_ready_o store_done_ready_o}]
set_output_delay -max 1500 -clock core_clock {*}$port_reference $grant_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $grant_ports
