# Multiplier lanes become black boxes after elaboration, because a black box
# in the frontend cannot take their type parameter. The cost, in NAND2 gates
# of about one lane, lets hierarchical synthesis keep the modules around them.
blackbox {agt_mulred$*}
setattr -mod -set gate_cost_equivalent 30000 {=agt_mulred$*}
blackbox {agt_bconv_prod*}
setattr -mod -set gate_cost_equivalent 1500 {=agt_bconv_prod*}

# Further black boxes for one run, as module name patterns in SYN_BLACK_BOXES
if { [info exists ::env(SYN_BLACK_BOXES)] } {
  foreach pattern $::env(SYN_BLACK_BOXES) {
    blackbox $pattern
    setattr -mod -set gate_cost_equivalent 30000 =$pattern
  }
}
