# Phase plan outputs that follow the held job and phase within the cycle
if { ![info exists port_reference] } { set port_reference {} }

# The sequencer's job and phase registers
set held [get_ports {job_i phase_i}]
set_input_delay -max 250 -clock core_clock {*}$port_reference $held
set_input_delay -min 50 -clock core_clock {*}$port_reference $held

# Next phase number, into the sequencer's phase register
set next_phase [get_ports next_phase_o]
set_output_delay -max 300 -clock core_clock {*}$port_reference $next_phase
set_output_delay -min 50 -clock core_clock {*}$port_reference $next_phase

# Overlap check, into the fault record of agt_cmd_seq_fault
set overlap [get_ports overlap_o]
set_output_delay -max 500 -clock core_clock {*}$port_reference $overlap
set_output_delay -min 50 -clock core_clock {*}$port_reference $overlap

# Row count and first address, into agt_cmd_seq_data's thread registers.
# The row count still scales the thread's addresses there.
set log_rows [get_ports log_rows_o]
set_output_delay -max 750 -clock core_clock {*}$port_reference $log_rows
set_output_delay -min 50 -clock core_clock {*}$port_reference $log_rows

set start0 [get_ports start0_o]
set_output_delay -max 300 -clock core_clock {*}$port_reference $start0
set_output_delay -min 50 -clock core_clock {*}$port_reference $start0
