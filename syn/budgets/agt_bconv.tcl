# Task intake, whose ready is the arbiter's grant of the task valids
if { ![info exists port_reference] } { set port_reference {} }

set task_valid [get_ports task_valid_i]
set_input_delay -max 600 -clock core_clock {*}$port_reference $task_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $task_valid

set task_ready [get_ports task_ready_o]
set_output_delay -max 900 -clock core_clock {*}$port_reference $task_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $task_ready

# Scratchpad requests, granted within the cycle
set request_valid [get_ports {rd_req_valid_o wr_req_valid_o}]
set_output_delay -max 1350 -clock core_clock {*}$port_reference $request_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_valid

set request_out [get_ports {rd_req_o wr_req_o}]
set_output_delay -max 740 -clock core_clock {*}$port_reference $request_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_out

set grant_ports [get_ports {rd_req_ready_i wr_req_ready_i}]
set_input_delay -max 1850 -clock core_clock {*}$port_reference $grant_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $grant_ports
