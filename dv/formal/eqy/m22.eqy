# BIND write with the mutated slice of the mutant table's row M22 against the original.
# Paths are from the repository root, where run_m22.sh starts eqy.

[gold]
read_slang -D SYNTHESIS --top agt_csr_ctx rtl/pkg/agt_pkg.sv rtl/common/agt_ram_1r1w.sv rtl/csr/agt_csr_ctx.sv
prep -top agt_csr_ctx
memory_map

[gate]
read_slang -D SYNTHESIS --top agt_csr_ctx rtl/pkg/agt_pkg.sv rtl/common/agt_ram_1r1w.sv build/eqy/m22_gate/agt_csr_ctx.sv
prep -top agt_csr_ctx
memory_map

[strategy sat]
use sat
depth 5
