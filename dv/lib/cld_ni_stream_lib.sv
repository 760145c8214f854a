// Stream tile endpoint library top

module cld_ni_stream_lib
  import cld_pkg::*;
(
    input logic clk_tile_i,
    input logic rst_tile_ni,
    input cld_tile_axis_t tx_i,
    output cld_axis_ready_t tx_ready_o,
    output cld_tile_axis_t rx_o,
    input cld_axis_ready_t rx_ready_i,
    input logic clk_noc_i,
    input logic rst_noc_ni,
    input cld_node_t node_id_i,
    output cld_flit_t inj_flit_o,
    input cld_credit_t inj_credit_i,
    input cld_flit_t ej_flit_i,
    output cld_credit_t ej_credit_o,
    input logic [MaxNodes-1:0] dest_valid_i,
    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic idle_o,
    output cld_unroute_t unroute_o,
    output logic irq_o
);

`ifdef CLD_LIB_SMALL
  localparam cld_cfg_t CFG = CldSmallCfg;
`else
  localparam cld_cfg_t CFG = CldDefaultCfg;
`endif

  cld_ni_stream #(
      .CFG(CFG),
      .tile_axis_t(cld_tile_axis_t),
      .ready_t(cld_axis_ready_t),
      .flit_t(cld_flit_t),
      .credit_t(cld_credit_t)
  ) u_ni (
      .clk_tile_i(clk_tile_i),
      .rst_tile_ni(rst_tile_ni),
      .tx_i(tx_i),
      .tx_ready_o(tx_ready_o),
      .rx_o(rx_o),
      .rx_ready_i(rx_ready_i),
      .clk_noc_i(clk_noc_i),
      .rst_noc_ni(rst_noc_ni),
      .node_id_i(node_id_i),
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
