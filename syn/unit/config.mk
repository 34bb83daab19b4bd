# One lane of the transform datapath on ASAP7, named by UNIT:
# agt_ntt_bfly (butterfly lane with its Barrett multiplier) or agt_mulred (twiddle lane)
UNIT ?= agt_ntt_bfly
UNIT_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_HOME := $(abspath $(UNIT_HOME)/../../rtl)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(RTL_HOME)/pkg/agt_pkg.sv $(RTL_HOME)/ntt/agt_mulred.sv \
	$(RTL_HOME)/ntt/agt_ntt_bfly.sv
export VERILOG_DEFINES = -D SYNTHESIS
export SDC_FILE = $(UNIT_HOME)/../constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE =

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
