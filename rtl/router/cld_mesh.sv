// Router mesh with region holes

module cld_mesh
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned Nodes = num_nodes(CFG),
    localparam int unsigned NumAps = num_aps_total(CFG)
) (
    input logic clk_i,
    // Reset of each router from its node stage, by node id; entries under a region are unused.
    // Router assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    input logic [Nodes-1:0] node_rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    // verilator lint_on SYNCASYNCNET

    // Local ports, indexed by node id; entries under a region are unused
    // verilator lint_off UNUSEDSIGNAL
    input  flit_t   [Nodes-1:0] local_in_flit_i,
    output credit_t [Nodes-1:0] local_in_credit_o,
    output flit_t   [Nodes-1:0] local_out_flit_o,
    input  credit_t [Nodes-1:0] local_out_credit_i,
    // verilator lint_on UNUSEDSIGNAL

    // Access-point ports, indexed by global access-point number
    input  flit_t   [NumAps-1:0] ap_in_flit_i,
    output credit_t [NumAps-1:0] ap_in_credit_o,
    output flit_t   [NumAps-1:0] ap_out_flit_o,
    input  credit_t [NumAps-1:0] ap_out_credit_i,

    // Configuration and status, per node; requests of nodes under a region are unused
    // verilator lint_off UNUSEDSIGNAL
    input cld_cfgbus_req_t [Nodes-1:0] node_cfg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output cld_cfgbus_rsp_t [Nodes-1:0] cfg_rsp_o,
    output logic [Nodes-1:0][MaxNodes-1:0] dest_valid_o,
    output logic [Nodes-1:0] idle_o,
    output cld_route_err_t [Nodes-1:0] route_err_o
);

  // Router-side link bundles, indexed by node and port
  // Entries of nodes under a region are tied off and never read.
  // verilator lint_off UNUSEDSIGNAL
  flit_t   [Nodes-1:0][NumPorts-1:0] router_in_flit;
  credit_t [Nodes-1:0][NumPorts-1:0] router_in_credit;
  flit_t   [Nodes-1:0][NumPorts-1:0] router_out_flit;
  credit_t [Nodes-1:0][NumPorts-1:0] router_out_credit;
  // verilator lint_on UNUSEDSIGNAL

  // Opposite direction of a link
  function automatic int opposite(int dir);
    return (dir + 2) % 4;
  endfunction

  for (genvar n = 0; n < Nodes; n++) begin : gen_node
    if (node_live(CFG, n)) begin : gen_live
      localparam logic [NumPorts-1:0] Present = port_present(CFG, n);
      localparam logic [NumPorts-1:0] Region = port_region(CFG, n);

      // Place the router
      cld_router #(
          .CFG(CFG),
          .flit_t(flit_t),
          .credit_t(credit_t)
      ) u_router (
          .clk_i(clk_i),
          .rst_ni(node_rst_ni[n]),
          .node_id_i(cld_node_t'(n)),
          .port_present_i(Present),
          .port_region_i(Region),
          .in_flit_i(router_in_flit[n]),
          .in_credit_o(router_in_credit[n]),
          .out_flit_o(router_out_flit[n]),
          .out_credit_i(router_out_credit[n]),
          .cfg_req_i(node_cfg_req_i[n]),
          .cfg_rsp_o(cfg_rsp_o[n]),
          .dest_valid_o(dest_valid_o[n]),
          .idle_o(idle_o[n]),
          .route_err_o(route_err_o[n])
      );

      // Connect the local port
      assign router_in_flit[n][PortLocal]    = local_in_flit_i[n];
      assign router_out_credit[n][PortLocal] = local_out_credit_i[n];
      assign local_in_credit_o[n]            = router_in_credit[n][PortLocal];
      assign local_out_flit_o[n]             = router_out_flit[n][PortLocal];

      // Connect each direction to a router, an access point or nothing
      for (genvar d = 0; d < NumDirs; d++) begin : gen_dir
        localparam int Other = neighbour(CFG, n, d);
        if (Other >= 0 && node_live(CFG, Other)) begin : gen_link
          assign router_in_flit[n][d]    = router_out_flit[Other][opposite(d)];
          assign router_out_credit[n][d] = router_in_credit[Other][opposite(d)];
        end else if (Other >= 0) begin : gen_ap
          localparam int Ap = ap_index(CFG, n, d);
          assign router_in_flit[n][d]    = ap_in_flit_i[Ap];
          assign router_out_credit[n][d] = ap_out_credit_i[Ap];
          assign ap_in_credit_o[Ap]      = router_in_credit[n][d];
          assign ap_out_flit_o[Ap]       = router_out_flit[n][d];
        end else begin : gen_edge
          assign router_in_flit[n][d]    = '0;
          assign router_out_credit[n][d] = '0;
        end
      end
    end else begin : gen_hole
      // Tie off the node under a region
      assign router_in_flit[n]    = '0;
      assign router_in_credit[n]  = '0;
      assign router_out_flit[n]   = '0;
      assign router_out_credit[n] = '0;
      assign local_in_credit_o[n] = '0;
      assign local_out_flit_o[n]  = '0;
      assign cfg_rsp_o[n]         = '0;
      assign dest_valid_o[n]      = '0;
      assign idle_o[n]            = 1'b1;
      assign route_err_o[n]       = '0;
    end
  end

endmodule
