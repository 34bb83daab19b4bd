# Task, stream open, pull and write-vector handshakes, ready within the cycle
if { ![info exists port_reference] } { set port_reference {} }

set valid_ports [get_ports {task_valid_i task_i open_valid_i pull_valid_i wr_vec_valid_i wr_vec_i}]
set_input_delay -max 600 -clock core_clock {*}$port_reference $valid_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $valid_ports

# The open and pull payloads come out of logic in agt_cmd and agt_alu, and the
# job abort straight from a register in agt_cmd
set payload_ports [get_ports {open_i pull_i}]
set_input_delay -max 700 -clock core_clock {*}$port_reference $payload_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $payload_ports

set abort_ports [get_ports job_abort_i]
set_input_delay -max 400 -clock core_clock {*}$port_reference $abort_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $abort_ports

set ready_ports [get_ports {task_ready_o open_ready_o vector_valid_o wr_vec_ready_o}]
set_output_delay -max 900 -clock core_clock {*}$port_reference $ready_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $ready_ports

# agt_cmd's response ready follows the context configuration
set swb_ready [get_ports swb_rsp_ready_i]
set_input_delay -max 1700 -clock core_clock {*}$port_reference $swb_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $swb_ready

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
