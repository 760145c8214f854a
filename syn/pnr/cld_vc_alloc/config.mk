# Layout of the router's VC allocator and credit counters

export DESIGN_NAME = cld_vc_alloc
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_vc_alloc/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
