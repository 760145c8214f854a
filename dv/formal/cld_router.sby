[tasks]
bmc
bmc_adaptive

[options]
mode bmc
bmc: depth 10
bmc_adaptive: depth 9

[engines]
abc bmc3

[script]
# Let the local and east ports send, on two VCs per task
bmc: read_slang -D FORMAL cld_pkg.sv cld_fifo.sv cld_arb_bank.sv cld_input_unit.sv cld_route.sv cld_vc_alloc.sv cld_sw_alloc_xbar.sv cld_router.sv cld_router_formal.sv --top cld_router_formal -G SENDERS=5'b10010 -G VCS=6'b000101
bmc_adaptive: read_slang -D FORMAL cld_pkg.sv cld_fifo.sv cld_arb_bank.sv cld_input_unit.sv cld_route.sv cld_vc_alloc.sv cld_sw_alloc_xbar.sv cld_router.sv cld_router_formal.sv --top cld_router_formal -G SENDERS=5'b10010 -G VCS=6'b000011
prep -top cld_router_formal
flatten
async2sync

# Fold the idle routing tables to constants
select -set tables c:*u_route.table_q* c:*u_route.copy_q* %u t:*dff* %i
zinit -all @tables
opt_dff -sat @tables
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
dv/formal/cld_router_formal.sv
