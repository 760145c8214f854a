# Layout of the reorder buffer with all 64 read slots, eight write entries and its four RAM macros

export DESIGN_NAME = cld_syn_ni_rob_reduced
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_syn_ni_rob_reduced/constraint.sdc

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
