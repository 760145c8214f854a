[tasks]
arrival
lookahead
table
request

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
arrival: read_slang -D FORMAL -D CHECK_ARRIVAL cld_pkg.sv cld_route.sv cld_route_lemma.sv cld_route_formal.sv --top cld_route_formal
lookahead: read_slang -D FORMAL -D CHECK_LOOKAHEAD cld_pkg.sv cld_route.sv cld_route_lemma.sv cld_route_formal.sv --top cld_route_formal
table: read_slang -D FORMAL -D CHECK_TABLE cld_pkg.sv cld_route.sv cld_route_lemma.sv cld_route_formal.sv --top cld_route_formal
request: read_slang -D FORMAL -D CHECK_REQUEST cld_pkg.sv cld_route.sv cld_route_lemma.sv cld_route_formal.sv --top cld_route_formal
prep -top cld_route_formal
async2sync

[files]
rtl/common/cld_pkg.sv
rtl/router/cld_route.sv
dv/formal_units/cld_route_lemma.sv
dv/formal_units/cld_route_formal.sv
