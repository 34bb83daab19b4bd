# Scratchpad reads and stream pulls, both answered within the cycle
if { ![info exists port_reference] } { set port_reference {} }

set request_valid [get_ports rd_req_valid_o]
set_output_delay -max 1350 -clock core_clock {*}$port_reference $request_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_valid

set request_out [get_ports rd_req_o]
set_output_delay -max 740 -clock core_clock {*}$port_reference $request_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_out

set pull_valid [get_ports pull_valid_o]
set_output_delay -max 1900 -clock core_clock {*}$port_reference $pull_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $pull_valid

set pull_request [get_ports pull_o]
set_output_delay -max 1800 -clock core_clock {*}$port_reference $pull_request
set_output_delay -min 50 -clock core_clock {*}$port_reference $pull_request

set grant [get_ports rd_req_ready_i]
set_input_delay -max 1850 -clock core_clock {*}$port_reference $grant
set_input_delay -min 50 -clock core_clock {*}$port_reference $grant

set vector_valid [get_ports vector_valid_i]
set_input_delay -max 1700 -clock core_clock {*}$port_reference $vector_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $vector_valid

# The row valid follows the pulled vector's valid, and agt_alu_store registers it
set row_valid [get_ports row_valid_o]
set_output_delay -max 500 -clock core_clock {*}$port_reference $row_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $row_valid
