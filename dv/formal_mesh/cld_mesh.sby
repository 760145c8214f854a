[tasks]
safety_escape
safety_adaptive
delivery_escape
delivery_adaptive

[options]
mode bmc
safety_escape: depth 12
safety_adaptive: depth 12
delivery_escape: depth 30
delivery_adaptive: depth 30

[engines]
abc bmc3

[script]
safety_escape: read_slang -D FORMAL cld_pkg.sv cld_fifo.sv cld_arb_bank.sv cld_input_unit.sv cld_route.sv cld_vc_alloc.sv cld_sw_alloc_xbar.sv cld_router.sv cld_mesh.sv cld_mesh_formal_tables_pkg.sv cld_mesh_formal.sv --top cld_mesh_formal -G ADAPTIVE=0
safety_adaptive: read_slang -D FORMAL cld_pkg.sv cld_fifo.sv cld_arb_bank.sv cld_input_unit.sv cld_route.sv cld_vc_alloc.sv cld_sw_alloc_xbar.sv cld_router.sv cld_mesh.sv cld_mesh_formal_tables_pkg.sv cld_mesh_formal.sv --top cld_mesh_formal -G ADAPTIVE=1
delivery_escape: read_slang -D FORMAL cld_pkg.sv cld_fifo.sv cld_arb_bank.sv cld_input_unit.sv cld_route.sv cld_vc_alloc.sv cld_sw_alloc_xbar.sv cld_router.sv cld_mesh.sv cld_mesh_formal_tables_pkg.sv cld_mesh_formal.sv --top cld_mesh_formal -G ADAPTIVE=0 -G SINKS_READY=1 -G STOP=4 -G PACKETS=4 -G BOUND=24
delivery_adaptive: read_slang -D FORMAL cld_pkg.sv cld_fifo.sv cld_arb_bank.sv cld_input_unit.sv cld_route.sv cld_vc_alloc.sv cld_sw_alloc_xbar.sv cld_router.sv cld_mesh.sv cld_mesh_formal_tables_pkg.sv cld_mesh_formal.sv --top cld_mesh_formal -G ADAPTIVE=1 -G SINKS_READY=1 -G STOP=4 -G PACKETS=4 -G BOUND=24
hierarchy -top cld_mesh_formal

# Replace the tables by the contents the configuration block loads
safety_escape: script tables_escape.ys
safety_adaptive: script tables_adaptive.ys
delivery_escape: script tables_escape.ys
delivery_adaptive: script tables_adaptive.ys
prep -top cld_mesh_formal
flatten
async2sync
opt -fast

[files]
rtl/common/cld_pkg.sv
rtl/common/cld_fifo.sv
rtl/router/cld_arb_bank.sv
rtl/router/cld_input_unit.sv
rtl/router/cld_route.sv
rtl/router/cld_vc_alloc.sv
rtl/router/cld_sw_alloc_xbar.sv
rtl/router/cld_router.sv
rtl/router/cld_mesh.sv
dv/formal_mesh/cld_mesh_formal_tables_pkg.sv
dv/formal_mesh/cld_mesh_formal.sv
dv/formal_mesh/tables_escape.ys
dv/formal_mesh/tables_adaptive.ys
