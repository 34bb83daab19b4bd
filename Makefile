# Angetenar-FHE checks, tests and flows

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
MAKEFLAGS += --no-builtin-rules

TOP ?= agt_top
BUILDS := full small reduced
BUILD := build
# Cores this make may use, as taskset limits them
CORES := $(shell nproc)
PYTEST_WORKERS ?= $(CORES)
SYNTH_UNITS ?= agt_ntt_bfly agt_mulred

FLIST_full := rtl/agt_full.f
FLIST_small := rtl/agt_small.f
FLIST_reduced := rtl/agt_reduced.f
RTL_SOURCES := $(shell find rtl -name '*.sv' | sort)
MURPHI_MODELS := $(wildcard dv/murphi/*.m)

VERILATOR_LINT := verilator --lint-only -Wall --quiet rtl/lint/verilator.vlt
SLANG_LINT := slang -q -Werror -Wunassigned-variable -Winferred-latch
PYTEST := python3 -m pytest -ra

# Fail at once, with the tool's name, when a tool is not on PATH
need = command -v $(1) >/dev/null || { echo "error: $(1) is not installed or not on PATH" >&2; exit 1; }
need_python = python3 -c 'import $(1)' 2>/dev/null || { echo "error: python3 lacks $(1); install dv/requirements.txt" >&2; exit 1; }

.PHONY: all ci lint elab test test-long coverage ksw-long ops-long full-long unit-long mutants mutants-all mutants-ci formal model synth synth-unit ntt-rate alu-rate strm-rate tenants rules-long ksw-budget ksw-rate ksw-largest format format-check clean uc1-rate netlist-check pnr pnr-plan pnr-unit comb-ports \
	$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# The CI checks. make coverage runs the per-landing tests, so CI does not run
# make test as well. The five targets run side by side, their output kept
# whole line by line, so a long target still shows progress.

CI_TARGETS := lint elab-small comb-ports coverage formal mutants-ci

ci:
	$(MAKE) -j $(words $(CI_TARGETS)) --output-sync=line $(CI_TARGETS)

# Lint

lint: $(addprefix lint-,$(BUILDS)) format-check

$(addprefix lint-,$(BUILDS)): lint-%:
	@$(call need,verilator)
	@$(call need,slang)
	$(VERILATOR_LINT) -F $(FLIST_$*) --top-module $(TOP)
	$(SLANG_LINT) -F $(FLIST_$*) --top $(TOP)
	@echo "lint $*: clean"

format-check:
	@$(call need,verible-verilog-format)
	verible-verilog-format --verify --inplace $(RTL_SOURCES)
	@echo "format: stable"

format:
	@$(call need,verible-verilog-format)
	verible-verilog-format --inplace $(RTL_SOURCES)

# Elaboration

elab: $(addprefix elab-,$(BUILDS))

# Every build is checked flattened. The full build takes Yosys over half an
# hour, so CI runs the small build only.

$(addprefix elab-,$(BUILDS)): elab-%:
	@$(call need,yosys)
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log \
		-p 'read_slang -D SYNTHESIS -F $(FLIST_$*) --top $(TOP); hierarchy -check; proc; flatten; script syn/elab.ys'
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# Tests. A collection without tests exits with code 5, which fails the target.
# make test runs the per-landing set, every test without the long marker
# (dv/conftest.py lists the long forms). Files keep their tests on one worker
# unless conftest.py frees them, and the longest start first.

PYTEST_DIST := -n $(PYTEST_WORKERS) --dist loadgroup --no-loadscope-reorder
PER_LANDING := -m "not long"

define need_test_tools
	@$(call need_python,pytest)
	@$(call need_python,xdist)
	@$(call need_python,cocotb)
	@$(call need,verilator)
endef

test:
	$(need_test_tools)
	@mkdir -p $(BUILD)/test
	$(PYTEST) $(PYTEST_DIST) $(PER_LANDING) --junitxml=$(BUILD)/test/results.xml dv

# Every long form of make test: the tests that dv/conftest.py marks long and
# the ones that AGT_KSW_LONG=1, AGT_TENANTS=1 and AGT_RULES_LONG=1 add, by their own
# targets
test-long: ksw-long ops-long full-long unit-long tenants strm-rate rules-long

ksw-long:
	$(need_test_tools)
	AGT_KSW_LONG=1 $(PYTEST) $(PYTEST_DIST) dv/tests/test_top_full_ops_ksw.py dv/tests/test_top_small_ops_ksw.py \
		dv/tests/test_top_full_usecases.py dv/tests/test_top_small_usecases.py dv/tests/test_top_small_ksw_review.py \
		dv/tests/test_top_full_ksw_overlap.py dv/tests/test_top_small_ksw_overlap.py \
		dv/tests/test_top_full_ksw_strike.py dv/tests/test_top_small_ksw_strike.py \
		dv/tests/test_top_full_ksw_sched.py dv/tests/test_top_small_ksw_sched.py \
		dv/tests/test_top_small_ksw_rules_review.py

# The full build's top-level tests that CI leaves to the small build, and the
# kills of a transform at each build's largest N
full-long:
	$(need_test_tools)
	$(PYTEST) $(PYTEST_DIST) -m long dv/tests/test_top_full_faults.py dv/tests/test_top_full_data.py \
		dv/tests/test_top_full_commit.py dv/tests/test_top_full_stop.py dv/tests/test_top_small_stop.py

# The full build's unit benches that CI leaves to the top level, every Galois
# element in both builds' automorphism benches, and the small build's longer
# KEYSWITCH rules bench
unit-long:
	$(need_test_tools)
	AGT_PERM_SWEEP=1 $(PYTEST) $(PYTEST_DIST) -k "full and not rate" dv/unit
	AGT_PERM_SWEEP=1 $(PYTEST) $(PYTEST_DIST) dv/unit/perm/test_perm_small.py
	$(PYTEST) $(PYTEST_DIST) -k "small_long or small_spread" dv/unit/ksw

ops-long:
	$(need_test_tools)
	$(PYTEST) $(PYTEST_DIST) dv/tests/test_top_full_ops_auto.py dv/tests/test_top_full_ops_conv.py \
		dv/tests/test_top_full_ops_alu.py dv/tests/test_top_full_ops_faults.py

# The full build's Interface rule tests that CI leaves to the small build
rules-long:
	$(need_test_tools)
	AGT_RULES_LONG=1 $(PYTEST) $(PYTEST_DIST) dv/tests/test_top_full_rules.py

# Coverage. The per-landing set runs once on builds with line, branch and
# cover property coverage, so make coverage also stands in for make test. A
# failed test, an incomplete report, a unit below 90% of lines or of branches
# and a cover point not hit each fail the target.

coverage:
	$(need_test_tools)
	@$(call need,verilator_coverage)
	rm -rf $(BUILD)/coverage
	@mkdir -p $(BUILD)/coverage
	status=0; \
	AGT_COVERAGE=1 $(PYTEST) $(PYTEST_DIST) $(PER_LANDING) --junitxml=$(BUILD)/coverage/results.xml dv || status=$$?; \
	python3 dv/cover/report.py || status=1; \
	exit $$status

ntt-rate:
	@$(call need_python,pytest)
	@$(call need,verilator)
	@mkdir -p $(BUILD)/ntt_rate
	$(PYTEST) -s -k rate dv/unit/ntt | tee $(BUILD)/ntt_rate/pytest.log
	AGT_NTT_RATE=1 $(PYTEST) -s -k ntt_rate dv/tests | tee -a $(BUILD)/ntt_rate/pytest.log
	AGT_NTT_RATE=1 AGT_NTT_RATE_LIMBS=48 $(PYTEST) -s -k ntt_rate dv/tests/test_top_full_commit.py | tee -a $(BUILD)/ntt_rate/pytest.log
	@grep -ho 'NTT_RATE[A-Z_]* .*' $(BUILD)/ntt_rate/pytest.log || { echo "error: no NTT_RATE line" >&2; exit 1; }

# Mutants: deliberate one-line test bugs, each run on a copy of the committed
# tree. make mutants runs the rows whose recorded run in dv/mutants/runs.tsv no
# longer stands (a new row, another fault or test, or a change to the mutated
# file since the recorded commit), records them there and reports the others
# from their records. make mutants-all runs and records every row.

MUTANT_JOBS ?= $(shell echo $$(( $(CORES) < 4 ? $(CORES) : 4 )))

define need_mutant_tools
	@$(call need_python,pytest)
	@$(call need,verilator)
	@$(call need,git)
endef

mutants:
	$(need_mutant_tools)
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --stale --record

mutants-all:
	$(need_mutant_tools)
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --record

# CI's 30 rows, every unit of the table, 15 in control logic (Verification
# plan, section Mutants)
CI_MUTANTS := M01 M03 M04 M07 M09 M10 M11 M16 M19 M21 M24 M26 M27 M32 M40 \
	M41 M42 M44 M45 M46 M59 M61 M63 M64 M70 M72 M78 M100 M101 M103

mutants-ci:
	$(need_mutant_tools)
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --ids $(CI_MUTANTS)

# Formal proofs, each task in build/formal_<file>_<task>; a failed or undecided task fails

FORMAL_PROOFS := $(wildcard dv/formal/*.sby)

formal:
	@$(call need,sby)
	@$(call need,yosys-abc)
	@$(call need,yices-smt2)
	@$(call need,bitwuzla)
	@test -n "$(FORMAL_PROOFS)" || { echo "error: no proof in dv/formal" >&2; exit 1; }
	@mkdir -p $(BUILD)
	status=0; \
	for proof in $(FORMAL_PROOFS); do \
		TMPDIR=/tmp sby -f -j 2 --prefix $(BUILD)/formal_$$(basename $$proof .sby) $$proof || status=1; \
	done; \
	exit $$status

# Model checking, outside CI

model:
	@$(call need,rumur)
	@$(call need,gcc)
	@test -n "$(MURPHI_MODELS)" || { echo "error: no model in dv/murphi" >&2; exit 1; }
	@mkdir -p $(BUILD)/model
	for model in $(MURPHI_MODELS); do \
		name=$$(basename $$model .m); \
		rumur --output $(BUILD)/model/$$name.c $$model; \
		gcc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
		$(BUILD)/model/$$name; \
	done

# Unit synthesis and timing on ASAP7, one lane at a time, outside CI

# Synthesis and slow-corner timing on ASAP7, the small build whole and the full build unit by unit

SYNTH_RUNS ?= small:agt_top full:agt_top full:agt_ntt full:agt_perm small:agt_mulred small:agt_bconv_mac small:agt_spad small:agt_ntt small:agt_perm small:agt_twid full:agt_alu_fetch $(addprefix full:,agt_bconv agt_bconv_mac agt_bconv_red agt_bconv_prod agt_ntt_bfly agt_ntt_ring agt_twid agt_param agt_csr agt_alu agt_cmd agt_strm agt_strm_wr_port agt_perm_auto agt_perm_lanes agt_bconv_intake agt_bconv_wbuf agt_bconv_recip agt_spad agt_spad_bank agt_ntt_addr)
SYNTH_JOBS ?= 2
# Address-space cap of each run, so ABC fails on its own instead of the machine
SYNTH_MEMORY_CAP ?= 7000000000

synth:
	@test -n "$${FLOW_HOME:-}" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@$(call need,yosys)
	@$(call need,openroad)
	@$(call need,sta)
	@$(call need,prlimit)
	@mkdir -p $(BUILD)
	printf '%s\n' $(SYNTH_RUNS) | xargs -P $(SYNTH_JOBS) -I RUN sh -c \
		'prlimit --as=$(SYNTH_MEMORY_CAP) syn/run.sh $${0#*:} $${0%%:*} > $(BUILD)/syn_$${0%%:*}_$${0#*:}.log 2>&1 || { echo "error: synthesis of $$0 failed, see $(BUILD)/syn_$${0%%:*}_$${0#*:}.log" >&2; exit 255; }' RUN
	python3 syn/report.py $(foreach run,$(SYNTH_RUNS),$(BUILD)/syn_$(subst :,_,$(run))) | tee $(BUILD)/syn_report.txt

synth-unit:
	@test -n "$${FLOW_HOME:-}" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@$(call need,yosys)
	@$(call need,openroad)
	@test -x syn/unit/run.sh || { echo "error: syn/unit/run.sh is missing" >&2; exit 1; }
	for unit in $(SYNTH_UNITS); do syn/unit/run.sh $$unit; done

# The synthesized netlist of the reduced build (a verification configuration
# of the whole top level, because the small build's netlist does not compile
# in either simulator here), outside CI because synthesis alone takes over an
# hour. The reduced RTL runs one NTT job against the model in Verilator and
# leaves a reset from X in Icarus (as Yosys elaborates it) before synthesis
# starts, and then its netlist runs the same two tests. The netlist is made in
# build/syn_reduced_agt_top and is never committed. Each step stops at
# NETLIST_TIMEOUT and at NETLIST_MEMORY_CAP bytes.
NETLIST_TIMEOUT ?= 3h
NETLIST_MEMORY_CAP ?= 10000000000

netlist-check:
	@test -n "$${FLOW_HOME:-}" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@$(call need,yosys)
	@$(call need,iverilog)
	@$(call need,verilator)
	@$(call need,prlimit)
	@$(call need,timeout)
	$(need_test_tools)
	timeout $(NETLIST_TIMEOUT) prlimit --as=$(NETLIST_MEMORY_CAP) $(PYTEST) syn/netlist -k rtl
	timeout $(NETLIST_TIMEOUT) prlimit --as=$(NETLIST_MEMORY_CAP) syn/netlist.sh agt_top reduced
	timeout $(NETLIST_TIMEOUT) prlimit --as=$(NETLIST_MEMORY_CAP) $(PYTEST) syn/netlist -k "not rtl"
# Layout. Each run of PNR_RUNS goes from RTL to a routed design in
# build/pnr/<build>_<design>[_<form>] unless syn/pnr_runs.tsv holds a record of
# it built from the same sources, and each run is recorded there when it ends.
# syn/pnr_runs.py starts the runs largest first while their memory estimates
# (from the record, or 1.5 GB and 0.3 GB per 1,000 cells) stay within
# PNR_MEMORY_BUDGET GB, on PNR_CORES cores each. syn/pnr_check.py then fails on
# any missing, stale or failed record. About 30,000 cells take an hour and up
# to 9 GB, so the runs are kept near that. Submodules with the same logic in
# both builds run once. The list follows the plan in doc/synthesis.rst,
# smallest distinct submodules first.
PNR_SHARED := small:agt_bconv_prod full:agt_bconv_recip full:agt_ntt_bfly small:agt_spad_rotate \
	full:agt_ksw_size full:agt_strm_gearbox full:agt_strm_row_buf full:agt_perm_omega full:agt_spad_bank
PNR_UNITS := agt_strm_share agt_perm_auto_addr agt_twid_seed agt_cmd_open agt_csr_ctx agt_ntt_addr \
	agt_alu_store agt_strm_ctrl agt_bconv_intake agt_cmd_alloc agt_perm_auto_intake \
	agt_cmd_end agt_strm_store agt_strm_swb agt_strm_dfetch agt_strm_load agt_strm_rstream \
	agt_cmd_const agt_cmd_plan agt_ksw_setup agt_cmd_seq_const agt_cmd_seq_fault agt_cmd_seq_data \
	agt_cmd_seq_slots agt_ksw agt_ksw_pass agt_cmd_issue agt_cmd_disp agt_strm_pf \
	agt_strm_wr_port agt_strm_rd_port agt_bconv_wbuf \
	agt_perm_auto_tag agt_param
# Over the limit in a build and laid out in a smaller form instead, written
# unit=form: the context block at the reduced size of BUILD=layout (60,592
# cells in the full build against 30,836), and in the small build one
# flip-flop row buffer of agt_alu_store (87,346 cells for eight) and of
# agt_bconv_wbuf (60,847 cells for four), as the forms of agt_ram_1r1w that
# syn/config.mk names
PNR_REDUCED := full:agt_csr_ctx=layout:agt_csr_ctx small:agt_alu_store=small:agt_ram_1r1w:alu_row \
	small:agt_bconv_wbuf=small:agt_ram_1r1w:bconv_row
# Over the limit in the full build only, so the small build's run stands for both
PNR_SMALL := agt_perm_lanes agt_strm_wstream agt_cmd_ring agt_perm_turn agt_perm_auto_wr agt_twid_derive
# Units whose own logic has no submodule of its own: the register decode of
# agt_csr, in the small build and, for the full build, at the reduced size
PNR_WHOLE := small:agt_csr layout:agt_csr
# Arrays of lanes: each lane once (the same in both builds), then the logic
# around the lanes, with every lane and operand buffer a register shell, in
# the small build, and for the ALU lanes at the four lanes of BUILD=layout
PNR_LANES := full:agt_bconv_mac_lane full:agt_bconv_red_est full:agt_bconv_red_back \
	small:agt_bconv_mac small:agt_bconv_red small:agt_ntt_ring layout:agt_alu_lanes \
	small:agt_alu_operands small:agt_alu_fetch
PNR_RUNS ?= $(PNR_SHARED) $(foreach run,$(foreach unit,$(PNR_UNITS),full:$(unit) small:$(unit)), \
	$(or $(filter $(run)=%,$(PNR_REDUCED)),$(run))) \
	$(addprefix small:,$(PNR_SMALL)) $(PNR_WHOLE) $(PNR_LANES)
PNR_MEMORY_BUDGET ?= 14
PNR_CORES ?= 2
PNR_CPUS ?= 0-$$(( $(CORES) - 1 ))
PNR_MEMORY_CAP ?= 12000000000
PNR_WORK := build/pnr
PNR_OPTIONS = --budget $(PNR_MEMORY_BUDGET) --cores $(PNR_CORES) --jobs $$(( $(CORES) / $(PNR_CORES) )) \
	--cpus $(PNR_CPUS) --cap $(PNR_MEMORY_CAP) --work $(PNR_WORK)
define need_pnr_tools
	@test -n "$${FLOW_HOME:-}" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@$(call need,openroad)
	@$(call need,yosys)
	@$(call need,slang)
	@$(call need,prlimit)
	@$(call need,taskset)
endef
pnr:
	$(need_pnr_tools)
	@mkdir -p $(PNR_WORK)
	python3 syn/pnr_runs.py $(PNR_OPTIONS) $(PNR_RUNS)
	python3 syn/pnr_check.py $(PNR_RUNS) | tee $(PNR_WORK)/report.txt
# Combinational input-to-output paths of every design that make synth or make
# pnr times, and of every unit of both builds, each against its budget file in
# syn/budgets. It fails on a path without a budget and on a design that does
# not elaborate.
COMB_UNITS := agt_csr agt_param agt_cmd agt_strm agt_spad agt_ntt agt_twid agt_perm agt_alu agt_perm_auto agt_bconv
COMB_RUNS ?= $(SYNTH_RUNS) $(PNR_RUNS) $(foreach unit,$(COMB_UNITS),small:$(unit) full:$(unit))
COMB_JOBS ?= 2
comb-ports:
	@$(call need,yosys)
	@$(call need,slang)
	@$(call need,tclsh)
	python3 syn/comb_ports.py --jobs $(COMB_JOBS) --work $(BUILD)/comb_ports $(COMB_RUNS)
# The runs that make pnr would start and their estimates, starting none
pnr-plan:
	@$(call need,slang)
	python3 syn/pnr_runs.py --list $(PNR_OPTIONS) $(PNR_RUNS)
# One run, stale or not, as in make pnr-unit UNIT=agt_param BUILD=full or
# make pnr-unit UNIT=agt_ram_1r1w BUILD=small FORM=alu_row. BUILD names the
# configuration here, and the run still works in build/pnr.
pnr-unit:
	$(need_pnr_tools)
	@case "$(BUILD)" in small|full|layout) ;; *) echo "error: give BUILD=small, full or layout" >&2; exit 1;; esac
	@test -n "$(UNIT)" || { echo "error: give UNIT=<module>" >&2; exit 1; }
	@mkdir -p $(PNR_WORK)
	python3 syn/pnr_runs.py --again $(PNR_OPTIONS) $(BUILD):$(UNIT)$(if $(FORM),:$(FORM))
	python3 syn/pnr_check.py $(BUILD):$(UNIT)$(if $(FORM),:$(FORM))

alu-rate:
	@$(call need_python,pytest)
	@$(call need,verilator)
	@mkdir -p $(BUILD)/alu_rate
	AGT_ALU_RATE=1 $(PYTEST) -s dv/tests/test_top_full_alu_rate.py dv/tests/test_top_small_alu_rate.py | tee $(BUILD)/alu_rate/pytest.log
	@grep -ho 'ALU_RATE .*' $(BUILD)/alu_rate/pytest.log || { echo "error: no ALU_RATE line" >&2; exit 1; }

tenants:
	@$(call need_python,pytest)
	@$(call need,verilator)
	@mkdir -p $(BUILD)/tenants
	AGT_TENANTS=1 $(PYTEST) -s dv/tests/test_top_full_tenants.py dv/tests/test_top_small_tenants.py | tee $(BUILD)/tenants/pytest.log
	@grep -ho 'TENANT_[A-Z_]* .*' $(BUILD)/tenants/pytest.log || { echo "error: no TENANT line" >&2; exit 1; }

ksw-rate:
	@$(call need_python,pytest)
	@$(call need,verilator)
	@mkdir -p $(BUILD)/reports
	rm -f $(BUILD)/reports/ksw_rate.txt
	AGT_KSW_RATE=1 $(PYTEST) -s dv/tests/test_top_full_ksw_rate.py dv/tests/test_top_small_ksw_rate.py | tee $(BUILD)/reports/ksw_rate.log
	@grep -h 'KSW_RATE .*' $(BUILD)/reports/ksw_rate.txt || { echo "error: no KSW_RATE line" >&2; exit 1; }

# Use case 1 one context at a time and with every job slot busy, both builds.
# The test writes its UC1_RATE lines to the report only once every result matched.
uc1-rate:
	@$(call need_python,pytest)
	@$(call need,verilator)
	@mkdir -p $(BUILD)/reports
	rm -f $(BUILD)/reports/uc1_rate.txt
	status=0; \
	AGT_UC1_RATE=1 $(PYTEST) $(PYTEST_DIST) dv/tests/test_top_full_uc1_rate.py dv/tests/test_top_small_uc1_rate.py > $(BUILD)/reports/uc1_rate.log 2>&1 || status=$$?; \
	tail -n 20 $(BUILD)/reports/uc1_rate.log; \
	grep -h 'UC1_RATE ' $(BUILD)/reports/uc1_rate.txt || { echo "error: no UC1_RATE line" >&2; status=1; }; \
	exit $$status

ksw-largest:
	@$(call need_python,pytest)
	@$(call need,verilator)
	AGT_KSW_LARGEST=1 $(PYTEST) -s dv/tests/test_top_full_ksw_largest.py

strm-rate:
	@$(call need_python,pytest)
	@$(call need,verilator)
	@mkdir -p $(BUILD)/strm_rate
	$(PYTEST) -s dv/unit/strm/test_strm_rate_full.py dv/unit/strm/test_strm_rate_small.py | tee $(BUILD)/strm_rate/pytest.log
	@grep -ho 'STRM_LOAD_RATE .*' $(BUILD)/strm_rate/pytest.log || { echo "error: no STRM_LOAD_RATE line" >&2; exit 1; }
	@grep -ho 'STRM_READ_RATE .*' $(BUILD)/strm_rate/pytest.log || { echo "error: no STRM_READ_RATE line" >&2; exit 1; }

ksw-budget:
	@mkdir -p $(BUILD)/ksw_budget
	python3 dv/model/ksw_budget.py --all | tee $(BUILD)/ksw_budget/budget.txt
	@grep -q KSW_UTILIZATION $(BUILD)/ksw_budget/budget.txt || { echo "error: no KSW_UTILIZATION line" >&2; exit 1; }

clean:
	rm -rf $(BUILD)
