--top-module cld_router_tb
--timescale 1ps/1ps
rtl/common/cld_pkg.sv
rtl/common/cld_sync.sv
rtl/common/cld_rst_sync.sv
rtl/common/cld_fifo.sv
rtl/common/cld_ram_1p.sv
rtl/common/cld_clock_gate.sv
rtl/common/cld_arb_prio_age.sv
rtl/router/cld_arb_bank.sv
rtl/router/cld_input_unit.sv
rtl/router/cld_route.sv
rtl/router/cld_vc_alloc.sv
rtl/router/cld_sw_alloc_xbar.sv
rtl/router/cld_router.sv
dv/router/cld_router_tb.sv
dv/formal/cld_router_check_pkg.sv
dv/formal/cld_vc_level.sv
dv/formal/cld_grant_wait.sv
dv/formal/cld_router_checker.sv
dv/router/cld_router_bind.sv
