// Router property checker, bound into cld_router

module cld_router_checker
  import cld_pkg::*;
  import cld_router_check_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Straps and links
    input cld_node_t                node_id_i,
    input logic      [NumPorts-1:0] port_present_i,
    input logic      [NumPorts-1:0] port_region_i,
    input flit_t     [NumPorts-1:0] in_flit_i,
    input credit_t   [NumPorts-1:0] in_credit_o,
    input flit_t     [NumPorts-1:0] out_flit_o,
    input credit_t   [NumPorts-1:0] out_credit_i,

    // Loaded tables
    input cld_table_entry_t [MaxNodes-1:0]              table_q,
    input cld_table_entry_t [ NumDirs-1:0][MaxNodes-1:0] copy_q,

    // Output VC state and allocation
    input logic      [NumPorts-1:0][NumVcs-1:0][CreditWidth-1:0] out_credit,
    input logic      [NumPorts-1:0][NumVcs-1:0]                  out_ready,
    input logic      [NumPorts-1:0][NumVcs-1:0]                  busy_q,
    input logic      [NumPorts-1:0][NumVcs-1:0]                  allocated,
    input logic      [NumPorts-1:0][NumVcs-1:0]                  head_routable,
    input logic      [NumPorts-1:0][NumVcs-1:0]                  vc_req,
    input cld_port_t [NumPorts-1:0][NumVcs-1:0]                  vc_req_port,
    input cld_vc_t   [NumPorts-1:0][NumVcs-1:0]                  vc_req_vc,
    input logic      [NumPorts-1:0][NumVcs-1:0]                  vc_gnt
);

  localparam logic [CreditWidth-1:0] FullCredit = CreditWidth'(VcDepth);
  localparam int unsigned LevelWidth = CreditWidth + 1;

  logic       [NumPorts-1:0]                              ejection;
  logic       [ NumDirs-1:0]                              router_link;
  cld_node_t  [ NumDirs-1:0]                              neighbour_id;
  logic       [NumPorts-1:0][NumVcs-1:0][ LevelWidth-1:0] owed;
  logic       [NumPorts-1:0][NumVcs-1:0][ LevelWidth-1:0] down_level;
  logic       [NumPorts-1:0][NumVcs-1:0]                  down_open;
  // verilator lint_off UNUSEDSIGNAL
  logic       [NumPorts-1:0][NumVcs-1:0]                  up_open;
  // verilator lint_on UNUSEDSIGNAL

  logic       [NumPorts-1:0][NumVcs-1:0]                  credit_spare;
  logic       [NumPorts-1:0][NumVcs-1:0]                  credit_high;
  logic       [NumPorts-1:0][NumVcs-1:0]                  overflow;
  logic       [NumPorts-1:0][NumVcs-1:0]                  interleave;
  logic       [NumPorts-1:0][NumVcs-1:0]                  grant_held;
  logic       [NumPorts-1:0][NumVcs-1:0]                  slow_grant;
  logic       [NumPorts-1:0]                              wrong_port;
  logic       [NumPorts-1:0]                              wrong_route;

  assign ejection = {1'b1, port_region_i[NumDirs-1:0]};
  assign router_link = port_present_i[NumDirs-1:0] & ~port_region_i[NumDirs-1:0];
  assign neighbour_id[PortNorth] = node_id_i + cld_node_t'(CFG.mesh_x);
  assign neighbour_id[PortEast] = node_id_i + cld_node_t'(1);
  assign neighbour_id[PortSouth] = node_id_i - cld_node_t'(CFG.mesh_x);
  assign neighbour_id[PortWest] = node_id_i - cld_node_t'(1);

  // Count owed credits upstream and buffered flits downstream
  cld_vc_level #(
      .flit_t  (flit_t),
      .credit_t(credit_t)
  ) u_up_level (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .present_i(port_present_i),
      .flit_i   (in_flit_i),
      .credit_i (in_credit_o),
      .level_o  (owed),
      .open_o   (up_open)
  );

  cld_vc_level #(
      .flit_t  (flit_t),
      .credit_t(credit_t)
  ) u_down_level (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .present_i('1),
      .flit_i   (out_flit_o),
      .credit_i (out_credit_i),
      .level_o  (down_level),
      .open_o   (down_open)
  );

  // Count the cycles an escape or express head is refused a ready output VC
  cld_grant_wait u_grant_wait (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_routable_i(head_routable),
      .vc_req_i       (vc_req),
      .vc_req_port_i  (vc_req_port),
      .vc_req_vc_i    (vc_req_vc),
      .out_ready_i    (out_ready),
      .vc_gnt_i       (vc_gnt),
      .slow_grant_o   (slow_grant)
  );

  // Evaluate the credit, grant and progress checks
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic arrive;
        arrive = out_flit_o[p].valid && out_flit_o[p].vc == cld_vc_t'(v);
        credit_spare[p][v] = in_credit_o[p].valid && in_credit_o[p].vc == cld_vc_t'(v) &&
            owed[p][v] == '0;
        credit_high[p][v] = out_credit[p][v] > FullCredit;
        overflow[p][v] = arrive && down_level[p][v] >= LevelWidth'(VcDepth);
        interleave[p][v] = arrive && (out_flit_o[p].head == down_open[p][v]);
        grant_held[p][v] = allocated[p][v] && busy_q[p][v];
      end
    end
  end

  // Check heads against the loaded tables
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      cld_endpoint_t dst;
      cld_vc_t       w;
      logic          rsp;
      logic          adaptive;
      logic          at_dest;
      logic          permitted;
      logic          escape_ok;
      cld_route_t    here;
      cld_route_t    next;

      dst = cld_endpoint_t'(out_flit_o[o].payload[EndpointWidth-1:0]);
      w = out_flit_o[o].vc;
      rsp = w >= VcRspEscape;
      adaptive = (w == VcReqAdaptive || w == VcRspAdaptive);
      at_dest = dst.node == node_id_i;
      here = route_at(table_q[dst.node], dst, node_id_i, rsp);

      // A forwarded head had a usable entry
      escape_ok = forwards(here, at_dest, port_present_i, ejection, router_link);

      // An escape or express head leaves by the escape port, an adaptive one by a permitted port
      permitted = port_permitted(here, o, adaptive, at_dest);
      wrong_port[o] = out_flit_o[o].valid && out_flit_o[o].head && (!escape_ok || !permitted);

      // A head to a router carries the next router's entry, one to a sink no route
      next = '0;
      if (o < NumDirs && router_link[o%NumDirs]) begin
        next = route_at(copy_q[o%NumDirs][dst.node], dst, neighbour_id[o%NumDirs], rsp);
      end
      wrong_route[o] = out_flit_o[o].valid && out_flit_o[o].head &&
          (next.unroutable ? !out_flit_o[o].route.unroutable : !same_route(out_flit_o[o].route, next));
    end
  end

  // Properties
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_spare == '0)
  else $error("cld_router_checker: credit returned upstream that was not owed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_high == '0)
  else $error("cld_router_checker: credit count above buffer depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow == '0)
  else $error("cld_router_checker: flit sent to a full downstream VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) interleave == '0)
  else $error("cld_router_checker: packets interleaved on an output VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_held == '0)
  else $error("cld_router_checker: output VC granted while held");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wrong_port == '0)
  else $error("cld_router_checker: head left by a port its loaded entry does not name");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wrong_route == '0)
  else $error("cld_router_checker: head carries a route other than the next router's entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) slow_grant == '0)
  else $error("cld_router_checker: head refused a ready output VC past the arbitration bound");

endmodule
