#!/usr/bin/env bash
# Mutant M219 (limb check of agt_param widened to LIMBS_MAX) proved equivalent in agt_csr's environment
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
cd "$root"

# The proof stands only while the row's line is the one it reasons about
if ! grep -q "assign exec_limb_ok = (32'(req_q.limb) < LIMBS_MAX);" rtl/param/agt_param.sv; then
  echo "M219 line not found in rtl/param/agt_param.sv" >&2
  exit 1
fi

TMPDIR=/tmp sby -f --prefix build/formal_mutants/m219 dv/formal/mutants/m219.sby
