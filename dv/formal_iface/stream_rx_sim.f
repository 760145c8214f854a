rtl/common/cld_pkg.sv
dv/formal_iface/cld_ram_1p.sv
rtl/common/cld_fifo.sv
rtl/common/cld_arb_prio_age.sv
rtl/ni/cld_ni_stream_rx_read.sv
rtl/ni/cld_ni_stream_rx.sv
dv/formal_iface/cld_stream_rx_formal.sv
dv/formal_iface/cld_stream_rx_formal_sva.sv
dv/formal_iface/cld_stream_rx_formal_tb.sv
