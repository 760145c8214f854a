rtl/common/cld_pkg.sv
rtl/router/cld_mesh.sv
dv/formal_mesh/cld_mesh_formal_pkg.sv
dv/formal_mesh/cld_mesh_formal_tables_pkg.sv
dv/formal_mesh/lib/cld_router.sv
dv/formal_mesh/cld_mesh_formal.sv
dv/formal_mesh/cld_mesh_formal_sva.sv
dv/formal_mesh/cld_mesh_formal_tb.sv
