# Phase step of a key switch, decided within the cycle from the sequencer's counts
if { ![info exists port_reference] } { set port_reference {} }

set job [get_ports job_i]
set_input_delay -max 250 -clock core_clock {*}$port_reference $job
set_input_delay -min 50 -clock core_clock {*}$port_reference $job

# Compares of the thread counts and slot states in agt_cmd_seq
set counts [get_ports {started_all_i ended_all_i older_idle_i convs_done_i}]
set_input_delay -max 450 -clock core_clock {*}$port_reference $counts
set_input_delay -min 50 -clock core_clock {*}$port_reference $counts

# Special limbs compare each thread's limb with the job's q limbs
set special [get_ports special_done_i]
set_input_delay -max 500 -clock core_clock {*}$port_reference $special
set_input_delay -min 50 -clock core_clock {*}$port_reference $special

# Idle flags of agt_ksw_pass
set passes [get_ports {passes_idle_i earlier_idle_i}]
set_input_delay -max 300 -clock core_clock {*}$port_reference $passes
set_input_delay -min 50 -clock core_clock {*}$port_reference $passes

# The phase step reaches this design's advance, agt_cmd_seq_slots and
# agt_ksw_pass, all registered
set step [get_ports step_ok_o]
set_output_delay -max 600 -clock core_clock $step
set_output_delay -min 50 -clock core_clock $step
