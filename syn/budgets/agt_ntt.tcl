# Task, twiddle and block handshakes of the transform unit
if { ![info exists port_reference] } { set port_reference {} }

set valid_ports [get_ports {task_valid_i order_valid_i order_i set_valid_i blk_valid_i blk_info_i}]
set_input_delay -max 600 -clock core_clock {*}$port_reference $valid_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $valid_ports

set ready_ports [get_ports {task_ready_o order_ready_o set_ready_o blk_ready_o}]
set_output_delay -max 900 -clock core_clock {*}$port_reference $ready_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $ready_ports

# Twiddle jobs to agt_twid
set twid_out [get_ports twid_o]
set_output_delay -max 1900 -clock core_clock {*}$port_reference $twid_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $twid_out

set twid_ready [get_ports twid_ready_i]
set_input_delay -max 1700 -clock core_clock {*}$port_reference $twid_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $twid_ready

# Read commands and write headers, which agt_perm hands on to the scratchpad
set command_valid [get_ports {cmd_valid_o whdr_valid_o}]
set_output_delay -max 1450 -clock core_clock {*}$port_reference $command_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $command_valid

set command_out [get_ports {cmd_o whdr_o}]
set_output_delay -max 900 -clock core_clock {*}$port_reference $command_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $command_out

set command_ready [get_ports {cmd_ready_i whdr_ready_i slot_free_i}]
set_input_delay -max 2000 -clock core_clock {*}$port_reference $command_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $command_ready
