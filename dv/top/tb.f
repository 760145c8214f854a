--top-module cld_top_tb
--timescale 1ps/100fs
-Idv/common
-Idv/model
-CFLAGS -I../../dv/model
-f rtl/cld_noc_mem.f
dv/common/cld_tb_if.sv
dv/common/cld_tb_pkg.sv
dv/common/cld_flight_monitor.sv
dv/top/cld_top_tb.sv
dv/common/cld_coverage.cpp
dv/model/cld_mem.c
dv/model/cld_topo.c
dv/model/cld_route.c
