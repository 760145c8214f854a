# Caldera-NoC build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
TOP ?= cld_noc_mem
FILELIST ?= rtl/$(TOP).f
TESTBENCHES ?= $(sort $(patsubst dv/%/tests.txt,%,$(wildcard dv/*/tests.txt)))
MEASURE_BENCHES ?= $(sort $(patsubst dv/%/measure.txt,%,$(wildcard dv/*/measure.txt)))

.PHONY: all lint test elab measure mutants model synth place clean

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

# Model-check the ordering protocol (rumur from Debian)
model:
	@command -v rumur >/dev/null || { echo "rumur not found: apt-get install rumur"; exit 1; }
	BUILD_ROOT=$(BUILD) dv/murphi/run.sh

# Synthesize one block with the OpenROAD flow on ASAP7 and time it at the slow corner
# (cld_router, cld_ni_axi_init, cld_ni_axi_targ, cld_region_wrap, cld_cfg or a wrapper in syn/)
SYNTH_DESIGN ?= cld_router
SYNTH_WORK = $(CURDIR)/$(BUILD)/synth/$(SYNTH_DESIGN)
SYNTH_RESULTS = $(SYNTH_WORK)/results/asap7/$(SYNTH_DESIGN)/base
ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  CLD_ROOT=$(CURDIR) DESIGN_NAME=$(SYNTH_DESIGN) WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(JOBS)
STA_ENV = CLD_ROOT=$(CURDIR) CLD_TOP=$(SYNTH_DESIGN) \
  CLD_LIBS="$$($(ORFS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	$(ORFS) synth
	set -o pipefail; CLD_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v $(STA_ENV) \
	  sta -no_init -exit syn/sta.tcl | tee $(SYNTH_WORK)/timing_wc.rpt
	@grep -E "^(wns|tns|cells)" $(SYNTH_WORK)/timing_wc.rpt

# Place one block and time it at the slow corner with estimated wire parasitics
place:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	$(ORFS) place
	set -o pipefail; CLD_ODB=$(SYNTH_RESULTS)/3_place.odb CLD_RC=$(FLOW_HOME)/platforms/asap7/setRC.tcl \
	  $(STA_ENV) openroad -no_init -exit syn/sta.tcl | tee $(SYNTH_WORK)/timing_place_wc.rpt
	@grep -E "^(wns|tns|cells)" $(SYNTH_WORK)/timing_place_wc.rpt

# Run the mutant table rows of the units enabled in CI
mutants:
	BUILD_ROOT=$(BUILD) JOBS=$(JOBS) dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
