// Stream tile endpoint

module cld_ni_stream
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type tile_axis_t = cld_tile_axis_t,
    parameter type ready_t = cld_axis_ready_t,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t
) (
    // Tile side
    input  logic       clk_tile_i,
    input  logic       rst_tile_ni,
    input  tile_axis_t tx_i,
    output ready_t     tx_ready_o,
    output tile_axis_t rx_o,
    input  ready_t     rx_ready_i,

    // Network side
    input logic clk_noc_i,
    input logic rst_noc_ni,
    input cld_node_t node_id_i,
    output flit_t inj_flit_o,
    input credit_t inj_credit_i,
    input flit_t ej_flit_i,
    output credit_t ej_credit_o,
    input logic [MaxNodes-1:0] dest_valid_i,

    // Configuration and status
    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic idle_o,
    output cld_unroute_t unroute_o,
    output logic irq_o
);

  cld_endpoint_t    endpoint;
  cld_stream_word_t tx_word;
  logic             tx_valid;
  logic             tx_ready;
  cld_stream_word_t rx_word;
  logic             rx_valid;
  logic             rx_ready;
  logic             side_reset;

  assign endpoint.node = node_id_i;
  assign endpoint.port = PortLocal;

  // Tile side and crossings
  cld_ni_stream_tile #(
      .CFG        (CFG),
      .tile_axis_t(tile_axis_t),
      .ready_t    (ready_t)
  ) u_tile (
      .clk_tile_i  (clk_tile_i),
      .rst_tile_ni (rst_tile_ni),
      .tx_i        (tx_i),
      .tx_ready_o  (tx_ready_o),
      .rx_o        (rx_o),
      .rx_ready_i  (rx_ready_i),
      .clk_noc_i   (clk_noc_i),
      .rst_noc_ni  (rst_noc_ni),
      .endpoint_i  (endpoint),
      .tx_word_o   (tx_word),
      .tx_valid_o  (tx_valid),
      .tx_ready_i  (tx_ready),
      .rx_word_i   (rx_word),
      .rx_valid_i  (rx_valid),
      .rx_ready_o  (rx_ready),
      .side_reset_o(side_reset)
  );

  // Network side
  cld_ni_stream_net #(
      .CFG     (CFG),
      .flit_t  (flit_t),
      .credit_t(credit_t)
  ) u_net (
      .clk_i       (clk_noc_i),
      .rst_ni      (rst_noc_ni),
      .node_id_i   (node_id_i),
      .port_i      (PortLocal),
      .tx_word_i   (tx_word),
      .tx_valid_i  (tx_valid),
      .tx_ready_o  (tx_ready),
      .rx_word_o   (rx_word),
      .rx_valid_o  (rx_valid),
      .rx_ready_i  (rx_ready),
      .side_reset_i(side_reset),
      .inj_flit_o  (inj_flit_o),
      .inj_credit_i(inj_credit_i),
      .ej_flit_i   (ej_flit_i),
      .ej_credit_o (ej_credit_o),
      .dest_valid_i(dest_valid_i),
      .cfg_req_i   (cfg_req_i),
      .cfg_rsp_o   (cfg_rsp_o),
      .idle_o      (idle_o),
      .unroute_o   (unroute_o),
      .irq_o       (irq_o)
  );

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_noc_i) disable iff (!rst_noc_ni)
                   rx_valid && !rx_ready && !side_reset |=> side_reset || (rx_valid && $stable(
      rx_word
  )))
  else $error("cld_ni_stream: receive word changed while stalled");
`endif

endmodule
