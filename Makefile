# Rillet-L2 build and check targets
BUILD      ?= build
PYTHON     ?= python3
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
FLOW_HOME  ?=
JOBS       ?= $(shell nproc)

# Verilator builds compile through ccache when it is installed, with the cache
# under BUILD. A second build of a model recompiles only the C++ files that
# changed (a planted fault changes one or two), and every build reuses the
# Verilator runtime objects. The sloppiness settings are the ones ccache needs
# for Verilator's precompiled headers, whose headers are written just before
# the compile.
CCACHE     ?= $(shell command -v ccache)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

RTL_FILES  := $(shell grep -v '^\s*\(#\|$$\)' rtl/rl.f)
MACRO_VIEW := syn/asap7_macros.sv
TOP        := rl_top

.PHONY: all ci lint lint-sim lint-syn elab test test-top test-top-formal test-model test-units model help

all: ci

# Checks that do not share a build run side by side, then the planted faults
# and coverage one after the other, each spreading its simulations over JOBS.
# The coverage target runs every unit suite and the top-level suite on
# coverage builds, so it is the test step of CI as well. Only the few
# top-level tests of the RL_FORMAL sizes have a step of their own. Every step
# runs even when an earlier one failed, and is stopped after CI_STEP_LIMIT
# seconds. The summary at the end gives each step's wall-clock time, CPU time
# (user and system, all processes of the step) and result.
CI_FIRST      := lint elab test-model test-top-formal formal
CI_LAST       := mutants coverage
CI_TIMES       = $(BUILD)/ci/times.tsv
CI_STEP_LIMIT ?= 5400

ci:
	@mkdir -p $(BUILD)/ci
	@rm -f $(CI_TIMES)
	@start=$$(date +%s); status=0; cpu_total=0; \
	$(MAKE) -k -j$(words $(CI_FIRST)) $(addprefix ci-step-,$(CI_FIRST)) || status=1; \
	$(MAKE) -k $(addprefix ci-step-,$(CI_LAST)) || status=1; \
	echo; echo "CI steps, seconds ($(CI_FIRST) side by side, then the rest; JOBS=$(JOBS))"; \
	printf '  %-15s %7s %7s  %s\n' step wall cpu result; \
	for step in $(CI_FIRST) $(CI_LAST); do \
	  line=$$(grep "^$$step	" $(CI_TIMES) || true); \
	  if [ -z "$$line" ]; then printf '  %-15s %7s %7s  %s\n' $$step - - "not run"; status=1; continue; fi; \
	  seconds=$$(echo "$$line" | cut -f2); code=$$(echo "$$line" | cut -f3); cpu=$$(echo "$$line" | cut -f4); \
	  cpu_total=$$(( cpu_total + cpu )); \
	  case $$code in 0) result=pass;; 124) result="FAIL (stopped at $(CI_STEP_LIMIT) s)"; status=1;; \
	    *) result="FAIL (exit $$code)"; status=1;; esac; \
	  printf '  %-15s %7s %7s  %s\n' $$step $$seconds $$cpu "$$result"; \
	done; \
	printf '  %-15s %7s %7s  %s\n' total $$(( $$(date +%s) - start )) $$cpu_total \
	  $$([ $$status -eq 0 ] && echo pass || echo FAIL); \
	exit $$status

ci-step-%:
	@start=$$(date +%s); code=0; \
	/usr/bin/time -q -o $(BUILD)/ci/$*.cpu -f '%U %S' timeout $(CI_STEP_LIMIT) $(MAKE) $* || code=$$?; \
	cpu=$$(tail -n 1 $(BUILD)/ci/$*.cpu | awk '{ printf "%d", $$1 + $$2 }'); \
	printf '%s\t%s\t%s\t%s\n' $* $$(( $$(date +%s) - start )) $$code $${cpu:-0} >> $(CI_TIMES); \
	exit $$code

help:
	@echo "make lint | elab | test | ci | model"

# Lint both shipped builds: simulation models and synthesis macros, at the
# product's sizes and at the reduced size sets (RL_LAYOUT for make pnr,
# RL_FORMAL for proofs of single units)
SIZE_SETS := RL_LAYOUT RL_FORMAL

lint: lint-sim lint-syn $(addprefix lint-size-,$(SIZE_SETS))

