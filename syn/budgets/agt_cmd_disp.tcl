# Job issue, decided within the cycle from the context, slot and partition state
if { ![info exists port_reference] } { set port_reference {} }

# agt_cmd's own inputs, as its budget gives them
set state_in [get_ports {ctx_cfg_i slot_info_i kill_valid_i kill_ctx_i}]
set_input_delay -max 600 -clock core_clock {*}$port_reference $state_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $state_in

# agt_cmd_ring's ready gates the configuration's enable
set ctx_ready [get_ports ctx_ready_i]
set_input_delay -max 1050 -clock core_clock {*}$port_reference $ctx_ready
set_input_delay -min 50 -clock core_clock {*}$port_reference $ctx_ready

# The sequencers' free flags are decoded from their state registers
set job_free [get_ports job_free_i]
set_input_delay -max 250 -clock core_clock {*}$port_reference $job_free
set_input_delay -min 50 -clock core_clock {*}$port_reference $job_free

# agt_cmd_alloc's search over the partition map
set alloc_fit [get_ports alloc_fit_i]
set_input_delay -max 1350 -clock core_clock {*}$port_reference $alloc_fit
set_input_delay -min 50 -clock core_clock {*}$port_reference $alloc_fit

set alloc_base [get_ports alloc_base_i]
set_input_delay -max 1150 -clock core_clock {*}$port_reference $alloc_base
set_input_delay -min 50 -clock core_clock {*}$port_reference $alloc_base

# The acquire leaves agt_cmd, as its budget gives it
set acquire [get_ports acquire_valid_o]
set_output_delay -max 900 -clock core_clock {*}$port_reference $acquire
set_output_delay -min 50 -clock core_clock {*}$port_reference $acquire

# The start loads the job register of the chosen sequencer, and the
# other outputs go to registers of agt_cmd_alloc and agt_cmd_ring
set start [get_ports start_o]
set_output_delay -max 600 -clock core_clock {*}$port_reference $start
set_output_delay -min 50 -clock core_clock {*}$port_reference $start

set dispatch [get_ports dispatch_valid_o]
set_output_delay -max 650 -clock core_clock {*}$port_reference $dispatch
set_output_delay -min 50 -clock core_clock {*}$port_reference $dispatch

set to_registers [get_ports {alloc_valid_o alloc_job_o job_o}]
set_output_delay -max 400 -clock core_clock {*}$port_reference $to_registers
set_output_delay -min 50 -clock core_clock {*}$port_reference $to_registers

# agt_cmd_alloc takes the held request at 200 ps
set alloc_request [get_ports {alloc_pages_o alloc_align_o}]
set_output_delay -max 2300 -clock core_clock {*}$port_reference $alloc_request
set_output_delay -min 50 -clock core_clock {*}$port_reference $alloc_request
