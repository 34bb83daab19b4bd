# Time the reset from clock tree synthesis on, as recovery and removal
set reset_port [get_ports -quiet rst_ni]
if { [llength $reset_port] > 0 } {
  unset_path_exceptions -from $reset_port
}
