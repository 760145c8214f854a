[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL cld_pkg.sv cld_arb_bank.sv cld_sw_alloc_xbar.sv cld_sw_alloc_xbar_lemma.sv cld_sw_alloc_xbar_formal.sv --top cld_sw_alloc_xbar_formal
prep -top cld_sw_alloc_xbar_formal
async2sync

[files]
rtl/common/cld_pkg.sv
rtl/router/cld_arb_bank.sv
rtl/router/cld_sw_alloc_xbar.sv
dv/formal_units/cld_sw_alloc_xbar_lemma.sv
dv/formal_units/cld_sw_alloc_xbar_formal.sv
