# Thread start, decided within the cycle from the phase plan
if { ![info exists port_reference] } { set port_reference {} }

set running [get_ports running_i]
set_input_delay -max 300 -clock core_clock {*}$port_reference $running
set_input_delay -min 50 -clock core_clock {*}$port_reference $running

# The phase plan of agt_cmd_plan or agt_ksw, after the sequencer's select.
# The ring flag also compares the program.
set plan [get_ports {hold_i count_i}]
set_input_delay -max 650 -clock core_clock {*}$port_reference $plan
set_input_delay -min 50 -clock core_clock {*}$port_reference $plan

set in_ring [get_ports in_ring_i]
set_input_delay -max 700 -clock core_clock {*}$port_reference $in_ring
set_input_delay -min 50 -clock core_clock {*}$port_reference $in_ring

# Start, into agt_cmd_seq_data, agt_ksw and the group registers
set start [get_ports go_o]
set_output_delay -max 550 -clock core_clock {*}$port_reference $start
set_output_delay -min 50 -clock core_clock {*}$port_reference $start

# agt_cmd_seq_data selects the new thread's registers by the slot number
set new_slot [get_ports new_slot_o]
set_output_delay -max 1050 -clock core_clock {*}$port_reference $new_slot
set_output_delay -min 50 -clock core_clock {*}$port_reference $new_slot

# Slot state feeds the issue pick, pass readiness and phase step of the
# same cycle
set slot_state [get_ports {slot_o started_o ended_o old_left_o}]
set_output_delay -max 2200 -clock core_clock {*}$port_reference $slot_state
set_output_delay -min 50 -clock core_clock {*}$port_reference $slot_state

set tails [get_ports {tail_o in_tail_o load_busy_o store_busy_o}]
set_output_delay -max 2250 -clock core_clock {*}$port_reference $tails
set_output_delay -min 50 -clock core_clock {*}$port_reference $tails

set offer [get_ports {follow_o next_step_o}]
set_output_delay -max 1650 -clock core_clock {*}$port_reference $offer
set_output_delay -min 50 -clock core_clock {*}$port_reference $offer

# Issue pick of agt_cmd_issue, grant and response of agt_cmd_const and pick of
# agt_cmd_seq_const
set issue_valid [get_ports issue_valid_i]
set_input_delay -max 2100 -clock core_clock {*}$port_reference $issue_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $issue_valid

set issue_slot [get_ports issue_slot_i]
set_input_delay -max 1800 -clock core_clock {*}$port_reference $issue_slot
set_input_delay -min 50 -clock core_clock {*}$port_reference $issue_slot

set grant [get_ports const_gnt_i]
set_input_delay -max 2100 -clock core_clock {*}$port_reference $grant
set_input_delay -min 50 -clock core_clock {*}$port_reference $grant

set response [get_ports const_rsp_valid_i]
set_input_delay -max 2050 -clock core_clock {*}$port_reference $response
set_input_delay -min 50 -clock core_clock {*}$port_reference $response

set const_pick [get_ports const_pick_i]
set_input_delay -max 2200 -clock core_clock {*}$port_reference $const_pick
set_input_delay -min 50 -clock core_clock {*}$port_reference $const_pick

# agt_ksw's phase step
set phase_step [get_ports phase_step_i]
set_input_delay -max 1900 -clock core_clock {*}$port_reference $phase_step
set_input_delay -min 50 -clock core_clock {*}$port_reference $phase_step
