# Layout of the router's switch allocator and crossbar at the full flit width

export DESIGN_NAME = cld_sw_alloc_xbar
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_sw_alloc_xbar/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
