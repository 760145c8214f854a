// Target interface library top

module cld_ni_axi_targ_lib
  import cld_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cld_endpoint_t endpoint_i,
    input cld_flit_t ej_flit_i,
    output cld_credit_t ej_credit_o,
    output cld_flit_t inj_flit_o,
    input cld_credit_t inj_credit_i,
    output cld_region_req_t axi_req_o,
    input cld_region_rsp_t axi_rsp_i,
    output logic idle_o
);

`ifdef CLD_LIB_SMALL
  localparam cld_cfg_t CFG = CldSmallCfg;
`else
  localparam cld_cfg_t CFG = CldDefaultCfg;
`endif

  cld_ni_axi_targ #(
      .CFG(CFG),
      .axi_req_t(cld_region_req_t),
      .axi_rsp_t(cld_region_rsp_t),
      .flit_t(cld_flit_t),
      .credit_t(cld_credit_t)
  ) u_targ (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .endpoint_i(endpoint_i),
      .ej_flit_i(ej_flit_i),
      .ej_credit_o(ej_credit_o),
      .inj_flit_o(inj_flit_o),
      .inj_credit_i(inj_credit_i),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .idle_o(idle_o)
  );

endmodule
