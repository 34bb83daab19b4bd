# Register accesses from the APB sequencer of agt_csr, decoded within the cycle
if { ![info exists port_reference] } { set port_reference {} }

# Access fields come from the sequencer's registers through a short decode
set access_in [get_ports {access_write_i access_ctx_i access_offset_i access_wdata_i}]
set_input_delay -max 350 -clock core_clock {*}$port_reference $access_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $access_in

set access_out [get_ports {access_err_o access_ram_o access_rdata_o ram_rdata_o ram_read_ready_o}]
set_output_delay -max 400 -clock core_clock {*}$port_reference $access_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $access_out

# Context state and events from agt_cmd, as at the ports of agt_csr
set state_in [get_ports {ctx_state_i ctx_event_valid_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $state_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $state_in

set state_out [get_ports {ctx_cfg_o kill_valid_o kill_ctx_o}]
set_output_delay -max 1900 -clock core_clock {*}$port_reference $state_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $state_out
