#!/usr/bin/env bash
# Synthesize and time one design: syn/run.sh DESIGN BUILD, for example syn/run.sh agt_top small
set -euo pipefail
design=${1:-agt_top}
build=${2:-small}
here=$(cd "$(dirname "$0")" && pwd)
work=${SYN_WORK:-$here/../build/syn_${build}_${design}}
mkdir -p "$work"
cd "$work"
export TMPDIR=/tmp
export NUM_CORES=${NUM_CORES:-2}
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" DESIGN="$design" BUILD="$build")
base=asap7/${design}_${build}/base

start=$(date +%s)
"${flow[@]}" "results/$base/1_2_yosys.v"
middle=$(date +%s)

# Port lists of the black-box lanes, so the netlist links
flow_value() {
  "${flow[@]}" --no-print-directory "print-$1" | sed "s/^$1: //"
}
black_boxes="=agt_mulred* =agt_bconv_prod*"
read -r -a patterns <<<"$(flow_value SYN_BLACK_BOXES)"
for pattern in "${patterns[@]}"; do
  black_boxes+=" =$pattern"
done
yosys -q -p "read_rtlil results/$base/1_1_yosys_canonicalize.rtlil; select $black_boxes;
  write_verilog -blackboxes -selected results/$base/syn_black_boxes.v"
python3 "$here/shell.py" "results/$base/syn_black_boxes.v" "results/$base/syn_shells.v"
# The shells hold library flip-flops only, so OpenROAD links the netlist and
# builds the buffer trees
timer=(openroad -no_init -no_splash -threads "$NUM_CORES" -exit)
SYN_LEFS="$(flow_value TECH_LEF) $(flow_value SC_LEF) $(flow_value ADDITIONAL_LEFS)" \
  SYN_LIBS=$(flow_value WC_LIB_FILES) \
  SYN_NETLIST="results/$base/syn_shells.v results/$base/1_2_yosys.v" \
  SYN_REPORT=reports/$base/syn_timing.rpt SYN_PATHS=${SYN_PATHS:-10} SYN_THROUGH=${SYN_THROUGH:-} \
  DESIGN_NAME=$design SDC_FILE=$here/constraint.sdc PORT_BUDGET_FILE="$(flow_value PORT_BUDGET_FILE)" \
  "${timer[@]}" "$here/sta.tcl" >"logs/$base/syn_timing.log" 2>&1
end=$(date +%s)
echo "syn_steps synth $((middle - start)) timing $((end - middle))" >steps.txt
