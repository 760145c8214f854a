// Router mesh with region holes

module cld_mesh
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned Nodes = num_nodes(CFG),
    localparam int unsigned NumAps = num_aps_total(CFG)
) (
    input logic clk_i,
    input logic rst_ni,

    // Local ports, indexed by node id; entries under a region are unused
    input flit_t [Nodes-1:0] local_in_flit_i,
    output credit_t [Nodes-1:0] local_in_credit_o,
    output flit_t [Nodes-1:0] local_out_flit_o,
    input credit_t [Nodes-1:0] local_out_credit_i,

    // Access-point ports, indexed by global access-point number
    input flit_t [NumAps-1:0] ap_in_flit_i,
    output credit_t [NumAps-1:0] ap_in_credit_o,
    output flit_t [NumAps-1:0] ap_out_flit_o,
    input credit_t [NumAps-1:0] ap_out_credit_i,

    // Configuration and status, per node
    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t [Nodes-1:0] cfg_rsp_o,
    output logic [Nodes-1:0][MaxNodes-1:0] dest_valid_o,
    output logic [Nodes-1:0] idle_o,
    output cld_route_err_t [Nodes-1:0] route_err_o
);

  assign local_in_credit_o = '0;
  assign local_out_flit_o = '0;
  assign ap_in_credit_o = '0;
  assign ap_out_flit_o = '0;
  assign cfg_rsp_o = '0;
  assign dest_valid_o = '0;
  assign idle_o = '1;
  assign route_err_o = '0;

endmodule
