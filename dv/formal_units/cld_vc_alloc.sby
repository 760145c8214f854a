[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL cld_pkg.sv cld_arb_bank.sv cld_vc_alloc.sv cld_vc_alloc_lemma.sv cld_vc_alloc_formal.sv --top cld_vc_alloc_formal
prep -top cld_vc_alloc_formal
async2sync

[files]
rtl/common/cld_pkg.sv
rtl/router/cld_arb_bank.sv
rtl/router/cld_vc_alloc.sv
dv/formal_units/cld_vc_alloc_lemma.sv
dv/formal_units/cld_vc_alloc_formal.sv
