# Caldera-NoC build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
PARALLEL_BUILDS ?= 2
MUTANT_PARALLEL ?= 4
USE_LIBRARIES ?= 1
FORMAL_JOBS ?= $(JOBS)
BUILDS ?= $(sort $(patsubst rtl/%.f,%,$(wildcard rtl/cld_noc_*.f)))

# Keep the compiler cache in the build folder, shared by the testbenches and mutants
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# Start the network-level testbenches first, largest first, so that the
# unit testbenches fill the cores at the end of the run
LARGE_BENCHES = top_stream top mesh_default top_stream_small top_small mesh
ALL_BENCHES = $(sort $(patsubst dv/%/tests.txt,%,$(wildcard dv/*/tests.txt)))
TESTBENCHES ?= $(filter $(ALL_BENCHES),$(LARGE_BENCHES)) $(filter-out $(LARGE_BENCHES),$(ALL_BENCHES))
MEASURE_BENCHES ?= $(sort $(patsubst dv/%/measure.txt,%,$(wildcard dv/*/measure.txt)))

.PHONY: all lint test elab coverage measure mutants formal model synth place clean

all: lint test elab

# Lint every shipped build with Verilator and slang; the top module is the file stem
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "[lint] verilator -Wall rtl/$*.f"
	@start=$$SECONDS; verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/$*.f --top-module $* && \
	  echo "[lint] verilator $* clean in $$((SECONDS - start)) s"
	@echo "[lint] slang rtl/$*.f"
	@start=$$SECONDS; slang --quiet -f rtl/$*.f --top $* && \
	  echo "[lint] slang $* clean in $$((SECONDS - start)) s"

# Run every testbench's CI list
test:
	BUILD_ROOT=$(BUILD) JOBS=$(JOBS) PARALLEL_BUILDS=$(PARALLEL_BUILDS) USE_LIBRARIES=$(USE_LIBRARIES) \
	  dv/run_suite.sh $(TESTBENCHES)

# Merge the coverage data of make test, print the line and branch figures and
# check the test plan's cover points. Covered testbenches without data are run first.
COVERAGE_REPORT = python3 dv/coverage/report.py
coverage:
	@missing=$$($(COVERAGE_REPORT) --missing $(BUILD)) || { echo "$$missing"; exit 1; }; \
	status=0; \
	if [ -n "$$missing" ]; then \
	  echo "[coverage] running $$missing for their coverage data"; \
	  BUILD_ROOT=$(BUILD) JOBS=$(JOBS) PARALLEL_BUILDS=$(PARALLEL_BUILDS) USE_LIBRARIES=$(USE_LIBRARIES) \
	    dv/run_suite.sh $$missing || status=1; \
	fi; \
	$(COVERAGE_REPORT) $(BUILD) || status=1; \
	exit $$status

# Run the long measurements outside CI, reusing the testbenches that make test built
measure:
	BUILD_ROOT=$(BUILD) JOBS=$(JOBS) PARALLEL_BUILDS=$(PARALLEL_BUILDS) USE_LIBRARIES=$(USE_LIBRARIES) \
	  TEST_LIST=measure.txt TEST_TIMEOUT=7200 dv/run_suite.sh $(MEASURE_BENCHES)

# Elaborate every shipped build in Yosys and look for latches, loops, undriven
# and multiply driven nets
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "[elab] yosys read_slang rtl/$*.f"
	@start=$$SECONDS; yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- rtl/$*.f $* && \
	  echo "[elab] $* clean in $$((SECONDS - start)) s"

# Model-check the ordering protocol (rumur from Debian)
model:
	@command -v rumur >/dev/null || { echo "rumur not found: apt-get install rumur"; exit 1; }
	BUILD_ROOT=$(BUILD) dv/murphi/run.sh

# Synthesize one block with the OpenROAD flow on ASAP7 and time it at the slow corner
# (cld_router, cld_ni_axi_init, cld_ni_axi_targ, cld_region_wrap, cld_ni_stream,
# cld_region_wrap_stream, cld_cfg or a wrapper in syn/)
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
	@grep -E "^(wns|tns|worst|cells)" $(SYNTH_WORK)/timing_wc.rpt

# Place one block and time it at the slow corner with estimated wire parasitics
place:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	$(ORFS) place
	set -o pipefail; CLD_ODB=$(SYNTH_RESULTS)/3_place.odb CLD_RC=$(FLOW_HOME)/platforms/asap7/setRC.tcl \
	  $(STA_ENV) openroad -no_init -exit syn/sta.tcl | tee $(SYNTH_WORK)/timing_place_wc.rpt
	@grep -E "^(wns|tns|worst|cells)" $(SYNTH_WORK)/timing_place_wc.rpt

# Prove the router properties with SymbiYosys and run the same harness in Verilator
formal:
	BUILD_ROOT=$(BUILD) JOBS=$(FORMAL_JOBS) dv/formal/run.sh

# Run the mutant table rows of the units enabled in CI
mutants:
	BUILD_ROOT=$(BUILD) JOBS=$(JOBS) MUTANT_PARALLEL=$(MUTANT_PARALLEL) dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
