// Synthesis wrappers

package cld_syn_pkg;
  import cld_pkg::*;

  // Keep the destination endpoint at the low payload bits, where the router reads it
  localparam int unsigned NarrowPayloadWidth = 64;

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [NarrowPayloadWidth-1:0] payload;
  } cld_narrow_flit_t;
endpackage

// Router with a 64-bit payload for placement runs
module cld_syn_router_narrow
  import cld_pkg::*;
  import cld_syn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cld_node_t node_id_i,
    input logic [NumPorts-1:0] port_present_i,
    input logic [NumPorts-1:0] port_region_i,

    input  cld_narrow_flit_t [NumPorts-1:0] in_flit_i,
    output cld_credit_t      [NumPorts-1:0] in_credit_o,
    output cld_narrow_flit_t [NumPorts-1:0] out_flit_o,
    input  cld_credit_t      [NumPorts-1:0] out_credit_i,

    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic [MaxNodes-1:0] dest_valid_o,
    output logic idle_o,
    output cld_route_err_t route_err_o
);

  cld_router #(
      .CFG     (CldDefaultCfg),
      .flit_t  (cld_narrow_flit_t),
      .credit_t(cld_credit_t)
  ) u_router (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_id_i     (node_id_i),
      .port_present_i(port_present_i),
      .port_region_i (port_region_i),
      .in_flit_i     (in_flit_i),
      .in_credit_o   (in_credit_o),
      .out_flit_o    (out_flit_o),
      .out_credit_i  (out_credit_i),
      .cfg_req_i     (cfg_req_i),
      .cfg_rsp_o     (cfg_rsp_o),
      .dest_valid_o  (dest_valid_o),
      .idle_o        (idle_o),
      .route_err_o   (route_err_o)
  );

endmodule

// Region wrapper of the west region
module cld_syn_region_wrap_west
  import cld_pkg::*;
#(
    localparam int unsigned Region = 1,
    localparam int unsigned NumAps = num_aps(CldDefaultCfg, Region),
    localparam int unsigned NumAxiPorts = CldDefaultCfg.regions[Region].num_ports
) (
    input logic clk_i,
    input logic rst_ni,

    input  cld_flit_t   [NumAps-1:0] ap_flit_i,
    output cld_credit_t [NumAps-1:0] ap_credit_o,
    output cld_flit_t   [NumAps-1:0] ap_flit_o,
    input  cld_credit_t [NumAps-1:0] ap_credit_i,

    output cld_region_req_t [NumAxiPorts-1:0] axi_req_o,
    input  cld_region_rsp_t [NumAxiPorts-1:0] axi_rsp_i,

    output logic [NumAps-1:0] idle_o
);

  cld_region_wrap #(
      .CFG   (CldDefaultCfg),
      .REGION(Region)
  ) u_wrap (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ap_flit_i  (ap_flit_i),
      .ap_credit_o(ap_credit_o),
      .ap_flit_o  (ap_flit_o),
      .ap_credit_i(ap_credit_i),
      .axi_req_o  (axi_req_o),
      .axi_rsp_i  (axi_rsp_i),
      .idle_o     (idle_o)
  );

endmodule

// Region stream wrapper of the west region
module cld_syn_region_wrap_stream_west
  import cld_pkg::*;
