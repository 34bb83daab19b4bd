# One design of the tree on ASAP7: DESIGN names the top module, BUILD is small or full
DESIGN ?= agt_top
BUILD ?= small
# FORM names a parameter set of DESIGN that a layout run takes (below)
FORM ?=
SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_HOME ?= $(abspath $(SYN_HOME)/../rtl)
MACRO_HOME := $(FLOW_HOME)/platforms/asap7
MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export PLATFORM = asap7
export DESIGN_NAME = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)_$(BUILD)$(if $(FORM),_$(FORM))
export VERILOG_FILES = $(addprefix $(RTL_HOME)/,$(shell grep '\.sv$$' $(RTL_HOME)/agt_full.f)) \
	$(RTL_HOME)/common/agt_ram_1r1w_macro.sv
export VERILOG_DEFINES = -D AGT_ASAP7_MACROS $(if $(filter small,$(BUILD)),-D AGT_BUILD_SMALL) \
	$(if $(filter reduced,$(BUILD)),-D AGT_BUILD_REDUCED) $(if $(filter layout,$(BUILD)),-D AGT_BUILD_LAYOUT)
export SDC_FILE = $(SYN_HOME)/constraint.sdc
# Port delays of the design's combinational handshakes, where it has any
export PORT_BUDGET_FILE = $(wildcard $(SYN_HOME)/budgets/$(DESIGN).tcl)

export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(MACRO_HOME)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(MACRO_HOME)/lib/NLDM/$(macro).lib)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# ABC's single-pass area script maps in a fraction of the time of its speed
# script, at the cost of slower paths, so its slack figures are pessimistic.
# ABC_AREA=0 selects the speed script, which the one-lane runs use.
LANE_DESIGNS := agt_mulred agt_bconv_prod
ifneq ($(filter $(DESIGN),$(LANE_DESIGNS) agt_ntt_bfly agt_bconv_mac_lane agt_bconv_red_est \
	agt_bconv_red_back),)
export ABC_AREA ?= 0
endif
export ABC_AREA ?= 1

# Arrays outside agt_ram_1r1w (pipeline stages and FIFOs in flip-flops) are
# let through, so that synthesis runs to the end. The report lists each one
# over 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 65536

# The Barrett multiplier agt_mulred and the digit product agt_bconv_prod are
# synthesized and timed once on their own and are black boxes everywhere else,
# to keep the runs within this machine's time. Paths into and out of them are
# not timed there.
# A layout run (LAYOUT = 1) keeps every lane in its unit, because a black box
# has no LEF view to place.
LAYOUT ?= 0
ifeq ($(filter $(DESIGN),$(LANE_DESIGNS))$(filter 1,$(LAYOUT)),)
export SYNTH_CANONICALIZE_TCL = $(SYN_HOME)/blackbox.tcl
endif

# In a layout run the lanes of an array that have layout runs of their own
# become register shells (syn/shell.tcl), so the logic around them is laid
# out with their boundaries in place. SYN_SHELLS names them by module pattern.
ifeq ($(LAYOUT),1)
SYN_SHELLS.agt_bconv_mac = agt_bconv_mac_lane*
SYN_SHELLS.agt_bconv_red = agt_bconv_red_est* agt_bconv_red_back*
SYN_SHELLS.agt_ntt_ring = agt_ntt_bfly*
SYN_SHELLS.agt_alu_lanes = agt_mulred*
SYN_SHELLS.agt_alu_fetch = agt_alu_operands*
SYN_SHELLS.agt_alu_operands = agt_ram_1r1w*
export SYN_SHELLS ?= $(SYN_SHELLS.$(DESIGN))
# The writer is named here so that the run's record goes stale when it changes
ifneq ($(SYN_SHELLS),)
export SYNTH_CANONICALIZE_TCL = $(SYN_HOME)/shell.tcl
export SYN_SHELL_WRITER = $(SYN_HOME)/shell.py
endif
endif

# Replicated modules that are timed on their own and are black boxes in the
# unit around them, as module name patterns. The butterfly lanes of the ring
# are one instance of 128 lanes, timed as one lane in the run agt_ntt_bfly,
# and are boxed in the ring and in the whole agt_ntt.
# The scratchpad banks are mapped by ABC one by one, so they are timed in the
# run agt_spad_bank, whose parameters are the same in both builds.
ifneq ($(LAYOUT),1)
ifneq ($(filter $(DESIGN),agt_ntt agt_ntt_ring),)
SYN_BLACK_BOXES ?= agt_ntt_bfly*
endif
ifeq ($(DESIGN),agt_spad)
SYN_BLACK_BOXES ?= agt_spad_bank*
endif

# ABC maps the multiply-accumulate array and the final reduction of the
# base-conversion unit as one netlist each, which does not finish here in the
# whole unit. They are timed in their own runs and are black boxes in it.
ifeq ($(DESIGN),agt_bconv)
SYN_BLACK_BOXES ?= agt_bconv_mac* agt_bconv_red*
endif
# The full top level does not fit one run here, so its own logic is timed
# with every unit boxed, and each unit is timed in its own run. Make expands
# the $ of a module name, so ? stands for it.
TOP_UNITS := csr param cmd strm spad ntt twid perm alu perm_auto bconv
ifeq ($(DESIGN)-$(BUILD),agt_top-full)
SYN_BLACK_BOXES ?= $(foreach unit,$(TOP_UNITS),agt_$(unit)?agt_top*)
endif
endif
export SYN_BLACK_BOXES ?=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE =

