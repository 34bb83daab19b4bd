# Address generator of agt_ntt, between the sequencer registers and the
# unit's cmd_o and whdr_o
if { ![info exists port_reference] } { set port_reference {} }

# The pass fields come out of pass_info, which is deeper in the small build
# (551 ps against 376 ps), while the full build's 64 banks make the generator
# deeper (1,173 ps against 934 ps). One split for both builds does not fit,
# so the build is told by the width of req_o, 840 bits in the full build.
set pass_arrival 600
if { [llength [get_ports req_o]] > 256 } {
  set pass_arrival 410
}

set pass_in [get_ports pass_i]
set_input_delay -max $pass_arrival -clock core_clock {*}$port_reference $pass_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $pass_in

set limb_in [get_ports {job_i base_i}]
set_input_delay -max 400 -clock core_clock {*}$port_reference $limb_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $limb_in

set degree_in [get_ports log_n_i]
set_input_delay -max 350 -clock core_clock {*}$port_reference $degree_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $degree_in

set count_in [get_ports {group_i index_i}]
set_input_delay -max 150 -clock core_clock {*}$port_reference $count_in
set_input_delay -min 50 -clock core_clock {*}$port_reference $count_in

# The request goes out on cmd_o and whdr_o, which agt_perm takes at 1,600 ps
set request_out [get_ports req_o]
set_output_delay -max 900 -clock core_clock {*}$port_reference $request_out
set_output_delay -min 50 -clock core_clock {*}$port_reference $request_out
