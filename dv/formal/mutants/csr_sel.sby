# Mutants M164 to M166 (reset values of the sampled context state) against agt_csr_ctx, small build,
# unbounded by k-induction. Paths are from the repository root, where run_csr_sel.sh starts sby
# after writing the mutated copy of the task's row.

[tasks]
m164
m165
m166

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D AGT_BUILD_SMALL --top agt_csr_ctx_miter agt_pkg.sv agt_ram_1r1w.sv agt_csr_ctx.sv agt_csr_ctx_mutant.sv agt_csr_ctx_miter.sv
prep -top agt_csr_ctx_miter

[files]
rtl/pkg/agt_pkg.sv
rtl/common/agt_ram_1r1w.sv
rtl/csr/agt_csr_ctx.sv
m164: build/formal_mutants/m164/agt_csr_ctx_mutant.sv
m165: build/formal_mutants/m165/agt_csr_ctx_mutant.sv
m166: build/formal_mutants/m166/agt_csr_ctx_mutant.sv
dv/formal/mutants/agt_csr_ctx_miter.sv