# Layout
# A submodule with many ports for its logic gets a die of its own, because
# the floorplan at 40% utilization leaves too little edge for its pins.
# agt_strm_ctrl (full) has 2,555 ports, which need 245 um of edge, and 40%
# utilization gives it 105 um, so it gets an 80 um square (320 um of edge).
# agt_strm_store (full) has 774 ports for 963 cells and gets 30 um, and
# agt_perm_auto_intake and agt_bconv_intake (full) have 2,124 and 2,230 ports,
# need 204 and 214 um and get 70 um.
DIE_AREA.agt_strm_ctrl = 0 0 80 80
CORE_AREA.agt_strm_ctrl = 5 5 75 75
DIE_AREA.agt_perm_auto_intake = 0 0 70 70
CORE_AREA.agt_perm_auto_intake = 5 5 65 65
DIE_AREA.agt_bconv_intake = 0 0 70 70
CORE_AREA.agt_bconv_intake = 5 5 65 65
DIE_AREA.agt_strm_store = 0 0 30 30
CORE_AREA.agt_strm_store = 2 2 28 28
# agt_bconv_wbuf (full) has 12,473 pins, which need 1,197 um of edge, against
# 926 um at 40% utilization, so it first got a 310 um square. The small build's
# buffer has 3,202 pins and keeps the usual floorplan.
# On that die its 204 macros were packed halo to halo, and detailed
# placement failed (DPL-0036) on 797 buffers that timing repair had put
# between them. A wider halo over a narrower blockage leaves rows of cells
# between the macros, and the die grows to 360 um to hold them.
DIE_AREA.agt_bconv_wbuf-full = 0 0 360 360
CORE_AREA.agt_bconv_wbuf-full = 5 5 355 355
ifeq ($(DESIGN)-$(BUILD),agt_bconv_wbuf-full)
export MACRO_PLACE_HALO = 4 4
export MACRO_BLOCKAGE_HALO = 2
endif
# The small agt_perm_turn's 52 RAM macros, placed halo to halo on the 140 um
# die, left an M2 channel between two of them that the power grid could not
# repair (PDN-0179). It gets the wider halo of agt_bconv_wbuf, and 180 um to
# hold the macros with it.
ifeq ($(DESIGN)-$(BUILD),agt_perm_turn-small)
export MACRO_PLACE_HALO = 4 4
export MACRO_BLOCKAGE_HALO = 2
endif
# agt_cmd_issue has 9,847 ports in the small build and 9,882 in the full
# one. On a 180 um square with its pins on M4 and M5 the detailed router of
# the small build passed 8.4 GB within its first pass and was killed, so its
# pins go on M6 and M7 as well, where the pin placer finds about 18 places
# per um of edge. They need 549 um of edge, and a 160 um square gives 640 um.
DIE_AREA.agt_cmd_issue = 0 0 160 160
CORE_AREA.agt_cmd_issue = 5 5 155 155
ifeq ($(DESIGN),agt_cmd_issue)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
# agt_cmd_seq_const has 2,690 ports in the full build and 2,676 in the small
# one, more than the 2,552 pin places that 40% utilization gives its 9,173
# cells, so it gets an 80 um square (320 um of edge) like agt_strm_ctrl.
DIE_AREA.agt_cmd_seq_const = 0 0 80 80
CORE_AREA.agt_cmd_seq_const = 5 5 75 75
# agt_cmd_disp (small) has 3,803 ports for 8,026 cells, which need 365 um of
# edge against 203 um at 40% utilization, so it gets a 100 um square.
DIE_AREA.agt_cmd_disp-small = 0 0 100 100
CORE_AREA.agt_cmd_disp-small = 5 5 95 95
# The small build's agt_perm_lanes has 4,611 ports, which need 452 um of
# edge against 265 um at 40% utilization, so it gets a 120 um square. The
# small build's agt_perm_turn (4,628 ports for 25,960 cells and 6,631 um2)
# would take 87% of the pin places at 40%, so it gets a die of its own
# (below). The small build's
# agt_spad_rotate (16 words) has 4,612 ports for 25,088 cells, which need
# 452 um against 340 um, and gets 130 um.
DIE_AREA.agt_perm_lanes-small = 0 0 120 120
CORE_AREA.agt_perm_lanes-small = 5 5 115 115
DIE_AREA.agt_perm_turn-small = 0 0 180 180
CORE_AREA.agt_perm_turn-small = 5 5 175 175
DIE_AREA.agt_spad_rotate-small = 0 0 130 130
CORE_AREA.agt_spad_rotate-small = 5 5 125 125
# The ALU row buffer left 1,058 violations after the first pass of the
# detailed router at 40% utilization and 0.60 density, so the flip-flop row
# buffers (below) get a larger core and a lower density.
ifeq ($(DESIGN)-$(BUILD),agt_ram_1r1w-small)
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.45
endif
# The small build's ALU fetch has 4,433 port bits, which need 426 um, against
# 368 um at 40% utilization, and the butterfly ring has 7,224, which need
# 694 um against 584 um, so they get 130 um and 200 um squares.
DIE_AREA.agt_alu_fetch-small = 0 0 130 130
CORE_AREA.agt_alu_fetch-small = 5 5 125 125
DIE_AREA.agt_ntt_ring-small = 0 0 200 200
CORE_AREA.agt_ntt_ring-small = 5 5 195 195
# agt_cmd_disp (full) has 7,224 ports for 16,070 cells, which need 708 um of
# edge against 269 um at 40% utilization, so it gets a 200 um square.
DIE_AREA.agt_cmd_disp-full = 0 0 200 200
CORE_AREA.agt_cmd_disp-full = 5 5 195 195
# agt_cmd_seq_data has 4,663 ports in the full build and 4,649 in the small
# one, for about 16,600 cells, and agt_ksw_pass 4,576 and 4,565 for about
# 11,800. They need 457 and 449 um of edge against 334 and 237 um at 40%
# utilization, so both get 130 um squares (520 um).
DIE_AREA.agt_cmd_seq_data = 0 0 130 130
CORE_AREA.agt_cmd_seq_data = 5 5 125 125
DIE_AREA.agt_ksw_pass = 0 0 130 130
CORE_AREA.agt_ksw_pass = 5 5 125 125
# agt_alu_store (full) has 12,480 ports for 16,977 cells and 18,760 um2 with
# its register files, which need 1,224 um of edge against 875 um at 40%
# utilization, so it gets a 340 um square.
DIE_AREA.agt_alu_store-full = 0 0 340 340
CORE_AREA.agt_alu_store-full = 5 5 335 335
# The small build's descriptor ring (13,929 cells, 2,457 um2 with its
# descriptor RAM) has 2,638 ports, which took four fifths of the pin places
# at 40% utilization, and global routing stopped on congestion there
# (GRT-0116). A 110 um square fills a quarter of its core and gives 440 um of
# edge for the 259 um its pins need.
DIE_AREA.agt_cmd_ring-small = 0 0 110 110
CORE_AREA.agt_cmd_ring-small = 5 5 105 105
ifneq ($(DIE_AREA.$(DESIGN)-$(BUILD)),)
export DIE_AREA = $(DIE_AREA.$(DESIGN)-$(BUILD))
export CORE_AREA = $(CORE_AREA.$(DESIGN)-$(BUILD))
else ifneq ($(DIE_AREA.$(DESIGN)),)
export DIE_AREA = $(DIE_AREA.$(DESIGN))
export CORE_AREA = $(CORE_AREA.$(DESIGN))
else
export CORE_UTILIZATION ?= 40
endif

