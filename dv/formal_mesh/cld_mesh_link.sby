[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL cld_pkg.sv cld_router.sv cld_mesh.sv cld_mesh_formal_pkg.sv cld_mesh_link_formal.sv --top cld_mesh_link_formal
hierarchy -top cld_mesh_link_formal

# Let the router stand-ins drive free values in every cycle
setundef -undriven -anyseq
opt

[files]
rtl/common/cld_pkg.sv
dv/formal_mesh/link/cld_router.sv
rtl/router/cld_mesh.sv
dv/formal_mesh/cld_mesh_formal_pkg.sv
dv/formal_mesh/cld_mesh_link_formal.sv
