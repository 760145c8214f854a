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
    output cld_cfgbus_req_t cfg_req_o,
    output logic irq_o
);

  localparam flit_t FlitZero = '0;

  // Check parameters
  if ($bits(FlitZero.payload) != CFG.flit_width) begin : gen_flit_check
    $fatal(1, "cld_noc_core: flit_t payload width differs from CFG.flit_width");
  end

  cld_cfgbus_req_t cfg_req;
  cld_cfgbus_rsp_t [Nodes-1:0] router_cfg_rsp;
  cld_cfgbus_rsp_t [Nodes-1:0] node_cfg_rsp;
  logic [Nodes-1:0] router_idle;
  logic [Nodes-1:0] node_idle;
  cld_route_err_t [Nodes-1:0] route_err;
  cld_unroute_t [Nodes-1:0] node_unroute;
  logic [Nodes-1:0] node_unroute_multiple;
  logic [Nodes-1:0] node_irq;

  cld_mesh #(
      .CFG(CFG),
      .flit_t(flit_t),
      .credit_t(credit_t)
  ) u_mesh (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .local_in_flit_i(local_in_flit_i),
      .local_in_credit_o(local_in_credit_o),
      .local_out_flit_o(local_out_flit_o),
      .local_out_credit_i(local_out_credit_i),
      .ap_in_flit_i(ap_in_flit_i),
      .ap_in_credit_o(ap_in_credit_o),
      .ap_out_flit_o(ap_out_flit_o),
      .ap_out_credit_i(ap_out_credit_i),
      .cfg_req_i(cfg_req),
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

  // Combine the endpoints of each node
  for (genvar node = 0; node < Nodes; node++) begin : g_node
    localparam logic [MaxTotalAps-1:0] ApMask = aps_at_node(CFG, node);

    cld_node_status #(
        .NUM_APS(NumAps)
    ) u_status (
        .ap_mask_i         (ApMask[NumAps-1:0]),
        .router_cfg_rsp_i  (router_cfg_rsp[node]),
        .router_idle_i     (router_idle[node]),
        .ni_cfg_rsp_i      (ni_cfg_rsp_i[node]),
        .ni_idle_i         (ni_idle_i[node]),
        .ni_unroute_i      (ni_unroute_i[node]),
        .ni_irq_i          (ni_irq_i[node]),
        .ap_cfg_rsp_i      (ap_cfg_rsp_i),
        .ap_idle_i         (ap_idle_i),
        .ap_unroute_i      (ap_unroute_i),
        .ap_irq_i          (ap_irq_i),
        .cfg_rsp_o         (node_cfg_rsp[node]),
        .idle_o            (node_idle[node]),
        .unroute_o         (node_unroute[node]),
        .unroute_multiple_o(node_unroute_multiple[node]),
        .irq_o             (node_irq[node])
    );
  end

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
      .cfg_rsp_i(node_cfg_rsp),
      .node_idle_i(node_idle),
      .route_err_i(route_err),
      .unroute_i(node_unroute),
      .unroute_multiple_i(node_unroute_multiple),
      .node_irq_i(node_irq),
      .irq_o(irq_o)
  );

  assign cfg_req_o = cfg_req;

`ifndef SYNTHESIS
  // Assertions
  for (genvar node = 0; node < Nodes; node++) begin : g_node_checks
    localparam logic [MaxTotalAps-1:0] ApMask = aps_at_node(CFG, node);

    int unsigned answers;
    int unsigned reports;

    always_comb begin
      answers = int'(router_cfg_rsp[node].ack) + int'(ni_cfg_rsp_i[node].ack);
      reports = int'(ni_unroute_i[node].valid);
      for (int ap = 0; ap < NumAps; ap++) begin
        if (ApMask[ap]) begin
          answers += int'(ap_cfg_rsp_i[ap].ack);
          reports += int'(ap_unroute_i[ap].valid);
        end
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) answers <= 1)
    else $error("cld_noc_core: two units of one node answered an access");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     node_unroute[node].valid == (reports != 0))
    else $error("cld_noc_core: unroutable report lost");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     node_unroute_multiple[node] == (reports > 1))
    else $error("cld_noc_core: overflow flag does not match the reports");
  end
`endif

endmodule
