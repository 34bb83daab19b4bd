`verilator_config

// Assertions use disable iff on the asynchronous reset, which Verilator takes as a reset net feeding logic
lint_off -rule SYNCASYNCNET

// A package serves several modules and both builds, so a build or a lone unit leaves some constants unused
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The bank skew keeps only the low bits of its sum, which is the reduction modulo the bank count
lint_off -rule UNUSEDSIGNAL -file "*/pkg/agt_pkg.sv" -match "*'sum'*"
