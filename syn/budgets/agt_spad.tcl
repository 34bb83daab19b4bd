# Scratchpad request ports, whose ready is the arbiter's grant of the valids
if { ![info exists port_reference] } { set port_reference {} }

set valid_ports [get_ports {rd_req_valid_i wr_req_valid_i}]
set_input_delay -max 1150 -clock core_clock {*}$port_reference $valid_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $valid_ports

# The NTT client's request passes through agt_perm in the same cycle
set request_ports [get_ports {rd_req_i wr_req_i}]
set_input_delay -max 1760 -clock core_clock {*}$port_reference $request_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $request_ports

set ready_ports [get_ports {rd_req_ready_o wr_req_ready_o}]
set_output_delay -max 750 -clock core_clock {*}$port_reference $ready_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $ready_ports
