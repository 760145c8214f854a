rtl/common/cld_pkg.sv
rtl/common/cld_sync.sv
rtl/common/cld_rst_sync.sv
rtl/common/cld_rst_stage.sv
rtl/common/cld_fifo.sv
rtl/common/cld_async_fifo.sv
rtl/common/cld_ram_1p.sv
rtl/common/cld_clock_gate.sv
rtl/common/cld_arb_prio_age.sv
rtl/common/cld_cfgbus_answer.sv
-f rtl/router.f
rtl/ni/cld_ni_net_bucket.sv
rtl/ni/cld_ni_stream_regs.sv
rtl/ni/cld_ni_stream_tx.sv
rtl/ni/cld_ni_stream_rx_read.sv
rtl/ni/cld_ni_stream_rx.sv
rtl/ni/cld_ni_stream_net.sv
rtl/ni/cld_ni_stream_tile_tx.sv
rtl/ni/cld_ni_stream_tile_rx.sv
rtl/ni/cld_ni_stream_tile.sv
rtl/ni/cld_ni_stream.sv
rtl/ni/cld_region_wrap_stream.sv
rtl/cfg/cld_cfg.sv
rtl/top/cld_node_status.sv
rtl/top/cld_cfg_stage.sv
rtl/top/cld_cfg_tree.sv
rtl/top/cld_noc_core.sv
rtl/top/cld_noc_stream.sv
