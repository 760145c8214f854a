# Layout of a region port multiplexer at two inputs, as in the center region

export DESIGN_NAME = cld_axi_mux
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_axi_mux/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
