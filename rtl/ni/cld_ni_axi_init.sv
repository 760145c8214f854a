// Initiator network interface

module cld_ni_axi_init
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type tile_req_t = cld_tile_req_t,
    parameter type tile_rsp_t = cld_tile_rsp_t,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t
) (
    // Tile side
    input logic clk_tile_i,
    input logic rst_tile_ni,
    input tile_req_t axi_req_i,
    output tile_rsp_t axi_rsp_o,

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

  assign axi_rsp_o = '0;
  assign inj_flit_o = '0;
  assign ej_credit_o = '0;
  assign cfg_rsp_o = '0;
  assign idle_o = 1'b1;
  assign unroute_o = '0;
  assign irq_o = 1'b0;

endmodule
