# 400 MHz. A unit's port gets 500 ps on the far side of the boundary, for the
# neighbour's register and wire. A handshake whose ready follows its valid
# within the cycle has no register between the two units, so the design's
# budget file (syn/budgets/<design>.tcl, named by config.mk as
# PORT_BUDGET_FILE) splits the period on those ports instead, and the same
# split is applied on the neighbour's side.
current_design $::env(DESIGN_NAME)

set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk_i]

set inputs [all_inputs -no_clocks]
set_input_delay -max 500 -clock core_clock $inputs
set_input_delay -min 50 -clock core_clock $inputs
set_output_delay -max 500 -clock core_clock [all_outputs]
set_output_delay -min 50 -clock core_clock [all_outputs]

# Combinational handshakes
if { [info exists ::env(PORT_BUDGET_FILE)] && $::env(PORT_BUDGET_FILE) ne "" } {
  source $::env(PORT_BUDGET_FILE)
}

# The asynchronous reset is one unbuffered net until placement builds its
# buffer tree, so it is not timed before then. The layout flow drops this
# exception before clock tree synthesis (syn/pnr_cts.tcl), and from there the
# reset is timed as recovery and removal. A lane without a reset has no port.
set reset_port [get_ports -quiet rst_ni]
if { [llength $reset_port] > 0 } {
  set_false_path -from $reset_port
}
