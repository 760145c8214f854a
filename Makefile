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
# unit testbenches fill the cores at the end of the run. The 8x8 mesh bench
# leads, because its zero-load test is the longest single test.
LARGE_BENCHES = mesh_default top_stream top_stream_small top top_small mesh
ALL_BENCHES = $(sort $(patsubst dv/%/tests.txt,%,$(wildcard dv/*/tests.txt)))
TESTBENCHES ?= $(filter $(ALL_BENCHES),$(LARGE_BENCHES)) $(filter-out $(LARGE_BENCHES),$(ALL_BENCHES))
MEASURE_BENCHES ?= $(sort $(patsubst dv/%/measure.txt,%,$(wildcard dv/*/measure.txt)))

.PHONY: all lint test elab coverage measure mutants formal model synth synth-block tops place pnr gate clean

all: lint test elab

# Lint every shipped build with Verilator and slang; the top module is the file stem.
# Verilator runs without its data-flow optimizer, which takes about a third of the
# lint time and would clear a loop through a vector's own bits without a warning.
# A lint-only run still takes the model through the whole optimizer, so the passes
# that only shrink the model are turned off too. Each of them can only remove a
# dependency or a statement, so every loop the scheduler would report is still seen.
LINT_NO_OPT = -fno-dfg -fno-combine -fno-subst -fno-localize -fno-reorder -fno-life -fno-life-post \
  -fno-expand -fno-table -fno-merge-cond -fno-reloop
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "[lint] verilator -Wall $(LINT_NO_OPT) rtl/$*.f"
	@start=$$SECONDS; verilator --lint-only -Wall $(LINT_NO_OPT) rtl/lint_waivers.vlt -f rtl/$*.f --top-module $* && \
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

# Synthesize every block of both builds at full size with the OpenROAD flow on ASAP7,
# one at a time, time each at the slow corner, and check that the two tops hold no
# logic between their blocks. SYNTH_DESIGN=name takes one block (a wrapper in syn/ too).
SYNTH_BLOCKS = cld_cfg cld_node_status cld_cfg_stage cld_ni_axi_targ cld_ni_stream cld_ni_axi_init cld_router \
  cld_syn_region_wrap_west cld_region_wrap cld_syn_region_wrap_stream_west cld_region_wrap_stream
TOP_BLOCKS = cld_router cld_cfg cld_ni_axi_init cld_ni_axi_targ cld_region_wrap cld_ni_stream \
  cld_region_wrap_stream cld_node_status cld_cfg_stage cld_rst_sync
SYNTH_DESIGN ?= cld_router
SYNTH_LIST = $(if $(filter command line environment,$(origin SYNTH_DESIGN)),$(SYNTH_DESIGN),$(SYNTH_BLOCKS))
SYNTH_WORK = $(CURDIR)/$(BUILD)/synth/$(SYNTH_DESIGN)
SYNTH_RESULTS = $(SYNTH_WORK)/results/asap7/$(SYNTH_DESIGN)/base
ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  CLD_ROOT=$(CURDIR) DESIGN_NAME=$(SYNTH_DESIGN) WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(JOBS)
STA_ENV = CLD_ROOT=$(CURDIR) CLD_TOP=$(SYNTH_DESIGN) \
  CLD_LIBS="$$($(ORFS) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@status=0; $(MAKE) --no-print-directory -k tops || status=1; \
	for design in $(SYNTH_LIST); do \
	  echo "[synth] $$design"; \
	  $(MAKE) --no-print-directory synth-block SYNTH_DESIGN=$$design || status=1; \
	done; \
	echo "[synth] summary"; \
	for design in $(SYNTH_LIST); do \
	  report=$(BUILD)/synth/$$design/timing_wc.rpt; \
	  if [ -f $$report ]; then sed -n "s/^\(worst\|cells\)/$$design \1/p" $$report; \
	  else echo "$$design no timing report"; status=1; fi; \
	done; \
	exit $$status

synth-block:
	@mkdir -p $(SYNTH_WORK)
	$(ORFS) synth
	set -o pipefail; CLD_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v $(STA_ENV) \
	  sta -no_init -exit syn/sta.tcl | tee $(SYNTH_WORK)/timing_wc.rpt

# Check that the build tops hold nothing but blocks, wires and constants
tops: $(addprefix tops-,$(BUILDS))

