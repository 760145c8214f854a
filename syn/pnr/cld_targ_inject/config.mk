# Layout of the target interface's read collection and response injection

export DESIGN_NAME = cld_targ_inject
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_targ_inject/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
