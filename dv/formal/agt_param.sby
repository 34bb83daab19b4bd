# agt_param: reference counts, commits and epochs of the 16 slots, with the constant RAMs cut.
# Paths are from the repository root, where make formal starts sby.

[tasks]
full prove cfg_full
small prove cfg_small
full_cover cover cfg_full

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
cfg_full: read_slang -D FORMAL -D SYNTHESIS --blackboxed-module agt_ram_1r1w --top agt_param_check agt_pkg.sv agt_ram_1r1w.sv agt_rr_arb.sv agt_param.sv agt_param_check.sv
cfg_small: read_slang -D FORMAL -D SYNTHESIS -D AGT_BUILD_SMALL --blackboxed-module agt_ram_1r1w --top agt_param_check agt_pkg.sv agt_ram_1r1w.sv agt_rr_arb.sv agt_param.sv agt_param_check.sv
hierarchy -top agt_param_check
cutpoint -blackbox
prep -top agt_param_check

[files]
rtl/pkg/agt_pkg.sv
rtl/common/agt_ram_1r1w.sv
rtl/common/agt_rr_arb.sv
rtl/param/agt_param.sv
dv/formal/agt_param_check.sv