#(
    localparam int unsigned Region = 1,
    localparam int unsigned NumAps = num_aps(CldDefaultCfg, Region)
) (
    input logic clk_i,
    input logic rst_ni,

    input  cld_flit_t   [NumAps-1:0] ap_flit_i,
    output cld_credit_t [NumAps-1:0] ap_credit_o,
    output cld_flit_t   [NumAps-1:0] ap_flit_o,
    input  cld_credit_t [NumAps-1:0] ap_credit_i,

    input  cld_ap_axis_t    [NumAps-1:0] ap_tx_i,
    output cld_axis_ready_t [NumAps-1:0] ap_tx_ready_o,
    output cld_ap_axis_t    [NumAps-1:0] ap_rx_o,
    input  cld_axis_ready_t [NumAps-1:0] ap_rx_ready_i,

    input logic [NumAps-1:0][MaxNodes-1:0] dest_valid_i,

    input  cld_cfgbus_req_t              cfg_req_i,
    output cld_cfgbus_rsp_t [NumAps-1:0] cfg_rsp_o,
    output logic            [NumAps-1:0] idle_o,
    output cld_unroute_t    [NumAps-1:0] unroute_o,
    output logic            [NumAps-1:0] irq_o
);

  cld_region_wrap_stream #(
      .CFG   (CldDefaultCfg),
      .REGION(Region)
  ) u_wrap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ap_flit_i    (ap_flit_i),
      .ap_credit_o  (ap_credit_o),
      .ap_flit_o    (ap_flit_o),
      .ap_credit_i  (ap_credit_i),
      .ap_tx_i      (ap_tx_i),
      .ap_tx_ready_o(ap_tx_ready_o),
      .ap_rx_o      (ap_rx_o),
      .ap_rx_ready_i(ap_rx_ready_i),
      .dest_valid_i (dest_valid_i),
      .cfg_req_i    (cfg_req_i),
      .cfg_rsp_o    (cfg_rsp_o),
      .idle_o       (idle_o),
      .unroute_o    (unroute_o),
      .irq_o        (irq_o)
  );

endmodule

// Clock crossings of the initiator
module cld_syn_ni_init_cross
  import cld_pkg::*;
