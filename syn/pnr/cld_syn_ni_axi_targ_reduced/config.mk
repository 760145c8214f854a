# Layout of the target interface with a header-wide link payload

export DESIGN_NAME = cld_syn_ni_axi_targ_reduced
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_syn_ni_axi_targ_reduced/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