lint-sim:
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt $(RTL_FILES) --top-module $(TOP)
	$(SLANG) -q --top $(TOP) $(RTL_FILES)

lint-syn:
	$(VERILATOR) --lint-only -Wall -DSYNTHESIS lint/verilator.vlt $(MACRO_VIEW) $(RTL_FILES) --top-module $(TOP)
	$(SLANG) -q -DSYNTHESIS --top $(TOP) $(MACRO_VIEW) $(RTL_FILES)

lint-size-%:
	$(VERILATOR) --lint-only -Wall -D$* lint/verilator.vlt $(RTL_FILES) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall -DSYNTHESIS -D$* lint/verilator.vlt $(MACRO_VIEW) $(RTL_FILES) --top-module $(TOP)
	$(SLANG) -q -D$* --top $(TOP) $(RTL_FILES)
	$(SLANG) -q -DSYNTHESIS -D$* --top $(TOP) $(MACRO_VIEW) $(RTL_FILES)

# Whole design through Yosys: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c lint/elab.tcl

test: test-model test-units test-top test-top-formal

test-top:
	$(PYTHON) dv/cocotb/run_tests.py --build $(BUILD)/sim --jobs $(JOBS)

# The top-level tests listed for the RL_FORMAL sizes, on a build of their own
test-top-formal:
	$(PYTHON) dv/cocotb/run_tests.py --build $(BUILD)/sim-formal --size RL_FORMAL --jobs $(JOBS)

test-model:
	$(PYTHON) -m pytest -q dv/cocotb/test_model_unit.py

UNITS := common xbar l1 l2 l2_mshr l2_wt atom csr sys

# The tile and bank suites run once more at the RL_LAYOUT sizes that make pnr
# lays out
LAYOUT_UNITS := l1 l2

test-units: $(addprefix unit-,$(UNITS)) $(patsubst %,unit-%-layout,$(LAYOUT_UNITS))

unit-%:
	$(PYTHON) dv/unit/$*/run.py --build $(BUILD)/unit/$*

$(patsubst %,unit-%-layout,$(LAYOUT_UNITS)): unit-%-layout:
	$(PYTHON) dv/unit/$*/run.py --build $(BUILD)/unit/$*-layout --size RL_LAYOUT

# Line and branch coverage of the RTL from the unit and top-level suites, a CI step
COVERAGE_JOBS ?= $(JOBS)

.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage/run.py --build $(BUILD)/coverage --jobs $(COVERAGE_JOBS) --units $(UNITS)

# Protocol models, outside CI: each unfixed rule must give its counterexample
MODEL_DIR    ?= $(BUILD)/model
RUMUR        ?= rumur
MODEL_THREADS ?= 3
RUMUR_FLAGS  := --deadlock-detection stuttering --threads $(MODEL_THREADS)
MODEL_CC     ?= gcc
MODEL_CFLAGS := -O2 -mcx16 -pthread
SCOPE_M      := dv/model/rl_scope_protocol.m
PIPE_M       := dv/model/rl_l2_pipe.m

# Each step's wall-clock, user and system seconds go to times.txt
model_time = /usr/bin/time -q -a -o $(MODEL_DIR)/times.txt -f '$(1)\t$(2)\t%e\t%U\t%S'

define model_pass
	sed -e '' $(2) $(3) > $(MODEL_DIR)/$(1).m
	$(call model_time,$(1),generate) $(RUMUR) $(RUMUR_FLAGS) -o $(MODEL_DIR)/$(1).c $(MODEL_DIR)/$(1).m
	$(call model_time,$(1),compile) $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$(1) $(MODEL_DIR)/$(1).c
	$(call model_time,$(1),check) $(MODEL_DIR)/$(1) > $(MODEL_DIR)/$(1).log

endef

define model_fail
	sed $(2) $(3) > $(MODEL_DIR)/$(1).m
	$(call model_time,$(1),generate) $(RUMUR) $(RUMUR_FLAGS) -o $(MODEL_DIR)/$(1).c $(MODEL_DIR)/$(1).m
	$(call model_time,$(1),compile) $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$(1) $(MODEL_DIR)/$(1).c
	! $(call model_time,$(1),check) $(MODEL_DIR)/$(1) > $(MODEL_DIR)/$(1).log
	grep -q $(4) $(MODEL_DIR)/$(1).log

endef

