rtl/common/cld_pkg.sv
rtl/common/cld_fifo.sv
rtl/common/cld_arb_prio_age.sv
rtl/router/cld_router.sv
