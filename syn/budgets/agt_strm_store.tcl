# Store stream, whose packer request follows the job abort within the cycle
if { ![info exists port_reference] } { set port_reference {} }

set abort_ports [get_ports job_abort_i]
set_input_delay -max 400 -clock core_clock {*}$port_reference $abort_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $abort_ports

set task_ports [get_ports task_i]
set_input_delay -max 600 -clock core_clock {*}$port_reference $task_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $task_ports

# Start and completion ready from agt_strm_ctrl
set ctrl_ports [get_ports {start_i done_ready_i}]
set_input_delay -max 1050 -clock core_clock {*}$port_reference $ctrl_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $ctrl_ports

# B responses and skips of the write ports, selected by writer in agt_strm
set response_valid [get_ports b_valid_i]
set_input_delay -max 1100 -clock core_clock {*}$port_reference $response_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $response_valid

set response_ports [get_ports {b_err_i b_blk_i}]
set_input_delay -max 1050 -clock core_clock {*}$port_reference $response_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $response_ports

set skip_valid [get_ports skip_valid_i]
set_input_delay -max 750 -clock core_clock {*}$port_reference $skip_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $skip_valid

set pack_valid [get_ports pack_valid_o]
set_output_delay -max 1900 -clock core_clock {*}$port_reference $pack_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $pack_valid

# Register outputs that agt_strm_ctrl uses within the cycle
set state_out [get_ports {idle_o done_valid_o}]
set_output_delay -max 2050 -clock core_clock {*}$port_reference $state_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $state_out
