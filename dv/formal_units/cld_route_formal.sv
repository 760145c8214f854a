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
    input logic          [NumPorts-1:0] in_valid_i,
    input logic          [NumPorts-1:0] in_head_i,
    input logic          [NumPorts-1:0] in_tail_i,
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
  cld_node_t        [ NumDirs-1:0]                    neighbour_id;

  // First cycle after reset over
  logic                                               ranked_q;

  // Watched entry as the configuration bus last wrote it
  cld_table_entry_t                                   watch_q;

  // Tables read where the unit keeps them
  cld_table_entry_t [MaxNodes-1:0]                    table_view;
  cld_table_entry_t [ NumDirs-1:0][MaxNodes-1:0]      copy_view;

  // Checks
  logic                                               env_bad;
  logic             [NumPorts-1:0]                    in_route_bad;
  logic             [NumPorts-1:0]                    next_route_bad;
  logic             [NumPorts-1:0][NumVcs-1:0]        request_bad;
  logic                                               rank_bad;
  logic                                               table_bad;

  assign table_view = u_route.table_q;
  assign copy_view  = u_route.copy_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      in_flit[p].valid   = in_valid_i[p];
      in_flit[p].vc      = in_vc_i[p];
      in_flit[p].head    = in_head_i[p];
      in_flit[p].tail    = in_tail_i[p];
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

  // Check routes and requests against the tables
  cld_route_lemma #(
      .CFG(CFG),
      .flit_t(narrow_flit_t)
  ) u_lemma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(node_id_i),
      .port_present_i(port_present_i),
      .port_region_i(port_region_i),
      .in_flit_i(in_flit),
      .in_route_i(in_route),
      .next_dst_i(next_dst_i),
      .next_port_i(next_port_i),
      .next_rsp_i(next_rsp_i),
      .next_due_i(next_due_i),
      .next_route_i(next_route),
      .head_i(head_i & {(NumPorts * NumVcs) {ranked_q}}),
      .head_route_i(head_route_i),
      .out_credit_i(out_credit_i),
      .req_valid_i(req_valid),
      .req_port_i(req_port),
      .req_vc_i(req_vc),
      .table_view_i(table_view),
      .copy_view_i(copy_view),
      .view_sel_beats_i(u_route.sel_beats_q),
      .view_sel_beats_high_i(u_route.sel_beats_high_q),
      .ranked_o(ranked_q),
      .env_bad_o(env_bad),
      .in_route_bad_o(in_route_bad),
      .next_route_bad_o(next_route_bad),
      .request_bad_o(request_bad),
      .rank_bad_o(rank_bad)
  );

  // Name the neighbours from the node id
  assign neighbour_id[PortNorth] = node_id_i + cld_node_t'(CFG.mesh_x);
  assign neighbour_id[PortEast] = node_id_i + 1'b1;
  assign neighbour_id[PortSouth] = node_id_i - cld_node_t'(CFG.mesh_x);
  assign neighbour_id[PortWest] = node_id_i - 1'b1;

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
      assert (!env_bad);
    end
  end
`endif

`ifndef SYNTHESIS
  // Same table check for simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni) !table_bad)
  else $error("cld_route_formal: table entry differs from the last write");
`endif

endmodule
