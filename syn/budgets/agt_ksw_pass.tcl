# Pass readiness of each thread's step, and the pass fault once the sequencer aborts
if { ![info exists port_reference] } { set port_reference {} }

# Program counters of agt_cmd_seq_slots, and the abort of agt_cmd_seq_fault
set held [get_ports {pc_i abort_i}]
set_input_delay -max 300 -clock core_clock {*}$port_reference $held
set_input_delay -min 50 -clock core_clock {*}$port_reference $held

# The ready joins the thread's issue condition ahead of agt_cmd_issue's pick
set ready [get_ports ready_o]
set_output_delay -max 1850 -clock core_clock {*}$port_reference $ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $ready

# Pass number, into agt_cmd_issue's task register
set pass [get_ports pass_o]
set_output_delay -max 400 -clock core_clock {*}$port_reference $pass
set_output_delay -min 50 -clock core_clock {*}$port_reference $pass

# Fault report, into agt_cmd_seq_fault's record
set fault [get_ports {fault_valid_o fault_cause_o fault_addr_o}]
set_output_delay -max 500 -clock core_clock {*}$port_reference $fault
set_output_delay -min 50 -clock core_clock {*}$port_reference $fault

# agt_cmd_open passes the opening on within the cycle and returns the port's ready
set opening [get_ports {open_valid_o open_o}]
set_output_delay -max 2300 -clock core_clock {*}$port_reference $opening
set_output_delay -min 50 -clock core_clock {*}$port_reference $opening

set partial [get_ports open_partial_o]
set_output_delay -max 2350 -clock core_clock {*}$port_reference $partial
set_output_delay -min 50 -clock core_clock {*}$port_reference $partial

set open_ready [get_ports open_ready_i]
set_input_delay -max 1950 -clock core_clock {*}$port_reference $open_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $open_ready

# agt_cmd_issue's pick, and the phase step of agt_ksw
set issue_valid [get_ports {issue_i phase_step_i}]
set_input_delay -max 2200 -clock core_clock {*}$port_reference $issue_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $issue_valid

set issue_thread [get_ports issue_thread_i]
set_input_delay -max 1800 -clock core_clock {*}$port_reference $issue_thread
set_input_delay -min 50 -clock core_clock {*}$port_reference $issue_thread

# Idle flags, into agt_ksw's phase step
set idle [get_ports {idle_o earlier_idle_o special_idle_o}]
set_output_delay -max 2200 -clock core_clock {*}$port_reference $idle
set_output_delay -min 50 -clock core_clock {*}$port_reference $idle
