--top-module cld_cfg_tb
--timescale 1ps/100fs
rtl/common/cld_pkg.sv
rtl/common/cld_rst_stage.sv
rtl/cfg/cld_cfg.sv
rtl/top/cld_node_status.sv
rtl/top/cld_cfg_stage.sv
rtl/top/cld_cfg_tree.sv
dv/cfg/cld_cfg_tb_pkg.sv
dv/cfg/cld_cfg_harness.sv
dv/cfg/cld_cfg_tb.sv
dv/cfg/cld_cfg_regs.c
