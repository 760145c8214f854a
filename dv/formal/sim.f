rtl/common/cld_pkg.sv
rtl/common/cld_fifo.sv
rtl/router/cld_arb_bank.sv
rtl/router/cld_input_unit.sv
rtl/router/cld_route.sv
rtl/router/cld_vc_alloc.sv
rtl/router/cld_sw_alloc_xbar.sv
rtl/router/cld_router.sv
dv/formal/cld_router_check_pkg.sv
dv/formal/cld_vc_level.sv
dv/formal/cld_grant_wait.sv
dv/formal_units/cld_input_unit_lemma.sv
dv/formal_units/cld_vc_alloc_lemma.sv
dv/formal_units/cld_sw_alloc_xbar_lemma.sv
dv/formal_units/cld_route_lemma.sv
dv/formal/cld_router_formal.sv
dv/formal/cld_router_formal_tb.sv
dv/formal/cld_router_checker.sv
dv/router/cld_router_bind.sv
