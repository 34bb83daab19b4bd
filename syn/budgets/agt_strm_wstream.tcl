# Pass write stream openings and vectors, answered within the cycle
if { ![info exists port_reference] } { set port_reference {} }

# Openings and vectors from agt_cmd and agt_alu, as the agt_strm budget gives
# them, with the opening's valid gated by the payload's write bit
set vector_ports [get_ports {vec_valid_i vec_i}]
set_input_delay -max 600 -clock core_clock {*}$port_reference $vector_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $vector_ports

set open_ports [get_ports open_i]
set_input_delay -max 700 -clock core_clock {*}$port_reference $open_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $open_ports

set open_valid [get_ports open_valid_i]
set_input_delay -max 750 -clock core_clock {*}$port_reference $open_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $open_valid

set vector_ready [get_ports vec_ready_o]
set_output_delay -max 900 -clock core_clock {*}$port_reference $vector_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $vector_ready

# The open ready passes the unit's select on the write bit
set open_ready [get_ports open_ready_o]
set_output_delay -max 960 -clock core_clock {*}$port_reference $open_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $open_ready

set abort_ports [get_ports job_abort_i]
set_input_delay -max 400 -clock core_clock {*}$port_reference $abort_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $abort_ports

set end_ports [get_ports {job_end_valid_i job_end_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $end_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $end_ports

# The packer's row ready follows the job abort and this stream's run stop
set row_ready [get_ports srow_ready_i]
set_input_delay -max 950 -clock core_clock {*}$port_reference $row_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $row_ready

set run_stop [get_ports srun_stop_o]
set_output_delay -max 1850 -clock core_clock {*}$port_reference $run_stop
set_output_delay -min 50 -clock core_clock {*}$port_reference $run_stop

# B responses and skips of the write ports
set response_ports [get_ports {b_valid_i b_err_i b_writer_i b_job_i b_blk_i}]
set_input_delay -max 1050 -clock core_clock {*}$port_reference $response_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $response_ports

set skip_ports [get_ports {skip_valid_i skip_writer_i skip_job_i}]
set_input_delay -max 700 -clock core_clock {*}$port_reference $skip_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $skip_ports
