# Tasks and stream opens to the units, and the slot acquire that follows the
# context configuration and kill
if { ![info exists port_reference] } { set port_reference {} }

set task_out [get_ports {strm_task_valid_o strm_task_o ntt_task_valid_o alu_task_valid_o perm_task_valid_o
  bconv_task_valid_o open_valid_o}]
set_output_delay -max 1900 -clock core_clock {*}$port_reference $task_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $task_out

set open_out [get_ports open_o]
set_output_delay -max 1800 -clock core_clock {*}$port_reference $open_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $open_out

set abort_out [get_ports job_abort_o]
set_output_delay -max 2100 -clock core_clock {*}$port_reference $abort_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $abort_out

set task_ready [get_ports {strm_task_ready_i ntt_task_ready_i alu_task_ready_i perm_task_ready_i
  bconv_task_ready_i open_ready_i}]
set_input_delay -max 1700 -clock core_clock {*}$port_reference $task_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $task_ready

set state_in [get_ports {ctx_cfg_i kill_valid_i kill_ctx_i slot_info_i}]
set_input_delay -max 600 -clock core_clock {*}$port_reference $state_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $state_in

set state_out [get_ports {acquire_valid_o swb_rsp_ready_o}]
set_output_delay -max 900 -clock core_clock {*}$port_reference $state_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $state_out
