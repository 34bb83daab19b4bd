# Task intake, whose ready is the arbiter's grant of the task valids, as at the
# ports of agt_perm_auto
if { ![info exists port_reference] } { set port_reference {} }

set task_valid [get_ports task_valid_i]
set_input_delay -max 600 -clock core_clock {*}$port_reference $task_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $task_valid

set task_ready [get_ports task_ready_o]
set_output_delay -max 900 -clock core_clock {*}$port_reference $task_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $task_ready

# The writer's finish follows the scratchpad's write grant
set finish [get_ports finish_i]
set_input_delay -max 2250 -clock core_clock {*}$port_reference $finish
set_input_delay -min 50 -clock core_clock {*}$port_reference $finish
