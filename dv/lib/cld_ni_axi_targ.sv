// Target interface from a prebuilt library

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
    input cld_endpoint_t endpoint_i,
    input flit_t ej_flit_i,
    output credit_t ej_credit_o,
    output flit_t inj_flit_o,
    input credit_t inj_credit_i,
    output axi_req_t axi_req_o,
    input axi_rsp_t axi_rsp_i,
    output logic idle_o
);

`ifdef CLD_LIB_SMALL
  localparam cld_cfg_t LibraryCfg = CldSmallCfg;
`else
  localparam cld_cfg_t LibraryCfg = CldDefaultCfg;
`endif

  // Check the parameters against the library build
  if (CFG != LibraryCfg) begin : g_cfg_check
    $fatal(1, "cld_ni_axi_targ library was built for another configuration");
  end
  if (type(axi_req_t) != type(cld_region_req_t) || type(axi_rsp_t) != type(cld_region_rsp_t) ||
      type(flit_t) != type(cld_flit_t) || type(credit_t) != type(cld_credit_t))
  begin : g_type_check
    $fatal(1, "cld_ni_axi_targ library was built for the default region and link types");
  end

  cld_ni_axi_targ_prot u_library (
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
