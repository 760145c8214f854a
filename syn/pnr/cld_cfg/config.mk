# Layout of the configuration block

export DESIGN_NAME = cld_cfg
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_cfg/constraint.sdc

# Size the die for the pins, because the status inputs of 64 nodes outnumber the cells
export DIE_AREA = 0 0 130 130
export CORE_AREA = 2 2 128 128
export PLACE_DENSITY = 0.40
