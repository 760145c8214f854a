--top-module cld_mesh_tb
+define+CLD_MESH_SMALL
+define+CLD_COVERAGE_SAVE
--timescale 1ps/1ps
-Idv/model
rtl/common/cld_pkg.sv
rtl/common/cld_sync.sv
rtl/common/cld_rst_sync.sv
rtl/common/cld_fifo.sv
rtl/common/cld_ram_1p.sv
rtl/common/cld_clock_gate.sv
rtl/common/cld_arb_prio_age.sv
-f rtl/router.f
dv/common/cld_coverage.cpp
dv/model/cld_topo.c
dv/model/cld_route.c
dv/mesh/cld_mesh_tb_pkg.sv
dv/mesh/cld_mesh_monitor.sv
dv/mesh/cld_router_reset_probe.sv
dv/mesh/cld_mesh_harness.sv
dv/mesh/cld_mesh_tb.sv
