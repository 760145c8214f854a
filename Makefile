# Caldera-NoC build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
TOP ?= cld_noc_mem
FILELIST ?= rtl/$(TOP).f
TESTBENCHES ?= $(sort $(patsubst dv/%/tests.txt,%,$(wildcard dv/*/tests.txt)))
MEASURE_BENCHES ?= $(sort $(patsubst dv/%/measure.txt,%,$(wildcard dv/*/measure.txt)))

.PHONY: all lint test elab measure model synth clean

all: lint test elab

# Lint the shipped build with Verilator and slang
lint:
	@echo "[lint] verilator -Wall $(FILELIST)"
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f $(FILELIST) --top-module $(TOP)
	@echo "[lint] slang $(FILELIST)"
	slang --quiet -f $(FILELIST) --top $(TOP)

# Run every testbench's CI list
test:
	BUILD_ROOT=$(BUILD) JOBS=$(JOBS) dv/run_suite.sh $(TESTBENCHES)

# Run the long measurements outside CI
measure:
	BUILD_ROOT=$(BUILD)/measure JOBS=$(JOBS) TEST_LIST=measure.txt TEST_TIMEOUT=7200 \
	  dv/run_suite.sh $(MEASURE_BENCHES)

# Elaborate in Yosys and look for latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	@echo "[elab] yosys read_slang $(FILELIST)"
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl -- $(FILELIST) $(TOP)

clean:
	rm -rf $(BUILD)
