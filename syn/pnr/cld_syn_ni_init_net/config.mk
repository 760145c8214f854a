# Layout of the initiator network side without its reorder buffer and issue logic

export DESIGN_NAME = cld_syn_ni_init_net
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_syn_ni_init_net/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
