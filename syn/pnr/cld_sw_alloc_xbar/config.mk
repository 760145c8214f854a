# Layout of the router's switch allocator and crossbar at the full flit width

export DESIGN_NAME = cld_sw_alloc_xbar
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_sw_alloc_xbar/constraint.sdc

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# Spread the pins over two layers each way at one track apart
# The 30 buffer fronts bring about 10,300 pins, which need a die perimeter near 1 mm at the
# default spacing of two tracks on one layer.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
