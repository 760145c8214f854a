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
rtl/ni/cld_ni_net_pkg.sv
rtl/ni/cld_ni_net_regs.sv
rtl/ni/cld_ni_net_decode.sv
rtl/ni/cld_ni_net_read_split.sv
rtl/ni/cld_ni_net_write_collect.sv
rtl/ni/cld_ni_net_bucket.sv
rtl/ni/cld_ni_net_inject.sv
rtl/ni/cld_ni_net_eject.sv
rtl/ni/cld_ni_rob_pick.sv
rtl/ni/cld_ni_rob_list.sv
rtl/ni/cld_ni_rob_read.sv
rtl/ni/cld_ni_rob.sv
rtl/ni/cld_ni_init_net.sv
rtl/ni/cld_ni_tile_wpack.sv
rtl/ni/cld_ni_tile_unpack.sv
rtl/ni/cld_ni_tile_count.sv
rtl/ni/cld_ni_tile_record.sv
rtl/ni/cld_ni_init_tile.sv
rtl/ni/cld_ni_axi_init.sv
rtl/ni/cld_targ_find_first.sv
rtl/ni/cld_targ_inject.sv
rtl/ni/cld_axi_chan_check.sv
rtl/ni/cld_axi_mux.sv
rtl/ni/cld_ni_axi_targ.sv
rtl/ni/cld_region_wrap.sv
rtl/cfg/cld_cfg.sv
rtl/top/cld_node_status.sv
rtl/top/cld_cfg_stage.sv
rtl/top/cld_cfg_tree.sv
rtl/top/cld_noc_core.sv
rtl/top/cld_noc_mem.sv
