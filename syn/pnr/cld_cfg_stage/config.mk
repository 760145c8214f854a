# Layout of one stage of the configuration tree

export DESIGN_NAME = cld_cfg_stage
include $(CLD_ROOT)/syn/pnr/common.mk
export SDC_FILE = $(CLD_ROOT)/syn/pnr/cld_cfg_stage/constraint.sdc

# Size the die for the pins, because the four child status buses outnumber the cells
export DIE_AREA = 0 0 30 30
export CORE_AREA = 2 2 28 28
export PLACE_DENSITY = 0.45
