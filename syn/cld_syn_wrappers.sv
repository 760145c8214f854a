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
