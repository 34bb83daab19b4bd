# Mutant M99 (reset value of the yield request) against agt_strm_pack, unbounded by k-induction.
# Paths are from the repository root, where run_m99.sh starts sby after writing the mutated copy.

[tasks]
small cfg_small
full cfg_full

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
cfg_full: read_slang -D FORMAL -D SYNTHESIS --top agt_strm_pack_miter agt_pkg.sv agt_strm_pkg.sv agt_rr_arb.sv agt_ram_1r1w.sv agt_strm_row_buf.sv agt_strm_gearbox.sv agt_strm_pack.sv agt_strm_pack_mutant.sv agt_strm_pack_miter.sv
cfg_small: read_slang -D FORMAL -D SYNTHESIS -D AGT_BUILD_SMALL --top agt_strm_pack_miter agt_pkg.sv agt_strm_pkg.sv agt_rr_arb.sv agt_ram_1r1w.sv agt_strm_row_buf.sv agt_strm_gearbox.sv agt_strm_pack.sv agt_strm_pack_mutant.sv agt_strm_pack_miter.sv
prep -top agt_strm_pack_miter

[files]
rtl/pkg/agt_pkg.sv
rtl/strm/agt_strm_pkg.sv
rtl/common/agt_rr_arb.sv
rtl/common/agt_ram_1r1w.sv
rtl/strm/agt_strm_row_buf.sv
rtl/strm/agt_strm_gearbox.sv
rtl/strm/agt_strm_pack.sv
build/formal_mutants/m99/agt_strm_pack_mutant.sv
dv/formal/mutants/agt_strm_pack_miter.sv