(
    input logic clk_tile_i,
    input logic rst_tile_ni,
    output logic tile_active_o,

    input  cld_tile_ax_t tile_aw_i,
    input  logic         tile_aw_valid_i,
    output logic         tile_aw_ready_o,
    input  cld_tile_ax_t tile_ar_i,
    input  logic         tile_ar_valid_i,
    output logic         tile_ar_ready_o,
    input  cld_wpack_t   tile_w_i,
    input  logic         tile_w_valid_i,
    output logic         tile_w_ready_o,
    output cld_rpack_t   tile_r_o,
    output logic         tile_r_valid_o,
    input  logic         tile_r_ready_i,
    output cld_tile_b_t  tile_b_o,
    output logic         tile_b_valid_o,
    input  logic         tile_b_ready_i,

    input logic clk_noc_i,
    input logic rst_noc_ni,
    input logic tile_open_i,
    output logic noc_active_o,

    output cld_tile_ax_t noc_aw_o,
    output logic         noc_aw_valid_o,
    input  logic         noc_aw_ready_i,
    output cld_tile_ax_t noc_ar_o,
    output logic         noc_ar_valid_o,
    input  logic         noc_ar_ready_i,
    output cld_wpack_t   noc_w_o,
    output logic         noc_w_valid_o,
    input  logic         noc_w_ready_i,
    input  cld_rpack_t   noc_r_i,
    input  logic         noc_r_valid_i,
    output logic         noc_r_ready_o,
    input  cld_tile_b_t  noc_b_i,
    input  logic         noc_b_valid_i,
    output logic         noc_b_ready_o
);

  localparam int unsigned Crossings = 5;
  localparam int unsigned Depth = CldDefaultCfg.tile_fifo_depth;

  logic tile_rst_n;
  logic cross_noc_rst_n;
  logic [Crossings-1:0] tile_side_active;
  logic [Crossings-1:0] noc_side_active;

  // Synchronize the tile reset
  cld_rst_sync u_tile_rst_sync (
      .clk_i (clk_tile_i),
      .rst_ni(rst_tile_ni),
      .rst_no(tile_rst_n)
  );

  // Hold the crossings after a tile reset, as the initiator does
  assign cross_noc_rst_n = rst_noc_ni & tile_open_i;
  assign tile_active_o   = &tile_side_active;
  assign noc_active_o    = &noc_side_active;

  // Cross write requests
  cld_async_fifo #(
      .T    (cld_tile_ax_t),
      .DEPTH(Depth)
  ) u_aw_cross (
      .wr_clk_i   (clk_tile_i),
      .wr_rst_ni  (tile_rst_n),
      .wr_valid_i (tile_aw_valid_i),
      .wr_ready_o (tile_aw_ready_o),
      .wr_data_i  (tile_aw_i),
      .wr_active_o(tile_side_active[0]),
      .rd_clk_i   (clk_noc_i),
      .rd_rst_ni  (cross_noc_rst_n),
      .rd_valid_o (noc_aw_valid_o),
      .rd_ready_i (noc_aw_ready_i),
      .rd_data_o  (noc_aw_o),
      .rd_active_o(noc_side_active[0])
  );

  // Cross read requests
  cld_async_fifo #(
      .T    (cld_tile_ax_t),
      .DEPTH(Depth)
  ) u_ar_cross (
      .wr_clk_i   (clk_tile_i),
      .wr_rst_ni  (tile_rst_n),
      .wr_valid_i (tile_ar_valid_i),
      .wr_ready_o (tile_ar_ready_o),
      .wr_data_i  (tile_ar_i),
      .wr_active_o(tile_side_active[1]),
      .rd_clk_i   (clk_noc_i),
      .rd_rst_ni  (cross_noc_rst_n),
      .rd_valid_o (noc_ar_valid_o),
      .rd_ready_i (noc_ar_ready_i),
      .rd_data_o  (noc_ar_o),
      .rd_active_o(noc_side_active[1])
  );

  // Cross packed write data
  cld_async_fifo #(
      .T    (cld_wpack_t),
      .DEPTH(Depth)
  ) u_w_cross (
      .wr_clk_i   (clk_tile_i),
      .wr_rst_ni  (tile_rst_n),
      .wr_valid_i (tile_w_valid_i),
      .wr_ready_o (tile_w_ready_o),
      .wr_data_i  (tile_w_i),
      .wr_active_o(tile_side_active[2]),
      .rd_clk_i   (clk_noc_i),
      .rd_rst_ni  (cross_noc_rst_n),
      .rd_valid_o (noc_w_valid_o),
      .rd_ready_i (noc_w_ready_i),
      .rd_data_o  (noc_w_o),
      .rd_active_o(noc_side_active[2])
  );

  // Cross read data
  cld_async_fifo #(
      .T    (cld_rpack_t),
      .DEPTH(Depth)
  ) u_r_cross (
      .wr_clk_i   (clk_noc_i),
      .wr_rst_ni  (cross_noc_rst_n),
      .wr_valid_i (noc_r_valid_i),
      .wr_ready_o (noc_r_ready_o),
      .wr_data_i  (noc_r_i),
      .wr_active_o(noc_side_active[3]),
      .rd_clk_i   (clk_tile_i),
      .rd_rst_ni  (tile_rst_n),
      .rd_valid_o (tile_r_valid_o),
      .rd_ready_i (tile_r_ready_i),
      .rd_data_o  (tile_r_o),
      .rd_active_o(tile_side_active[3])
  );

  // Cross write responses
  cld_async_fifo #(
      .T    (cld_tile_b_t),
      .DEPTH(Depth)
  ) u_b_cross (
      .wr_clk_i   (clk_noc_i),
      .wr_rst_ni  (cross_noc_rst_n),
      .wr_valid_i (noc_b_valid_i),
      .wr_ready_o (noc_b_ready_o),
      .wr_data_i  (noc_b_i),
      .wr_active_o(noc_side_active[4]),
      .rd_clk_i   (clk_tile_i),
      .rd_rst_ni  (tile_rst_n),
      .rd_valid_o (tile_b_valid_o),
      .rd_ready_i (tile_b_ready_i),
      .rd_data_o  (tile_b_o),
      .rd_active_o(tile_side_active[4])
  );

endmodule

// Narrow flit of the reduced router
package cld_syn_reduced_pkg;
  import cld_pkg::*;

  // Keep the destination endpoint and one data bit, so the crossbar still carries a payload
  localparam int unsigned ReducedPayloadWidth = 10;

  // Hold four table entries, because the stage-1 path never reads the tables
  localparam int unsigned ReducedTableNodes = 4;

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [ReducedPayloadWidth-1:0] payload;
  } cld_reduced_flit_t;
endpackage

