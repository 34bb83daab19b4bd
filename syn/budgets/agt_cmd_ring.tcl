# Context ready and job-end ready, which follow the context configuration
if { ![info exists port_reference] } { set port_reference {} }

# agt_cmd's configuration input, as its budget gives it
set config [get_ports ctx_cfg_i]
set_input_delay -max 600 -clock core_clock {*}$port_reference $config
set_input_delay -min 50 -clock core_clock {*}$port_reference $config

# agt_cmd_disp's pick and issue check use the ready
set ctx_ready [get_ports ctx_ready_o]
set_output_delay -max 1450 -clock core_clock {*}$port_reference $ctx_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $ctx_ready

# agt_cmd_end passes the ready on to agt_cmd's swb_rsp_ready_o
set finish_ready [get_ports finish_ready_o]
set_output_delay -max 1000 -clock core_clock {*}$port_reference $finish_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $finish_ready

# The status write response through agt_cmd_end, and agt_cmd_disp's issue
set finish [get_ports {finish_valid_i finish_i}]
set_input_delay -max 1600 -clock core_clock {*}$port_reference $finish
set_input_delay -min 50 -clock core_clock {*}$port_reference $finish

set dispatch [get_ports dispatch_valid_i]
set_input_delay -max 1850 -clock core_clock {*}$port_reference $dispatch
set_input_delay -min 50 -clock core_clock {*}$port_reference $dispatch
