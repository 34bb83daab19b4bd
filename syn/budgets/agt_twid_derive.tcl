# Table derivation of agt_twid. Its operands reach the Barrett lanes through
# the lane select of agt_twid, and a lane's first stage multiplies them and
# needs 1,496 ps after the lane's ports (agt_mulred).
if { ![info exists port_reference] } { set port_reference {} }

# The small build's one lane is borrowed and freed by the set generator's
# issue at 780 ps. The full build's three lanes are its own and always free.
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
set_input_delay -max 780 -clock core_clock {*}$port_reference $row_chunk
set_input_delay -min 50 -clock core_clock {*}$port_reference $row_chunk

set operand_a [get_ports {a_o bulk_a_o}]
set_output_delay -max 1650 -clock core_clock {*}$port_reference $operand_a
set_output_delay -min 50 -clock core_clock {*}$port_reference $operand_a

set operand_b [get_ports {b_o bulk_b_o}]
set_output_delay -max 1550 -clock core_clock {*}$port_reference $operand_b
set_output_delay -min 50 -clock core_clock {*}$port_reference $operand_b

# The bulk issue selects the borrowed lanes' operands
set bulk_issue [get_ports bulk_issue_o]
set_output_delay -max 2000 -clock core_clock {*}$port_reference $bulk_issue
set_output_delay -min 50 -clock core_clock {*}$port_reference $bulk_issue

set issue_out [get_ports {issue_o side_o bulk_valid_o}]
set_output_delay -max 150 -clock core_clock {*}$port_reference $issue_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $issue_out

# The slot selects the lane's modulus
set slot_out [get_ports slot_o]
set_output_delay -max 400 -clock core_clock {*}$port_reference $slot_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $slot_out
