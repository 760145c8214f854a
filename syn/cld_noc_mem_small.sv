// Memory build at the small configuration

module cld_noc_mem_small
  import cld_pkg::*;
#(
    localparam cld_cfg_t CFG = CldSmallCfg,
    localparam int unsigned NumTiles = num_tiles(CFG),
    localparam int unsigned NumAxiPorts = num_axi_ports_total(CFG)
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic clk_tile,
    input logic [NumTiles-1:0] rst_tile_n,
    input cld_tile_req_t [NumTiles-1:0] tile_req_i,
    output cld_tile_rsp_t [NumTiles-1:0] tile_rsp_o,
    output cld_region_req_t [NumAxiPorts-1:0] region_req_o,
    input cld_region_rsp_t [NumAxiPorts-1:0] region_rsp_i,
    input cld_apb_req_t apb_req_i,
    output cld_apb_rsp_t apb_rsp_o,
    output logic irq_o
);

  cld_noc_mem #(
      .CFG(CFG)
  ) u_noc (
      .clk_noc(clk_noc),
      .rst_noc_n(rst_noc_n),
      .clk_tile(clk_tile),
      .rst_tile_n(rst_tile_n),
      .tile_req_i(tile_req_i),
      .tile_rsp_o(tile_rsp_o),
      .region_req_o(region_req_o),
      .region_rsp_i(region_rsp_i),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .irq_o(irq_o)
  );

endmodule
