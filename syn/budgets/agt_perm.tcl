# NTT read commands and write headers pass through to the scratchpad and back
if { ![info exists port_reference] } { set port_reference {} }

set valid_ports [get_ports {cmd_valid_i whdr_valid_i}]
set_input_delay -max 1050 -clock core_clock {*}$port_reference $valid_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $valid_ports

set request_ports [get_ports {rd_req_valid_o wr_req_valid_o}]
set_output_delay -max 1350 -clock core_clock {*}$port_reference $request_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_ports

set grant_ports [get_ports {rd_req_ready_i wr_req_ready_i}]
set_input_delay -max 1750 -clock core_clock {*}$port_reference $grant_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $grant_ports

set ready_ports [get_ports {cmd_ready_o whdr_ready_o slot_free_o}]
set_output_delay -max 500 -clock core_clock {*}$port_reference $ready_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $ready_ports

# Addresses and headers
set payload_in [get_ports {cmd_i whdr_i}]
set_input_delay -max 1600 -clock core_clock {*}$port_reference $payload_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $payload_in

set payload_out [get_ports {rd_req_o wr_req_o}]
set_output_delay -max 740 -clock core_clock {*}$port_reference $payload_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $payload_out

# Blocks into the butterfly ring
set ring_valid [get_ports {blk_valid_o blk_info_o}]
set_output_delay -max 1900 -clock core_clock {*}$port_reference $ring_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $ring_valid

set ring_ready [get_ports blk_ready_i]
set_input_delay -max 1700 -clock core_clock {*}$port_reference $ring_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $ring_ready
