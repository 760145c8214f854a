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
