--top-module cld_targ_tb
--timescale 1ps/100fs
rtl/common/cld_pkg.sv
rtl/common/cld_fifo.sv
rtl/ni/cld_targ_find_first.sv
rtl/ni/cld_targ_inject.sv
rtl/ni/cld_axi_chan_check.sv
rtl/ni/cld_ni_axi_targ.sv
rtl/ni/cld_axi_mux.sv
rtl/ni/cld_region_wrap.sv
dv/targ/cld_targ_tb.sv
