#!/usr/bin/env bash
# Place and time one lane: syn/unit/run.sh [agt_ntt_bfly|agt_mulred] [make target]
set -euo pipefail
unit=${1:-agt_ntt_bfly}
target=${2:-route}
here=$(cd "$(dirname "$0")" && pwd)
work=$here/../../build/syn_unit/$unit
mkdir -p "$work"
cd "$work"
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" UNIT="$unit" "$target"
