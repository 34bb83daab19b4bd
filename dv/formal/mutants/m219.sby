# Mutant M219 (limb check of agt_param widened to LIMBS_MAX) against the original, small build,
# unbounded by k-induction. The property is that the two versions of the line agree in every
# reachable state of agt_csr and agt_param together. Paths are from the repository root.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D AGT_BUILD_SMALL --top agt_param_limb_check agt_pkg.sv agt_ram_1r1w_free.sv agt_rr_arb.sv agt_param.sv agt_csr_ctx.sv agt_csr.sv agt_param_limb_check.sv
prep -top agt_param_limb_check

[files]
rtl/pkg/agt_pkg.sv
dv/formal/mutants/agt_ram_1r1w_free.sv
rtl/common/agt_rr_arb.sv
rtl/param/agt_param.sv
rtl/csr/agt_csr_ctx.sv
rtl/csr/agt_csr.sv
dv/formal/mutants/agt_param_limb_check.sv
