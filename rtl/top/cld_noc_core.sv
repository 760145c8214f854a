// Mesh and configuration core

module cld_noc_core
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type apb_req_t = cld_apb_req_t,
    parameter type apb_rsp_t = cld_apb_rsp_t,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned Nodes = num_nodes(CFG),
    localparam int unsigned NumAps = num_aps_total(CFG)
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Tile endpoints, by node id
    input  flit_t           [Nodes-1:0]               local_in_flit_i,
    output credit_t         [Nodes-1:0]               local_in_credit_o,
    output flit_t           [Nodes-1:0]               local_out_flit_o,
    input  credit_t         [Nodes-1:0]               local_out_credit_i,
    output logic            [Nodes-1:0][MaxNodes-1:0] dest_valid_o,
    input  cld_cfgbus_rsp_t [Nodes-1:0]               ni_cfg_rsp_i,
    input  logic            [Nodes-1:0]               ni_idle_i,
    input  cld_unroute_t    [Nodes-1:0]               ni_unroute_i,
    input  logic            [Nodes-1:0]               ni_irq_i,

    // Access points, region 0 first
    input  flit_t           [NumAps-1:0]               ap_in_flit_i,
    output credit_t         [NumAps-1:0]               ap_in_credit_o,
    output flit_t           [NumAps-1:0]               ap_out_flit_o,
    input  credit_t         [NumAps-1:0]               ap_out_credit_i,
    output logic            [NumAps-1:0][MaxNodes-1:0] ap_dest_valid_o,
    input  cld_cfgbus_rsp_t [NumAps-1:0]               ap_cfg_rsp_i,
    input  logic            [NumAps-1:0]               ap_idle_i,
    input  cld_unroute_t    [NumAps-1:0]               ap_unroute_i,
    input  logic            [NumAps-1:0]               ap_irq_i,

    // Configuration
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic irq_o,

    // Reset and configuration request of the units of each node, by node id
    output logic            [Nodes-1:0] node_rst_no,
    output cld_cfgbus_req_t [Nodes-1:0] node_cfg_req_o
);

  localparam flit_t FlitZero = '0;

  // Check parameters
  if ($bits(FlitZero.payload) != CFG.flit_width) begin : gen_flit_check
    $fatal(1, "cld_noc_core: flit_t payload width differs from CFG.flit_width");
  end

  cld_cfgbus_req_t cfg_req;
  cld_cfg_status_t root_status;
  // verilator lint_off SYNCASYNCNET
  logic [Nodes-1:0] tree_rst_n;
  logic [Nodes-1:0] node_rst_n;
  // verilator lint_on SYNCASYNCNET
  cld_cfgbus_req_t [Nodes-1:0] tree_req;
  cld_cfgbus_req_t [Nodes-1:0] node_req;
  cld_cfg_status_t [Nodes-1:0] node_status;
  cld_cfgbus_rsp_t [Nodes-1:0] router_cfg_rsp;
  logic [Nodes-1:0] router_idle;
  cld_route_err_t [Nodes-1:0] route_err;

  cld_mesh #(
      .CFG(CFG),
      .flit_t(flit_t),
      .credit_t(credit_t)
  ) u_mesh (
      .clk_i(clk_i),
      .node_rst_ni(node_rst_n),
      .local_in_flit_i(local_in_flit_i),
      .local_in_credit_o(local_in_credit_o),
      .local_out_flit_o(local_out_flit_o),
      .local_out_credit_i(local_out_credit_i),
      .ap_in_flit_i(ap_in_flit_i),
      .ap_in_credit_o(ap_in_credit_o),
      .ap_out_flit_o(ap_out_flit_o),
      .ap_out_credit_i(ap_out_credit_i),
      .node_cfg_req_i(node_req),
      .cfg_rsp_o(router_cfg_rsp),
      .dest_valid_o(dest_valid_o),
      .idle_o(router_idle),
      .route_err_o(route_err)
  );

  // Pass each access point its router's valid bits
  for (genvar region = 0; region < CFG.num_regions; region++) begin : g_region
    localparam int unsigned ApBase = ap_base(CFG, region);

    for (genvar ap = 0; ap < num_aps(CFG, region); ap++) begin : g_ap
      assign ap_dest_valid_o[ApBase+ap] = dest_valid_o[ap_node(CFG, region, ap)];
    end
  end

  // Node stages of the configuration tree, one per node position
  for (genvar node = 0; node < Nodes; node++) begin : g_node
    localparam logic [MaxTotalAps-1:0] ApMask = aps_at_node(CFG, node);

    cld_node_status #(
        .NUM_APS(NumAps)
    ) u_status (
        .clk_i             (clk_i),
        .rst_ni            (tree_rst_n[node]),
        .ap_mask_i         (ApMask[NumAps-1:0]),
        .cfg_req_i         (tree_req[node]),
        .status_o          (node_status[node]),
        .rst_no            (node_rst_n[node]),
        .cfg_req_o         (node_req[node]),
        .router_cfg_rsp_i  (router_cfg_rsp[node]),
        .router_idle_i     (router_idle[node]),
        .router_route_err_i(route_err[node]),
        .ni_cfg_rsp_i      (ni_cfg_rsp_i[node]),
        .ni_idle_i         (ni_idle_i[node]),
        .ni_unroute_i      (ni_unroute_i[node]),
        .ni_irq_i          (ni_irq_i[node]),
        .ap_cfg_rsp_i      (ap_cfg_rsp_i),
        .ap_idle_i         (ap_idle_i),
        .ap_unroute_i      (ap_unroute_i),
        .ap_irq_i          (ap_irq_i)
    );
  end

  assign node_rst_no = node_rst_n;
  assign node_cfg_req_o = node_req;

  // Configuration tree above the node stages
  cld_cfg_tree #(
      .CFG(CFG)
  ) u_tree (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_req_i     (cfg_req),
      .status_o      (root_status),
      .node_rst_no   (tree_rst_n),
      .node_cfg_req_o(tree_req),
      .node_status_i (node_status)
  );

  // Configuration block
  cld_cfg #(
      .CFG(CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_cfg (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .cfg_req_o(cfg_req),
      .status_i(root_status),
      .irq_o(irq_o)
  );

endmodule