tops-%:
	@mkdir -p $(BUILD)/tops
	@echo "[tops] yosys read_slang rtl/$*.f"
	@yosys -q -l $(BUILD)/tops/$*.log -c syn/tops.tcl -- rtl/$*.f $* $(TOP_BLOCKS) >/dev/null 2>&1 || { \
	  echo "[tops] $* holds logic between its blocks (cells per module):"; \
	  sed -n '/^tops: modules/,$$p' $(BUILD)/tops/$*.log | grep -o '^[^ ]*/' | sort | uniq -c; \
	  exit 1; }
	@echo "[tops] $* holds no logic between its blocks"

# Place one block and time it at the slow corner with estimated wire parasitics
place:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	$(ORFS) place
	set -o pipefail; CLD_ODB=$(SYNTH_RESULTS)/3_place.odb CLD_RC=$(FLOW_HOME)/platforms/asap7/setRC.tcl \
	  $(STA_ENV) openroad -no_init -exit syn/sta.tcl | tee $(SYNTH_WORK)/timing_place_wc.rpt
	@grep -E "^(wns|tns|worst|cells)" $(SYNTH_WORK)/timing_place_wc.rpt

# Take one unit through the OpenROAD flow to detailed routing (PNR_UNIT, a folder of
# syn/pnr) and check its routed reports at both corners
PNR_UNIT ?= cld_cfg
PNR_JOBS ?= 3
PNR_WORK = $(CURDIR)/$(BUILD)/pnr/$(PNR_UNIT)
PNR_ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/$(PNR_UNIT)/config.mk \
  CLD_ROOT=$(CURDIR) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_JOBS)
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f syn/pnr/$(PNR_UNIT)/config.mk || { echo "no layout set-up syn/pnr/$(PNR_UNIT)"; exit 1; }
	@mkdir -p $(PNR_WORK)
	$(PNR_ORFS) route
	set -o pipefail; $(PNR_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl RUN_LOG_NAME_STEM=signoff \
	  > $(PNR_WORK)/signoff.log
	python3 syn/pnr/check_reports.py $(PNR_UNIT) $(PNR_WORK)/signoff.log \
	  $(PNR_WORK)/logs/asap7/$(PNR_UNIT)/base/5_2_route.log

# Synthesize the smallest configuration of each build (dv/gate) and run its netlist in
# Icarus from unknown state: control outputs after reset, then a register write and
# read-back and traffic through the tile and region or access-point ports
GATE_BUILDS = mem stream
GATE_SETUP_mem = gate
GATE_SETUP_stream = gate_stream
GATE_BENCH_mem = cld_gate_tb
GATE_BENCH_stream = cld_gate_stream_tb
.PHONY: $(addprefix gate-,$(GATE_BUILDS)) $(addprefix gate-synth-,$(GATE_BUILDS))
GATE_WORK = $(CURDIR)/$(BUILD)/gate
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
gate:
	@status=0; for build in $(GATE_BUILDS); do \
	  $(MAKE) --no-print-directory gate-$$build || status=1; \
	done; exit $$status

$(addprefix gate-synth-,$(GATE_BUILDS)): gate-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(GATE_SETUP_$*)" || { echo "no gate-level build $*"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo "[gate] synthesize cld_gate_$*"
	$(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/$(GATE_SETUP_$*)/config.mk \
	  CLD_ROOT=$(CURDIR) WORK_HOME=$(GATE_WORK) NUM_CORES=$(JOBS) synth

$(addprefix gate-,$(GATE_BUILDS)): gate-%: gate-synth-%
	@echo "[gate] iverilog $(GATE_WORK)/results/asap7/cld_gate_$*/base/1_2_yosys.v"
	iverilog -g2012 -gno-assertions -o $(GATE_WORK)/$(GATE_BENCH_$*).vvp -s $(GATE_BENCH_$*) \
	  $(GATE_WORK)/results/asap7/cld_gate_$*/base/1_2_yosys.v $(wildcard $(GATE_CELLS)/*RVT*.v) \
	  $(GATE_CELLS)/empty.v syn/fakeram7_64x256.sv dv/gate/$(GATE_BENCH_$*).sv
	@echo "[gate] vvp $(GATE_BENCH_$*)"
	set -o pipefail; vvp -n $(GATE_WORK)/$(GATE_BENCH_$*).vvp | tee $(GATE_WORK)/gate_$*.log
	@grep -q '^PASS gate' $(GATE_WORK)/gate_$*.log

# Prove the router properties with SymbiYosys and run the same harness in Verilator
formal:
	BUILD_ROOT=$(BUILD) FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh

# Run the mutant table rows of the units enabled in CI
mutants:
	BUILD_ROOT=$(BUILD) JOBS=$(JOBS) MUTANT_PARALLEL=$(MUTANT_PARALLEL) dv/mutants/run.sh

clean:
	rm -rf $(BUILD)
