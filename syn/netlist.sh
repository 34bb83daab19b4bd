#!/usr/bin/env bash
# Netlist of one design for simulation: syn/netlist.sh DESIGN BUILD, for example syn/netlist.sh agt_top small
set -euo pipefail
design=${1:-agt_top}
build=${2:-small}
here=$(cd "$(dirname "$0")" && pwd)
work=${SYN_WORK:-$here/../build/syn_${build}_${design}}
mkdir -p "$work"
cd "$work"
export TMPDIR=/tmp
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" DESIGN="$design" BUILD="$build")
base=asap7/${design}_${build}/base

# The flow's netlist, made only when it is missing or older than its sources
"${flow[@]}" "results/$base/1_2_yosys.v"

flow_value() {
  "${flow[@]}" --no-print-directory "print-$1" | sed "s/^$1: //"
}

# The Barrett and digit-product lanes are black boxes in the netlist. We write
# them as RTL elaborated by Yosys, from the frontend and arguments of the flow,
# so their module names match the boxes.
read -r -a files <<<"$(flow_value VERILOG_FILES)"
read -r -a defines <<<"$(flow_value VERILOG_DEFINES)"
read -r -a libraries <<<"$(flow_value ADDITIONAL_LIBS)"
macros=()
for library in "${libraries[@]}"; do
  macros+=(--blackboxed-module "$(basename "$library" .lib)")
done
lanes=results/$base/netlist_lanes.v
# Yosys ends a command at a newline, so each command is one line
frontend="read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $design"
frontend+=" ${defines[*]} ${macros[*]} ${files[*]}"
yosys -q -l "logs/$base/netlist_lanes.log" -p "read_liberty -lib ${libraries[*]}; $frontend;
  hierarchy -top $design; select -set lanes =agt_mulred\$* =agt_bconv_prod*;
  proc @lanes; opt_clean @lanes; select @lanes; write_verilog -noattr -selected $lanes"
test -s "$lanes"
echo "netlist results/$base/1_2_yosys.v lanes $lanes"
