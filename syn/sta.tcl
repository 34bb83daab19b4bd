# Slow-corner timing of a synthesized netlist in OpenROAD or OpenSTA, run by syn/run.sh
if { [info commands read_lef] != "" } {
  foreach lef $::env(SYN_LEFS) {
    read_lef $lef
  }
}
foreach library $::env(SYN_LIBS) {
  read_liberty $library
}
foreach netlist $::env(SYN_NETLIST) {
  read_verilog $netlist
}
# OpenROAD flattens the netlist unless told to keep the hierarchy, and the
# named paths below need the hierarchical pins
set through [string trim [expr { [info exists ::env(SYN_THROUGH)] ? $::env(SYN_THROUGH) : "" }]]
if { $through != "" && [info commands read_lef] != "" } {
  link_design -hier $::env(DESIGN_NAME)
} else {
  link_design $::env(DESIGN_NAME)
}
read_sdc $::env(SDC_FILE)

# Pins of the named paths, found before the long reports so a pattern that
# matches nothing stops the run at once
set named [dict create]
foreach pair [split $through] {
  if { $pair == "" } {
    continue
  }
  lassign [split $pair "="] name pattern
  set pins [concat [get_pins -quiet -hierarchical $pattern] [get_ports -quiet $pattern]]
  if { [llength $pins] == 0 } {
    puts "error: SYN_THROUGH pattern $pattern matches no pin or port"
    exit 1
  }
  dict set named $name $pins
}

# Buffer trees for high fanout, as the flow builds them before placement. A
# flip-flop's output inverter from the flop mapping is never seen by ABC, so
# without this a wide select is timed as one unit inverter driving it.
if { [info commands repair_design] != "" } {
  repair_design -pre_placement -buffer_gain 4
}

# Only data pins are timed before placement. The synchronized reset is still
# one unbuffered net here, so its recovery and removal checks mean nothing yet.
set sta_recovery_removal_checks_enabled 0

set report $::env(SYN_REPORT)
set paths $::env(SYN_PATHS)

# Register and output endpoints grouped by the top-level instance that holds them
set groups [dict create]
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  regexp {^\\?([^./]+)} $name match unit
  if { [string first "/" $name] == [string last "/" $name] && ![string match "*.*" $name] } {
    set unit top
  }
  dict lappend groups $unit $pin
}
foreach port [all_outputs] {
  dict lappend groups ports $port
}

proc note { report line } {
  set channel [open $report a]
  puts $channel $line
  close $channel
}

file delete $report
note $report "syn_timing corner WC"
note $report "worst_slack [format %.1f [worst_slack -max]]"
note $report "total_negative_slack [format %.1f [total_negative_slack -max]]"
note $report "endpoints_failing [sta::endpoint_violation_count max]"
report_checks -path_delay max -group_path_count $paths -endpoint_path_count 1 \
  -unique_paths_to_endpoint -digits 1 >> $report
dict for {unit pins} $groups {
  note $report "syn_unit $unit endpoints [llength $pins]"
  report_checks -path_delay max -to $pins -digits 1 >> $report
}

# Named paths through hierarchical pins, from SYN_THROUGH as name=pattern pairs
dict for {name pins} $named {
  note $report "syn_unit $name endpoints [llength $pins]"
  report_checks -path_delay max -through $pins -digits 1 >> $report
}
note $report "syn_timing end"
