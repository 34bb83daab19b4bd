# Barrett multipliers become black boxes after elaboration, because a black box
# in the frontend cannot take their type parameter. The cost, in NAND2 gates
# of about one lane, lets hierarchical synthesis keep the modules around them.
blackbox {agt_mulred$*}
setattr -mod -set gate_cost_equivalent 30000 {=agt_mulred$*}
