#!/usr/bin/env bash
# Proof that mutant M99 (yield_q reset to 1 in agt_strm_pack) is equivalent to the original
#
# The miter compares the outputs and every register of both copies, the
# reset values included. With all registers equal except yield_q, and yield_q
# equal wherever group_rows_q is nonzero, hold_rows is equal (a full group
# needs group_rows_q == GROUP_ROWS > 0), so every next state is equal too, and
# a reset sets yield_q apart again only with group_rows_q at zero. That makes
# the register assertions 1-inductive, and sby proves them at depth 2.
set -euo pipefail

root=$(git -C "$(dirname "$0")" rev-parse --show-toplevel)
cd "$root"

original=rtl/strm/agt_strm_pack.sv
mutant=build/formal_mutants/m99/agt_strm_pack_mutant.sv
mkdir -p "$(dirname "$mutant")"

# Mutated copy, under its own module name
sed -e "s/^\( *\)yield_q <= 1'b0;$/\1yield_q <= 1'b1;/" \
  -e 's/^module agt_strm_pack$/module agt_strm_pack_mutant/' \
  "$original" >"$mutant"
changed=$(diff "$original" "$mutant" | grep -c '^>' || true)
if [ "$changed" -ne 2 ]; then
  echo "M99 line or module line not found in $original ($changed lines changed)" >&2
  exit 1
fi

# The small build by default, as dv/mutants/run.py calls it, and any task named
status=0
for task in "${@:-small}"; do
  TMPDIR=/tmp sby -f --prefix build/formal_mutants/m99 dv/formal/mutants/m99.sby "$task" || status=1
done
exit "$status"
