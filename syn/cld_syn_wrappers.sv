// Synthesis wrappers

package cld_syn_pkg;
  import cld_pkg::*;

  // Keep the destination endpoint at the low payload bits, where the router reads it
  localparam int unsigned NarrowPayloadWidth = 64;

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [NarrowPayloadWidth-1:0] payload;
  } cld_narrow_flit_t;
endpackage

// Router with a 64-bit payload for placement runs
module cld_syn_router_narrow
  import cld_pkg::*;
  import cld_syn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cld_node_t node_id_i,
    input logic [NumPorts-1:0] port_present_i,
    input logic [NumPorts-1:0] port_region_i,

    input  cld_narrow_flit_t [NumPorts-1:0] in_flit_i,
    output cld_credit_t      [NumPorts-1:0] in_credit_o,
    output cld_narrow_flit_t [NumPorts-1:0] out_flit_o,
    input  cld_credit_t      [NumPorts-1:0] out_credit_i,

    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic [MaxNodes-1:0] dest_valid_o,
    output logic idle_o,
    output cld_route_err_t route_err_o
);

  cld_router #(
      .CFG     (CldDefaultCfg),
      .flit_t  (cld_narrow_flit_t),
      .credit_t(cld_credit_t)
  ) u_router (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_id_i     (node_id_i),
      .port_present_i(port_present_i),
      .port_region_i (port_region_i),
      .in_flit_i     (in_flit_i),
      .in_credit_o   (in_credit_o),
      .out_flit_o    (out_flit_o),
      .out_credit_i  (out_credit_i),
      .cfg_req_i     (cfg_req_i),
      .cfg_rsp_o     (cfg_rsp_o),
      .dest_valid_o  (dest_valid_o),
      .idle_o        (idle_o),
      .route_err_o   (route_err_o)
  );

endmodule

// Region wrapper of the west region
module cld_syn_region_wrap_west
  import cld_pkg::*;
#(
    localparam int unsigned Region = 1,
    localparam int unsigned NumAps = num_aps(CldDefaultCfg, Region),
    localparam int unsigned NumAxiPorts = CldDefaultCfg.regions[Region].num_ports
) (
    input logic clk_i,
    input logic rst_ni,

    input  cld_flit_t   [NumAps-1:0] ap_flit_i,
    output cld_credit_t [NumAps-1:0] ap_credit_o,
    output cld_flit_t   [NumAps-1:0] ap_flit_o,
    input  cld_credit_t [NumAps-1:0] ap_credit_i,

    output cld_region_req_t [NumAxiPorts-1:0] axi_req_o,
    input  cld_region_rsp_t [NumAxiPorts-1:0] axi_rsp_i,

    output logic [NumAps-1:0] idle_o
);

  cld_region_wrap #(
      .CFG   (CldDefaultCfg),
      .REGION(Region)
  ) u_wrap (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ap_flit_i  (ap_flit_i),
      .ap_credit_o(ap_credit_o),
      .ap_flit_o  (ap_flit_o),
      .ap_credit_i(ap_credit_i),
      .axi_req_o  (axi_req_o),
      .axi_rsp_i  (axi_rsp_i),
      .idle_o     (idle_o)
  );

endmodule

// Region stream wrapper of the west region
module cld_syn_region_wrap_stream_west
  import cld_pkg::*;
#(
    localparam int unsigned Region = 1,
    localparam int unsigned NumAps = num_aps(CldDefaultCfg, Region)
) (
    input logic clk_i,
    input logic rst_ni,

    input  cld_flit_t   [NumAps-1:0] ap_flit_i,
    output cld_credit_t [NumAps-1:0] ap_credit_o,
    output cld_flit_t   [NumAps-1:0] ap_flit_o,
    input  cld_credit_t [NumAps-1:0] ap_credit_i,

    input  cld_ap_axis_t    [NumAps-1:0] ap_tx_i,
    output cld_axis_ready_t [NumAps-1:0] ap_tx_ready_o,
    output cld_ap_axis_t    [NumAps-1:0] ap_rx_o,
    input  cld_axis_ready_t [NumAps-1:0] ap_rx_ready_i,

    input logic [NumAps-1:0][MaxNodes-1:0] dest_valid_i,

    input  cld_cfgbus_req_t              cfg_req_i,
    output cld_cfgbus_rsp_t [NumAps-1:0] cfg_rsp_o,
    output logic            [NumAps-1:0] idle_o,
    output cld_unroute_t    [NumAps-1:0] unroute_o,
    output logic            [NumAps-1:0] irq_o
);

  cld_region_wrap_stream #(
      .CFG   (CldDefaultCfg),
      .REGION(Region)
  ) u_wrap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ap_flit_i    (ap_flit_i),
      .ap_credit_o  (ap_credit_o),
      .ap_flit_o    (ap_flit_o),
      .ap_credit_i  (ap_credit_i),
      .ap_tx_i      (ap_tx_i),
      .ap_tx_ready_o(ap_tx_ready_o),
      .ap_rx_o      (ap_rx_o),
      .ap_rx_ready_i(ap_rx_ready_i),
      .dest_valid_i (dest_valid_i),
      .cfg_req_i    (cfg_req_i),
      .cfg_rsp_o    (cfg_rsp_o),
      .idle_o       (idle_o),
      .unroute_o    (unroute_o),
      .irq_o        (irq_o)
  );

