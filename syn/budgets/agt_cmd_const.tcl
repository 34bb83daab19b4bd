# Constant requests of the sequencers, granted within the cycle
if { ![info exists port_reference] } { set port_reference {} }

# agt_cmd_seq_const picks the oldest thread before it asks
set request [get_ports req_i]
set_input_delay -max 1100 -clock core_clock {*}$port_reference $request
set_input_delay -min 50 -clock core_clock {*}$port_reference $request

# The picked thread's limb follows the request
set payload [get_ports {slot_i limb_i}]
set_input_delay -max 2200 -clock core_clock {*}$port_reference $payload
set_input_delay -min 50 -clock core_clock {*}$port_reference $payload

# agt_param's ready and response valid, at agt_cmd's default
set param_in [get_ports {const_req_ready_i const_rsp_valid_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $param_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $param_in

# Grants and response valids go to registers of the sequencers
set grant [get_ports gnt_o]
set_output_delay -max 400 -clock core_clock {*}$port_reference $grant
set_output_delay -min 50 -clock core_clock {*}$port_reference $grant

set response [get_ports rsp_valid_o]
set_output_delay -max 450 -clock core_clock {*}$port_reference $response
set_output_delay -min 50 -clock core_clock {*}$port_reference $response
