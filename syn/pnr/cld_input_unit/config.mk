# Layout of one router input unit at the full flit width

export DESIGN_NAME = cld_input_unit
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_input_unit/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
