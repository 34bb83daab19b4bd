# Read port lookup, which grants demands, prefetches and descriptor reads
# within the cycle of their valids
if { ![info exists port_reference] } { set port_reference {} }

# Unit inputs, as the agt_strm budget and the AXI default give them
set abort_ports [get_ports job_abort_i]
set_input_delay -max 400 -clock core_clock {*}$port_reference $abort_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $abort_ports

set unit_ports [get_ports {job_end_valid_i job_end_i ar_ready_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $unit_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $unit_ports

# The R valid passes the ID range check of agt_strm first
set read_valid [get_ports r_valid_i]
set_input_delay -max 600 -clock core_clock {*}$port_reference $read_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $read_valid

# Register outputs of the streams, the prefetcher and the descriptor fetch
set request_ports [get_ports {dm_first_i dm_second_i pf_valid_i pf_req_i sweep_i df_ar_valid_i df_ar_i}]
set_input_delay -max 500 -clock core_clock {*}$port_reference $request_ports
set_input_delay -min 50 -clock core_clock {*}$port_reference $request_ports

# Demand valids follow the job abort in the streams
set demand_valid [get_ports dm_valid_i]
set_input_delay -max 800 -clock core_clock {*}$port_reference $demand_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $demand_valid

# The write port's AW issue drops slots in the same cycle
set drop_valid [get_ports wdrop_valid_i]
set_input_delay -max 750 -clock core_clock {*}$port_reference $drop_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $drop_valid

set drop_block [get_ports wdrop_blk_i]
set_input_delay -max 770 -clock core_clock {*}$port_reference $drop_block
set_input_delay -min 50 -clock core_clock {*}$port_reference $drop_block

# Outstanding write checks of raw_blk_o and df_raw_blk_o, answered by the
# write port
set write_hit [get_ports {raw_hit_i df_raw_hit_i}]
set_input_delay -max 1200 -clock core_clock {*}$port_reference $write_hit
set_input_delay -min 50 -clock core_clock {*}$port_reference $write_hit

set check_block [get_ports {raw_blk_o df_raw_blk_o}]
set_output_delay -max 1950 -clock core_clock {*}$port_reference $check_block
set_output_delay -min 50 -clock core_clock {*}$port_reference $check_block

# B responses of the write port
set response_valid [get_ports wb_valid_i]
set_input_delay -max 1100 -clock core_clock {*}$port_reference $response_valid
set_input_delay -min 50 -clock core_clock {*}$port_reference $response_valid

set response_block [get_ports wb_blk_i]
set_input_delay -max 1050 -clock core_clock {*}$port_reference $response_block
set_input_delay -min 50 -clock core_clock {*}$port_reference $response_block

# Grants and returned slots. The load streams take the ready and the slot
# valid latest, at 1,970 and 1,955 ps.
set demand_ready [get_ports dm_ready_o]
set_output_delay -max 580 -clock core_clock {*}$port_reference $demand_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $demand_ready

set slot_valid [get_ports dm_slot_valid_o]
set_output_delay -max 595 -clock core_clock {*}$port_reference $slot_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $slot_valid

set slot_ports [get_ports dm_slot_o]
set_output_delay -max 430 -clock core_clock {*}$port_reference $slot_ports
set_output_delay -min 50 -clock core_clock {*}$port_reference $slot_ports

set prefetch_ready [get_ports pf_ready_o]
set_output_delay -max 430 -clock core_clock {*}$port_reference $prefetch_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $prefetch_ready

set miss_valid [get_ports miss_valid_o]
set_output_delay -max 550 -clock core_clock {*}$port_reference $miss_valid
set_output_delay -min 50 -clock core_clock {*}$port_reference $miss_valid

set fetch_ready [get_ports df_ar_ready_o]
set_output_delay -max 450 -clock core_clock {*}$port_reference $fetch_ready
set_output_delay -min 50 -clock core_clock {*}$port_reference $fetch_ready

# Slot state, read by the streams within the cycle
set slot_state [get_ports {landed_o err_o}]
set_output_delay -max 2050 -clock core_clock {*}$port_reference $slot_state
set_output_delay -min 50 -clock core_clock {*}$port_reference $slot_state

# Only testbenches read the prefetch issue event
set issue_event [get_ports pf_issue_o]
set_output_delay -max 100 -clock core_clock {*}$port_reference $issue_event
set_output_delay -min 50 -clock core_clock {*}$port_reference $issue_event
