// Stream network side from a prebuilt library

module cld_ni_stream_net
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t
) (
    input logic clk_i,
    input logic rst_ni,
    input cld_node_t node_id_i,
    input cld_port_t port_i,
    input cld_stream_word_t tx_word_i,
    input logic tx_valid_i,
    output logic tx_ready_o,
    output cld_stream_word_t rx_word_o,
    output logic rx_valid_o,
    input logic rx_ready_i,
    input logic side_reset_i,
    output flit_t inj_flit_o,
    input credit_t inj_credit_i,
    input flit_t ej_flit_i,
    output credit_t ej_credit_o,
    input logic [MaxNodes-1:0] dest_valid_i,
    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic idle_o,
    output cld_unroute_t unroute_o,
    output logic irq_o
);

`ifdef CLD_LIB_SMALL
  localparam cld_cfg_t LibraryCfg = CldSmallCfg;
`else
  localparam cld_cfg_t LibraryCfg = CldDefaultCfg;
`endif

  // Check the parameters against the library build
  if (CFG != LibraryCfg) begin : g_cfg_check
    $fatal(1, "cld_ni_stream_net library was built for another configuration");
  end
  if (type(flit_t) != type(cld_flit_t) || type(credit_t) != type(cld_credit_t)) begin : g_type_check
    $fatal(1, "cld_ni_stream_net library was built for the default link types");
  end

  cld_ni_stream_net_prot u_library (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(node_id_i),
      .port_i(port_i),
      .tx_word_i(tx_word_i),
      .tx_valid_i(tx_valid_i),
      .tx_ready_o(tx_ready_o),
      .rx_word_o(rx_word_o),
      .rx_valid_o(rx_valid_o),
      .rx_ready_i(rx_ready_i),
      .side_reset_i(side_reset_i),
      .inj_flit_o(inj_flit_o),
      .inj_credit_i(inj_credit_i),
      .ej_flit_i(ej_flit_i),
      .ej_credit_o(ej_credit_o),
      .dest_valid_i(dest_valid_i),
      .cfg_req_i(cfg_req_i),
      .cfg_rsp_o(cfg_rsp_o),
      .idle_o(idle_o),
      .unroute_o(unroute_o),
      .irq_o(irq_o)
  );

endmodule
