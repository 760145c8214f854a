[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL cld_pkg.sv cld_input_unit.sv cld_input_unit_lemma.sv cld_input_unit_formal.sv --top cld_input_unit_formal
prep -top cld_input_unit_formal
async2sync

[files]
rtl/common/cld_pkg.sv
rtl/router/cld_input_unit.sv
dv/formal_units/cld_input_unit_lemma.sv
dv/formal_units/cld_input_unit_formal.sv
