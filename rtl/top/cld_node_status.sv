// Node stage of the configuration tree

module cld_node_status
  import cld_pkg::*;
#(
    parameter int unsigned NUM_APS = 1
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Access points at this node, tied at each instance
    input logic [NUM_APS-1:0] ap_mask_i,

    // Toward cld_cfg
    input  cld_cfgbus_req_t cfg_req_i,
    output cld_cfg_status_t status_o,

    // Toward the units of this node
    output logic            rst_no,
    output cld_cfgbus_req_t cfg_req_o,

    input cld_cfgbus_rsp_t router_cfg_rsp_i,
    input logic            router_idle_i,
    input cld_route_err_t  router_route_err_i,

    input cld_cfgbus_rsp_t ni_cfg_rsp_i,
    input logic            ni_idle_i,
    input cld_unroute_t    ni_unroute_i,
    input logic            ni_irq_i,

    input cld_cfgbus_rsp_t [NUM_APS-1:0] ap_cfg_rsp_i,
    input logic            [NUM_APS-1:0] ap_idle_i,
    input cld_unroute_t    [NUM_APS-1:0] ap_unroute_i,
    input logic            [NUM_APS-1:0] ap_irq_i
);

  // verilator lint_off SYNCASYNCNET
  logic rst_stage_n;
  // verilator lint_on SYNCASYNCNET
  cld_cfgbus_req_t req_q;
  cld_cfgbus_rsp_t ap_rsp;
  cld_unroute_t ap_report;
  logic ap_multiple;
  cld_cfg_status_t node_status;
  cld_cfg_status_t status_q;

  // Release the reset of the node one cycle after the parent
  cld_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_stage_n)
  );

  assign rst_no = rst_stage_n;

  // Deliver the request to the units
  always_ff @(posedge clk_i or negedge rst_stage_n) begin
    if (!rst_stage_n) begin
      req_q <= CfgBusReqReset;
    end else begin
      req_q <= cfg_req_i;
    end
  end

  assign cfg_req_o = req_q;

  // Combine the access points of this node
  // At most one endpoint answers a node access, so the responses are ORed. Unroutable
  // reports are taken tile first, then access points in index order. Any further report in
  // the same cycle is passed on as a flag, so the log still sets its overflow bit.
  always_comb begin
    ap_rsp = '0;
    ap_report = '0;
    ap_multiple = 1'b0;
    for (int ap = 0; ap < NUM_APS; ap++) begin
      if (ap_mask_i[ap]) begin
        ap_rsp = ap_rsp | ap_cfg_rsp_i[ap];
        if (ap_unroute_i[ap].valid) begin
          ap_multiple = ap_multiple | ap_report.valid;
          if (!ap_report.valid) begin
            ap_report = ap_unroute_i[ap];
          end
        end
      end
    end
  end

  // Add the router and the tile endpoint
  always_comb begin
    node_status.rsp = router_cfg_rsp_i | ni_cfg_rsp_i | ap_rsp;
    node_status.idle = router_idle_i & ni_idle_i & (&(ap_idle_i | ~ap_mask_i));
    node_status.irq = ni_irq_i | (|(ap_irq_i & ap_mask_i));
    node_status.route_err = router_route_err_i;
    node_status.route_err_multiple = 1'b0;
    node_status.unroute = ni_unroute_i.valid ? ni_unroute_i : ap_report;
    node_status.unroute_multiple = ap_multiple | (ni_unroute_i.valid & ap_report.valid);
  end

  // Return the node status
  always_ff @(posedge clk_i or negedge rst_stage_n) begin
    if (!rst_stage_n) begin
      status_q <= '0;
    end else begin
      status_q <= node_status;
    end
  end

  assign status_o = status_q;

`ifndef SYNTHESIS
  // Assertions
  int unsigned answers;
  int unsigned reports;

  always_comb begin
    answers = int'(router_cfg_rsp_i.ack) + int'(ni_cfg_rsp_i.ack);
    reports = int'(ni_unroute_i.valid);
    for (int ap = 0; ap < NUM_APS; ap++) begin
      if (ap_mask_i[ap]) begin
        answers += int'(ap_cfg_rsp_i[ap].ack);
        reports += int'(ap_unroute_i[ap].valid);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_stage_n) answers <= 1)
  else $error("cld_node_status: two units of one node answered an access");

  assert property (@(posedge clk_i) disable iff (!rst_stage_n)
                   node_status.unroute.valid == (reports != 0))
  else $error("cld_node_status: unroutable report lost");

  assert property (@(posedge clk_i) disable iff (!rst_stage_n)
                   node_status.unroute_multiple == (reports > 1))
  else $error("cld_node_status: overflow flag does not match the reports");
`endif

endmodule
