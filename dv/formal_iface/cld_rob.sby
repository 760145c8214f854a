[tasks]
order

[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -D FORMAL cld_pkg.sv cld_ram_1p.sv cld_fifo.sv cld_arb_prio_age.sv cld_ni_net_pkg.sv cld_ni_rob_pick.sv cld_ni_rob_list.sv cld_ni_rob_read.sv cld_ni_rob.sv cld_rob_formal.sv --top cld_rob_formal
prep -top cld_rob_formal
flatten
async2sync

# Start unreset data registers at zero
setundef -zero -init
opt -fast

[files]
rtl/common/cld_pkg.sv
dv/formal_iface/cld_ram_1p.sv
rtl/common/cld_fifo.sv
rtl/common/cld_arb_prio_age.sv
rtl/ni/cld_ni_net_pkg.sv
rtl/ni/cld_ni_rob_pick.sv
rtl/ni/cld_ni_rob_list.sv
rtl/ni/cld_ni_rob_read.sv
rtl/ni/cld_ni_rob.sv
dv/formal_iface/cld_rob_formal.sv
