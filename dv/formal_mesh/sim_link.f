rtl/common/cld_pkg.sv
dv/formal_mesh/link/cld_router.sv
rtl/router/cld_mesh.sv
dv/formal_mesh/cld_mesh_formal_pkg.sv
dv/formal_mesh/cld_mesh_link_formal.sv
dv/formal_mesh/cld_mesh_link_formal_sva.sv
dv/formal_mesh/cld_mesh_link_formal_tb.sv