# BUILD = layout selects the configuration AGT_CFG_LAYOUT of agt_pkg, a
# reduced size for submodules that are over the cell limit in both builds.
# agt_spad_rotate takes its word count from agt_spad rather than from the
# configuration, so a run gets the count of its build's instance (one word a
# bank).
ifeq ($(DESIGN),agt_spad_rotate)
export VERILOG_TOP_PARAMS = WORDS $(if $(filter full,$(BUILD)),64,16)
endif
# agt_twid_derive takes its lane and chunk counts from agt_twid, and at its
# defaults (one chunk) a select of zero width does not elaborate, so a run
# gets the counts of its build's instance
ifeq ($(DESIGN),agt_twid_derive)
export VERILOG_TOP_PARAMS = $(if $(filter full,$(BUILD)),LANES 3 ROW_LANES 32 CHUNKS 8 BULK_LANES 32, \
	LANES 1 ROW_LANES 11 CHUNKS 6 BULK_LANES 10)
endif
# Row buffers that stay in flip-flops in the small build put their units over
# the cell limit, so one buffer of each is laid out on its own as a form of
# agt_ram_1r1w. The ALU row buffer (alu_row, 8 lanes of 36 bits by six rows,
# 10,281 cells) is one of eight in agt_alu_store, and the operand buffers of
# agt_alu_fetch have its form with four rows. The conversion row buffer
# (bconv_row, 16 positions of 36 bits by four rows) is one of the four chunk
# RAMs of agt_bconv_wbuf.
ifeq ($(DESIGN)-$(BUILD)-$(FORM),agt_ram_1r1w-small-alu_row)
export VERILOG_TOP_PARAMS = WIDTH 288 DEPTH 6
endif
ifeq ($(DESIGN)-$(BUILD)-$(FORM),agt_ram_1r1w-small-bconv_row)
export VERILOG_TOP_PARAMS = WIDTH 576 DEPTH 4
endif
export PLACE_DENSITY ?= 0.60
export PRE_CTS_TCL = $(SYN_HOME)/pnr_cts.tcl
export POST_FINAL_REPORT_TCL = $(SYN_HOME)/pnr_final.tcl
