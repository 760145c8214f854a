# Layout of the stream receiver's read-out with its four RAM macros

export DESIGN_NAME = cld_ni_stream_rx_read
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_ni_stream_rx_read/constraint.sdc

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
