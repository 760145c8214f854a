// Region wrapper

module cld_region_wrap
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter int unsigned REGION = 0,
    parameter type axi_req_t = cld_region_req_t,
    parameter type axi_rsp_t = cld_region_rsp_t,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned NumAps = num_aps(CFG, REGION),
    localparam int unsigned NumAxiPorts = CFG.regions[REGION].num_ports
) (
    input logic clk_i,
    input logic rst_ni,

    // Access-point links, in the region's access-point order
    input flit_t [NumAps-1:0] ap_flit_i,
    output credit_t [NumAps-1:0] ap_credit_o,
    output flit_t [NumAps-1:0] ap_flit_o,
    input credit_t [NumAps-1:0] ap_credit_i,

    // Region AXI ports
    output axi_req_t [NumAxiPorts-1:0] axi_req_o,
    input axi_rsp_t [NumAxiPorts-1:0] axi_rsp_i,

    output logic [NumAps-1:0] idle_o
);

  assign ap_credit_o = '0;
  assign ap_flit_o = '0;
  assign axi_req_o = '0;
  assign idle_o = '1;

endmodule
