# Layout of the five clock crossings of the initiator

export DESIGN_NAME = cld_syn_ni_init_cross
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_syn_ni_init_cross/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
