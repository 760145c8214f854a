[options]
mode bmc
depth 6

[engines]
abc bmc3

[script]
read_slang -D FORMAL cld_pkg.sv cld_fifo.sv cld_arb_bank.sv cld_input_unit.sv cld_route.sv cld_vc_alloc.sv cld_sw_alloc_xbar.sv cld_router.sv cld_mesh.sv cld_mesh_formal_pkg.sv cld_mesh_formal_tables_pkg.sv cld_mesh_formal.sv --top cld_mesh_formal
hierarchy -top cld_mesh_formal

# Replace the tables by the contents the configuration block loads
script tables.ys
async2sync

# Start unreset data registers at zero before the only optimization
# The read already yields one flat module with its processes mapped, so prep and flatten
# would only repeat the optimization loop. Constant registers fold one stage per loop, and
# the zero start lets one loop fold them all.
setundef -zero -init
opt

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
dv/formal_mesh/cld_mesh_formal_pkg.sv
dv/formal_mesh/cld_mesh_formal_tables_pkg.sv
dv/formal_mesh/cld_mesh_formal.sv
dv/formal_mesh/tables.ys
