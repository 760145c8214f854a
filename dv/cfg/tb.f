--top-module cld_cfg_tb
--timescale 1ps/100fs
rtl/common/cld_pkg.sv
rtl/cfg/cld_cfg.sv
dv/cfg/cld_cfg_tb_pkg.sv
dv/cfg/cld_cfg_harness.sv
dv/cfg/cld_cfg_tb.sv
dv/cfg/cld_cfg_regs.c