// Router with full control and a reduced payload and table for layout runs
module cld_syn_router_reduced
  import cld_pkg::*;
  import cld_syn_reduced_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cld_node_t node_id_i,
    input logic [NumPorts-1:0] port_present_i,
    input logic [NumPorts-1:0] port_region_i,

    input  cld_reduced_flit_t [NumPorts-1:0] in_flit_i,
    output cld_credit_t       [NumPorts-1:0] in_credit_o,
    output cld_reduced_flit_t [NumPorts-1:0] out_flit_o,
    input  cld_credit_t       [NumPorts-1:0] out_credit_i,

    input cld_cfgbus_req_t cfg_req_i,
    output cld_cfgbus_rsp_t cfg_rsp_o,
    output logic [MaxNodes-1:0] dest_valid_o,
    output logic idle_o,
    output cld_route_err_t route_err_o
);

  cld_router #(
      .CFG        (CldDefaultCfg),
      .flit_t     (cld_reduced_flit_t),
      .credit_t   (cld_credit_t),
      .TABLE_NODES(ReducedTableNodes)
  ) u_router (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_id_i     (node_id_i),
      .port_present_i(port_present_i),
      .port_region_i (port_region_i),
      .in_flit_i     (in_flit_i),
      .in_credit_o   (in_credit_o),
      .out_flit_o    (out_flit_o),
      .out_credit_i  (out_credit_i),
      .cfg_req_i     (cfg_req_i),
      .cfg_rsp_o     (cfg_rsp_o),
      .dest_valid_o  (dest_valid_o),
      .idle_o        (idle_o),
      .route_err_o   (route_err_o)
  );

endmodule

// Reduced reorder buffer
package cld_syn_rob_pkg;
  import cld_pkg::*;

  // Keep all 64 read slots, so the four banks still map to the RAM macros
  localparam int unsigned ReducedWriteEntries = 8;

  function automatic cld_cfg_t reduced_rob_cfg();
    cld_cfg_t cfg;
    cfg = CldDefaultCfg;
    cfg.rob_write_entries = ReducedWriteEntries;
    return cfg;
  endfunction

  localparam cld_cfg_t ReducedRobCfg = reduced_rob_cfg();
endpackage

// Reorder buffer with every read slot and eight write entries for layout runs
module cld_syn_ni_rob_reduced
  import cld_pkg::*;
  import cld_syn_rob_pkg::*;
