# The read instance maps the gather buffer's read data into the output FIFO,
# and the write instance maps the ring's registered exit block into the
# scatter buffer's write. The map select comes from a register in both.
if { ![info exists port_reference] } { set port_reference {} }

set map_in [get_ports map_i]
set_input_delay -max 200 -clock core_clock {*}$port_reference $map_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $map_in

set block_in [get_ports blk_i]
set_input_delay -max 550 -clock core_clock {*}$port_reference $block_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $block_in

set block_out [get_ports blk_o]
set_output_delay -max 300 -clock core_clock {*}$port_reference $block_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $block_out
