// APB configuration block

module cld_cfg
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type apb_req_t = cld_apb_req_t,
    parameter type apb_rsp_t = cld_apb_rsp_t,
    localparam int unsigned Nodes = num_nodes(CFG)
) (
    input logic clk_i,
    input logic rst_ni,

    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    // Configuration bus
    output cld_cfgbus_req_t cfg_req_o,
    input cld_cfgbus_rsp_t [Nodes-1:0] cfg_rsp_i,

    // Node status and events
    input logic [Nodes-1:0] node_idle_i,
    input cld_route_err_t [Nodes-1:0] route_err_i,
    input cld_unroute_t [Nodes-1:0] unroute_i,
    input logic [Nodes-1:0] node_irq_i,

    output logic irq_o
);

  assign apb_rsp_o = '0;
  assign cfg_req_o = '0;
  assign irq_o = 1'b0;

endmodule