#(
    localparam int unsigned Slots = ReducedRobCfg.rob_read_slots,
    localparam int unsigned Entries = ReducedRobCfg.rob_write_entries,
    localparam int unsigned SlotWidth = $clog2(Slots),
    localparam int unsigned EntryWidth = $clog2(Entries),
    localparam int unsigned OffsetWidth = $clog2(BlockBytes),
    localparam int unsigned BeatsWidth = OffsetWidth + 1,
    localparam int unsigned LatencyWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   rd_rsv_valid_i,
    output logic                   rd_rsv_ready_o,
    input  logic [TileIdWidth-1:0] rd_rsv_id_i,
    input  logic [OffsetWidth-1:0] rd_rsv_offset_i,
    input  logic [            2:0] rd_rsv_size_i,
    input  logic [ BeatsWidth-1:0] rd_rsv_beats_i,
    input  logic                   rd_rsv_first_i,
    input  logic                   rd_rsv_last_i,
    input  logic                   rd_rsv_local_i,
    input  logic [            1:0] rd_rsv_resp_i,
    output logic [  SlotWidth-1:0] rd_rsv_slot_o,

    input  logic                   wr_rsv_valid_i,
    output logic                   wr_rsv_ready_o,
    input  logic [TileIdWidth-1:0] wr_rsv_id_i,
    input  logic                   wr_rsv_first_i,
    input  logic                   wr_rsv_last_i,
    input  logic                   wr_rsv_local_i,
    input  logic [            1:0] wr_rsv_resp_i,
    output logic [ EntryWidth-1:0] wr_rsv_entry_o,
    input  logic                   wr_cut_i,

    input cld_flit_t rsp_flit_i,

    output logic        r_valid_o,
    input  logic        r_ready_i,
    output cld_rpack_t  r_o,
    output logic        b_valid_o,
    input  logic        b_ready_i,
    output cld_tile_b_t b_o,

    input  logic                    flush_i,
    output logic [       Slots-1:0] rd_waiting_o,
    output logic [     Entries-1:0] wr_pending_o,
    output logic                    empty_o,
    output logic                    lat_rd_valid_o,
    output logic [LatencyWidth-1:0] lat_rd_o,
    output logic                    lat_wr_valid_o,
    output logic [LatencyWidth-1:0] lat_wr_o
);

  cld_ni_rob #(
      .CFG     (ReducedRobCfg),
      .flit_t  (cld_flit_t),
      .rpack_t (cld_rpack_t),
      .tile_b_t(cld_tile_b_t)
  ) u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_rsv_valid_i (rd_rsv_valid_i),
      .rd_rsv_ready_o (rd_rsv_ready_o),
      .rd_rsv_id_i    (rd_rsv_id_i),
      .rd_rsv_offset_i(rd_rsv_offset_i),
      .rd_rsv_size_i  (rd_rsv_size_i),
      .rd_rsv_beats_i (rd_rsv_beats_i),
      .rd_rsv_first_i (rd_rsv_first_i),
      .rd_rsv_last_i  (rd_rsv_last_i),
      .rd_rsv_local_i (rd_rsv_local_i),
      .rd_rsv_resp_i  (rd_rsv_resp_i),
      .rd_rsv_slot_o  (rd_rsv_slot_o),
      .wr_rsv_valid_i (wr_rsv_valid_i),
      .wr_rsv_ready_o (wr_rsv_ready_o),
      .wr_rsv_id_i    (wr_rsv_id_i),
      .wr_rsv_first_i (wr_rsv_first_i),
      .wr_rsv_last_i  (wr_rsv_last_i),
      .wr_rsv_local_i (wr_rsv_local_i),
      .wr_rsv_resp_i  (wr_rsv_resp_i),
      .wr_rsv_entry_o (wr_rsv_entry_o),
      .wr_cut_i       (wr_cut_i),
      .rsp_flit_i     (rsp_flit_i),
      .r_valid_o      (r_valid_o),
      .r_ready_i      (r_ready_i),
      .r_o            (r_o),
      .b_valid_o      (b_valid_o),
      .b_ready_i      (b_ready_i),
      .b_o            (b_o),
      .flush_i        (flush_i),
      .rd_waiting_o   (rd_waiting_o),
      .wr_pending_o   (wr_pending_o),
      .empty_o        (empty_o),
      .lat_rd_valid_o (lat_rd_valid_o),
      .lat_rd_o       (lat_rd_o),
      .lat_wr_valid_o (lat_wr_valid_o),
      .lat_wr_o       (lat_wr_o)
  );

endmodule

// Units of the initiator network side around the reorder buffer
// The issue logic, the ordering records and the hazard compare sit in cld_ni_init_net
// itself, so the hazard flags, the issue strobes and the packet descriptors are ports here.
module cld_syn_ni_init_net
  import cld_pkg::*;
  import cld_ni_net_pkg::*;