test_sel = -e 's/^  TEST : 0;/  TEST : $(1);/'
no_fix   = -e 's/^  $(1) *: 1;/  $(1) : 0;/'
progress = -e 's/^  PROGRESS : 0;/  PROGRESS : 1;/'
no_cover = -e 's/^  COVERS : 1;/  COVERS : 0;/'
CX_SCOPE := -e 'must observe' -e 'forbidden litmus outcome'
CX_PIPE  := -e 'not the latest'

model:
	mkdir -p $(MODEL_DIR)
	rm -f $(MODEL_DIR)/times.txt
	$(call model_pass,scope,,$(SCOPE_M))
	$(call model_fail,scope_wg_release,$(call test_sel,4) $(no_cover) $(call no_fix,FIX_WG_RELEASE),$(SCOPE_M),$(CX_SCOPE))
	$(call model_fail,scope_sys_order,$(call test_sel,6) $(no_cover) $(call no_fix,FIX_SYS_ORDER),$(SCOPE_M),$(CX_SCOPE))
	$(call model_fail,scope_gen_reuse,$(call test_sel,7) $(no_cover) $(call no_fix,FIX_GEN_REUSE),$(SCOPE_M),$(CX_SCOPE))
	$(call model_fail,scope_load_record,$(call test_sel,5) $(no_cover) $(call no_fix,FIX_LOAD_RECORD),$(SCOPE_M),$(CX_SCOPE))
	$(call model_fail,scope_acq_loads,$(call test_sel,2) $(no_cover) $(call no_fix,FIX_ACQ_LOADS),$(SCOPE_M),$(CX_SCOPE))
	$(call model_pass,pipe,,$(PIPE_M))
	$(foreach t,1 3 4 5 7,$(call model_pass,pipe_progress_$(t),$(call test_sel,$(t)) $(progress) $(no_cover),$(PIPE_M)))
	$(call model_fail,pipe_words_fwd,$(call test_sel,4) $(no_cover) $(call no_fix,FIX_ATOMIC_FWD),$(PIPE_M),$(CX_PIPE))
	$(call model_fail,pipe_sizes_fwd,$(call test_sel,5) $(no_cover) $(call no_fix,FIX_ATOMIC_FWD),$(PIPE_M),$(CX_PIPE))

# Synthesis and timing on ASAP7, whole top unless SYN_DESIGN names a unit
SYN_DESIGN ?= $(TOP)
SYN_BUILD  ?= $(BUILD)/synth
SYN_CORES  ?= 2
SYN_SIZE   ?=
# ORFS on syn/config.mk: work folder, design, cores, then any other variables
orfs_flow   = $(MAKE) -C $(1) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk RL_ROOT=$(CURDIR) \
              DESIGN_NAME=$(2) NUM_CORES=$(3) $(4)
SYN_FLOW    = $(call orfs_flow,$(SYN_BUILD),$(SYN_DESIGN),$(SYN_CORES),RL_SIZE=$(SYN_SIZE))
SYN_EXPECT  = $(if $(filter rl_top,$(SYN_DESIGN)),--expect 'g_tile*u_l1' u_xbar 'g_bank*u_bank' 'g_dram*u_mux' u_csr)

.PHONY: synth mutants
synth:
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name OpenROAD-flow-scripts' flow folder"; exit 1; }
	mkdir -p $(SYN_BUILD)
	$(SYN_FLOW) synth vars
	FLOW_HOME=$(FLOW_HOME) $(PYTHON) syn/report.py --work $(SYN_BUILD) --design $(SYN_DESIGN) $(SYN_EXPECT)

# Layout on ASAP7 at the RL_LAYOUT sizes, outside CI, unit by unit: the bank's
# and then the tile's blocks, each in a folder of its own under PNR_BUILD, up to
# the flow's final report. After synthesis every path from an input of the block
# to an output must fit between their budgets (syn/budgets.py --check) before
# the layout starts. Every block is tried; the target fails at the end if any
# block failed its flow, that check or its sign-off figures.
PNR_BANK   = rl_l2_wt rl_l2_mshr rl_l2_pipe_front rl_l2_pipe_decide rl_l2_pipe_replay rl_l2_pipe_input rl_l2_pipe_data \
             rl_l2_pipe_stage
