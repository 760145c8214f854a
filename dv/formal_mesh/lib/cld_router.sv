// Router from the mesh harness library

module cld_router
  import cld_pkg::*;
  import cld_mesh_formal_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    parameter int unsigned TABLE_NODES = MaxNodes
) (
    input logic clk_i,
    input logic rst_ni,
    input cld_node_t node_id_i,
    input logic [NumPorts-1:0] port_present_i,
    input logic [NumPorts-1:0] port_region_i,
    input flit_t [NumPorts-1:0] in_flit_i,
    output credit_t [NumPorts-1:0] in_credit_o,
    output flit_t [NumPorts-1:0] out_flit_o,
    input credit_t [NumPorts-1:0] out_credit_i,
    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic [MaxNodes-1:0] dest_valid_o,
    output logic idle_o,
    output cld_route_err_t route_err_o
);

  // Check the parameters against the library build
  if (CFG != MeshCfg || TABLE_NODES != MaxNodes) begin : g_cfg_check
    $fatal(1, "cld_router library was built for the mesh harness configuration");
  end
  if (type(flit_t) != type(mesh_flit_t) || type(credit_t) != type(cld_credit_t)) begin : g_type_check
    $fatal(1, "cld_router library was built for the mesh harness flit");
  end

  cld_router_mesh_prot u_library (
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
