# Table derivation of agt_twid. Its lane work passes the lane select of
# agt_twid into the lanes' operand registers.
if { ![info exists port_reference] } { set port_reference {} }

# The small build's one lane is borrowed and freed by the set generator's
# issue at about 790 ps. The full build's three lanes are its own and always free.
set lane_free [get_ports lane_free_i]
set free_arrival 850
if { [llength $lane_free] > 1 } {
  set free_arrival 150
}
set_input_delay -max $free_arrival -clock core_clock {*}$port_reference $lane_free
set_input_delay -min 50 -clock core_clock {*}$port_reference $lane_free

# Results come from the lanes' output registers
set result_in [get_ports {result_valid_i result_index_i result_i bulk_free_i}]
set_input_delay -max 150 -clock core_clock {*}$port_reference $result_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $result_in

# The table read address follows the set generator's next slot and chunk
set row_slot [get_ports row_slot_i]
set_input_delay -max 900 -clock core_clock {*}$port_reference $row_slot
set_input_delay -min 50 -clock core_clock {*}$port_reference $row_slot

set row_chunk [get_ports row_chunk_i]
set_input_delay -max 810 -clock core_clock {*}$port_reference $row_chunk
set_input_delay -min 50 -clock core_clock {*}$port_reference $row_chunk

set operand_out [get_ports {a_o b_o bulk_a_o bulk_b_o}]
set_output_delay -max 160 -clock core_clock {*}$port_reference $operand_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $operand_out

# The bulk issue selects the borrowed lanes' operands
set bulk_issue [get_ports bulk_issue_o]
set_output_delay -max 420 -clock core_clock {*}$port_reference $bulk_issue
set_output_delay -min 50 -clock core_clock {*}$port_reference $bulk_issue

set issue_out [get_ports {issue_o side_o bulk_valid_o slot_o}]
set_output_delay -max 150 -clock core_clock {*}$port_reference $issue_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $issue_out