#(
    localparam int unsigned LatencyWidth = 16
) (
    input logic      clk_i,
    input logic      rst_ni,
    input cld_node_t node_id_i,
    input logic      clear_i,

    input  cld_tile_ax_t aw_i,
    input  logic         aw_valid_i,
    output logic         aw_ready_o,
    input  cld_tile_ax_t ar_i,
    input  logic         ar_valid_i,
    output logic         ar_ready_o,
    input  cld_wpack_t   w_i,
    input  logic         w_valid_i,
    output logic         w_ready_o,

    output cld_rd_chunk_t       rd_chunk_o,
    output logic                rd_chunk_valid_o,
    input  logic                rd_issue_i,
    input  logic                rd_hazard_i,
    output logic                rd_issuable_o,
    output logic                rd_local_o,
    output logic          [1:0] rd_resp_o,
    output logic                rd_unroutable_o,
    output cld_endpoint_t       rd_dst_o,
    output logic                rd_express_o,

    output cld_wr_chunk_t       wr_chunk_o,
    output logic                wr_chunk_valid_o,
    input  logic                wr_issue_i,
    input  logic                wr_hazard_i,
    output logic                wr_issuable_o,
    output logic                wr_local_o,
    output logic          [1:0] wr_resp_o,
    output logic                wr_unroutable_o,
    output cld_endpoint_t       wr_dst_o,
    output logic                wr_express_o,

    input  cld_inj_desc_t       desc_i,
    input  logic          [1:0] desc_valid_i,
    output logic          [1:0] desc_ready_o,
    output logic                inject_idle_o,

    output cld_flit_t                  inj_flit_o,
    input  cld_credit_t                inj_credit_i,
    input  cld_flit_t                  ej_flit_i,
    output cld_credit_t                ej_credit_o,
    output cld_flit_t                  rsp_flit_o,
    input  logic        [MaxNodes-1:0] dest_valid_i,

    input  cld_cfgbus_req_t                    cfg_req_i,
    output cld_cfgbus_rsp_t                    cfg_rsp_o,
    input  logic                               lat_rd_valid_i,
    input  logic            [LatencyWidth-1:0] lat_rd_i,
    input  logic                               lat_wr_valid_i,
    input  logic            [LatencyWidth-1:0] lat_wr_i,
    output logic                               irq_o
);

  localparam int unsigned ApWidth = 4;
  localparam int unsigned ApEntries = 8;
  localparam int unsigned DataWidth = WordBytes * 8;

  logic express_enable;
  logic [3:0] qos_threshold;
  logic [7:0] bucket_rate;
  logic [3:0] bucket_depth;
  logic [MaxRegions-1:0][ApEntries-1:0][ApWidth-1:0] ap_table;
  logic [WriteBuffers-1:0] release_buffers;
  logic [WriteBuffers-1:0][WordsPerBlock-1:0][DataWidth-1:0] write_data;
  logic [AddrWidth-1:0] wr_addr;

  // Registers
  cld_ni_net_regs #(
      .CFG(CldDefaultCfg)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .node_id_i       (node_id_i),
      .cfg_req_i       (cfg_req_i),
      .cfg_rsp_o       (cfg_rsp_o),
      .express_enable_o(express_enable),
      .qos_threshold_o (qos_threshold),
      .bucket_rate_o   (bucket_rate),
      .bucket_depth_o  (bucket_depth),
      .ap_table_o      (ap_table),
      .lat_rd_valid_i  (lat_rd_valid_i),
      .lat_rd_i        (lat_rd_i),
      .lat_wr_valid_i  (lat_wr_valid_i),
      .lat_wr_i        (lat_wr_i),
      .irq_o           (irq_o)
  );

  // Split reads
  cld_ni_net_read_split #(
      .ax_t(cld_tile_ax_t)
  ) u_read_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .ar_i         (ar_i),
      .ar_valid_i   (ar_valid_i),
      .ar_ready_o   (ar_ready_o),
      .chunk_o      (rd_chunk_o),
      .chunk_valid_o(rd_chunk_valid_o),
      .chunk_ready_i(rd_issue_i)
  );

  // Collect write chunks
  cld_ni_net_write_collect #(
      .ax_t   (cld_tile_ax_t),
      .wpack_t(cld_wpack_t)
  ) u_write_collect (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .aw_i         (aw_i),
      .aw_valid_i   (aw_valid_i),
      .aw_ready_o   (aw_ready_o),
      .w_i          (w_i),
      .w_valid_i    (w_valid_i),
      .w_ready_o    (w_ready_o),
      .chunk_o      (wr_chunk_o),
      .chunk_valid_o(wr_chunk_valid_o),
      .chunk_ready_i(wr_issue_i),
      .chunk_keep_i (!wr_local_o),
      .release_i    (release_buffers),
      .data_o       (write_data)
  );

  // Decode each stream
  assign wr_addr = {wr_chunk_o.block, BlockOffsetWidth'(0)};

  cld_ni_net_decode #(
      .CFG(CldDefaultCfg)
  ) u_rd_decode (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (rd_chunk_valid_o),
      .issue_i         (rd_issue_i),
      .clear_i         (clear_i),
      .addr_i          (rd_chunk_o.addr),
      .qos_i           (rd_chunk_o.qos),
      .forbidden_i     (rd_chunk_o.forbidden),
      .hazard_i        (rd_hazard_i),
      .ap_table_i      (ap_table),
      .dest_valid_i    (dest_valid_i),
      .express_enable_i(express_enable),
      .qos_threshold_i (qos_threshold),
      .issuable_o      (rd_issuable_o),
      .local_o         (rd_local_o),
      .resp_o          (rd_resp_o),
      .unroutable_o    (rd_unroutable_o),
      .dst_o           (rd_dst_o),
      .express_o       (rd_express_o)
  );

  cld_ni_net_decode #(
      .CFG(CldDefaultCfg)
  ) u_wr_decode (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (wr_chunk_valid_o),
      .issue_i         (wr_issue_i),
      .clear_i         (clear_i),
      .addr_i          (wr_addr),
      .qos_i           (wr_chunk_o.qos),
      .forbidden_i     (wr_chunk_o.forbidden),
      .hazard_i        (wr_hazard_i),
      .ap_table_i      (ap_table),
      .dest_valid_i    (dest_valid_i),
      .express_enable_i(express_enable),
      .qos_threshold_i (qos_threshold),
      .issuable_o      (wr_issuable_o),
      .local_o         (wr_local_o),
      .resp_o          (wr_resp_o),
      .unroutable_o    (wr_unroutable_o),
      .dst_o           (wr_dst_o),
      .express_o       (wr_express_o)
  );

  // Inject packets
  cld_ni_net_inject #(
      .flit_t  (cld_flit_t),
      .credit_t(cld_credit_t)
  ) u_inject (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .desc_i        (desc_i),
      .desc_valid_i  (desc_valid_i),
      .desc_ready_o  (desc_ready_o),
      .wdata_i       (write_data),
      .release_o     (release_buffers),
      .bucket_rate_i (bucket_rate),
      .bucket_depth_i(bucket_depth),
      .flit_o        (inj_flit_o),
      .credit_i      (inj_credit_i),
      .idle_o        (inject_idle_o)
  );

  // Eject responses
  cld_ni_net_eject #(
      .flit_t  (cld_flit_t),
      .credit_t(cld_credit_t)
  ) u_eject (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flit_i    (ej_flit_i),
      .credit_o  (ej_credit_o),
      .rsp_flit_o(rsp_flit_o)
  );

