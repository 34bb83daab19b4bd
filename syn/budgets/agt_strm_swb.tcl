# Status write-back, whose response ready and B responses arrive late in the
# cycle
if { ![info exists port_reference] } { set port_reference {} }

# agt_cmd's response ready, as the agt_strm budget gives it
set response_ready [get_ports rsp_ready_i]
set_input_delay -max 1700 -clock core_clock {*}$port_reference $response_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $response_ready

# B responses decoded by the write ports
set done_ports [get_ports {b_valid_i b_err_i}]
set_input_delay -max 1050 -clock core_clock {*}$port_reference $done_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $done_ports
