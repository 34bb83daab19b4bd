#!/usr/bin/env bash
# Equivalence of mutant M22 (BIND slice two bits wider) with the original agt_csr_ctx
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
cd "$root"

# Gate copy
mkdir -p build/eqy/m22_gate
sed 's/bind_q\[ctx\] <= wdata\[SLOT_W-1:0\];/bind_q[ctx] <= wdata[SLOT_W+1:0];/' \
  rtl/csr/agt_csr_ctx.sv > build/eqy/m22_gate/agt_csr_ctx.sv
if cmp -s rtl/csr/agt_csr_ctx.sv build/eqy/m22_gate/agt_csr_ctx.sv; then
  echo "M22 line not found in rtl/csr/agt_csr_ctx.sv" >&2
  exit 1
fi

TMPDIR=/tmp eqy -f -j "$(nproc)" -d build/eqy/m22 dv/formal/eqy/m22.eqy
