--top-module cld_common_tb
--timescale 1ps/100fs
+define+CLD_ASAP7_MACROS
syn/fakeram7_64x256.sv
rtl/common/cld_sync.sv
rtl/common/cld_rst_sync.sv
rtl/common/cld_clock_gate.sv
rtl/common/cld_ram_1p.sv
rtl/common/cld_fifo.sv
rtl/common/cld_arb_prio_age.sv
rtl/common/cld_async_fifo.sv
dv/common_units/cld_fifo_harness.sv
dv/common_units/cld_arb_harness.sv
dv/common_units/cld_ram_harness.sv
dv/common_units/cld_common_tb.sv
