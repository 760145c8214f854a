// Node status combining

module cld_node_status
  import cld_pkg::*;
#(
    parameter int unsigned NUM_APS = 1
) (
    // Access points at this node, tied at each instance
    input logic [NUM_APS-1:0] ap_mask_i,

    input cld_cfgbus_rsp_t router_cfg_rsp_i,
    input logic            router_idle_i,

    input cld_cfgbus_rsp_t ni_cfg_rsp_i,
    input logic            ni_idle_i,
    input cld_unroute_t    ni_unroute_i,
    input logic            ni_irq_i,

    input cld_cfgbus_rsp_t [NUM_APS-1:0] ap_cfg_rsp_i,
    input logic            [NUM_APS-1:0] ap_idle_i,
    input cld_unroute_t    [NUM_APS-1:0] ap_unroute_i,
    input logic            [NUM_APS-1:0] ap_irq_i,

    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic            idle_o,
    output cld_unroute_t    unroute_o,
    output logic            unroute_multiple_o,
    output logic            irq_o
);

  cld_cfgbus_rsp_t ap_rsp;
  cld_unroute_t    ap_report;
  logic            ap_multiple;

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
  assign cfg_rsp_o = router_cfg_rsp_i | ni_cfg_rsp_i | ap_rsp;
  assign idle_o = router_idle_i & ni_idle_i & (&(ap_idle_i | ~ap_mask_i));
  assign unroute_o = ni_unroute_i.valid ? ni_unroute_i : ap_report;
  assign unroute_multiple_o = ap_multiple | (ni_unroute_i.valid & ap_report.valid);
  assign irq_o = ni_irq_i | (|(ap_irq_i & ap_mask_i));

endmodule
