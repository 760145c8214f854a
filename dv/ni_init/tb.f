--top-module cld_ni_init_tb
--timescale 1ps/100fs
// Keep the stimulus tasks from unrolling into a very large C++ file
--unroll-count 4
rtl/common/cld_pkg.sv
rtl/common/cld_sync.sv
rtl/common/cld_rst_sync.sv
rtl/common/cld_fifo.sv
rtl/common/cld_async_fifo.sv
rtl/common/cld_ram_1p.sv
rtl/common/cld_clock_gate.sv
rtl/common/cld_arb_prio_age.sv
rtl/common/cld_cfgbus_answer.sv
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
dv/ni_init/cld_ni_init_tb.sv
