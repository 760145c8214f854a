# Layout of the stream endpoint's tile side with its two clock crossings

export DESIGN_NAME = cld_ni_stream_tile
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_ni_stream_tile/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
