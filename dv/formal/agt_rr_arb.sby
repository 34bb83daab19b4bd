# agt_rr_arb: legal grant and progress within N used grants, unbounded by abc pdr.
# Paths are from the repository root, where make formal starts sby.

[tasks]
n2 prove g2
n3 prove g3
n4 prove g4
n5 prove g5
n5_cover cover g5

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
g2: read_slang -D FORMAL -D SYNTHESIS -G N=2 --top agt_rr_arb_check agt_rr_arb.sv agt_rr_arb_check.sv
g3: read_slang -D FORMAL -D SYNTHESIS -G N=3 --top agt_rr_arb_check agt_rr_arb.sv agt_rr_arb_check.sv
g4: read_slang -D FORMAL -D SYNTHESIS -G N=4 --top agt_rr_arb_check agt_rr_arb.sv agt_rr_arb_check.sv
g5: read_slang -D FORMAL -D SYNTHESIS -G N=5 --top agt_rr_arb_check agt_rr_arb.sv agt_rr_arb_check.sv
prep -top agt_rr_arb_check

[files]
rtl/common/agt_rr_arb.sv
dv/formal/agt_rr_arb_check.sv
