# Layout of the router's route unit with its table and neighbour copies

export DESIGN_NAME = cld_route
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_route/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
