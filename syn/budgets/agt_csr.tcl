# Context configuration and kill, which agt_cmd's slot acquire follows within the cycle
if { ![info exists port_reference] } { set port_reference {} }

set state_out [get_ports {ctx_cfg_o kill_valid_o kill_ctx_o}]
set_output_delay -max 1900 -clock core_clock {*}$port_reference $state_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $state_out
