# Thread start, decided within the cycle from the phase plan
if { ![info exists port_reference] } { set port_reference {} }

# Sequencer state and the phase plan of agt_cmd_plan or agt_ksw
set state_in [get_ports {running_i hold_i count_i}]
set_input_delay -max 300 -clock core_clock {*}$port_reference $state_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $state_in

# The ring flag compares agt_ksw's program after the plan select
set in_ring [get_ports in_ring_i]
set_input_delay -max 450 -clock core_clock {*}$port_reference $in_ring
set_input_delay -min 50 -clock core_clock {*}$port_reference $in_ring

# Start, into agt_cmd_seq_data, agt_ksw and the group registers
set start [get_ports go_o]
set_output_delay -max 550 -clock core_clock $start
set_output_delay -min 50 -clock core_clock $start

# agt_cmd_seq_data selects the new thread's registers by the slot number
set new_slot [get_ports new_slot_o]
set_output_delay -max 1050 -clock core_clock $new_slot
set_output_delay -min 50 -clock core_clock $new_slot
