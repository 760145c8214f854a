# Layout of the initiator tile side

export DESIGN_NAME = cld_ni_init_tile
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_ni_init_tile/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
