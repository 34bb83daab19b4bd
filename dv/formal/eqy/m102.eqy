# RAM write data with the mutated slice of the mutant table's row M102 against the original.
# Small build, as the row's test runs. Paths are from the repository root, where run_m102.sh starts eqy.
# The five constant RAMs are black boxes in both designs, so their inputs are compared.
# Mapped to flops they would make over 38,000 partitions. The import cuts every box's
# ports to the first one's 36 bits, so the two top bits of the mu RAM's write data are
# compared on ram_wr_data only.

[gold]
read_slang -D SYNTHESIS -D AGT_BUILD_SMALL --blackboxed-module agt_ram_1r1w --top agt_param rtl/pkg/agt_pkg.sv rtl/common/agt_ram_1r1w.sv rtl/common/agt_rr_arb.sv rtl/param/agt_param.sv
prep -top agt_param

[gate]
read_slang -D SYNTHESIS -D AGT_BUILD_SMALL --blackboxed-module agt_ram_1r1w --top agt_param rtl/pkg/agt_pkg.sv rtl/common/agt_ram_1r1w.sv rtl/common/agt_rr_arb.sv build/eqy/m102_gate/agt_param.sv
prep -top agt_param

[strategy sat]
use sat
depth 5
