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

  localparam int unsigned Crossings = 5;

  logic tile_rst_n;
  logic cross_noc_rst_n;
  logic tile_open;
  logic [Crossings-1:0] tile_side_active;
  logic [Crossings-1:0] noc_side_active;

  cld_tile_ax_t tile_aw;
  logic tile_aw_valid;
  logic tile_aw_ready;
  cld_tile_ax_t tile_ar;
  logic tile_ar_valid;
  logic tile_ar_ready;
  cld_wpack_t tile_w;
  logic tile_w_valid;
  logic tile_w_ready;
  cld_rpack_t tile_r;
  logic tile_r_valid;
  logic tile_r_ready;
  cld_tile_b_t tile_b;
  logic tile_b_valid;
  logic tile_b_ready;

  cld_tile_ax_t noc_aw;
  logic noc_aw_valid;
  logic noc_aw_ready;
  cld_tile_ax_t noc_ar;
  logic noc_ar_valid;
  logic noc_ar_ready;
  cld_wpack_t noc_w;
  logic noc_w_valid;
  logic noc_w_ready;
  cld_rpack_t noc_r;
  logic noc_r_valid;
  logic noc_r_ready;
  cld_tile_b_t noc_b;
  logic noc_b_valid;
  logic noc_b_ready;

  // Synchronize the tile reset
  cld_rst_sync u_tile_rst_sync (
      .clk_i (clk_tile_i),
      .rst_ni(rst_tile_ni),
      .rst_no(tile_rst_n)
  );

  // Hold the crossings after a tile reset
  // The network reset is already synchronous to clk_noc_i and tile_open is a flop, so the
  // product is glitch-free. Each crossing synchronizes its own copy.
  assign cross_noc_rst_n = rst_noc_ni & tile_open;

  // Tile side
  cld_ni_init_tile #(
      .CFG(CFG),
      .tile_req_t(tile_req_t),
      .tile_rsp_t(tile_rsp_t)
  ) u_tile (
      .clk_i       (clk_tile_i),
      .rst_ni      (tile_rst_n),
      .axi_req_i   (axi_req_i),
      .axi_rsp_o   (axi_rsp_o),
      .net_active_i(&tile_side_active),
      .aw_o        (tile_aw),
      .aw_valid_o  (tile_aw_valid),
      .aw_ready_i  (tile_aw_ready),
      .ar_o        (tile_ar),
      .ar_valid_o  (tile_ar_valid),
      .ar_ready_i  (tile_ar_ready),
      .w_o         (tile_w),
      .w_valid_o   (tile_w_valid),
      .w_ready_i   (tile_w_ready),
      .r_i         (tile_r),
      .r_valid_i   (tile_r_valid),
      .r_ready_o   (tile_r_ready),
      .b_i         (tile_b),
      .b_valid_i   (tile_b_valid),
      .b_ready_o   (tile_b_ready)
  );

  // Cross write requests
  cld_async_fifo #(
      .T(cld_tile_ax_t),
      .DEPTH(CFG.tile_fifo_depth)
  ) u_aw_cross (
      .wr_clk_i   (clk_tile_i),
      .wr_rst_ni  (tile_rst_n),
      .wr_valid_i (tile_aw_valid),
      .wr_ready_o (tile_aw_ready),
      .wr_data_i  (tile_aw),
      .wr_active_o(tile_side_active[0]),
      .rd_clk_i   (clk_noc_i),
      .rd_rst_ni  (cross_noc_rst_n),
      .rd_valid_o (noc_aw_valid),
      .rd_ready_i (noc_aw_ready),
      .rd_data_o  (noc_aw),
      .rd_active_o(noc_side_active[0])
  );

  // Cross read requests
  cld_async_fifo #(
      .T(cld_tile_ax_t),
      .DEPTH(CFG.tile_fifo_depth)
  ) u_ar_cross (
      .wr_clk_i   (clk_tile_i),
      .wr_rst_ni  (tile_rst_n),
      .wr_valid_i (tile_ar_valid),
      .wr_ready_o (tile_ar_ready),
      .wr_data_i  (tile_ar),
      .wr_active_o(tile_side_active[1]),
      .rd_clk_i   (clk_noc_i),
      .rd_rst_ni  (cross_noc_rst_n),
      .rd_valid_o (noc_ar_valid),
      .rd_ready_i (noc_ar_ready),
      .rd_data_o  (noc_ar),
      .rd_active_o(noc_side_active[1])
  );

  // Cross packed write data
  cld_async_fifo #(
      .T(cld_wpack_t),
      .DEPTH(CFG.tile_fifo_depth)
  ) u_w_cross (
      .wr_clk_i   (clk_tile_i),
      .wr_rst_ni  (tile_rst_n),
      .wr_valid_i (tile_w_valid),
      .wr_ready_o (tile_w_ready),
      .wr_data_i  (tile_w),
      .wr_active_o(tile_side_active[2]),
      .rd_clk_i   (clk_noc_i),
      .rd_rst_ni  (cross_noc_rst_n),
      .rd_valid_o (noc_w_valid),
      .rd_ready_i (noc_w_ready),
      .rd_data_o  (noc_w),
      .rd_active_o(noc_side_active[2])
  );

  // Cross read data
  cld_async_fifo #(
      .T(cld_rpack_t),
      .DEPTH(CFG.tile_fifo_depth)
  ) u_r_cross (
      .wr_clk_i   (clk_noc_i),
      .wr_rst_ni  (cross_noc_rst_n),
      .wr_valid_i (noc_r_valid),
      .wr_ready_o (noc_r_ready),
      .wr_data_i  (noc_r),
      .wr_active_o(noc_side_active[3]),
      .rd_clk_i   (clk_tile_i),
      .rd_rst_ni  (tile_rst_n),
      .rd_valid_o (tile_r_valid),
      .rd_ready_i (tile_r_ready),
      .rd_data_o  (tile_r),
      .rd_active_o(tile_side_active[3])
  );

  // Cross write responses
  cld_async_fifo #(
      .T(cld_tile_b_t),
      .DEPTH(CFG.tile_fifo_depth)
  ) u_b_cross (
      .wr_clk_i   (clk_noc_i),
      .wr_rst_ni  (cross_noc_rst_n),
      .wr_valid_i (noc_b_valid),
      .wr_ready_o (noc_b_ready),
      .wr_data_i  (noc_b),
      .wr_active_o(noc_side_active[4]),
      .rd_clk_i   (clk_tile_i),
      .rd_rst_ni  (tile_rst_n),
      .rd_valid_o (tile_b_valid),
      .rd_ready_i (tile_b_ready),
      .rd_data_o  (tile_b),
      .rd_active_o(tile_side_active[4])
  );

  // Network side
  cld_ni_init_net #(
      .CFG     (CFG),
      .flit_t  (flit_t),
      .credit_t(credit_t)
  ) u_net (
      .clk_i        (clk_noc_i),
      .rst_ni       (rst_noc_ni),
      .node_id_i    (node_id_i),
      .aw_i         (noc_aw),
      .aw_valid_i   (noc_aw_valid),
      .aw_ready_o   (noc_aw_ready),
      .ar_i         (noc_ar),
      .ar_valid_i   (noc_ar_valid),
      .ar_ready_o   (noc_ar_ready),
      .w_i          (noc_w),
      .w_valid_i    (noc_w_valid),
      .w_ready_o    (noc_w_ready),
      .r_o          (noc_r),
      .r_valid_o    (noc_r_valid),
      .r_ready_i    (noc_r_ready),
      .b_o          (noc_b),
      .b_valid_o    (noc_b_valid),
      .b_ready_i    (noc_b_ready),
      .tile_active_i(&noc_side_active),
      .tile_open_o  (tile_open),
      .inj_flit_o   (inj_flit_o),
      .inj_credit_i (inj_credit_i),
      .ej_flit_i    (ej_flit_i),
      .ej_credit_o  (ej_credit_o),
      .dest_valid_i (dest_valid_i),
      .cfg_req_i    (cfg_req_i),
      .cfg_rsp_o    (cfg_rsp_o),
      .idle_o       (idle_o),
      .unroute_o    (unroute_o),
      .irq_o        (irq_o)
  );

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_noc_i) disable iff (!rst_noc_ni)
                   noc_r_valid && noc_r_ready |-> noc_side_active[3])
  else $error("cld_ni_axi_init: read data crossed while the tile side was down");

  assert property (@(posedge clk_noc_i) disable iff (!rst_noc_ni)
                   noc_b_valid && noc_b_ready |-> noc_side_active[4])
  else $error("cld_ni_axi_init: write response crossed while the tile side was down");
`endif

endmodule
