# Layout of the stream endpoint's transmit engine

export DESIGN_NAME = cld_ni_stream_tx
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_ni_stream_tx/constraint.sdc

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
