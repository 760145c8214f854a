// Mesh link proof harness

module cld_mesh_link_formal
  import cld_pkg::*;
  import cld_mesh_formal_pkg::*;
#(
    localparam int unsigned Nodes = 9,
    localparam int unsigned NumAps = 4
) (
    input logic clk_i,
    input logic [Nodes-1:0] node_rst_ni,
    input mesh_flit_t [Nodes-1:0] local_in_flit_i,
    input cld_credit_t [Nodes-1:0] local_out_credit_i,
    input mesh_flit_t [NumAps-1:0] ap_in_flit_i,
    input cld_credit_t [NumAps-1:0] ap_out_credit_i,
    input cld_cfgbus_req_t [Nodes-1:0] node_cfg_req_i
);

  typedef mesh_flit_t flit_t;
  typedef cld_credit_t credit_t;

  // Expected neighbours, by node and direction (north, east, south, west)
  // The ring of eight routers around the region at node 4 is written out here rather than
  // taken from cld_pkg, so the proof checks the package functions that cld_mesh uses.
  localparam int Edge = -1;
  localparam int Region = -2;
  localparam logic [Nodes-1:0] Live = 9'b111101111;
  localparam int Link[Nodes][NumDirs] = '{
      '{3, 1, Edge, Edge},
      '{Region, 2, Edge, 0},
      '{5, Edge, Edge, 1},
      '{6, Region, 0, Edge},
      '{Edge, Edge, Edge, Edge},
      '{8, Edge, 2, Region},
      '{Edge, 7, 3, Edge},
      '{Edge, 8, Region, 6},
      '{Edge, Edge, 5, 7}
  };

  // Access points in the order of the region border: north, west, south and east side
  localparam int ApNode[NumAps] = '{1, 5, 7, 3};
  localparam int ApDir[NumAps] = '{0, 3, 2, 1};

  if (num_nodes(MeshCfg) != Nodes || num_aps_total(MeshCfg) != NumAps) begin : g_size_check
    $fatal(1, "cld_mesh_link_formal is written for the 3x3 mesh with one 1x1 region");
  end

  function automatic int opposite(int dir);
    return (dir + 2) % 4;
  endfunction

  function automatic int ap_at(int n, int d);
    int found;
    found = 0;
    for (int a = 0; a < NumAps; a++) begin
      if (ApNode[a] == n && ApDir[a] == d) found = a;
    end
    return found;
  endfunction

  function automatic logic [NumPorts-1:0] present_of(int n);
    logic [NumPorts-1:0] mask;
    mask = '0;
    mask[PortLocal] = 1'b1;
    for (int d = 0; d < NumDirs; d++) mask[d] = Link[n][d] != Edge;
    return mask;
  endfunction

  function automatic logic [NumPorts-1:0] region_of(int n);
    logic [NumPorts-1:0] mask;
    mask = '0;
    for (int d = 0; d < NumDirs; d++) mask[d] = Link[n][d] == Region;
    return mask;
  endfunction

  // Mesh outputs
  credit_t [Nodes-1:0] local_in_credit;
  flit_t [Nodes-1:0] local_out_flit;
  credit_t [NumAps-1:0] ap_in_credit;
  flit_t [NumAps-1:0] ap_out_flit;
  cld_cfgbus_rsp_t [Nodes-1:0] cfg_rsp;
  logic [Nodes-1:0][MaxNodes-1:0] dest_valid;
  logic [Nodes-1:0] idle;
  cld_route_err_t [Nodes-1:0] route_err;

  // Router ports, read from the stand-ins inside the mesh
  logic [Nodes-1:0] view_rst_n;
  cld_node_t [Nodes-1:0] view_node_id;
  logic [Nodes-1:0][NumPorts-1:0] view_present;
  logic [Nodes-1:0][NumPorts-1:0] view_region;
  flit_t [Nodes-1:0][NumPorts-1:0] view_in_flit;
  credit_t [Nodes-1:0][NumPorts-1:0] view_in_credit;
  flit_t [Nodes-1:0][NumPorts-1:0] view_out_flit;
  credit_t [Nodes-1:0][NumPorts-1:0] view_out_credit;
  cld_cfgbus_req_t [Nodes-1:0] view_cfg_req;
  cld_cfgbus_rsp_t [Nodes-1:0] view_cfg_rsp;
  logic [Nodes-1:0][MaxNodes-1:0] view_dest_valid;
  logic [Nodes-1:0] view_idle;
  cld_route_err_t [Nodes-1:0] view_route_err;

  // Checks
  logic [Nodes-1:0][NumPorts-1:0] flit_wrong;
  logic [Nodes-1:0][NumPorts-1:0] credit_wrong;
  logic [Nodes-1:0] eject_wrong;
  logic [NumAps-1:0] ap_wrong;
  logic [Nodes-1:0] strap_wrong;
  logic [Nodes-1:0] status_wrong;

  cld_mesh #(
      .CFG(MeshCfg),
      .flit_t(flit_t),
      .credit_t(credit_t)
  ) u_mesh (
      .clk_i(clk_i),
      .node_rst_ni(node_rst_ni),
      .local_in_flit_i(local_in_flit_i),
      .local_in_credit_o(local_in_credit),
      .local_out_flit_o(local_out_flit),
      .local_out_credit_i(local_out_credit_i),
      .ap_in_flit_i(ap_in_flit_i),
      .ap_in_credit_o(ap_in_credit),
      .ap_out_flit_o(ap_out_flit),
      .ap_out_credit_i(ap_out_credit_i),
      .node_cfg_req_i(node_cfg_req_i),
      .cfg_rsp_o(cfg_rsp),
      .dest_valid_o(dest_valid),
      .idle_o(idle),
      .route_err_o(route_err)
  );

  // Read the ports of every router
  for (genvar n = 0; n < Nodes; n++) begin : gen_view
    if (Live[n]) begin : gen_live
      assign view_rst_n[n]      = u_mesh.gen_node[n].gen_live.u_router.rst_ni;
      assign view_node_id[n]    = u_mesh.gen_node[n].gen_live.u_router.node_id_i;
      assign view_present[n]    = u_mesh.gen_node[n].gen_live.u_router.port_present_i;
      assign view_region[n]     = u_mesh.gen_node[n].gen_live.u_router.port_region_i;
      assign view_in_flit[n]    = u_mesh.gen_node[n].gen_live.u_router.in_flit_i;
      assign view_in_credit[n]  = u_mesh.gen_node[n].gen_live.u_router.in_credit_o;
      assign view_out_flit[n]   = u_mesh.gen_node[n].gen_live.u_router.out_flit_o;
      assign view_out_credit[n] = u_mesh.gen_node[n].gen_live.u_router.out_credit_i;
      assign view_cfg_req[n]    = u_mesh.gen_node[n].gen_live.u_router.cfg_req_i;
      assign view_cfg_rsp[n]    = u_mesh.gen_node[n].gen_live.u_router.cfg_rsp_o;
      assign view_dest_valid[n] = u_mesh.gen_node[n].gen_live.u_router.dest_valid_o;
      assign view_idle[n]       = u_mesh.gen_node[n].gen_live.u_router.idle_o;
      assign view_route_err[n]  = u_mesh.gen_node[n].gen_live.u_router.route_err_o;
    end else begin : gen_hole
      assign view_rst_n[n]      = 1'b1;
      assign view_node_id[n]    = cld_node_t'(n);
      assign view_present[n]    = '0;
      assign view_region[n]     = '0;
      assign view_in_flit[n]    = '0;
      assign view_in_credit[n]  = '0;
      assign view_out_flit[n]   = '0;
      assign view_out_credit[n] = '0;
      assign view_cfg_req[n]    = '0;
      assign view_cfg_rsp[n]    = '0;
      assign view_dest_valid[n] = '0;
      assign view_idle[n]       = 1'b1;
      assign view_route_err[n]  = '0;
    end
  end

  // Check that every router input sees its sender and every output its receiver's credit
  always_comb begin
    for (int n = 0; n < Nodes; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        flit_t   flit;
        credit_t credit;
        flit   = '0;
        credit = '0;
        if (Live[n] && p == int'(PortLocal)) begin
          flit   = local_in_flit_i[n];
          credit = local_out_credit_i[n];
        end else if (Live[n] && Link[n][p] == Region) begin
          flit   = ap_in_flit_i[ap_at(n, p)];
          credit = ap_out_credit_i[ap_at(n, p)];
        end else if (Live[n] && Link[n][p] >= 0) begin
          flit   = view_out_flit[Link[n][p]][opposite(p)];
          credit = view_in_credit[Link[n][p]][opposite(p)];
        end
        flit_wrong[n][p]   = view_in_flit[n][p] != flit;
        credit_wrong[n][p] = view_out_credit[n][p] != credit;
      end
    end
  end

  // Check the tile and access-point links
  always_comb begin
    for (int n = 0; n < Nodes; n++) begin
      eject_wrong[n] = local_out_flit[n] != view_out_flit[n][PortLocal] ||
          local_in_credit[n] != view_in_credit[n][PortLocal];
    end
    for (int a = 0; a < NumAps; a++) begin
      ap_wrong[a] = ap_out_flit[a] != view_out_flit[ApNode[a]][ApDir[a]] ||
          ap_in_credit[a] != view_in_credit[ApNode[a]][ApDir[a]];
    end
  end

  // Check the straps, reset, configuration bus and status of every router
  always_comb begin
    for (int n = 0; n < Nodes; n++) begin
      strap_wrong[n] = Live[n] && (view_node_id[n] != cld_node_t'(n) ||
          view_present[n] != present_of(n) || view_region[n] != region_of(n) ||
          view_rst_n[n] != node_rst_ni[n] || view_cfg_req[n] != node_cfg_req_i[n]);
      status_wrong[n] = cfg_rsp[n] != view_cfg_rsp[n] || dest_valid[n] != view_dest_valid[n] ||
          idle[n] != view_idle[n] || route_err[n] != view_route_err[n];
    end
  end

`ifdef FORMAL
  // Proved properties
  always_comb begin
    assert (flit_wrong == '0);
    assert (credit_wrong == '0);
    assert (eject_wrong == '0);
    assert (ap_wrong == '0);
    assert (strap_wrong == '0);
    assert (status_wrong == '0);
  end
`endif

endmodule
