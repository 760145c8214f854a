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
dv/formal_iface/cld_rob_formal_sva.sv
dv/formal_iface/cld_rob_formal_tb.sv
