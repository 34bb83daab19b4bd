#!/usr/bin/env bash
# Equivalence of mutant M102 (RAM write data slice two bits wider) with the original agt_param
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
cd "$root"

# Gate copy
mkdir -p build/eqy/m102_gate
sed 's/assign ram_wr_data = req_q\.data\[FIELD_MAX_W-1:0\];/assign ram_wr_data = req_q.data[FIELD_MAX_W+1:0];/' \
  rtl/param/agt_param.sv > build/eqy/m102_gate/agt_param.sv
if cmp -s rtl/param/agt_param.sv build/eqy/m102_gate/agt_param.sv; then
  echo "M102 line not found in rtl/param/agt_param.sv" >&2
  exit 1
fi

TMPDIR=/tmp eqy -f -j "$(nproc)" -d build/eqy/m102 dv/formal/eqy/m102.eqy
