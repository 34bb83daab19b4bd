# Write side of agt_perm_auto. The scratchpad's write grant reaches the scatter
# issue and the task finish within the cycle.
if { ![info exists port_reference] } { set port_reference {} }

# Task contexts straight from the intake's registers
set context_in [get_ports ctx_i]
set_input_delay -max 150 -clock core_clock {*}$port_reference $context_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $context_in

# Scratchpad writes, as at the ports of agt_perm_auto
set grant [get_ports wr_req_ready_i]
set_input_delay -max 1850 -clock core_clock {*}$port_reference $grant
set_input_delay -min 50 -clock core_clock {*}$port_reference $grant

set request_valid [get_ports wr_req_valid_o]
set_output_delay -max 1350 -clock core_clock {*}$port_reference $request_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_valid

set request_out [get_ports wr_req_o]
set_output_delay -max 740 -clock core_clock {*}$port_reference $request_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_out

# The issue takes a scatter credit back in the read side's counter, which
# needs 348 ps. The grant arrives too late to leave it more.
set issue [get_ports issue_o]
set_output_delay -max 360 -clock core_clock {*}$port_reference $issue
set_output_delay -min 50 -clock core_clock {*}$port_reference $issue

# The intake frees the finished task's context
set finish [get_ports finish_o]
set_output_delay -max 250 -clock core_clock {*}$port_reference $finish
set_output_delay -min 50 -clock core_clock {*}$port_reference $finish
