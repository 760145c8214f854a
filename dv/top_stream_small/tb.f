--top-module cld_top_stream_tb
+define+CLD_SMALL
--timescale 1ps/100fs
-Idv/common
-Idv/model
-CFLAGS -I../../dv/model
-f rtl/cld_noc_stream.f
dv/common/cld_tb_if.sv
dv/common/cld_axis_if.sv
dv/common/cld_tb_pkg.sv
dv/common/cld_flight_monitor.sv
dv/common/cld_axis_pkg.sv
dv/top_stream/cld_ejection_probe_pkg.sv
dv/top_stream/cld_ejection_probe.sv
dv/top_stream/cld_top_stream_tb.sv
dv/common/cld_coverage.cpp
dv/model/cld_mem.c
dv/model/cld_topo.c
dv/model/cld_route.c
dv/model/cld_stream.c