endmodule

// Flit of the reduced target interface
package cld_syn_targ_pkg;
  import cld_pkg::*;

  // Carry the header and the first data bits, because the request side reads only the header
  // fields from a flit and stores data words without looking at them
  localparam int unsigned HeaderPayloadWidth = HeaderWidth;

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [HeaderPayloadWidth-1:0] payload;
  } cld_header_flit_t;
endpackage

// Target interface with a header-wide link payload for layout runs
module cld_syn_ni_axi_targ_reduced
  import cld_pkg::*;
  import cld_syn_targ_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cld_endpoint_t endpoint_i,

    input  cld_header_flit_t ej_flit_i,
    output cld_credit_t      ej_credit_o,
    output cld_header_flit_t inj_flit_o,
    input  cld_credit_t      inj_credit_i,

    output cld_region_req_t axi_req_o,
    input  cld_region_rsp_t axi_rsp_i,

    output logic idle_o
);

  cld_ni_axi_targ #(
      .CFG      (CldDefaultCfg),
      .axi_req_t(cld_region_req_t),
      .axi_rsp_t(cld_region_rsp_t),
      .flit_t   (cld_header_flit_t),
      .credit_t (cld_credit_t)
  ) u_targ (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .endpoint_i  (endpoint_i),
      .ej_flit_i   (ej_flit_i),
      .ej_credit_o (ej_credit_o),
      .inj_flit_o  (inj_flit_o),
      .inj_credit_i(inj_credit_i),
      .axi_req_o   (axi_req_o),
      .axi_rsp_i   (axi_rsp_i),
      .idle_o      (idle_o)
  );

endmodule
