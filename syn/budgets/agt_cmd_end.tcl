# End grants, and the status write response on its way to agt_cmd_ring
if { ![info exists port_reference] } { set port_reference {} }

# State of the sequencers, decoded from their registers
set seq_in [get_ports {end_req_i end_i status_wait_i}]
set_input_delay -max 300 -clock core_clock {*}$port_reference $seq_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $seq_in

# agt_strm's ready and response, at agt_cmd's default
set strm_in [get_ports {swb_req_ready_i swb_rsp_valid_i swb_rsp_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $strm_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $strm_in

# agt_cmd_ring's ready follows its doorbell check and the context configuration
set ring_ready [get_ports finish_ready_i]
set_input_delay -max 1500 -clock core_clock {*}$port_reference $ring_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $ring_ready

set seq_out [get_ports {end_gnt_o finish_o}]
set_output_delay -max 300 -clock core_clock {*}$port_reference $seq_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $seq_out

set ring_out [get_ports {finish_valid_o finish_data_o}]
set_output_delay -max 900 -clock core_clock {*}$port_reference $ring_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $ring_out

# agt_cmd's response ready, as its own budget gives it
set response_ready [get_ports swb_rsp_ready_o]
set_output_delay -max 900 -clock core_clock {*}$port_reference $response_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $response_ready

# agt_cmd_alloc takes the end pulse at 200 ps
set job_end [get_ports job_end_valid_o]
set_output_delay -max 2300 -clock core_clock {*}$port_reference $job_end
set_output_delay -min 50 -clock core_clock {*}$port_reference $job_end
