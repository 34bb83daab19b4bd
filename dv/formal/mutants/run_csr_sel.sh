#!/usr/bin/env bash
# Proof that a mutant of a sampled state flop's reset value in agt_csr_ctx is equivalent
#
# Usage: run_csr_sel.sh <row id in lower case> <flop name>
set -euo pipefail

id=$1
flop=$2
root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
cd "$root"

original=rtl/csr/agt_csr_ctx.sv
mutant=build/formal_mutants/$id/agt_csr_ctx_mutant.sv
mkdir -p "$(dirname "$mutant")"

# Mutated copy, under its own module name
sed -e "s/^\( *\)$flop <= 1'b0;$/\1$flop <= 1'b1;/" \
  -e 's/^module agt_csr_ctx$/module agt_csr_ctx_mutant/' \
  "$original" >"$mutant"
changed=$(diff "$original" "$mutant" | grep -c '^>' || true)
if [ "$changed" -ne 2 ]; then
  echo "$id line or module line not found in $original ($changed lines changed)" >&2
  exit 1
fi

TMPDIR=/tmp sby -f --prefix "build/formal_mutants/$id" dv/formal/mutants/csr_sel.sby "$id"
