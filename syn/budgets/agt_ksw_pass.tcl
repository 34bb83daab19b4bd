# Pass readiness of each thread's step, and the pass fault once the sequencer aborts
if { ![info exists port_reference] } { set port_reference {} }

# Program counters of agt_cmd_seq_slots, and the abort of agt_cmd_seq_fault
set held [get_ports {pc_i abort_i}]
set_input_delay -max 300 -clock core_clock {*}$port_reference $held
set_input_delay -min 50 -clock core_clock {*}$port_reference $held

# The ready joins the thread's issue condition ahead of agt_cmd_issue's pick
set ready [get_ports ready_o]
set_output_delay -max 1700 -clock core_clock $ready
set_output_delay -min 50 -clock core_clock $ready

# Pass number, into agt_cmd_issue's task register
set pass [get_ports pass_o]
set_output_delay -max 400 -clock core_clock $pass
set_output_delay -min 50 -clock core_clock $pass

# Fault report, into agt_cmd_seq_fault's record
set fault [get_ports {fault_valid_o fault_cause_o fault_addr_o}]
set_output_delay -max 500 -clock core_clock $fault
set_output_delay -min 50 -clock core_clock $fault

# agt_cmd_open returns the port's ready within the cycle
set open_ready [get_ports open_ready_i]
set_input_delay -max 1900 -clock core_clock {*}$port_reference $open_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $open_ready
