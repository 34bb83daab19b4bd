# Address generator of agt_perm_auto's read and write sequencers. Its inputs
# come from the task contexts and sequencer registers, and its outputs are
# registered as the request or header.
if { ![info exists port_reference] } { set port_reference {} }

# The pass kind and the row base come out of the context select
set context_in [get_ports {kind_i base_i}]
set_input_delay -max 640 -clock core_clock {*}$port_reference $context_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $context_in

set degree_in [get_ports log_n_i]
set_input_delay -max 350 -clock core_clock {*}$port_reference $degree_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $degree_in

set index_in [get_ports index_i]
set_input_delay -max 150 -clock core_clock {*}$port_reference $index_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $index_in

set request_out [get_ports {addr_o rot_o}]
set_output_delay -max 100 -clock core_clock {*}$port_reference $request_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_out

# The read side reverses the span of an evaluation-domain task before its register
set span_out [get_ports span_o]
set_output_delay -max 330 -clock core_clock {*}$port_reference $span_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $span_out
