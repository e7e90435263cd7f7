# Rillet-L2 build and check targets
BUILD      ?= build
PYTHON     ?= python3
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
FLOW_HOME  ?= /opt/orfs/flow
JOBS       ?= $(shell nproc)

RTL_FILES  := $(shell grep -v '^\s*\(#\|$$\)' rtl/rl.f)
MACRO_VIEW := syn/asap7_macros.sv
TOP        := rl_top

.PHONY: all ci lint lint-sim lint-syn elab test test-unit model help

all: ci

ci: lint elab test

help:
	@echo "make lint | elab | test | ci | model"

# Lint both shipped builds: simulation models and synthesis macros
lint: lint-sim lint-syn lint-atom

lint-sim:
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt $(RTL_FILES) --top-module $(TOP)
	$(SLANG) -q --top $(TOP) $(RTL_FILES)

lint-syn:
	$(VERILATOR) --lint-only -Wall -DSYNTHESIS lint/verilator.vlt $(MACRO_VIEW) $(RTL_FILES) --top-module $(TOP)
	$(SLANG) -q -DSYNTHESIS --top $(TOP) $(MACRO_VIEW) $(RTL_FILES)

# The atomic ALU on its own until the bank instantiates it
ATOM_FILES := rtl/rl_pkg.sv $(wildcard rtl/l2/rl_l2_atom*.sv)

lint-atom:
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt $(ATOM_FILES) --top-module rl_l2_atom
	$(SLANG) -q --top rl_l2_atom $(ATOM_FILES)

# Whole design through Yosys: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c lint/elab.tcl

test: test-unit
	$(PYTHON) dv/cocotb/run_tests.py --build $(BUILD)/sim --jobs $(JOBS)

UNITS := xbar l1 l2 l2_mshr atom

test-unit:
	$(PYTHON) -m pytest -q dv/cocotb/test_model_unit.py
	for unit in $(UNITS); do \
	  $(PYTHON) dv/unit/$$unit/run.py --build $(BUILD)/unit/$$unit || exit 1; \
	done

model:
	$(MAKE) -C dv/model BUILD=$(abspath $(BUILD))/model
