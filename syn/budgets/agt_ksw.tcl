# Phase step of a key switch, decided within the cycle from the sequencer's counts
if { ![info exists port_reference] } { set port_reference {} }

set job [get_ports job_i]
set_input_delay -max 250 -clock core_clock {*}$port_reference $job
set_input_delay -min 50 -clock core_clock {*}$port_reference $job

# Compares of agt_cmd_seq_slots' counts and slot states with the phase plan,
# and of each thread's limb with the job's q limbs
set counts [get_ports {started_all_i ended_all_i older_idle_i convs_done_i special_done_i}]
set_input_delay -max 600 -clock core_clock {*}$port_reference $counts
set_input_delay -min 50 -clock core_clock {*}$port_reference $counts

# Idle flags of agt_ksw_pass
set passes [get_ports {passes_idle_i earlier_idle_i}]
set_input_delay -max 300 -clock core_clock {*}$port_reference $passes
set_input_delay -min 50 -clock core_clock {*}$port_reference $passes

# The phase step reaches this design's advance, agt_cmd_seq_slots and
# agt_ksw_pass, all registered
set step [get_ports step_ok_o]
set_output_delay -max 700 -clock core_clock {*}$port_reference $step
set_output_delay -min 50 -clock core_clock {*}$port_reference $step

set advance [get_ports advance_i]
set_input_delay -max 1900 -clock core_clock {*}$port_reference $advance
set_input_delay -min 50 -clock core_clock {*}$port_reference $advance

# agt_cmd_seq_slots' thread start
set thread_go [get_ports thread_go_i]
set_input_delay -max 2000 -clock core_clock {*}$port_reference $thread_go
set_input_delay -min 50 -clock core_clock {*}$port_reference $thread_go

# The phase plan selects agt_cmd_seq_slots' thread start in the same cycle
set plan [get_ports {prog_o count_o next_valid_o}]
set_output_delay -max 2150 -clock core_clock {*}$port_reference $plan
set_output_delay -min 50 -clock core_clock {*}$port_reference $plan
