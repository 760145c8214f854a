rtl/common/cld_pkg.sv
rtl/router/cld_arb_bank.sv
rtl/router/cld_input_unit.sv
rtl/router/cld_route.sv
rtl/router/cld_vc_alloc.sv
rtl/router/cld_sw_alloc_xbar.sv
dv/formal_units/cld_input_unit_lemma.sv
dv/formal_units/cld_sw_alloc_xbar_lemma.sv
dv/formal_units/cld_vc_alloc_lemma.sv
dv/formal_units/cld_route_lemma.sv
dv/formal_units/cld_input_unit_formal.sv
dv/formal_units/cld_sw_alloc_xbar_formal.sv
dv/formal_units/cld_vc_alloc_formal.sv
dv/formal_units/cld_route_formal.sv
dv/formal_units/cld_units_formal_tb.sv