endmodule

// Clock crossings of the initiator
module cld_syn_ni_init_cross
  import cld_pkg::*;
(
    input logic clk_tile_i,
    input logic rst_tile_ni,
    output logic tile_active_o,

    input  cld_tile_ax_t tile_aw_i,
    input  logic         tile_aw_valid_i,
    output logic         tile_aw_ready_o,
    input  cld_tile_ax_t tile_ar_i,
    input  logic         tile_ar_valid_i,
    output logic         tile_ar_ready_o,
    input  cld_wpack_t   tile_w_i,
    input  logic         tile_w_valid_i,
    output logic         tile_w_ready_o,
    output cld_rpack_t   tile_r_o,
    output logic         tile_r_valid_o,
    input  logic         tile_r_ready_i,
    output cld_tile_b_t  tile_b_o,
    output logic         tile_b_valid_o,
    input  logic         tile_b_ready_i,

    input logic clk_noc_i,
    input logic rst_noc_ni,
    input logic tile_open_i,
    output logic noc_active_o,

    output cld_tile_ax_t noc_aw_o,
    output logic         noc_aw_valid_o,
    input  logic         noc_aw_ready_i,
    output cld_tile_ax_t noc_ar_o,
    output logic         noc_ar_valid_o,
    input  logic         noc_ar_ready_i,
    output cld_wpack_t   noc_w_o,
    output logic         noc_w_valid_o,
    input  logic         noc_w_ready_i,
    input  cld_rpack_t   noc_r_i,
    input  logic         noc_r_valid_i,
    output logic         noc_r_ready_o,
    input  cld_tile_b_t  noc_b_i,
    input  logic         noc_b_valid_i,
    output logic         noc_b_ready_o
);

  localparam int unsigned Crossings = 5;
  localparam int unsigned Depth = CldDefaultCfg.tile_fifo_depth;

  logic tile_rst_n;
  logic cross_noc_rst_n;
  logic [Crossings-1:0] tile_side_active;
  logic [Crossings-1:0] noc_side_active;

  // Synchronize the tile reset
  cld_rst_sync u_tile_rst_sync (
      .clk_i (clk_tile_i),
      .rst_ni(rst_tile_ni),
      .rst_no(tile_rst_n)
  );

  // Hold the crossings after a tile reset, as the initiator does
  assign cross_noc_rst_n = rst_noc_ni & tile_open_i;
  assign tile_active_o   = &tile_side_active;
  assign noc_active_o    = &noc_side_active;

  // Cross write requests
  cld_async_fifo #(
      .T    (cld_tile_ax_t),
      .DEPTH(Depth)
  ) u_aw_cross (
      .wr_clk_i   (clk_tile_i),
      .wr_rst_ni  (tile_rst_n),
      .wr_valid_i (tile_aw_valid_i),
      .wr_ready_o (tile_aw_ready_o),
      .wr_data_i  (tile_aw_i),
      .wr_active_o(tile_side_active[0]),
      .rd_clk_i   (clk_noc_i),
      .rd_rst_ni  (cross_noc_rst_n),
      .rd_valid_o (noc_aw_valid_o),
      .rd_ready_i (noc_aw_ready_i),
      .rd_data_o  (noc_aw_o),
      .rd_active_o(noc_side_active[0])
  );

  // Cross read requests
  cld_async_fifo #(
      .T    (cld_tile_ax_t),
      .DEPTH(Depth)
  ) u_ar_cross (
      .wr_clk_i   (clk_tile_i),
      .wr_rst_ni  (tile_rst_n),
      .wr_valid_i (tile_ar_valid_i),
      .wr_ready_o (tile_ar_ready_o),
      .wr_data_i  (tile_ar_i),
      .wr_active_o(tile_side_active[1]),
      .rd_clk_i   (clk_noc_i),
      .rd_rst_ni  (cross_noc_rst_n),
      .rd_valid_o (noc_ar_valid_o),
      .rd_ready_i (noc_ar_ready_i),
      .rd_data_o  (noc_ar_o),
      .rd_active_o(noc_side_active[1])
  );

  // Cross packed write data
  cld_async_fifo #(
      .T    (cld_wpack_t),
      .DEPTH(Depth)
  ) u_w_cross (
      .wr_clk_i   (clk_tile_i),
      .wr_rst_ni  (tile_rst_n),
      .wr_valid_i (tile_w_valid_i),
      .wr_ready_o (tile_w_ready_o),
      .wr_data_i  (tile_w_i),
      .wr_active_o(tile_side_active[2]),
      .rd_clk_i   (clk_noc_i),
      .rd_rst_ni  (cross_noc_rst_n),
      .rd_valid_o (noc_w_valid_o),
      .rd_ready_i (noc_w_ready_i),
      .rd_data_o  (noc_w_o),
      .rd_active_o(noc_side_active[2])
  );

  // Cross read data
  cld_async_fifo #(
      .T    (cld_rpack_t),
      .DEPTH(Depth)
  ) u_r_cross (
      .wr_clk_i   (clk_noc_i),
      .wr_rst_ni  (cross_noc_rst_n),
      .wr_valid_i (noc_r_valid_i),
      .wr_ready_o (noc_r_ready_o),
      .wr_data_i  (noc_r_i),
      .wr_active_o(noc_side_active[3]),
      .rd_clk_i   (clk_tile_i),
      .rd_rst_ni  (tile_rst_n),
      .rd_valid_o (tile_r_valid_o),
      .rd_ready_i (tile_r_ready_i),
      .rd_data_o  (tile_r_o),
      .rd_active_o(tile_side_active[3])
  );

  // Cross write responses
  cld_async_fifo #(
      .T    (cld_tile_b_t),
      .DEPTH(Depth)
  ) u_b_cross (
      .wr_clk_i   (clk_noc_i),
      .wr_rst_ni  (cross_noc_rst_n),
      .wr_valid_i (noc_b_valid_i),
      .wr_ready_o (noc_b_ready_o),
      .wr_data_i  (noc_b_i),
      .wr_active_o(noc_side_active[4]),
      .rd_clk_i   (clk_tile_i),
      .rd_rst_ni  (tile_rst_n),
      .rd_valid_o (tile_b_valid_o),
      .rd_ready_i (tile_b_ready_i),
      .rd_data_o  (tile_b_o),
      .rd_active_o(tile_side_active[4])
  );

