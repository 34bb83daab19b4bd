# Stream openings of the sequencers, merged onto agt_strm's opening port
if { ![info exists port_reference] } { set port_reference {} }

# The opening registers of agt_ksw_pass
set request_in [get_ports {valid_i open_i}]
set_input_delay -max 200 -clock core_clock {*}$port_reference $request_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $request_in

# The partial flag's register drives only this port
set partial [get_ports partial_i]
set_input_delay -max 150 -clock core_clock {*}$port_reference $partial
set_input_delay -min 50 -clock core_clock {*}$port_reference $partial

# agt_strm's ready, as agt_cmd's own budget gives it
set port_ready [get_ports ready_i]
set_input_delay -max 1700 -clock core_clock {*}$port_reference $port_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $port_ready

set port_valid [get_ports valid_o]
set_output_delay -max 1900 -clock core_clock {*}$port_reference $port_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $port_valid

set port_open [get_ports open_o]
set_output_delay -max 1800 -clock core_clock {*}$port_reference $port_open
set_output_delay -min 50 -clock core_clock {*}$port_reference $port_open

# The grant back to agt_ksw_pass, which registers it
set request_ready [get_ports ready_o]
set_output_delay -max 600 -clock core_clock {*}$port_reference $request_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_ready