PNR_TILE   = rl_l1_check rl_scope rl_l1_lookup rl_l1_mshr rl_l1_fill rl_l1_rsp rl_l1_xreq rl_l1_data
PNR_DESIGN ?= $(PNR_BANK) $(PNR_TILE)
PNR_BUILD  ?= $(BUILD)/pnr
PNR_CORES  ?= 2
PNR_FLOW    = $(call orfs_flow,$(PNR_BUILD)/$$design,$$design,$(PNR_CORES),RL_SIZE=RL_LAYOUT RL_RESET_TIMED=1 \
              SKIP_CTS_REPAIR_TIMING=1 POST_CTS_TCL=$(CURDIR)/syn/pnr_cts.tcl)

# Port budgets of the layout blocks at the seams between them, from the tile
# and the bank synthesized at the RL_LAYOUT sizes with every module kept, each
# in a folder of its own under BUDGET_BUILD. The tables go to syn/budgets.
BUDGET_BUILD ?= $(BUILD)/budgets
BUDGET_FLOW   = $(call orfs_flow,$(BUDGET_BUILD)/$$unit,$$unit,$(SYN_CORES),RL_SIZE=RL_LAYOUT SYNTH_MINIMUM_KEEP_SIZE=0)

.PHONY: budgets
budgets:
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name OpenROAD-flow-scripts' flow folder"; exit 1; }
	for unit in rl_l1 rl_l2_bank; do \
	  mkdir -p $(BUDGET_BUILD)/$$unit && $(BUDGET_FLOW) synth vars || exit 1; \
	done
	FLOW_HOME=$(FLOW_HOME) $(PYTHON) syn/budgets.py --out syn/budgets \
	  --unit rl_l1 $(BUDGET_BUILD)/rl_l1 "$(PNR_TILE)" \
	  --unit rl_l2_bank $(BUDGET_BUILD)/rl_l2_bank "$(PNR_BANK)"

.PHONY: pnr
pnr:
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name OpenROAD-flow-scripts' flow folder"; exit 1; }
	failed=; for design in $(PNR_DESIGN); do \
	  mkdir -p $(PNR_BUILD)/$$design; \
	  if $(PNR_FLOW) synth vars && \
	     FLOW_HOME=$(FLOW_HOME) $(PYTHON) syn/budgets.py --check $$design $(PNR_BUILD)/$$design && \
	     $(PNR_FLOW) logs/asap7/$$design/base/6_report.log && \
	     $(PYTHON) syn/pnr_report.py --work $(PNR_BUILD)/$$design --design $$design; then :; \
	  else failed="$$failed $$design"; fi; \
	done; \
	test -z "$$failed" || { echo "make pnr: failed:$$failed"; exit 1; }

# Netlist checks, outside CI: tile 0 and bank 0 replaced by their make synth netlists in one
# top-level test, and each netlist brought out of reset from unknown state in Icarus
NETLIST_L1_BUILD   ?= $(SYN_BUILD)
NETLIST_BANK_BUILD ?= $(SYN_BUILD)
NETLIST_TEST       ?= test_l1_hit_miss test_random_seed1
synth_netlist       = $(1)/results/asap7/$(2)/base/1_2_yosys.v

.PHONY: netlist
netlist:
	test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must name OpenROAD-flow-scripts' flow folder"; exit 1; }
	$(PYTHON) dv/netlist/run.py --build $(BUILD)/netlist --jobs $(JOBS) --test $(NETLIST_TEST) \
	  --l1 $(call synth_netlist,$(NETLIST_L1_BUILD),rl_l1) \
	  --bank $(call synth_netlist,$(NETLIST_BANK_BUILD),rl_l2_bank) \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --liberty $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Planted faults of every unit with rows in the fault table
MUTANT_UNITS ?= common xbar l1 l2 l2_mshr atom csr sys

mutants:
	$(PYTHON) dv/mutants/run.py --units $(MUTANT_UNITS) --build $(BUILD)/mutants --jobs $(JOBS)

# SymbiYosys proofs of dv/formal, a CI step: a failed, errored, undecided or
# timed-out proof fails the target
FORMAL_JOBS ?= $(JOBS)
# Seconds a proof may take before it counts as undecided. scope_fair is the
# longest, and on a loaded machine it takes several times its two-core time.
FORMAL_TIMEOUT ?= 1800

.PHONY: formal
formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)
