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

# Port lists of the black-box multipliers, so the netlist links
yosys -q -p "read_rtlil results/$base/1_1_yosys_canonicalize.rtlil; select =agt_mulred*;
  write_verilog -blackboxes -selected results/$base/syn_black_boxes.v"
# OpenROAD links only cells with a LEF view, so a netlist with black boxes is
# timed in OpenSTA alone, without the buffer trees
timer=(openroad -no_init -no_splash -threads "$NUM_CORES" -exit)
if grep -q '^module' "results/$base/syn_black_boxes.v"; then
  timer=(sta -no_init -no_splash -exit)
fi
flow_value() {
  "${flow[@]}" --no-print-directory "print-$1" | sed "s/^$1: //"
}
SYN_LEFS="$(flow_value TECH_LEF) $(flow_value SC_LEF) $(flow_value ADDITIONAL_LEFS)" \
  SYN_LIBS=$(flow_value WC_LIB_FILES) \
  SYN_NETLIST="results/$base/syn_black_boxes.v results/$base/1_2_yosys.v" \
  SYN_REPORT=reports/$base/syn_timing.rpt SYN_PATHS=${SYN_PATHS:-10} SYN_THROUGH=${SYN_THROUGH:-} \
  DESIGN_NAME=$design SDC_FILE=$here/constraint.sdc \
  "${timer[@]}" "$here/sta.tcl" >"logs/$base/syn_timing.log" 2>&1
end=$(date +%s)
echo "syn_steps synth $((middle - start)) timing $((end - middle))" >steps.txt
