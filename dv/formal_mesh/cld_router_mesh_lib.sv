// Router library top for the mesh harness simulation

module cld_router_mesh_lib
  import cld_pkg::*;
  import cld_mesh_formal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cld_node_t node_id_i,
    input logic [NumPorts-1:0] port_present_i,
    input logic [NumPorts-1:0] port_region_i,
    input mesh_flit_t [NumPorts-1:0] in_flit_i,
    output cld_credit_t [NumPorts-1:0] in_credit_o,
    output mesh_flit_t [NumPorts-1:0] out_flit_o,
    input cld_credit_t [NumPorts-1:0] out_credit_i,
    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic [MaxNodes-1:0] dest_valid_o,
    output logic idle_o,
    output cld_route_err_t route_err_o
);

  cld_router #(
      .CFG(MeshCfg),
      .flit_t(mesh_flit_t),
      .credit_t(cld_credit_t)
  ) u_router (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(node_id_i),
      .port_present_i(port_present_i),
      .port_region_i(port_region_i),
      .in_flit_i(in_flit_i),
      .in_credit_o(in_credit_o),
      .out_flit_o(out_flit_o),
      .out_credit_i(out_credit_i),
      .cfg_req_i(cfg_req_i),
      .cfg_rsp_o(cfg_rsp_o),
      .dest_valid_o(dest_valid_o),
      .idle_o(idle_o),
      .route_err_o(route_err_o)
  );

endmodule
