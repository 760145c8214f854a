--top-module cld_stream_tile_tb
--timescale 1ps/100fs
rtl/common/cld_pkg.sv
rtl/common/cld_sync.sv
rtl/common/cld_rst_sync.sv
rtl/common/cld_fifo.sv
rtl/common/cld_async_fifo.sv
rtl/ni/cld_ni_stream_tile_tx.sv
rtl/ni/cld_ni_stream_tile_rx.sv
rtl/ni/cld_ni_stream_tile.sv
dv/stream_tile/cld_stream_tile_tb.sv
