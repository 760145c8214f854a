--top-module cld_stream_net_tb
--timescale 1ns/1ps
rtl/common/cld_pkg.sv
rtl/common/cld_ram_1p.sv
rtl/common/cld_fifo.sv
rtl/common/cld_arb_prio_age.sv
rtl/common/cld_cfgbus_answer.sv
rtl/ni/cld_ni_net_bucket.sv
rtl/ni/cld_ni_stream_regs.sv
rtl/ni/cld_ni_stream_tx.sv
rtl/ni/cld_ni_stream_rx_read.sv
rtl/ni/cld_ni_stream_rx.sv
rtl/ni/cld_ni_stream_net.sv
dv/stream_net/cld_stream_net_tb.sv
