// Mesh proof harness

module cld_mesh_formal
  import cld_pkg::*;
  import cld_mesh_formal_pkg::*;
  import cld_mesh_formal_tables_pkg::*;
#(
    parameter bit SINKS_READY = 1'b0,
    parameter logic [cld_pkg::NumVcs-1:0] VCS = '1,
    parameter int unsigned MAX_FLITS = 5,
    parameter int unsigned STOP = 0,
    parameter int unsigned PACKETS = 0,
    parameter int unsigned BOUND = 0
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Free choices of the sources
    input logic    [Endpoints-1:0]                         send_i,
    input cld_vc_t [Endpoints-1:0]                         send_vc_i,
    input logic    [Endpoints-1:0]                         send_tail_i,
    input logic    [Endpoints-1:0][EndpointIndexWidth-1:0] send_dst_i,
    input logic    [Endpoints-1:0]                         mark_i,

    // Table choice, sampled in reset
    input logic adaptive_i,

    // Free traffic without a stop, for simulation only
    input logic endless_i,

    // Free choices of the sinks
    input logic                    ready_i,
    input logic    [Endpoints-1:0] return_i,
    input cld_vc_t [Endpoints-1:0] return_vc_i
);

  localparam int unsigned Nodes = num_nodes(MeshCfg);
  localparam int unsigned NumAps = num_aps_total(MeshCfg);
  localparam int unsigned Tiles = num_tiles(MeshCfg);
  localparam logic [CreditWidth-1:0] FullCredit = CreditWidth'(VcDepth);
  localparam int unsigned CountWidth = 11;
  localparam int unsigned CycleWidth = 8;

  // Tiles first in node order, then the access points
  function automatic int endpoint_node(int e);
    return (e < int'(Tiles)) ? tile_node(MeshCfg, e) : ap_node(MeshCfg, 0, e - Tiles);
  endfunction

  function automatic int endpoint_port(int e);
    return (e < int'(Tiles)) ? int'(PortLocal) : ap_dir(MeshCfg, 0, e - Tiles);
  endfunction

  function automatic cld_endpoint_t endpoint_of(int e);
    cld_endpoint_t ep;
    ep.node = cld_node_t'(endpoint_node(e));
    ep.port = cld_port_t'(endpoint_port(e));
    return ep;
  endfunction

  function automatic cld_vc_t adaptive_vc_of(int c);
    return (c == 0) ? VcReqAdaptive : VcRspAdaptive;
  endfunction

  // Output directions that lead to another router
  function automatic logic router_link(int n, int d);
    int other;
    other = neighbour(MeshCfg, n, d);
    return node_live(MeshCfg, n) && other >= 0 && node_live(MeshCfg, other);
  endfunction

  typedef mesh_tag_t tag_t;
  typedef mesh_flit_t narrow_flit_t;

  narrow_flit_t [Nodes-1:0] local_in_flit;
  cld_credit_t [Nodes-1:0] local_in_credit;
  narrow_flit_t [Nodes-1:0] local_out_flit;
  cld_credit_t [Nodes-1:0] local_out_credit;
  narrow_flit_t [NumAps-1:0] ap_in_flit;
  cld_credit_t [NumAps-1:0] ap_in_credit;
  narrow_flit_t [NumAps-1:0] ap_out_flit;
  cld_credit_t [NumAps-1:0] ap_out_credit;
  cld_cfgbus_req_t cfg_req;
  // verilator lint_off UNUSEDSIGNAL
  cld_cfgbus_rsp_t [Nodes-1:0] cfg_rsp;
  logic [Nodes-1:0][MaxNodes-1:0] dest_valid;
  logic [Nodes-1:0] idle;
  cld_route_err_t [Nodes-1:0] route_err;
  // verilator lint_on UNUSEDSIGNAL

  // Endpoint view of the mesh ports
  narrow_flit_t [Endpoints-1:0] src_flit;
  cld_credit_t [Endpoints-1:0] src_credit;
  cld_credit_t [Endpoints-1:0] sink_credit;

  // Router outputs, read from inside the mesh
  narrow_flit_t [Nodes-1:0][NumPorts-1:0] out_flit;
  cld_credit_t [Nodes-1:0][NumPorts-1:0] out_credit;
  tag_t [Nodes-1:0][NumPorts-1:0] out_tag;
  tag_t [Endpoints-1:0] src_tag;
  narrow_flit_t [Endpoints-1:0] sink_flit;
  tag_t [Endpoints-1:0] sink_tag;

  // Source state per endpoint and VC
  logic [Endpoints-1:0][NumVcs-1:0][CreditWidth-1:0] src_credit_q;
  logic [Endpoints-1:0][NumVcs-1:0] src_open_q;
  logic [Endpoints-1:0][NumVcs-1:0][SeqWidth-1:0] src_seq_q;
  logic [Endpoints-1:0][NumVcs-1:0] src_mark_q;
  logic [Endpoints-1:0][NumVcs-1:0][EndpointIndexWidth-1:0] src_dst_q;
  logic [Endpoints-1:0] mark_pick;

  // Link state per router output and VC
  logic [Nodes-1:0][NumPorts-1:0][NumVcs-1:0][CreditWidth-1:0] link_level_q;
  logic [Nodes-1:0][NumPorts-1:0][NumVcs-1:0] link_open_q;
  logic [Nodes-1:0][NumPorts-1:0][NumVcs-1:0][EndpointIndexWidth-1:0] link_src_q;
  logic [Nodes-1:0][NumPorts-1:0][NumVcs-1:0][SeqWidth-1:0] link_seq_q;
  logic [Nodes-1:0][NumDirs-1:0][NumClasses-1:0] link_unreported_q;

  // Tracked packet
  logic mark_taken_q;
  logic [EndpointIndexWidth-1:0] mark_dst_q;
  cld_vc_t mark_vc_q;
  cld_vc_t mark_hop_vc_q;
  logic [SeqWidth-1:0] mark_in_q;
  logic [SeqWidth-1:0] mark_out_q;
  logic mark_closed_q;
  logic mark_done_q;

  // Totals and time
  logic [CountWidth-1:0] inflight_q;
  logic [CycleWidth-1:0] cycle_q;
  logic [CountWidth-1:0] heads_q;
  logic [CountWidth-1:0] heads_next;
  logic [CountWidth:0] inflight_next;
  logic injecting;
  logic [Endpoints-1:0] head_allowed;
  logic loaded;
  logic adaptive;
  logic endless;
  logic adaptive_q;
  logic sinks_ready;
  logic ready_since_stop_q;

  // Checks
  logic [Nodes-1:0][NumPorts-1:0][NumVcs-1:0] overflow;
  logic [Nodes-1:0][NumPorts-1:0][NumVcs-1:0] spare_credit;
  logic [Nodes-1:0][NumPorts-1:0][NumVcs-1:0] interleave;
  logic [Nodes-1:0][NumPorts-1:0][NumVcs-1:0] misorder;
  logic [Nodes-1:0][NumPorts-1:0] wrong_port;
  logic [Nodes-1:0][NumPorts-1:0] wrong_vc;
  logic [Nodes-1:0][NumDirs-1:0][NumClasses-1:0] reuse_early;
  logic [Nodes-1:0][NumDirs-1:0][NumClasses-1:0] report_stray;
  logic [Nodes-1:0][NumDirs-1:0][NumClasses-1:0] report_late;
  logic [Endpoints-1:0] src_spare;
  logic [Endpoints-1:0] misdelivered;
  logic mark_lost;
  logic mark_extra;
  logic created;
  logic undelivered;

  // Connect endpoints to the mesh ports
  always_comb begin
    local_in_flit    = '0;
    local_out_credit = '0;
    ap_in_flit       = '0;
    ap_out_credit    = '0;
    for (int e = 0; e < Endpoints; e++) begin
      if (e < int'(Tiles)) begin
        local_in_flit[endpoint_node(e)]    = src_flit[e];
        local_out_credit[endpoint_node(e)] = sink_credit[e];
        src_credit[e]                      = local_in_credit[endpoint_node(e)];
      end else begin
        ap_in_flit[e-Tiles]    = src_flit[e];
        ap_out_credit[e-Tiles] = sink_credit[e];
        src_credit[e]          = ap_in_credit[e-Tiles];
      end
    end
  end

  // Read every router output
  always_comb begin
    out_flit   = u_mesh.router_out_flit;
    out_credit = u_mesh.router_out_credit;
    for (int n = 0; n < Nodes; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        out_tag[n][p] = tag_t'(out_flit[n][p].payload);
      end
    end
    for (int e = 0; e < Endpoints; e++) begin
      src_tag[e]   = tag_t'(src_flit[e].payload);
      sink_flit[e] = out_flit[endpoint_node(e)][endpoint_port(e)];
      sink_tag[e]  = tag_t'(sink_flit[e].payload);
    end
  end

  // Stop new packets after STOP cycles or PACKETS heads, where set
`ifdef FORMAL
  assign endless = 1'b0;
`else
  assign endless = endless_i;
`endif

  assign injecting = loaded && (endless || STOP == 0 || cycle_q < CycleWidth'(STOP));

  always_comb begin
    logic [CountWidth-1:0] started;
    started = heads_q;
    for (int e = 0; e < Endpoints; e++) begin
      head_allowed[e] = injecting && (endless || PACKETS == 0 || started < CountWidth'(PACKETS));
      started = started + CountWidth'(send_i[e] && !src_open_q[e][send_vc_i[e]]);
    end
  end

  // Let one source mark the packet it starts
  always_comb begin
    mark_pick = '0;
    for (int e = Endpoints - 1; e >= 0; e--) begin
      if (mark_i[e] && send_i[e] && !src_open_q[e][send_vc_i[e]]) begin
        mark_pick    = '0;
        mark_pick[e] = !mark_taken_q;
      end
    end
  end

  // Shape legal flits from the free choices
  always_comb begin
    for (int e = 0; e < Endpoints; e++) begin
      tag_t                             tag;
      cld_vc_t                          vc;
      logic                             send;
      logic                             head;
      logic                             last;
      logic    [EndpointIndexWidth-1:0] dst;

      vc   = send_vc_i[e];
      send = send_i[e];

      // Finish open packets once injection has stopped
      if (!injecting) begin
        for (int v = NumVcs - 1; v >= 0; v--) begin
          if (src_open_q[e][v]) begin
            vc   = cld_vc_t'(v);
            send = 1'b1;
          end
        end
      end

      head = !src_open_q[e][vc];
      dst = head ? send_dst_i[e] : src_dst_q[e][vc];
      last = src_seq_q[e][vc] == SeqWidth'(MAX_FLITS - 1);

      tag.mark = head ? mark_pick[e] : src_mark_q[e][vc];
      tag.src = EndpointIndexWidth'(e);
      tag.seq = head ? '0 : src_seq_q[e][vc];
      tag.dst = endpoint_of(int'(dst));

      src_flit[e].valid = send && vc < cld_vc_t'(NumVcs) && VCS[vc] &&
          src_credit_q[e][vc] != '0 && (!head || (head_allowed[e] && dst < EndpointIndexWidth'(Endpoints) &&
          dst != EndpointIndexWidth'(e)));
      src_flit[e].vc = vc;
      src_flit[e].head = head;
      src_flit[e].tail = send_tail_i[e] || (!head && last) || (!head && !injecting) ||
          (head && MAX_FLITS == 1);
      src_flit[e].route = '0;
      src_flit[e].payload = tag;
    end
  end

  // Return sink credits, at once for ready sinks or by free choice
  assign sinks_ready = SINKS_READY || ready_i;

  always_comb begin
    for (int e = 0; e < Endpoints; e++) begin
      int n;
      int p;
      n = endpoint_node(e);
      p = endpoint_port(e);
      // Interfaces send no allocation reports
      sink_credit[e].report = '0;
      if (sinks_ready) begin
        sink_credit[e].valid = 1'b0;
        sink_credit[e].vc    = '0;
        for (int w = 0; w < NumVcs; w++) begin
          if (link_level_q[n][p][w] != '0) begin
            sink_credit[e].valid = 1'b1;
            sink_credit[e].vc    = cld_vc_t'(w);
          end
        end
      end else begin
        sink_credit[e].valid = return_i[e] && return_vc_i[e] < cld_vc_t'(NumVcs) &&
            link_level_q[n][p][return_vc_i[e]] != '0;
        sink_credit[e].vc = return_vc_i[e];
      end
    end
  end

  // Sample the table choice during reset and hold it after
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      adaptive_q <= adaptive_i;
    end
  end

  assign adaptive = adaptive_q;

  function automatic cld_table_entry_t table_entry(logic adaptive_tables, int node, int dest);
    return cld_table_entry_t'(adaptive_tables ? AdaptiveTable[node][dest] : EscapeTable[node][dest]);
  endfunction

  // Load the tables through the configuration bus
  // The proof starts with the tables in place, driven by its script from the images below,
  // because loading them would take more cycles than the proof depth.
  // Build the table images that the proof script drives into the routers
  for (genvar n = 0; n < Nodes; n++) begin : gen_preset
    if (node_live(MeshCfg, n)) begin : gen_live
      (* keep *) cld_table_entry_t [MaxNodes-1:0] table_image;
      (* keep *) cld_table_entry_t [NumDirs-1:0][MaxNodes-1:0] copy_image;

      always_comb begin
        int other;
        table_image = '0;
        copy_image  = '0;
        for (int d = 0; d < Nodes; d++) begin
          table_image[d] = table_entry(adaptive, n, d);
          for (int dir = 0; dir < NumDirs; dir++) begin
            other = neighbour(MeshCfg, n, dir);
            if (other >= 0 && node_live(MeshCfg, other)) begin
              copy_image[dir][d] = table_entry(adaptive, other, d);
            end
          end
        end
      end
    end
  end

`ifdef FORMAL
  assign loaded = 1'b1;
  always_comb begin
    cfg_req          = '0;
    cfg_req.patience = CfgPatienceReset;
  end
`else
  localparam int unsigned LoadWidth = $clog2(Nodes * Nodes + 1);
  logic [LoadWidth-1:0] load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= '0;
    end else if (!loaded) begin
      load_q <= load_q + 1'b1;
    end
  end

  assign loaded = (load_q == LoadWidth'(Nodes * Nodes));

  always_comb begin
    int node;
    int dest;
    node             = int'(load_q) / Nodes;
    dest             = int'(load_q) % Nodes;
    cfg_req          = '0;
    cfg_req.patience = CfgPatienceReset;
    if (!loaded) begin
      cfg_req.valid  = 1'b1;
      cfg_req.write  = 1'b1;
      cfg_req.node   = cld_node_t'(node);
      cfg_req.offset = CfgOffsetWidth'(dest * 4);
      cfg_req.wdata  = RegWidth'(table_entry(adaptive, node, dest));
    end
  end
`endif

  cld_mesh #(
      .CFG(MeshCfg),
      .flit_t(narrow_flit_t),
      .credit_t(cld_credit_t)
  ) u_mesh (
      .clk_i(clk_i),
      .node_rst_ni({Nodes{rst_ni}}),
      .local_in_flit_i(local_in_flit),
      .local_in_credit_o(local_in_credit),
      .local_out_flit_o(local_out_flit),
      .local_out_credit_i(local_out_credit),
      .ap_in_flit_i(ap_in_flit),
      .ap_in_credit_o(ap_in_credit),
      .ap_out_flit_o(ap_out_flit),
      .ap_out_credit_i(ap_out_credit),
      .node_cfg_req_i({Nodes{cfg_req}}),
      .cfg_rsp_o(cfg_rsp),
      .dest_valid_o(dest_valid),
      .idle_o(idle),
      .route_err_o(route_err)
  );

  // Track source credits and packets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_credit_q <= {(Endpoints * NumVcs) {FullCredit}};
      src_open_q   <= '0;
      src_seq_q    <= '0;
      src_mark_q   <= '0;
      src_dst_q    <= '0;
    end else begin
      for (int e = 0; e < Endpoints; e++) begin
        for (int v = 0; v < NumVcs; v++) begin
          logic sent;
          logic back;
          tag_t tag;
          tag  = tag_t'(src_flit[e].payload);
          sent = src_flit[e].valid && src_flit[e].vc == cld_vc_t'(v);
          back = src_credit[e].valid && src_credit[e].vc == cld_vc_t'(v);
          if (sent && !back) begin
            src_credit_q[e][v] <= src_credit_q[e][v] - 1'b1;
          end else if (back && !sent) begin
            src_credit_q[e][v] <= src_credit_q[e][v] + 1'b1;
          end
          if (sent) begin
            src_open_q[e][v] <= !src_flit[e].tail;
            src_seq_q[e][v]  <= tag.seq + 1'b1;
            if (src_flit[e].head) begin
              src_mark_q[e][v] <= tag.mark;
              src_dst_q[e][v]  <= send_dst_i[e];
            end
          end
        end
      end
    end
  end

  // Track every router output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_level_q <= '0;
      link_open_q  <= '0;
      link_src_q   <= '0;
      link_seq_q   <= '0;
    end else begin
      for (int n = 0; n < Nodes; n++) begin
        for (int p = 0; p < NumPorts; p++) begin
          for (int w = 0; w < NumVcs; w++) begin
            logic         arrive;
            logic         leave;
            narrow_flit_t flit;
            tag_t         tag;
            flit   = out_flit[n][p];
            tag    = tag_t'(flit.payload);
            arrive = flit.valid && flit.vc == cld_vc_t'(w);
            leave  = out_credit[n][p].valid && out_credit[n][p].vc == cld_vc_t'(w);
            if (arrive && !leave) begin
              link_level_q[n][p][w] <= link_level_q[n][p][w] + 1'b1;
            end else if (leave && !arrive) begin
              link_level_q[n][p][w] <= link_level_q[n][p][w] - 1'b1;
            end
            if (arrive) begin
              link_open_q[n][p][w] <= !flit.tail;
              link_seq_q[n][p][w]  <= tag.seq + 1'b1;
              link_src_q[n][p][w]  <= tag.src;
            end
          end
        end
      end
    end
  end

  // Track unreported adaptive heads on the links between routers
  // A report in the cycle of a new head belongs to the head before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_unreported_q <= '0;
    end else begin
      for (int n = 0; n < Nodes; n++) begin
        for (int d = 0; d < NumDirs; d++) begin
          for (int c = 0; c < NumClasses; c++) begin
            if (out_flit[n][d].valid && out_flit[n][d].head &&
                out_flit[n][d].vc == adaptive_vc_of(c)) begin
              link_unreported_q[n][d][c] <= 1'b1;
            end else if (out_credit[n][d].report[c]) begin
              link_unreported_q[n][d][c] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Follow the tracked packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_taken_q  <= 1'b0;
      mark_dst_q    <= '0;
      mark_vc_q     <= '0;
      mark_hop_vc_q <= '0;
      mark_in_q     <= '0;
      mark_out_q    <= '0;
      mark_closed_q <= 1'b0;
      mark_done_q   <= 1'b0;
    end else begin
      for (int e = 0; e < Endpoints; e++) begin
        if (src_flit[e].valid && src_tag[e].mark) begin
          mark_in_q <= mark_in_q + 1'b1;
          mark_closed_q <= src_flit[e].tail;
          if (src_flit[e].head) begin
            mark_taken_q  <= 1'b1;
            mark_dst_q    <= send_dst_i[e];
            mark_vc_q     <= src_flit[e].vc;
            mark_hop_vc_q <= src_flit[e].vc;
          end
        end
        if (sink_flit[e].valid && sink_tag[e].mark) begin
          mark_out_q  <= mark_out_q + 1'b1;
          mark_done_q <= sink_flit[e].tail;
        end
      end
      for (int n = 0; n < Nodes; n++) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (out_flit[n][p].valid && out_flit[n][p].head && out_tag[n][p].mark) begin
            mark_hop_vc_q <= out_flit[n][p].vc;
          end
        end
      end
    end
  end

  // Count flits in the mesh, heads and cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      heads_q    <= '0;
      cycle_q    <= '0;
      ready_since_stop_q <= 1'b1;
    end else begin
      if (!injecting && !sinks_ready) begin
        ready_since_stop_q <= 1'b0;
      end
      inflight_q <= inflight_next[CountWidth-1:0];
      heads_q    <= heads_next;
      if (loaded && cycle_q != '1) begin
        cycle_q <= cycle_q + 1'b1;
      end
    end
  end

  always_comb begin
    inflight_next = {1'b0, inflight_q};
    heads_next    = heads_q;
    for (int e = 0; e < Endpoints; e++) begin
      inflight_next = inflight_next + (CountWidth + 1)'(src_flit[e].valid);
      heads_next    = heads_next + CountWidth'(src_flit[e].valid && src_flit[e].head);
    end
    for (int e = 0; e < Endpoints; e++) begin
      inflight_next = inflight_next - (CountWidth + 1)'(sink_flit[e].valid);
    end
  end

  // Evaluate the link checks
  always_comb begin
    for (int n = 0; n < Nodes; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        narrow_flit_t     flit;
        tag_t             tag;
        cld_table_entry_t entry;
        logic             rsp;
        logic             at_dest;
        cld_port_t        escape;
        logic             adaptive_vc;

        flit = out_flit[n][p];
        tag = tag_t'(flit.payload);
        entry = table_entry(adaptive, n, int'(tag.dst.node));
        rsp = flit.vc >= VcRspEscape;
        at_dest = tag.dst.node == cld_node_t'(n);
        escape = at_dest ? tag.dst.port : (rsp ? entry.rsp_escape : entry.req_escape);
        adaptive_vc = flit.vc == VcReqAdaptive || flit.vc == VcRspAdaptive;

        // Escape and express heads take the table's escape port, adaptive heads a masked port
        wrong_port[n][p] = flit.valid && flit.head &&
            (adaptive_vc ? (at_dest ? cld_port_t'(p) != tag.dst.port :
                            !(p < int'(NumDirs) && entry.adaptive[p])) :
                           cld_port_t'(p) != escape);

        // The tracked head keeps its class, and stays on escape or express once there
        wrong_vc[n][p] = flit.valid && flit.head && tag.mark &&
            ((flit.vc >= VcRspEscape) != (mark_vc_q >= VcRspEscape) ||
             ((mark_vc_q == VcReqExpress || mark_vc_q == VcRspExpress) && flit.vc != mark_vc_q) ||
             ((mark_hop_vc_q == VcReqEscape || mark_hop_vc_q == VcRspEscape) &&
              flit.vc != mark_hop_vc_q));

        for (int w = 0; w < NumVcs; w++) begin
          logic arrive;
          logic leave;
          arrive = flit.valid && flit.vc == cld_vc_t'(w);
          leave = out_credit[n][p].valid && out_credit[n][p].vc == cld_vc_t'(w);
          overflow[n][p][w] = (arrive && !leave && link_level_q[n][p][w] == FullCredit) ||
              link_level_q[n][p][w] > FullCredit;
          spare_credit[n][p][w] = leave && link_level_q[n][p][w] == '0;
          interleave[n][p][w] = arrive && (flit.head ? link_open_q[n][p][w] :
              (!link_open_q[n][p][w] || link_src_q[n][p][w] != tag.src));
          misorder[n][p][w] = arrive && !flit.head && tag.seq != link_seq_q[n][p][w];
        end
      end
    end
  end

  // Evaluate the report checks of the links between routers
  // A router may grant an adaptive VC again into a buffer that is not empty only after the
  // report of the head before, and the receiver reports that head at the latest with the
  // credit that empties its VC.
  always_comb begin
    for (int n = 0; n < Nodes; n++) begin
      for (int d = 0; d < NumDirs; d++) begin
        for (int c = 0; c < NumClasses; c++) begin
          logic head;
          logic report;
          logic emptied;
          cld_vc_t vc;
          vc = adaptive_vc_of(c);
          head = out_flit[n][d].valid && out_flit[n][d].head && out_flit[n][d].vc == vc;
          report = out_credit[n][d].report[c];
          emptied = out_credit[n][d].valid && out_credit[n][d].vc == vc &&
              !(out_flit[n][d].valid && out_flit[n][d].vc == vc) &&
              link_level_q[n][d][vc] == CreditWidth'(1) && !link_open_q[n][d][vc];
          reuse_early[n][d][c] = router_link(n, d) && head && link_unreported_q[n][d][c] && !report;
          report_stray[n][d][c] = report && !(router_link(n, d) && link_unreported_q[n][d][c]);
          report_late[n][d][c] = router_link(n, d) && emptied && link_unreported_q[n][d][c] &&
              !report;
        end
      end
    end
  end

  // Evaluate the endpoint checks
  always_comb begin
    mark_lost  = 1'b0;
    mark_extra = 1'b0;
    for (int e = 0; e < Endpoints; e++) begin
      narrow_flit_t flit;
      tag_t         tag;
      flit = sink_flit[e];
      tag = tag_t'(flit.payload);
      src_spare[e] = 1'b0;
      for (int v = 0; v < NumVcs; v++) begin
        src_spare[e] |= src_credit_q[e][v] > FullCredit;
      end
      misdelivered[e] = flit.valid && tag.dst != endpoint_of(e);
      if (flit.valid && tag.mark) begin
        mark_extra |= mark_done_q || !mark_taken_q || mark_out_q == mark_in_q ||
            EndpointIndexWidth'(e) != mark_dst_q;
        mark_lost |= tag.seq != mark_out_q;
      end
    end
    created = inflight_next[CountWidth];
    undelivered = 1'b0;
    if (BOUND != 0 && !endless && cycle_q == CycleWidth'(STOP + BOUND) && ready_since_stop_q) begin
      undelivered = inflight_q != '0 || (mark_taken_q && !mark_done_q) || src_open_q != '0;
    end
  end

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Check that the script has preset the loaded tables
  for (genvar n = 0; n < Nodes; n++) begin : gen_table_check
    if (node_live(MeshCfg, n)) begin : gen_live
      for (genvar d = 0; d < Nodes; d++) begin : gen_dest
        always_ff @(posedge clk_i) begin
          if (started_q && rst_ni) begin
            assert (u_mesh.gen_node[n].gen_live.u_router.u_route.table_q[d] ==
                    table_entry(adaptive, n, d));
          end
        end
      end
    end
  end

  // Check that every credit of a router output VC is held in exactly one place
  // The count that VC allocation sees, a flit in the crossbar stage, a flit in the output
  // register and the flits behind the link add up to the buffer depth. The simulation
  // takes its routers from a library and cannot see these signals.
  localparam int unsigned SumWidth = CreditWidth + 2;

  for (genvar n = 0; n < Nodes; n++) begin : gen_credit_check
    if (node_live(MeshCfg, n)) begin : gen_live
      logic    [NumPorts-1:0][  NumVcs-1:0][CreditWidth-1:0] count;
      logic    [NumPorts-1:0][NumPorts-1:0]                  select;
      cld_vc_t [NumPorts-1:0]                                switch_vc;
      logic    [NumPorts-1:0]                                out_valid;
      cld_vc_t [NumPorts-1:0]                                out_vc;
      logic    [NumPorts-1:0][  NumVcs-1:0]                  credit_sum;

      assign count = u_mesh.gen_node[n].gen_live.u_router.u_vc_alloc.credit_count;
      assign select = u_mesh.gen_node[n].gen_live.u_router.u_switch.select_q;
      assign switch_vc = u_mesh.gen_node[n].gen_live.u_router.u_switch.switch_vc_q;
      assign out_valid = u_mesh.gen_node[n].gen_live.u_router.u_switch.out_valid_q;
      assign out_vc = u_mesh.gen_node[n].gen_live.u_router.u_switch.out_vc_q;

      always_comb begin
        for (int o = 0; o < NumPorts; o++) begin
          for (int w = 0; w < NumVcs; w++) begin
            logic [SumWidth-1:0] held;
            held = SumWidth'(count[o][w]) + SumWidth'(link_level_q[n][o][w]) +
                SumWidth'(out_valid[o] && out_vc[o] == cld_vc_t'(w));
            for (int p = 0; p < NumPorts; p++) begin
              held += SumWidth'(select[o][p] && switch_vc[p] == cld_vc_t'(w));
            end
            credit_sum[o][w] = held != SumWidth'(VcDepth);
          end
        end
      end

      // Check the sum in its own step rather than at the next edge, so that the last step of
      // the proof is checked too
      always_comb begin
        if (started_q && rst_ni) begin
          assert (credit_sum == '0);
        end
      end
    end
  end

  // Proved properties
  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      assert (overflow == '0);
      assert (spare_credit == '0);
      assert (src_spare == '0);
      assert (interleave == '0);
      assert (misorder == '0);
      assert (wrong_port == '0);
      assert (wrong_vc == '0);
      assert (reuse_early == '0);
      assert (report_stray == '0);
      assert (report_late == '0);
      assert (misdelivered == '0);
      assert (!mark_lost);
      assert (!mark_extra);
      assert (!created);
      assert (!undelivered);
    end
  end
`endif

endmodule
