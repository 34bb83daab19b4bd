# Time the reset from clock tree synthesis on, as recovery and removal
set reset_port [get_ports -quiet rst_ni]
if { [llength $reset_port] > 0 } {
  unset_path_exceptions -from $reset_port
}

# Count the port delays from the clock at a register of the design. Every
# input is driven by a register on the same clock tree, so its launch clock has
# the insertion delay of this design's own tree. Counted from the ideal edge,
# the input hold and reset removal checks lost the whole insertion delay (126
# ps at WC in the small agt_strm_swb), and the repair padded them with hold
# buffers until it reached its buffer limit there. OpenSTA keeps one
# reference pin for both delays, so the setup check from an input sees the
# same launch clock.
set inputs [all_inputs -no_clocks]
set registers [all_registers -edge_triggered -clock_pins]
if { [llength $inputs] > 0 && [llength $registers] > 0 } {
  set reference [lindex $registers 0]
  set_input_delay -max 500 -clock core_clock -reference_pin $reference $inputs
  set_input_delay -min 50 -clock core_clock -reference_pin $reference $inputs

  # The budget file's inputs again, with the same reference
  if { [info exists ::env(PORT_BUDGET_FILE)] && $::env(PORT_BUDGET_FILE) ne "" } {
    set port_reference [list -reference_pin $reference]
    source $::env(PORT_BUDGET_FILE)
  }
}
