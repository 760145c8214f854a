rtl/router/cld_router.sv
rtl/router/cld_mesh.sv
