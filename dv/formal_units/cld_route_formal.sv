// Route unit proof harness

module cld_route_formal
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = cld_pkg::CldDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Position straps and the watched table entry, held constant
    input cld_node_t                node_id_i,
    input logic      [NumPorts-1:0] port_present_i,
    input logic      [NumPorts-1:0] port_region_i,
    input cld_node_t                watch_node_i,
    input logic      [         2:0] watch_table_i,

    // Free configuration accesses
    input cld_cfgbus_req_t cfg_req_i,

    // Free arriving flits
    input cld_vc_t       [NumPorts-1:0] in_vc_i,
    input cld_route_t    [NumPorts-1:0] in_route_i,
    input cld_endpoint_t [NumPorts-1:0] in_dst_i,

    // Free lookahead requests
    input cld_endpoint_t [NumPorts-1:0] next_dst_i,
    input cld_port_t     [NumPorts-1:0] next_port_i,
    input logic          [NumPorts-1:0] next_rsp_i,
    input cld_due_t      [NumPorts-1:0] next_due_i,

    // Free waiting heads and output state
    input logic       [NumPorts-1:0][NumVcs-1:0]                    head_i,
    input cld_route_t [NumPorts-1:0][NumVcs-1:0]                    head_route_i,
    input logic       [NumPorts-1:0][NumVcs-1:0][PatienceWidth-1:0] wait_count_i,
    input logic       [NumPorts-1:0][NumVcs-1:0]                    out_ready_i,
    input logic       [NumPorts-1:0][NumVcs-1:0][  CreditWidth-1:0] out_credit_i
);

  localparam logic [CfgOffsetWidth-1:0] TableLimit = 12'h100;

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [EndpointWidth-1:0] payload;
  } narrow_flit_t;

  narrow_flit_t     [NumPorts-1:0]                    in_flit;
  cld_cfgbus_rsp_t                                    cfg_rsp;
  logic             [MaxNodes-1:0]                    dest_valid;
  cld_route_t       [NumPorts-1:0]                    in_route;
  cld_route_t       [NumPorts-1:0]                    next_route;
  logic             [NumPorts-1:0][NumVcs-1:0]        req_valid;
  cld_port_t        [NumPorts-1:0][NumVcs-1:0]        req_port;
  cld_vc_t          [NumPorts-1:0][NumVcs-1:0]        req_vc;
  cld_urgency_t     [NumPorts-1:0][NumVcs-1:0]        urgency;
  logic             [NumPorts-1:0]                    ejection;
  cld_node_t        [ NumDirs-1:0]                    neighbour_id;

  // First cycle after reset over
  logic                                               ranked_q;

  // Watched entry as the configuration bus last wrote it
  cld_table_entry_t                                   watch_q;

  // Tables read where the unit keeps them
  cld_table_entry_t [MaxNodes-1:0]                    table_view;
  cld_table_entry_t [ NumDirs-1:0][MaxNodes-1:0]      copy_view;

  // Checks
  logic             [NumPorts-1:0]                    in_route_bad;
  logic             [NumPorts-1:0]                    next_route_bad;
  logic             [NumPorts-1:0][NumVcs-1:0]        request_bad;
  logic                                               table_bad;

  assign table_view = u_route.table_q;
  assign copy_view  = u_route.copy_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      in_flit[p]         = '0;
      in_flit[p].valid   = 1'b1;
      in_flit[p].vc      = in_vc_i[p];
      in_flit[p].head    = 1'b1;
      in_flit[p].route   = in_route_i[p];
      in_flit[p].payload = in_dst_i[p];
    end
  end

  cld_route #(
      .CFG(CFG),
      .flit_t(narrow_flit_t)
  ) u_route (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(node_id_i),
      .port_present_i(port_present_i),
      .port_region_i(port_region_i),
      .cfg_req_i(cfg_req_i),
      .cfg_rsp_o(cfg_rsp),
      .dest_valid_o(dest_valid),
      .in_flit_i(in_flit),
      .in_route_o(in_route),
      .next_dst_i(next_dst_i),
      .next_port_i(next_port_i),
      .next_rsp_i(next_rsp_i),
      .next_due_i(next_due_i),
      .next_route_o(next_route),
      .head_i(head_i & {(NumPorts * NumVcs) {ranked_q}}),
      .head_route_i(head_route_i),
      .wait_count_i(wait_count_i),
      .out_ready_i(out_ready_i),
      .out_credit_i(out_credit_i),
      .req_valid_o(req_valid),
      .req_port_o(req_port),
      .req_vc_o(req_vc),
      .urgency_o(urgency)
  );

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
      at_dest = in_dst_i[p].node == node_id_i;
      if (p == int'(PortLocal) || port_region_i[p]) begin
        wanted = entry_route(table_view[in_dst_i[p].node], in_dst_i[p], node_id_i,
                             in_vc_i[p] >= VcRspEscape);
      end else begin
        wanted = in_route_i[p];
      end

      // An entry is unroutable when it is invalid, or names a port that is absent, faces the
      // wrong kind of receiver, or faces a region in its adaptive mask
      escape_bad = int'(wanted.escape) >= NumPorts || !port_present_i[wanted.escape] ||
          (at_dest ? !ejection[wanted.escape] : ejection[wanted.escape]);
      wanted.unroutable |= escape_bad ||
          (wanted.adaptive & (~port_present_i[NumDirs-1:0] | port_region_i[NumDirs-1:0])) != '0;
      in_route_bad[p] = route_differs(in_route[p], wanted);
    end
  end

  // Check the lookahead against the copy of the next router's table
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      cld_route_t wanted;
      wanted = '0;
      if (next_port_i[p] < cld_port_t'(NumDirs) && !ejection[next_port_i[p]]) begin
        wanted = entry_route(copy_view[next_port_i[p][1:0]][next_dst_i[p].node], next_dst_i[p],
                             neighbour_id[next_port_i[p][1:0]], next_rsp_i[p]);
        wanted.due = next_due_i[p] + cld_due_t'(3);
      end
      next_route_bad[p] = route_differs(next_route[p], wanted) || next_route[p].due != wanted.due;
    end
  end

  // Keep no head waiting in the first cycle after reset, when every input VC is still empty,
  // and check that the registered port ranking is the one of last cycle's credit counts
  logic [NumPorts-1:0][NumVcs-1:0][CreditWidth-1:0] credit_last_q;
  logic                                             rank_bad;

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
    rank_bad = 1'b0;
    for (int w = 0; w < NumVcs; w++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int other = 0; other < NumPorts; other++) begin
          logic more;
          logic fewer;
          more  = credit_last_q[o][w] > credit_last_q[other][w];
          fewer = credit_last_q[o][w] < credit_last_q[other][w];
          rank_bad |= ranked_q && other != o &&
              (u_route.sel_beats_q[w][o][other] != (o < other ? !fewer : more) ||
               u_route.sel_beats_high_q[w][o][other] != (o < other ? more : !fewer));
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
        request_bad[p][v] = req_valid[p][v] && !(head_i[p][v] && ranked_q);
        if (cld_vc_t'(v) != escape_vc + 1'b1) begin
          request_bad[p][v] |= req_valid[p][v] != (head_i[p][v] && ranked_q) ||
              (req_valid[p][v] && (req_vc[p][v] != cld_vc_t'(v) || req_port[p][v] != route.escape));
        end else if (req_valid[p][v]) begin
          request_bad[p][v] |= req_vc[p][v] == cld_vc_t'(v) ?
              (int'(req_port[p][v]) >= NumPorts || !candidate[req_port[p][v]]) :
              (req_vc[p][v] != escape_vc || req_port[p][v] != route.escape);
        end
      end
    end
  end

  // Follow the watched entry through configuration writes
  // Table 0 is the own table and tables 1 to 4 are the copies of the north, east, south and
  // west neighbours.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= '0;
    end else if (cfg_req_i.valid && cfg_req_i.write && cfg_req_i.offset < TableLimit &&
                 cfg_req_i.offset[2+:NodeWidth] == watch_node_i) begin
      if (watch_table_i == 3'd0 && cfg_req_i.node == node_id_i) begin
        watch_q <= cld_table_entry_t'(cfg_req_i.wdata[TableEntryWidth-1:0]);
      end
      for (int d = 0; d < NumDirs; d++) begin
        if (watch_table_i == 3'(d + 1) && port_present_i[d] && !port_region_i[d] &&
            cfg_req_i.node == neighbour_id[d]) begin
          watch_q <= cld_table_entry_t'(cfg_req_i.wdata[TableEntryWidth-1:0]);
        end
      end
    end
  end

  always_comb begin
    table_bad = 1'b0;
    if (watch_table_i == 3'd0) begin
      table_bad = table_view[watch_node_i] != watch_q ||
          dest_valid[watch_node_i] != watch_q.req_valid;
    end
    for (int d = 0; d < NumDirs; d++) begin
      if (watch_table_i == 3'(d + 1)) begin
        table_bad = copy_view[d][watch_node_i] != watch_q;
      end
    end
  end

`ifdef FORMAL
  // Hold reset in the first cycle only, and the straps and the watched entry for good
  logic                started_q = 1'b0;
  cld_node_t           node_id_q;
  logic [NumPorts-1:0] port_present_q;
  logic [NumPorts-1:0] port_region_q;
  cld_node_t           watch_node_q;
  logic [         2:0] watch_table_q;

  always_ff @(posedge clk_i) begin
    started_q      <= 1'b1;
    node_id_q      <= node_id_i;
    port_present_q <= port_present_i;
    port_region_q  <= port_region_i;
    watch_node_q   <= watch_node_i;
    watch_table_q  <= watch_table_i;
  end

  always_comb begin
    assume (watch_table_i <= 3'd4);
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (node_id_i == node_id_q);
      assume (port_present_i == port_present_q);
      assume (port_region_i == port_region_q);
      assume (watch_node_i == watch_node_q);
      assume (watch_table_i == watch_table_q);
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
`ifdef CHECK_ARRIVAL
      assert (in_route_bad == '0);
`endif
`ifdef CHECK_LOOKAHEAD
      assert (next_route_bad == '0);
`endif
`ifdef CHECK_TABLE
      assert (!table_bad);
`endif
`ifdef CHECK_REQUEST
      assert (request_bad == '0);
      assert (!rank_bad);
`endif
    end
  end
`endif

`ifndef SYNTHESIS
  // Same properties for simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_route_bad == '0)
  else $error("cld_route_formal: arriving route differs from the own table or is not marked");

  assert property (@(posedge clk_i) disable iff (!rst_ni) next_route_bad == '0)
  else $error("cld_route_formal: lookahead route differs from the next router's entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) request_bad == '0)
  else $error("cld_route_formal: request outside the ports the head's route permits");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !rank_bad)
  else $error("cld_route_formal: port ranking differs from last cycle's credit counts");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !table_bad)
  else $error("cld_route_formal: table entry differs from the last write");
`endif

endmodule
