// Routing tables and port selection

module cld_route
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter int unsigned TABLE_NODES = MaxNodes
) (
    input logic clk_i,
    input logic rst_ni,

    // Position straps
    input cld_node_t                node_id_i,
    input logic      [NumPorts-1:0] port_present_i,
    input logic      [NumPorts-1:0] port_region_i,

    // Configuration
    // The router starts no packets, so it has no use for the drain level.
    // verilator lint_off UNUSEDSIGNAL
    input  cld_cfgbus_req_t                cfg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output cld_cfgbus_rsp_t                cfg_rsp_o,
    output logic            [MaxNodes-1:0] dest_valid_o,

    // Route of each arriving flit, resolved before the input register
    input  flit_t      [NumPorts-1:0] in_flit_i,
    output cld_route_t [NumPorts-1:0] in_route_o,

    // Lookahead for the flit in each switch input register
    input  cld_endpoint_t [NumPorts-1:0] next_dst_i,
    input  cld_port_t     [NumPorts-1:0] next_port_i,
    input  logic          [NumPorts-1:0] next_rsp_i,
    input  cld_due_t      [NumPorts-1:0] next_due_i,
    output cld_route_t    [NumPorts-1:0] next_route_o,

    // Output VC selection for waiting heads
    input  logic       [NumPorts-1:0][NumVcs-1:0]                    head_i,
    input  cld_route_t [NumPorts-1:0][NumVcs-1:0]                    head_route_i,
    input  logic       [NumPorts-1:0][NumVcs-1:0][PatienceWidth-1:0] wait_count_i,
    input  logic       [NumPorts-1:0][NumVcs-1:0]                    out_ready_i,
    input  logic       [NumPorts-1:0][NumVcs-1:0][  CreditWidth-1:0] out_credit_i,
    output logic       [NumPorts-1:0][NumVcs-1:0]                    req_valid_o,
    output cld_port_t  [NumPorts-1:0][NumVcs-1:0]                    req_port_o,
    output cld_vc_t    [NumPorts-1:0][NumVcs-1:0]                    req_vc_o,

    // Express priority of each waiting head
    output cld_urgency_t [NumPorts-1:0][NumVcs-1:0] urgency_o
);

  localparam int unsigned EntryIndexWidth = $clog2(MaxNodes);
  localparam int unsigned Entries = TABLE_NODES;
  localparam int unsigned TableIndexWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam logic [CfgOffsetWidth-1:0] TableLimit = 12'h100;
  localparam cld_due_t HopCycles = cld_due_t'(3);
  localparam cld_due_t LateLevel1 = cld_due_t'(4);
  localparam cld_due_t LateLevel2 = cld_due_t'(8);
  localparam int unsigned TieLfsrWidth = 16;
  localparam logic [TieLfsrWidth-1:0] TieLfsrSeed = 16'hace1;
  localparam int unsigned TieBitStride = 3;

  cld_table_entry_t [        Entries-1:0]                             table_q;
  cld_table_entry_t [        NumDirs-1:0][ Entries-1:0]               copy_q;
  cld_node_t        [        NumDirs-1:0]                             neighbour_id;
  logic             [        NumDirs-1:0]                             neighbour_router;
  logic             [       NumPorts-1:0]                             ejection;
  logic                                                               table_access;
  logic             [EntryIndexWidth-1:0]                             entry_index;
  logic                                                               entry_in_table;
  logic             [TableIndexWidth-1:0]                             table_index;
  cld_cfgbus_rsp_t                                                    cfg_rsp_q;
  logic             [  PatienceWidth-1:0]                             patience_q;
  logic             [         NumVcs-1:0][NumPorts-1:0][NumPorts-1:0] sel_beats_q;
  logic             [         NumVcs-1:0][NumPorts-1:0][NumPorts-1:0] beats;
  logic             [         NumVcs-1:0][NumPorts-1:0][NumPorts-1:0] sel_beats_high_q;
  logic             [         NumVcs-1:0][NumPorts-1:0][NumPorts-1:0] beats_high;
  logic             [       NumPorts-1:0]                             prefer_high_q;
  logic             [   TieLfsrWidth-1:0]                             tie_lfsr_q;
  cld_due_t                                                           now_q;

  // Derive neighbours from the straps
  // A neighbour id is only used when that port is present, so wrap-around is harmless.
  assign neighbour_id[PortNorth] = node_id_i + cld_node_t'(CFG.mesh_x);
  assign neighbour_id[PortEast]  = node_id_i + cld_node_t'(1);
  assign neighbour_id[PortSouth] = node_id_i - cld_node_t'(CFG.mesh_x);
  assign neighbour_id[PortWest]  = node_id_i - cld_node_t'(1);

  for (genvar d = 0; d < NumDirs; d++) begin : gen_neighbour
    assign neighbour_router[d] = port_present_i[d] && !port_region_i[d];
  end

  assign ejection = {1'b1, port_region_i[NumDirs-1:0]};

  // Decode configuration accesses
  assign table_access = cfg_req_i.valid && (cfg_req_i.offset < TableLimit);
  assign entry_index = cfg_req_i.offset[2+:EntryIndexWidth];

  // Hold fewer entries in a reduced layout build
  // Entries past the table read as zero, which is an invalid entry for both classes.
  assign entry_in_table = (32'(entry_index) < Entries);
  assign table_index = TableIndexWidth'(entry_index);

  // Write own table and neighbour copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      copy_q  <= '0;
    end else if (table_access && cfg_req_i.write && entry_in_table) begin
      if (cfg_req_i.node == node_id_i) begin
        table_q[table_index] <= cld_table_entry_t'(cfg_req_i.wdata[TableEntryWidth-1:0]);
      end
      for (int d = 0; d < NumDirs; d++) begin
        if (neighbour_router[d] && cfg_req_i.node == neighbour_id[d]) begin
          copy_q[d][table_index] <= cld_table_entry_t'(cfg_req_i.wdata[TableEntryWidth-1:0]);
        end
      end
    end
  end

  // Answer accesses to own table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_rsp_q <= '0;
    end else begin
      cfg_rsp_q <= '0;
      if (table_access && cfg_req_i.node == node_id_i) begin
        cfg_rsp_q.ack <= 1'b1;
        if (!cfg_req_i.write) begin
          cfg_rsp_q.rdata <= entry_in_table ? RegWidth'(table_q[table_index]) : '0;
        end
      end
    end
  end

  assign cfg_rsp_o = cfg_rsp_q;

  for (genvar n = 0; n < MaxNodes; n++) begin : gen_dest_valid
    if (n < Entries) begin : gen_entry
      assign dest_valid_o[n] = table_q[n].req_valid;
    end else begin : gen_absent
      assign dest_valid_o[n] = 1'b0;
    end
  end

  // Resolve arriving routes
  // The local and access-point ports have no upstream router, so their route comes
  // from the own table here, between the pins and the input register.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      cld_endpoint_t    dst;
      cld_table_entry_t entry;
      cld_route_t       route;
      logic             rsp;
      logic             at_dest;
      logic             escape_ok;

      dst     = cld_endpoint_t'(in_flit_i[p].payload[EndpointWidth-1:0]);
      rsp     = in_flit_i[p].vc >= VcRspEscape;
      at_dest = (dst.node == node_id_i);
      entry   = (32'(dst.node) < Entries) ? table_q[TableIndexWidth'(dst.node)] : '0;

      if (p == int'(PortLocal) || port_region_i[p]) begin
        route = '0;
        if (at_dest) begin
          route.escape = dst.port;
        end else begin
          route.unroutable = rsp ? !entry.rsp_valid : !entry.req_valid;
          route.adaptive   = entry.adaptive;
          route.escape     = rsp ? entry.rsp_escape : entry.req_escape;
        end

        // Stamp the cycle the head spends in the input register
        route.due = now_q + cld_due_t'(1);
      end else begin
        route = in_flit_i[p].route;
      end

      // Check the route against the ports that exist here
      if (route.escape >= cld_port_t'(NumPorts)) begin
        escape_ok = 1'b0;
      end else if (at_dest) begin
        escape_ok = port_present_i[route.escape] && ejection[route.escape];
      end else begin
        escape_ok = port_present_i[route.escape] && !ejection[route.escape];
      end

      if (!escape_ok ||
          (route.adaptive & (~port_present_i[NumDirs-1:0] | port_region_i[NumDirs-1:0])) != '0) begin
        route.unroutable = 1'b1;
      end

      in_route_o[p] = route;
    end
  end

  // Read the next router's entry
  // Flits to the local port or an access point leave the network, so their route is zero.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      cld_table_entry_t entry;
      cld_node_t        next_node;
      entry           = '0;
      next_node       = '0;
      next_route_o[p] = '0;
      if (next_port_i[p] < cld_port_t'(NumDirs) && !ejection[next_port_i[p]]) begin
        if (32'(next_dst_i[p].node) < Entries) begin
          entry = copy_q[next_port_i[p][1:0]][TableIndexWidth'(next_dst_i[p].node)];
        end
        next_node = neighbour_id[next_port_i[p][1:0]];
        if (next_dst_i[p].node == next_node) begin
          next_route_o[p].escape = next_dst_i[p].port;
        end else begin
          next_route_o[p].unroutable = next_rsp_i[p] ? !entry.rsp_valid : !entry.req_valid;
          next_route_o[p].adaptive   = entry.adaptive;
          next_route_o[p].escape     = next_rsp_i[p] ? entry.rsp_escape : entry.req_escape;
        end
        next_route_o[p].due = next_due_i[p] + HopCycles;
      end
    end
  end

  // Count cycles for the express schedule
  // Every router of the mesh leaves reset in the same cycle, so all counters agree.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + cld_due_t'(1);
    end
  end

  // Rank express heads by their lateness against the zero-load schedule
  // A head is never ahead of its schedule, so a difference with the top bit set is a
  // head 128 to 255 cycles late, and it stays on the top level.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        cld_due_t late;
        late = now_q - head_route_i[p][v].due;
        urgency_o[p][v] = '0;
        if (v == int'(VcReqExpress) || v == int'(VcRspExpress)) begin
          if (late >= LateLevel2) begin
            urgency_o[p][v] = cld_urgency_t'(2);
          end else if (late >= LateLevel1) begin
            urgency_o[p][v] = cld_urgency_t'(1);
          end
        end
      end
    end
  end

  // Rank output ports by credits, with either port order on a tie
  always_comb begin
    for (int w = 0; w < NumVcs; w++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int other = 0; other < NumPorts; other++) begin
          if (o < other) begin
            beats[w][o][other]      = out_credit_i[o][w] >= out_credit_i[other][w];
            beats_high[w][o][other] = out_credit_i[o][w] > out_credit_i[other][w];
          end else begin
            beats[w][o][other]      = out_credit_i[o][w] > out_credit_i[other][w];
            beats_high[w][o][other] = out_credit_i[o][w] >= out_credit_i[other][w];
          end
        end
      end
    end
  end

  // Draw a tie preference per input port
  // Each input port takes its own LFSR bit, so two heads that meet the same choice in one
  // cycle tend to split. Every router steps the same sequence, so the node parity inverts
  // the bits at every other node id.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_lfsr_q    <= TieLfsrSeed;
      prefer_high_q <= '0;
    end else begin
      tie_lfsr_q <= {
        tie_lfsr_q[TieLfsrWidth-2:0],
        tie_lfsr_q[15] ^ tie_lfsr_q[13] ^ tie_lfsr_q[12] ^ tie_lfsr_q[10]
      };
      for (int p = 0; p < NumPorts; p++) begin
        prefer_high_q[p] <= tie_lfsr_q[TieBitStride*p] ^ (^node_id_i);
      end
    end
  end

  // Sample the port orders for selection
  // The ranking works on credit counts one cycle old to keep the comparators off the
  // allocation path, so stage 1 only masks both orders with the head's candidates. Whether
  // a port qualifies comes from the registered flags of the current cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patience_q       <= CfgPatienceReset;
      sel_beats_q      <= '0;
      sel_beats_high_q <= '0;
    end else begin
      patience_q       <= cfg_req_i.patience;
      sel_beats_q      <= beats;
      sel_beats_high_q <= beats_high;
    end
  end

  // Select an output VC for each waiting head
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic      [ NumDirs-1:0] mask;
        cld_port_t                escape;
        cld_vc_t                  class_base;
        cld_vc_t                  adaptive_vc;
        logic      [NumPorts-1:0] candidate;
        logic      [NumPorts-1:0] qualifies;
        logic      [NumPorts-1:0] best;
        cld_port_t                best_port;

        mask        = head_route_i[p][v].adaptive;
        escape      = head_route_i[p][v].escape;
        class_base  = (v >= int'(VcRspEscape)) ? VcRspEscape : VcReqEscape;
        adaptive_vc = class_base + cld_vc_t'(1);

        // Adaptive ports, or the adaptive VC of the ejection port at the destination
        candidate   = {1'b0, mask};
        if (escape < cld_port_t'(NumPorts) && ejection[escape] && mask == '0) begin
          candidate[escape] = 1'b1;
        end

        for (int o = 0; o < NumPorts; o++) begin
          qualifies[o] = candidate[o] && out_ready_i[o][adaptive_vc];
        end

        // Pick the qualifying port with the most credits, a tie by the port's preference
        best_port = '0;
        for (int o = 0; o < NumPorts; o++) begin
          best[o] = qualifies[o];
          for (int other = 0; other < NumPorts; other++) begin
            if (other != o) begin
              best[o] &= !qualifies[other] || (prefer_high_q[p] ?
                  sel_beats_high_q[adaptive_vc][o][other] : sel_beats_q[adaptive_vc][o][other]);
            end
          end
          best_port |= cld_port_t'(o) & {$bits(cld_port_t) {best[o]}};
        end

        req_valid_o[p][v] = 1'b0;
        req_port_o[p][v]  = escape;
        req_vc_o[p][v]    = cld_vc_t'(v);

        if (head_i[p][v]) begin
          if (cld_vc_t'(v) != adaptive_vc) begin
            req_valid_o[p][v] = 1'b1;
          end else if (qualifies != '0) begin
            req_valid_o[p][v] = 1'b1;
            req_port_o[p][v]  = best_port;
            req_vc_o[p][v]    = adaptive_vc;

            // Fall back at once only with no port to consider, else after the patience
          end else if (candidate == '0 || wait_count_i[p][v] >= patience_q) begin
            req_valid_o[p][v] = 1'b1;
            req_vc_o[p][v]    = class_base;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Collect violations per input VC
  logic [NumPorts-1:0][NumVcs-1:0] port_missing;
  logic [NumPorts-1:0][NumVcs-1:0] kind_left;
  logic [NumPorts-1:0][NumVcs-1:0] class_crossed;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        port_missing[p][v] = req_valid_o[p][v] && req_port_o[p][v] >= cld_port_t'(NumPorts);
        kind_left[p][v] = req_valid_o[p][v] && v != int'(VcReqAdaptive) &&
            v != int'(VcRspAdaptive) &&
            (req_vc_o[p][v] != cld_vc_t'(v) || req_port_o[p][v] != head_route_i[p][v].escape);
        class_crossed[p][v] = req_valid_o[p][v] &&
            ((req_vc_o[p][v] >= VcRspEscape) != (v >= int'(VcRspEscape)));
      end
    end
  end

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_missing == '0)
  else $error("cld_route: request to a port that does not exist");

  assert property (@(posedge clk_i) disable iff (!rst_ni) kind_left == '0)
  else $error("cld_route: escape or express head left its own VC kind or escape port");

  assert property (@(posedge clk_i) disable iff (!rst_ni) class_crossed == '0)
  else $error("cld_route: request crosses the message classes");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rsp_q.ack |-> !cfg_rsp_q.err)
  else $error("cld_route: table access refused");
`endif

endmodule
