# Issue pick of the oldest ready thread, within the cycle of the ready
if { ![info exists port_reference] } { set port_reference {} }

# Each thread's ready combines its offered step with agt_ksw_pass's ready
set ready [get_ports ready_i]
set_input_delay -max 1000 -clock core_clock {*}$port_reference $ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $ready

# The offered step selects between the slot's step and the next one
set step [get_ports step_i]
set_input_delay -max 900 -clock core_clock {*}$port_reference $step
set_input_delay -min 50 -clock core_clock {*}$port_reference $step

# Ring tails and stream flags of agt_cmd_seq_slots' registers
set held [get_ports {oldest_i in_oldest_i load_busy_i store_busy_i}]
set_input_delay -max 250 -clock core_clock {*}$port_reference $held
set_input_delay -min 50 -clock core_clock {*}$port_reference $held

set pass [get_ports pass_i]
set_input_delay -max 2100 -clock core_clock {*}$port_reference $pass
set_input_delay -min 50 -clock core_clock {*}$port_reference $pass

# Into registers of agt_cmd_seq_slots, agt_ksw_pass and the conversion
# groups. The slot number also selects the issued thread's step in
# agt_cmd_seq before agt_ksw_pass takes it.
set issue_valid [get_ports issue_valid_o]
set_output_delay -max 400 -clock core_clock {*}$port_reference $issue_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $issue_valid

set issue_slot [get_ports issue_slot_o]
set_output_delay -max 750 -clock core_clock {*}$port_reference $issue_slot
set_output_delay -min 50 -clock core_clock {*}$port_reference $issue_slot
