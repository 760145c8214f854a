--top-module cld_rob_tb
--timescale 1ps/1ps
rtl/common/cld_pkg.sv
rtl/common/cld_ram_1p.sv
rtl/common/cld_fifo.sv
rtl/common/cld_arb_prio_age.sv
rtl/ni/cld_ni_net_pkg.sv
rtl/ni/cld_ni_rob_pick.sv
rtl/ni/cld_ni_rob_list.sv
rtl/ni/cld_ni_rob_read.sv
rtl/ni/cld_ni_rob.sv
dv/rob/cld_rob_model_pkg.sv
dv/rob/cld_rob_tb.sv
