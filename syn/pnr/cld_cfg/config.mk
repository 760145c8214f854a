# Layout of the configuration block

export DESIGN_NAME = cld_cfg
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_cfg/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
