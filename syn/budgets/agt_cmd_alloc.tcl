# Partition fit and base, which agt_cmd_disp uses in its issue decision
if { ![info exists port_reference] } { set port_reference {} }

# Request registers of agt_cmd_disp and the end pulse of agt_cmd_end
set request [get_ports {pages_i align_i free_valid_i}]
set_input_delay -max 200 -clock core_clock {*}$port_reference $request
set_input_delay -min 50 -clock core_clock {*}$port_reference $request

# agt_cmd_disp's issue, late in the cycle
set issue [get_ports {alloc_valid_i alloc_job_i}]
set_input_delay -max 2100 -clock core_clock {*}$port_reference $issue
set_input_delay -min 50 -clock core_clock {*}$port_reference $issue

set fit [get_ports fit_o]
set_output_delay -max 1150 -clock core_clock {*}$port_reference $fit
set_output_delay -min 50 -clock core_clock {*}$port_reference $fit

# The base also takes a compare and a subtract in agt_cmd_disp. This chain
# has no spare time left for wire.
set base [get_ports base_o]
set_output_delay -max 1350 -clock core_clock {*}$port_reference $base
set_output_delay -min 50 -clock core_clock {*}$port_reference $base
