# Time the reset from clock tree synthesis on, as recovery and removal
set reset_port [get_ports -quiet rst_ni]
if { [llength $reset_port] > 0 } {
  unset_path_exceptions -from $reset_port
}

# Count the port delays from the clock at a register of the design. Every
# input is driven, and every output taken, by a register on the same clock
# tree, so the launch clock of an input and the capture clock of an output
# both have the insertion delay of this design's own tree. Counted from the
# ideal edge, the input hold and reset removal checks lost the whole insertion
# delay (126 ps at WC in the small agt_strm_swb), and the repair padded them
# with hold buffers until it reached its buffer limit there, while every setup
# check into an output lost it too. OpenSTA keeps one reference pin for both
# delays of a port.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set registers [all_registers -edge_triggered -clock_pins]
if { [llength $registers] > 0 } {
  set reference [lindex $registers 0]
  if { [llength $inputs] > 0 } {
    set_input_delay -max 500 -clock core_clock -reference_pin $reference $inputs
    set_input_delay -min 50 -clock core_clock -reference_pin $reference $inputs
  }
  if { [llength $outputs] > 0 } {
    set_output_delay -max 500 -clock core_clock -reference_pin $reference $outputs
    set_output_delay -min 50 -clock core_clock -reference_pin $reference $outputs
  }

  # The budget file's delays again, with the same reference, which the file
  # passes on every delay it sets
  if { [info exists ::env(PORT_BUDGET_FILE)] && $::env(PORT_BUDGET_FILE) ne "" } {
    set port_reference [list -reference_pin $reference]
    source $::env(PORT_BUDGET_FILE)
  }
}
