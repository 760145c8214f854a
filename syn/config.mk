# OpenROAD flow configuration for one Caldera-NoC block on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= cld_router
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(addprefix $(CLD_ROOT)/,$(shell cat $(CLD_ROOT)/rtl/router.f; \
  grep -v '^-f' $(CLD_ROOT)/rtl/cld_noc_mem.f; \
  grep -v '^-f' $(CLD_ROOT)/rtl/cld_noc_stream.f | grep -v -F -x -f $(CLD_ROOT)/rtl/cld_noc_mem.f) \
  syn/cld_syn_wrappers.sv)
export SDC_FILE = $(CLD_ROOT)/syn/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Map a region wrapper's endpoints one module at a time, because a flat run of all
# eight takes too long
ifneq ($(filter cld_region_wrap cld_region_wrap_stream cld_syn_region_wrap_west \
  cld_syn_region_wrap_stream_west,$(DESIGN_NAME)),)
export SYNTH_HIERARCHICAL = 1
endif

# Map the reorder buffer banks to the RAM macro
export VERILOG_DEFINES = -DCLD_ASAP7_MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
