[options]
mode cover
depth 13

[engines]
smtbmc yices

[script]
# Let only the north and local ports send, so the cover reaches its step in minutes
read_slang -D FORMAL -D ASSUME_CREDIT -D COVER_REACH -G SENDERS=17 cld_pkg.sv cld_fifo.sv cld_arb_bank.sv cld_input_unit.sv cld_route.sv cld_vc_alloc.sv cld_sw_alloc_xbar.sv cld_router.sv cld_router_check_pkg.sv cld_vc_level.sv cld_grant_wait.sv cld_input_unit_lemma.sv cld_vc_alloc_lemma.sv cld_sw_alloc_xbar_lemma.sv cld_route_lemma.sv cld_router_formal.sv --top cld_router_formal
proc
script tables.ys
opt_clean
async2sync
opt -fast

[files]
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
dv/formal/tables.ys
