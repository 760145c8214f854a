// Caldera-NoC stream build

module cld_noc_stream
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type tile_axis_t = cld_tile_axis_t,
    parameter type ap_axis_t = cld_ap_axis_t,
    parameter type ready_t = cld_axis_ready_t,
    parameter type apb_req_t = cld_apb_req_t,
    parameter type apb_rsp_t = cld_apb_rsp_t,
    parameter type flit_t = cld_flit_t,
    parameter type credit_t = cld_credit_t,
    localparam int unsigned NumTiles = num_tiles(CFG),
    localparam int unsigned NumAps = num_aps_total(CFG)
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic clk_tile,
    // Tile resets enter the crossings, which combine the raw resets of both domains, and
    // assertions sample them in their disable conditions.
    // verilator lint_off SYNCASYNCNET
    input logic [NumTiles-1:0] rst_tile_n,
    // verilator lint_on SYNCASYNCNET

    // Tile stream ports, in tile order (live nodes by id)
    input  tile_axis_t [NumTiles-1:0] tile_tx_i,
    output ready_t     [NumTiles-1:0] tile_tx_ready_o,
    output tile_axis_t [NumTiles-1:0] tile_rx_o,
    input  ready_t     [NumTiles-1:0] tile_rx_ready_i,

    // Access-point stream ports, region 0 first
    input  ap_axis_t [NumAps-1:0] ap_tx_i,
    output ready_t   [NumAps-1:0] ap_tx_ready_o,
    output ap_axis_t [NumAps-1:0] ap_rx_o,
    input  ready_t   [NumAps-1:0] ap_rx_ready_i,

    // Configuration
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic irq_o
);

  localparam int unsigned Nodes = num_nodes(CFG);

  // Network reset release
  logic rst_noc_sync_n;

  cld_rst_sync u_rst_sync (
      .clk_i (clk_noc),
      .rst_ni(rst_noc_n),
      .rst_no(rst_noc_sync_n)
  );

  // Mesh and configuration
  // Local-port entries of nodes under a region are tied off and unread
  /* verilator lint_off UNUSEDSIGNAL */
  flit_t [Nodes-1:0] local_in_flit;
  credit_t [Nodes-1:0] local_in_credit;
  flit_t [Nodes-1:0] local_out_flit;
  credit_t [Nodes-1:0] local_out_credit;
  flit_t [NumAps-1:0] ap_in_flit;
  credit_t [NumAps-1:0] ap_in_credit;
  flit_t [NumAps-1:0] ap_out_flit;
  credit_t [NumAps-1:0] ap_out_credit;
  cld_cfgbus_rsp_t [Nodes-1:0] ni_cfg_rsp;
  logic [Nodes-1:0][MaxNodes-1:0] dest_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Nodes-1:0] ni_idle;
  cld_unroute_t [Nodes-1:0] ni_unroute;
  logic [Nodes-1:0] ni_irq;

  logic [NumAps-1:0][MaxNodes-1:0] ap_dest_valid;
  cld_cfgbus_rsp_t [NumAps-1:0] ap_cfg_rsp;
  logic [NumAps-1:0] ap_idle;
  cld_unroute_t [NumAps-1:0] ap_unroute;
  logic [NumAps-1:0] ap_irq;

  // Nodes under a region have no units, and only a region's origin feeds its wrapper
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off SYNCASYNCNET
  logic [Nodes-1:0] node_rst_n;
  // verilator lint_on SYNCASYNCNET
  cld_cfgbus_req_t [Nodes-1:0] node_cfg_req;
  // verilator lint_on UNUSEDSIGNAL

  cld_noc_core #(
      .CFG(CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .flit_t(flit_t),
      .credit_t(credit_t)
  ) u_core (
      .clk_i(clk_noc),
      .rst_ni(rst_noc_sync_n),
      .local_in_flit_i(local_in_flit),
      .local_in_credit_o(local_in_credit),
      .local_out_flit_o(local_out_flit),
      .local_out_credit_i(local_out_credit),
      .dest_valid_o(dest_valid),
      .ni_cfg_rsp_i(ni_cfg_rsp),
      .ni_idle_i(ni_idle),
      .ni_unroute_i(ni_unroute),
      .ni_irq_i(ni_irq),
      .ap_in_flit_i(ap_in_flit),
      .ap_in_credit_o(ap_in_credit),
      .ap_out_flit_o(ap_out_flit),
      .ap_out_credit_i(ap_out_credit),
      .ap_dest_valid_o(ap_dest_valid),
      .ap_cfg_rsp_i(ap_cfg_rsp),
      .ap_idle_i(ap_idle),
      .ap_unroute_i(ap_unroute),
      .ap_irq_i(ap_irq),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .irq_o(irq_o),
      .node_rst_no(node_rst_n),
      .node_cfg_req_o(node_cfg_req)
  );

  // Tile endpoints, one per live node
  for (genvar node = 0; node < Nodes; node++) begin : g_node
    if (node_live(CFG, node)) begin : g_tile
      localparam int unsigned Tile = node_tile(CFG, node);

      cld_ni_stream #(
          .CFG(CFG),
          .tile_axis_t(tile_axis_t),
          .ready_t(ready_t),
          .flit_t(flit_t),
          .credit_t(credit_t)
      ) u_ni (
          .clk_tile_i(clk_tile),
          .rst_tile_ni(rst_tile_n[Tile]),
          .tx_i(tile_tx_i[Tile]),
          .tx_ready_o(tile_tx_ready_o[Tile]),
          .rx_o(tile_rx_o[Tile]),
          .rx_ready_i(tile_rx_ready_i[Tile]),
          .clk_noc_i(clk_noc),
          .rst_noc_ni(node_rst_n[node]),
          .node_id_i(cld_node_t'(node)),
          .inj_flit_o(local_in_flit[node]),
          .inj_credit_i(local_in_credit[node]),
          .ej_flit_i(local_out_flit[node]),
          .ej_credit_o(local_out_credit[node]),
          .dest_valid_i(dest_valid[node]),
          .cfg_req_i(node_cfg_req[node]),
          .cfg_rsp_o(ni_cfg_rsp[node]),
          .idle_o(ni_idle[node]),
          .unroute_o(ni_unroute[node]),
          .irq_o(ni_irq[node])
      );
    end else begin : g_hole
      assign local_in_flit[node] = '0;
      assign local_out_credit[node] = '0;
      assign ni_cfg_rsp[node] = '0;
      assign ni_idle[node] = 1'b1;
      assign ni_unroute[node] = '0;
      assign ni_irq[node] = 1'b0;
    end
  end

  // Region wrappers
  for (genvar region = 0; region < CFG.num_regions; region++) begin : g_region
    localparam int unsigned ApBase = ap_base(CFG, region);
    localparam int unsigned ApCount = num_aps(CFG, region);
    // The wrapper's node stage is the one in the middle of its region, so that no access point
    // is more than two tiles from it.
    localparam int unsigned Middle =
        (CFG.regions[region].y0 + CFG.regions[region].height / 2) * CFG.mesh_x +
        CFG.regions[region].x0 + CFG.regions[region].width / 2;

    cld_region_wrap_stream #(
        .CFG(CFG),
        .REGION(region),
        .ap_axis_t(ap_axis_t),
        .ready_t(ready_t),
        .flit_t(flit_t),
        .credit_t(credit_t)
    ) u_wrap (
        .clk_i(clk_noc),
        .rst_ni(node_rst_n[Middle]),
        .ap_flit_i(ap_out_flit[ApBase+:ApCount]),
        .ap_credit_o(ap_out_credit[ApBase+:ApCount]),
        .ap_flit_o(ap_in_flit[ApBase+:ApCount]),
        .ap_credit_i(ap_in_credit[ApBase+:ApCount]),
        .ap_tx_i(ap_tx_i[ApBase+:ApCount]),
        .ap_tx_ready_o(ap_tx_ready_o[ApBase+:ApCount]),
        .ap_rx_o(ap_rx_o[ApBase+:ApCount]),
        .ap_rx_ready_i(ap_rx_ready_i[ApBase+:ApCount]),
        .dest_valid_i(ap_dest_valid[ApBase+:ApCount]),
        .cfg_req_i(node_cfg_req[Middle]),
        .cfg_rsp_o(ap_cfg_rsp[ApBase+:ApCount]),
        .idle_o(ap_idle[ApBase+:ApCount]),
        .unroute_o(ap_unroute[ApBase+:ApCount]),
        .irq_o(ap_irq[ApBase+:ApCount])
    );
  end

endmodule
