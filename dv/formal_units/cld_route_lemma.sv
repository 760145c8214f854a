// Route unit lemmas

module cld_route_lemma
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = cld_pkg::CldDefaultCfg,
    parameter type flit_t = cld_pkg::cld_flit_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the unit
    input cld_node_t                                            node_id_i,
    input logic       [NumPorts-1:0]                            port_present_i,
    input logic       [NumPorts-1:0]                            port_region_i,
    input flit_t      [NumPorts-1:0]                            in_flit_i,
    input cld_route_t [NumPorts-1:0]                            in_route_i,
    input cld_endpoint_t [NumPorts-1:0]                         next_dst_i,
    input cld_port_t  [NumPorts-1:0]                            next_port_i,
    input logic       [NumPorts-1:0]                            next_rsp_i,
    input cld_due_t   [NumPorts-1:0]                            next_due_i,
    input cld_route_t [NumPorts-1:0]                            next_route_i,
    input logic       [NumPorts-1:0][NumVcs-1:0]                head_i,
    input cld_route_t [NumPorts-1:0][NumVcs-1:0]                head_route_i,
    input logic       [NumPorts-1:0][NumVcs-1:0][CreditWidth-1:0] out_credit_i,
    input logic       [NumPorts-1:0][NumVcs-1:0]                req_valid_i,
    input cld_port_t  [NumPorts-1:0][NumVcs-1:0]                req_port_i,
    input cld_vc_t    [NumPorts-1:0][NumVcs-1:0]                req_vc_i,

    // Unit state
    input cld_table_entry_t [MaxNodes-1:0]                            table_view_i,
    input cld_table_entry_t [ NumDirs-1:0][MaxNodes-1:0]              copy_view_i,
    input logic             [ NumVcs-1:0][NumPorts-1:0][NumPorts-1:0] view_sel_beats_i,
    input logic             [ NumVcs-1:0][NumPorts-1:0][NumPorts-1:0] view_sel_beats_high_i,

    // First cycle after reset over
    output logic ranked_o,

    // Environment that the lemmas were proved in
    output logic env_bad_o,

    // Lemmas
    output logic [NumPorts-1:0]             in_route_bad_o,
    output logic [NumPorts-1:0]             next_route_bad_o,
    output logic [NumPorts-1:0][NumVcs-1:0] request_bad_o,
    output logic                            rank_bad_o
);

  logic          [NumPorts-1:0] ejection;
  cld_node_t     [ NumDirs-1:0] neighbour_id;
  cld_endpoint_t [NumPorts-1:0] in_dst;
  cld_vc_t       [NumPorts-1:0] in_vc;
  logic                         ranked_q;

  assign ranked_o = ranked_q;

  // Read the destination and class of each arriving flit
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      in_dst[p] = cld_endpoint_t'(in_flit_i[p].payload[EndpointWidth-1:0]);
      in_vc[p]  = in_flit_i[p].vc;
    end
  end

  // Check the environment of the proof
  // No head waits in the first cycle after reset, when every input VC is still empty.
  assign env_bad_o = !ranked_q && head_i != '0;

  // Name the neighbours and the ejection ports from the straps
  assign ejection = {1'b1, port_region_i[NumDirs-1:0]};
  assign neighbour_id[PortNorth] = node_id_i + cld_node_t'(CFG.mesh_x);
  assign neighbour_id[PortEast] = node_id_i + 1'b1;
  assign neighbour_id[PortSouth] = node_id_i - cld_node_t'(CFG.mesh_x);
  assign neighbour_id[PortWest] = node_id_i - 1'b1;

  // Give the route that an entry names for a destination, as the router specification reads it
  function automatic cld_route_t entry_route(cld_table_entry_t entry, cld_endpoint_t dst,
                                             cld_node_t here, logic rsp);
    cld_route_t route;
    route = '0;
    if (dst.node == here) begin
      route.escape = dst.port;
    end else begin
      route.unroutable = rsp ? !entry.rsp_valid : !entry.req_valid;
      route.adaptive   = entry.adaptive;
      route.escape     = rsp ? entry.rsp_escape : entry.req_escape;
    end
    return route;
  endfunction

  // Check the three route fields that forwarding reads
  function automatic logic route_differs(cld_route_t actual, cld_route_t wanted);
    return actual.unroutable != wanted.unroutable || actual.adaptive != wanted.adaptive ||
        actual.escape != wanted.escape;
  endfunction

  // Check arriving routes against the own table and the ports of this position
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      cld_route_t wanted;
      logic       at_dest;
      logic       escape_bad;
      at_dest = in_dst[p].node == node_id_i;
      if (p == int'(PortLocal) || port_region_i[p]) begin
        wanted = entry_route(table_view_i[in_dst[p].node], in_dst[p], node_id_i,
                             in_vc[p] >= VcRspEscape);
      end else begin
        wanted = in_flit_i[p].route;
      end

      // An entry is unroutable when it is invalid, or names a port that is absent, faces the
      // wrong kind of receiver, or faces a region in its adaptive mask
      escape_bad = int'(wanted.escape) >= NumPorts || !port_present_i[wanted.escape] ||
          (at_dest ? !ejection[wanted.escape] : ejection[wanted.escape]);
      wanted.unroutable |= escape_bad ||
          (wanted.adaptive & (~port_present_i[NumDirs-1:0] | port_region_i[NumDirs-1:0])) != '0;
      in_route_bad_o[p] = route_differs(in_route_i[p], wanted);
    end
  end

  // Check the lookahead against the copy of the next router's table
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      cld_route_t wanted;
      wanted = '0;
      if (next_port_i[p] < cld_port_t'(NumDirs) && !ejection[next_port_i[p]]) begin
        wanted = entry_route(copy_view_i[next_port_i[p][1:0]][next_dst_i[p].node], next_dst_i[p],
                             neighbour_id[next_port_i[p][1:0]], next_rsp_i[p]);
        wanted.due = next_due_i[p] + cld_due_t'(3);
      end
      next_route_bad_o[p] = route_differs(next_route_i[p], wanted) ||
          next_route_i[p].due != wanted.due;
    end
  end

  // Check that the registered port ranking is the one of last cycle's credit counts
  logic [NumPorts-1:0][NumVcs-1:0][CreditWidth-1:0] credit_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranked_q      <= 1'b0;
      credit_last_q <= '0;
    end else begin
      ranked_q      <= 1'b1;
      credit_last_q <= out_credit_i;
    end
  end

  always_comb begin
    rank_bad_o = 1'b0;
    for (int w = 0; w < NumVcs; w++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int other = 0; other < NumPorts; other++) begin
          logic more;
          logic fewer;
          more  = credit_last_q[o][w] > credit_last_q[other][w];
          fewer = credit_last_q[o][w] < credit_last_q[other][w];
          rank_bad_o |= ranked_q && other != o &&
              (view_sel_beats_i[w][o][other] != (o < other ? !fewer : more) ||
               view_sel_beats_high_i[w][o][other] != (o < other ? more : !fewer));
        end
      end
    end
  end

  // Check every request against the route of its head
  // Escape and express heads ask for their own VC on the escape port. Adaptive heads ask for
  // the adaptive VC on a port of the mask, or at the destination with an empty mask on the
  // ejection port, or else for the escape VC on the escape port.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        cld_route_t          route;
        cld_vc_t             escape_vc;
        logic [NumPorts-1:0] candidate;
        route = head_route_i[p][v];
        escape_vc = (v >= int'(VcRspEscape)) ? VcRspEscape : VcReqEscape;
        candidate = {1'b0, route.adaptive};
        if (route.adaptive == '0 && int'(route.escape) < NumPorts && ejection[route.escape]) begin
          candidate[route.escape] = 1'b1;
        end
        request_bad_o[p][v] = req_valid_i[p][v] && !(head_i[p][v] && ranked_q);
        if (cld_vc_t'(v) != escape_vc + 1'b1) begin
          request_bad_o[p][v] |= req_valid_i[p][v] != (head_i[p][v] && ranked_q) ||
              (req_valid_i[p][v] &&
               (req_vc_i[p][v] != cld_vc_t'(v) || req_port_i[p][v] != route.escape));
        end else if (req_valid_i[p][v]) begin
          request_bad_o[p][v] |= req_vc_i[p][v] == cld_vc_t'(v) ?
              (int'(req_port_i[p][v]) >= NumPorts || !candidate[req_port_i[p][v]]) :
              (req_vc_i[p][v] != escape_vc || req_port_i[p][v] != route.escape);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Same lemmas for simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_route_bad_o == '0)
  else $error("cld_route_lemma: arriving route differs from the own table or is not marked");

  assert property (@(posedge clk_i) disable iff (!rst_ni) next_route_bad_o == '0)
  else $error("cld_route_lemma: lookahead route differs from the next router's entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) request_bad_o == '0)
  else $error("cld_route_lemma: request outside the ports the head's route permits");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !rank_bad_o)
  else $error("cld_route_lemma: port ranking differs from last cycle's credit counts");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !env_bad_o)
  else $error("cld_route_lemma: unit used outside the environment of its proof");
`endif

endmodule
