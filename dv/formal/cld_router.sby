[tasks]
credit
frame
packet

[options]
credit: mode prove
credit: depth 2
frame: mode prove
frame: depth 1
packet: mode bmc
packet: depth 6

[engines]
credit: smtbmc bitwuzla
frame: smtbmc bitwuzla
packet: abc bmc3

[script]
credit: read_slang -D FORMAL -D CHECK_INVARIANTS -D CHECK_CREDIT cld_pkg.sv cld_fifo.sv cld_arb_bank.sv cld_input_unit.sv cld_route.sv cld_vc_alloc.sv cld_sw_alloc_xbar.sv cld_router.sv cld_router_check_pkg.sv cld_vc_level.sv cld_grant_wait.sv cld_input_unit_lemma.sv cld_vc_alloc_lemma.sv cld_sw_alloc_xbar_lemma.sv cld_route_lemma.sv cld_router_formal.sv --top cld_router_formal
frame: read_slang -D FORMAL -D ASSUME_CREDIT -D ASSUME_LEMMAS -D CHECK_ENV -D CHECK_FRAME -D CHECK_PACKET_INVARIANTS cld_pkg.sv cld_fifo.sv cld_arb_bank.sv cld_input_unit.sv cld_route.sv cld_vc_alloc.sv cld_sw_alloc_xbar.sv cld_router.sv cld_router_check_pkg.sv cld_vc_level.sv cld_grant_wait.sv cld_input_unit_lemma.sv cld_vc_alloc_lemma.sv cld_sw_alloc_xbar_lemma.sv cld_route_lemma.sv cld_router_formal.sv --top cld_router_formal
packet: read_slang -D FORMAL -D ASSUME_CREDIT -D CHECK_TRACK -D CHECK_PROGRESS cld_pkg.sv cld_fifo.sv cld_arb_bank.sv cld_input_unit.sv cld_route.sv cld_vc_alloc.sv cld_sw_alloc_xbar.sv cld_router.sv cld_router_check_pkg.sv cld_vc_level.sv cld_grant_wait.sv cld_input_unit_lemma.sv cld_vc_alloc_lemma.sv cld_sw_alloc_xbar_lemma.sv cld_route_lemma.sv cld_router_formal.sv --top cld_router_formal
# The credit induction solves far faster on the model that prep optimizes first
credit: prep -top cld_router_formal

# Tie off the tables before any optimization of the other tasks, so they run on the smaller design
frame: proc
packet: proc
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
