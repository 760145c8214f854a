// Mesh router

module cld_router
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Position straps
    input cld_node_t node_id_i,
    input logic [NumPorts-1:0] port_present_i,
    input logic [NumPorts-1:0] port_region_i,

    // Links
    input flit_t [NumPorts-1:0] in_flit_i,
    output credit_t [NumPorts-1:0] in_credit_o,
    output flit_t [NumPorts-1:0] out_flit_o,
    input credit_t [NumPorts-1:0] out_credit_i,

    // Configuration and status
    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic [MaxNodes-1:0] dest_valid_o,
    output logic idle_o,
    output cld_route_err_t route_err_o
);

  assign in_credit_o = '0;
  assign out_flit_o = '0;
  assign cfg_rsp_o = '0;
  assign dest_valid_o = '0;
  assign idle_o = 1'b1;
  assign route_err_o = '0;

endmodule