endmodule

// Narrow flit of the reduced router
package cld_syn_reduced_pkg;
  import cld_pkg::*;

  // Keep the destination endpoint and one data bit, so the crossbar still carries a payload
  localparam int unsigned ReducedPayloadWidth = 10;

  // Hold four table entries, because the stage-1 path never reads the tables
  localparam int unsigned ReducedTableNodes = 4;

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [ReducedPayloadWidth-1:0] payload;
  } cld_reduced_flit_t;
endpackage

// Router with full control and a reduced payload and table for layout runs
module cld_syn_router_reduced
  import cld_pkg::*;
  import cld_syn_reduced_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cld_node_t node_id_i,
    input logic [NumPorts-1:0] port_present_i,
    input logic [NumPorts-1:0] port_region_i,

    input  cld_reduced_flit_t [NumPorts-1:0] in_flit_i,
    output cld_credit_t       [NumPorts-1:0] in_credit_o,
    output cld_reduced_flit_t [NumPorts-1:0] out_flit_o,
    input  cld_credit_t       [NumPorts-1:0] out_credit_i,

    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic [MaxNodes-1:0] dest_valid_o,
    output logic idle_o,
    output cld_route_err_t route_err_o
);

  cld_router #(
      .CFG        (CldDefaultCfg),
      .flit_t     (cld_reduced_flit_t),
      .credit_t   (cld_credit_t),
      .TABLE_NODES(ReducedTableNodes)
  ) u_router (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_id_i     (node_id_i),
      .port_present_i(port_present_i),
      .port_region_i (port_region_i),
      .in_flit_i     (in_flit_i),
      .in_credit_o   (in_credit_o),
      .out_flit_o    (out_flit_o),
      .out_credit_i  (out_credit_i),
      .cfg_req_i     (cfg_req_i),
      .cfg_rsp_o     (cfg_rsp_o),
      .dest_valid_o  (dest_valid_o),
      .idle_o        (idle_o),
      .route_err_o   (route_err_o)
  );

endmodule
