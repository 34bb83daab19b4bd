# Lanes named in SYN_SHELLS become the register shells of syn/shell.py in a
# layout run. They have layout runs of their own, and a black box has no LEF
# view to place, so a shell of library cells stands in their place.
set patterns {}
foreach pattern $::env(SYN_SHELLS) {
  lappend patterns =$pattern
}
set boxes $::env(RESULTS_DIR)/shell_boxes.v
set shells $::env(RESULTS_DIR)/shell_cells.v

blackbox {*}$patterns
select -assert-min 1 {*}$patterns
select {*}$patterns
write_verilog -blackboxes -selected $boxes
select -clear
exec python3 $::env(SYN_SHELL_WRITER) --live $boxes $shells
delete {*}$patterns
read_verilog $shells
hierarchy -check -top $::env(DESIGN_NAME)
