# OpenROAD flow configuration for one Caldera-NoC block on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= cld_router
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(addprefix $(CLD_ROOT)/,$(shell grep -v '^-f' $(CLD_ROOT)/syn/$(DESIGN_NAME).f))
export SDC_FILE = $(CLD_ROOT)/syn/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
