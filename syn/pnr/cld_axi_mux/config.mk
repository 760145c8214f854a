# Layout of a region port multiplexer at two inputs, as in the center region

export DESIGN_NAME = cld_axi_mux
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_axi_mux/constraint.sdc

# Size the die for the pins, because the two target interfaces and the region port need
# about 2,100 of them and a die sized by cell area has room for 1,800
export DIE_AREA = 0 0 60 60
export CORE_AREA = 2 2 58 58
export PLACE_DENSITY = 0.55
