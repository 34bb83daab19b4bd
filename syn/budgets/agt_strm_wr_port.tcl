# Write port AW issue and B responses, passed to the read port and the
# streams within the cycle
if { ![info exists port_reference] } { set port_reference {} }

set abort_ports [get_ports job_abort_i]
set_input_delay -max 400 -clock core_clock {*}$port_reference $abort_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $abort_ports

# B channel, at the AXI default of agt_strm and agt_top
set response_ports [get_ports {b_valid_i b_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $response_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $response_ports

# Blocks to check from the read port, the descriptor fetch's address passed
# straight through
set check_block [get_ports q_blk_i]
set_input_delay -max 600 -clock core_clock {*}$port_reference $check_block
set_input_delay -min 50 -clock core_clock {*}$port_reference $check_block

set check_hit [get_ports q_hit_o]
set_output_delay -max 1350 -clock core_clock {*}$port_reference $check_hit
set_output_delay -min 50 -clock core_clock {*}$port_reference $check_hit

# Slot drops of the AW issued this cycle
set drop_valid [get_ports wdrop_valid_o]
set_output_delay -max 1800 -clock core_clock {*}$port_reference $drop_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $drop_valid

set drop_block [get_ports wdrop_blk_o]
set_output_delay -max 1780 -clock core_clock {*}$port_reference $drop_block
set_output_delay -min 50 -clock core_clock {*}$port_reference $drop_block

# Skips of aborted blocks
set skip_ports [get_ports {skip_valid_o skip_writer_o skip_job_o}]
set_output_delay -max 1850 -clock core_clock {*}$port_reference $skip_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $skip_ports

# Responses to the streams, the read port and the status write-back
set done_ports [get_ports {b_valid_o b_writer_o b_job_o b_err_o b_blk_o swb_done_valid_o swb_done_err_o}]
set_output_delay -max 1500 -clock core_clock {*}$port_reference $done_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $done_ports
