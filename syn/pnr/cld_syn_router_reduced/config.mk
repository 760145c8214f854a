# Layout of one whole router with a 10-bit payload and four-entry tables

export DESIGN_NAME = cld_syn_router_reduced
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_syn_router_reduced/constraint.sdc

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
