# agt_strm_rd_port: slot ownership and routing of landed blocks for one tracked slot, unbounded by k-induction (k = 2), landing RAMs cut.
# Paths are from the repository root, where make formal starts sby.

[tasks]
full prove cfg_full
small prove cfg_small
full_cover cover cfg_full

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
cfg_full: read_slang -D FORMAL -D SYNTHESIS --blackboxed-module agt_ram_1r1w --top agt_strm_rd_port_check agt_pkg.sv agt_strm_pkg.sv agt_fifo.sv agt_rr_arb.sv agt_ram_1r1w.sv agt_strm_rd_port.sv agt_strm_route_check.sv agt_strm_rd_port_check.sv
cfg_small: read_slang -D FORMAL -D SYNTHESIS -D AGT_BUILD_SMALL --blackboxed-module agt_ram_1r1w --top agt_strm_rd_port_check agt_pkg.sv agt_strm_pkg.sv agt_fifo.sv agt_rr_arb.sv agt_ram_1r1w.sv agt_strm_rd_port.sv agt_strm_route_check.sv agt_strm_rd_port_check.sv
hierarchy -top agt_strm_rd_port_check
cutpoint -blackbox
prep -top agt_strm_rd_port_check

[files]
rtl/pkg/agt_pkg.sv
rtl/strm/agt_strm_pkg.sv
rtl/common/agt_fifo.sv
rtl/common/agt_rr_arb.sv
rtl/common/agt_ram_1r1w.sv
rtl/strm/agt_strm_rd_port.sv
dv/formal/agt_strm_route_check.sv
dv/formal/agt_strm_rd_port_check.sv
