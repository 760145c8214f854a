# OpenROAD flow synthesis of the gate-level test configuration of the stream build

export PLATFORM = asap7
export DESIGN_NAME = cld_gate_stream
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(addprefix $(CLD_ROOT)/,$(shell cd $(CLD_ROOT) && \
  awk '/^-f/ {while ((getline line < $$2) > 0) print line; next} {print}' rtl/cld_noc_stream.f) \
  dv/gate/cld_gate_pkg.sv dv/gate/cld_gate_stream.sv)
export SDC_FILE = $(CLD_ROOT)/syn/gate_stream/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Keep each block a module of its own, because a flat run takes far longer
export SYNTH_HIERARCHICAL = 1

# Map for area, because the speed script takes far longer on this size and the
# netlist is only simulated
export ABC_AREA = 1

export VERILOG_DEFINES = -DCLD_ASAP7_MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
