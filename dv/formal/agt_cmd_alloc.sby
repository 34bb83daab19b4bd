# agt_cmd_alloc: disjoint, granted and reusable partitions over a 12-page scratchpad.
# Paths are from the repository root, where make formal starts sby.

[tasks]
full prove cfg_full
small prove cfg_small
full_cover cover cfg_full

[options]
prove: mode prove
full: depth 2
cover: mode cover
cover: depth 12

[engines]
full: smtbmc bitwuzla
small: abc pdr
cover: smtbmc yices

[script]
cfg_full: read_slang -D FORMAL -D SYNTHESIS --top agt_cmd_alloc_check agt_pkg.sv agt_cmd_pkg.sv agt_cmd_alloc.sv agt_cmd_alloc_check.sv
cfg_small: read_slang -D FORMAL -D SYNTHESIS -D AGT_BUILD_SMALL --top agt_cmd_alloc_check agt_pkg.sv agt_cmd_pkg.sv agt_cmd_alloc.sv agt_cmd_alloc_check.sv
prep -top agt_cmd_alloc_check

[files]
rtl/pkg/agt_pkg.sv
rtl/cmd/agt_cmd_pkg.sv
rtl/cmd/agt_cmd_alloc.sv
dv/formal/agt_cmd_alloc_check.sv
