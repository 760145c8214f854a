# OpenROAD flow settings shared by the layout runs on ASAP7

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES = $(addprefix $(CLD_ROOT)/,$(shell cat $(CLD_ROOT)/rtl/router.f; \
  grep -v '^-f' $(CLD_ROOT)/rtl/cld_noc_mem.f; \
  grep -v '^-f' $(CLD_ROOT)/rtl/cld_noc_stream.f | grep -v -F -x -f $(CLD_ROOT)/rtl/cld_noc_mem.f) \
  syn/cld_syn_wrappers.sv)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export VERILOG_DEFINES = -DCLD_ASAP7_MACROS

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Repair hold to 20 ps, to leave room for the routed wires
export HOLD_SLACK_MARGIN ?= 20
