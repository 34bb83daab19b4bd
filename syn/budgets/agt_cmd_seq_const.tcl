# Oldest thread that wants its constants, picked within the cycle
if { ![info exists port_reference] } { set port_reference {} }

# The want of each thread is a few gates after agt_cmd_seq_slots' registers
set want [get_ports want_i]
set_input_delay -max 450 -clock core_clock {*}$port_reference $want
set_input_delay -min 50 -clock core_clock {*}$port_reference $want

set held [get_ports {oldest_i in_oldest_i limb_i slot_i}]
set_input_delay -max 250 -clock core_clock {*}$port_reference $held
set_input_delay -min 50 -clock core_clock {*}$port_reference $held

# The request goes on to agt_cmd_const's arbiter and grant
set request [get_ports const_req_o]
set_output_delay -max 1400 -clock core_clock {*}$port_reference $request
set_output_delay -min 50 -clock core_clock {*}$port_reference $request

# Payload into agt_cmd_const's request register, pick into agt_cmd_seq_slots
set payload [get_ports {const_limb_o const_slot_o pick_o}]
set_output_delay -max 300 -clock core_clock {*}$port_reference $payload
set_output_delay -min 50 -clock core_clock {*}$port_reference $payload

# agt_cmd_const's grant and response valid
set grant [get_ports const_gnt_i]
set_input_delay -max 2100 -clock core_clock {*}$port_reference $grant
set_input_delay -min 50 -clock core_clock {*}$port_reference $grant

set response [get_ports const_rsp_valid_i]
set_input_delay -max 2050 -clock core_clock {*}$port_reference $response
set_input_delay -min 50 -clock core_clock {*}$port_reference $response
