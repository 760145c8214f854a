[tasks]
read
read_ids
write
reach

[options]
read: mode bmc
read: depth 11
read_ids: mode bmc
read_ids: depth 8
write: mode prove
write: depth 4
reach: mode cover
reach: depth 11

[engines]
read: abc bmc3
read_ids: abc bmc3
write: smtbmc bitwuzla
reach: smtbmc yices

[script]
read: read_slang -D FORMAL -G WRITES=0 -G TWO_IDS=0 cld_pkg.sv cld_ram_1p.sv cld_fifo.sv cld_arb_prio_age.sv cld_ni_net_pkg.sv cld_ni_rob_pick.sv cld_ni_rob_list.sv cld_ni_rob_read.sv cld_ni_rob.sv cld_rob_formal.sv --top cld_rob_formal
read_ids: read_slang -D FORMAL -G WRITES=0 cld_pkg.sv cld_ram_1p.sv cld_fifo.sv cld_arb_prio_age.sv cld_ni_net_pkg.sv cld_ni_rob_pick.sv cld_ni_rob_list.sv cld_ni_rob_read.sv cld_ni_rob.sv cld_rob_formal.sv --top cld_rob_formal
write: read_slang -D FORMAL -G READS=0 -G ENTRIES=4 cld_pkg.sv cld_ram_1p.sv cld_fifo.sv cld_arb_prio_age.sv cld_ni_net_pkg.sv cld_ni_rob_pick.sv cld_ni_rob_list.sv cld_ni_rob_read.sv cld_ni_rob.sv cld_rob_formal.sv --top cld_rob_formal
reach: read_slang -D FORMAL -G WRITES=0 -G TWO_IDS=0 -G CHECKS=0 cld_pkg.sv cld_ram_1p.sv cld_fifo.sv cld_arb_prio_age.sv cld_ni_net_pkg.sv cld_ni_rob_pick.sv cld_ni_rob_list.sv cld_ni_rob_read.sv cld_ni_rob.sv cld_rob_formal.sv --top cld_rob_formal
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
