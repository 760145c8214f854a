// Target network interface

module cld_ni_axi_targ
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type axi_req_t = cld_region_req_t,
    parameter type axi_rsp_t = cld_region_rsp_t,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Own endpoint strap (router node and the port that faces the region)
    input cld_endpoint_t endpoint_i,

    // Access-point link: requests in, responses out
    input flit_t ej_flit_i,
    output credit_t ej_credit_o,
    output flit_t inj_flit_o,
    input credit_t inj_credit_i,

    // Region side, ids are tracking entries in the low TargIdWidth bits
    output axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i,

    output logic idle_o
);

  assign ej_credit_o = '0;
  assign inj_flit_o = '0;
  assign axi_req_o = '0;
  assign idle_o = 1'b1;

endmodule
