[tasks]
window
order
reach

[options]
window: mode prove
window: depth 11
order: mode bmc
order: depth 11
reach: mode cover
reach: depth 11

[engines]
window: smtbmc yices
order: abc bmc3
reach: smtbmc yices

[script]
window: read_slang -D FORMAL -G ORDER_CHECKS=0 cld_pkg.sv cld_ram_1p.sv cld_fifo.sv cld_arb_prio_age.sv cld_ni_stream_rx_read.sv cld_ni_stream_rx.sv cld_stream_rx_formal.sv --top cld_stream_rx_formal
order: read_slang -D FORMAL -G WINDOW_CHECKS=0 cld_pkg.sv cld_ram_1p.sv cld_fifo.sv cld_arb_prio_age.sv cld_ni_stream_rx_read.sv cld_ni_stream_rx.sv cld_stream_rx_formal.sv --top cld_stream_rx_formal
reach: read_slang -D FORMAL -G ORDER_CHECKS=0 -G WINDOW_CHECKS=0 cld_pkg.sv cld_ram_1p.sv cld_fifo.sv cld_arb_prio_age.sv cld_ni_stream_rx_read.sv cld_ni_stream_rx.sv cld_stream_rx_formal.sv --top cld_stream_rx_formal
prep -top cld_stream_rx_formal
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
rtl/ni/cld_ni_stream_rx_read.sv
rtl/ni/cld_ni_stream_rx.sv
dv/formal_iface/cld_stream_rx_formal.sv
