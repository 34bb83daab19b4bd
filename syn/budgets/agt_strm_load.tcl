# Block requests and row windows of a load stream, answered within the cycle
if { ![info exists port_reference] } { set port_reference {} }

set abort_ports [get_ports job_abort_i]
set_input_delay -max 400 -clock core_clock {*}$port_reference $abort_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $abort_ports

set task_ports [get_ports task_i]
set_input_delay -max 600 -clock core_clock {*}$port_reference $task_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $task_ports

# Slot limits from agt_strm_share and slot state from the read ports, all
# from registers
set state_ports [get_ports {boost_i admit_i narrow_i landed_i err_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $state_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $state_ports

# Start and completion ready from agt_strm_ctrl
set ctrl_ports [get_ports {start_i done_ready_i}]
set_input_delay -max 1050 -clock core_clock {*}$port_reference $ctrl_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $ctrl_ports

# Read port answers to the request. The ready follows the write port's drop
# of the same cycle and is the last of them.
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

set window_valid [get_ports win_valid_o]
set_output_delay -max 1450 -clock core_clock {*}$port_reference $window_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $window_valid

# Register outputs that siblings use within the cycle
set state_out [get_ports {ready_o done_valid_o active_o over_narrow_o sweep_o}]
set_output_delay -max 2050 -clock core_clock {*}$port_reference $state_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $state_out
