// Caldera-NoC shared definitions

package cld_pkg;

  // Mesh limits
  localparam int unsigned MaxMeshDim = 8;
  localparam int unsigned MaxNodes = MaxMeshDim * MaxMeshDim;
  localparam int unsigned MaxRegions = 4;
  localparam int unsigned MaxApsPerRegion = 16;
  localparam int unsigned MaxTotalAps = MaxRegions * MaxApsPerRegion;
  localparam int unsigned NodeWidth = 6;
  localparam int unsigned PortWidth = 3;

  // Router ports
  localparam int unsigned NumDirs = 4;
  localparam int unsigned NumPorts = 5;
  localparam logic [PortWidth-1:0] PortNorth = 3'd0;
  localparam logic [PortWidth-1:0] PortEast = 3'd1;
  localparam logic [PortWidth-1:0] PortSouth = 3'd2;
  localparam logic [PortWidth-1:0] PortWest = 3'd3;
  localparam logic [PortWidth-1:0] PortLocal = 3'd4;

  // Virtual channels
  localparam int unsigned NumVcs = 6;
  localparam int unsigned VcWidth = 3;
  localparam int unsigned VcDepth = 4;
  localparam int unsigned CreditWidth = 3;
  // Longest packet for which adaptive VC reuse before the last credit is deadlock free
  localparam int unsigned MaxPacketFlits = VcDepth + 1;
  localparam logic [VcWidth-1:0] VcReqEscape = 3'd0;
  localparam logic [VcWidth-1:0] VcReqAdaptive = 3'd1;
  localparam logic [VcWidth-1:0] VcReqExpress = 3'd2;
  localparam logic [VcWidth-1:0] VcRspEscape = 3'd3;
  localparam logic [VcWidth-1:0] VcRspAdaptive = 3'd4;
  localparam logic [VcWidth-1:0] VcRspExpress = 3'd5;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned ClassVcs = NumVcs / NumClasses;

  // Flit and bus widths of the shipped builds
  localparam int unsigned FlitWidth = 256;
  localparam int unsigned AddrWidth = 32;
  localparam int unsigned TileDataWidth = 128;
  localparam int unsigned TileIdWidth = 4;
  localparam int unsigned RegionDataWidth = 256;
  localparam int unsigned TargIdWidth = 5;
  localparam int unsigned RegionIdWidth = 8;
  localparam int unsigned BlockBytes = 128;
  localparam int unsigned WordBytes = 32;
  localparam int unsigned WordsPerBlock = BlockBytes / WordBytes;
  localparam int unsigned TagWidth = 7;

  // Configuration bus and APB
  localparam int unsigned ApbAddrWidth = 24;
  localparam int unsigned CfgOffsetWidth = 12;
  localparam int unsigned CfgAddrWidth = NodeWidth + CfgOffsetWidth;
  localparam int unsigned RegWidth = 32;
  localparam int unsigned PatienceWidth = 8;

  // Stream build sizes
  localparam int unsigned StreamFlows = 8;
  localparam int unsigned StreamSlots = 64;
  localparam int unsigned StreamMaxWindow = 64;
  localparam int unsigned StreamDefaultWindow = 16;
  localparam int unsigned StreamSeqWidth = 8;
  localparam int unsigned StreamWindowWidth = 7;

  // Build-time configuration
  typedef struct packed {
    int unsigned x0;
    int unsigned y0;
    int unsigned width;
    int unsigned height;
    logic [AddrWidth-1:0] addr_base;
    logic [AddrWidth-1:0] addr_mask;
    int unsigned num_ports;
  } cld_region_t;

  typedef struct packed {
    int unsigned mesh_x;
    int unsigned mesh_y;
    int unsigned num_regions;
    cld_region_t [MaxRegions-1:0] regions;
    int unsigned flit_width;
    int unsigned tile_data_width;
    int unsigned region_data_width;
    int unsigned rob_read_slots;
    int unsigned rob_write_entries;
    int unsigned targ_entries;
    int unsigned targ_express_entries;
    int unsigned tile_fifo_depth;
    int unsigned stream_flows;
    int unsigned stream_slots;
  } cld_cfg_t;

  localparam cld_region_t RegionNone = '{
      x0: 0,
      y0: 0,
      width: 0,
      height: 0,
      addr_base: '0,
      addr_mask: '0,
      num_ports: 0
  };

  // Activation buffer in the middle, weight memory on the west edge
  localparam cld_region_t RegionActivation = '{
      x0: 3,
      y0: 3,
      width: 2,
      height: 2,
      addr_base: 32'h8000_0000,
      addr_mask: 32'h00ff_ffff,
      num_ports: 4
  };

  localparam cld_region_t RegionWeights = '{
      x0: 0,
      y0: 2,
      width: 1,
      height: 4,
      addr_base: 32'h4000_0000,
      addr_mask: 32'h03ff_ffff,
      num_ports: 2
  };

  localparam cld_cfg_t CldDefaultCfg = '{
      mesh_x: 8,
      mesh_y: 8,
      num_regions: 2,
      regions: '{RegionNone, RegionNone, RegionWeights, RegionActivation},
      flit_width: FlitWidth,
      tile_data_width: TileDataWidth,
      region_data_width: RegionDataWidth,
      rob_read_slots: 64,
      rob_write_entries: 32,
      targ_entries: 32,
      targ_express_entries: 4,
      tile_fifo_depth: 8,
      stream_flows: StreamFlows,
      stream_slots: StreamSlots
  };

  // Small build for fast random runs: 4x4 with one 2x2 region in the middle
  localparam cld_region_t RegionSmall = '{
      x0: 1,
      y0: 1,
      width: 2,
      height: 2,
      addr_base: 32'h8000_0000,
      addr_mask: 32'h00ff_ffff,
      num_ports: 2
  };

  localparam cld_cfg_t CldSmallCfg = '{
      mesh_x: 4,
      mesh_y: 4,
      num_regions: 1,
      regions: '{RegionNone, RegionNone, RegionNone, RegionSmall},
      flit_width: FlitWidth,
      tile_data_width: TileDataWidth,
      region_data_width: RegionDataWidth,
      rob_read_slots: 64,
      rob_write_entries: 32,
      targ_entries: 32,
      targ_express_entries: 4,
      tile_fifo_depth: 8,
      stream_flows: StreamFlows,
      stream_slots: StreamSlots
  };

  // Link formats
  typedef logic [NodeWidth-1:0] cld_node_t;
  typedef logic [PortWidth-1:0] cld_port_t;
  typedef logic [VcWidth-1:0] cld_vc_t;

  typedef struct packed {
    cld_port_t port;
    cld_node_t node;
  } cld_endpoint_t;

  localparam int unsigned EndpointWidth = $bits(cld_endpoint_t);

  // Express schedule stamp, in cycles of a router's free-running counter
  localparam int unsigned DueWidth = 8;
  typedef logic [DueWidth-1:0] cld_due_t;

  // Express priority from lateness, three levels
  localparam int unsigned UrgencyWidth = 2;
  typedef logic [UrgencyWidth-1:0] cld_urgency_t;

  // Next-hop route carried beside a head flit
  typedef struct packed {
    cld_due_t due;
    logic unroutable;
    logic [NumDirs-1:0] adaptive;
    cld_port_t escape;
  } cld_route_t;

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [FlitWidth-1:0] payload;
  } cld_flit_t;

  // Credit return, with one allocation report per class for the adaptive input VCs
  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic [NumClasses-1:0] report;
  } cld_credit_t;

  // Control of a buffered flit, all that router stage 1 reads
  typedef struct packed {
    logic head;
    logic tail;
    cld_route_t route;
  } cld_front_t;

  // Routing table entry, also its register layout
  typedef struct packed {
    logic [NumDirs-1:0] adaptive;
    cld_port_t rsp_escape;
    logic rsp_valid;
    cld_port_t req_escape;
    logic req_valid;
  } cld_table_entry_t;

  localparam int unsigned TableEntryWidth = $bits(cld_table_entry_t);

  // Packet types
  typedef enum logic [2:0] {
    PktReadReq = 3'd0,
    PktWriteReq = 3'd1,
    PktReadRsp = 3'd2,
    PktWriteRsp = 3'd3,
    PktStreamData = 3'd4,
    PktStreamCredit = 3'd5
  } cld_pkt_type_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } cld_resp_e;

  // Head flit of the memory build; the destination sits at the lowest bits
  typedef struct packed {
    logic [BlockBytes-1:0] strb;
    logic [WordsPerBlock-1:0][1:0] rresp;
    logic [1:0] bresp;
    logic [1:0] word_first;
    logic [1:0] word_last;
    logic [AddrWidth-1:0] addr;
    logic [3:0] qos;
    logic [3:0] cache;
    logic [2:0] prot;
    logic express;
    logic [TagWidth-1:0] tag;
    cld_pkt_type_e pkt_type;
    cld_endpoint_t src;
    cld_endpoint_t dst;
  } cld_header_t;

  localparam int unsigned HeaderWidth = $bits(cld_header_t);

  // AXI4 tile port, 128-bit data
  typedef struct packed {
    logic [TileIdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
  } cld_tile_ax_t;

  typedef struct packed {
    logic [TileDataWidth-1:0] data;
    logic [TileDataWidth/8-1:0] strb;
    logic last;
  } cld_tile_w_t;

  typedef struct packed {
    logic [TileIdWidth-1:0] id;
    logic [1:0] resp;
  } cld_tile_b_t;

  typedef struct packed {
    logic [TileIdWidth-1:0] id;
    logic [TileDataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
  } cld_tile_r_t;

  typedef struct packed {
    cld_tile_ax_t aw;
    logic aw_valid;
    cld_tile_w_t w;
    logic w_valid;
    logic b_ready;
    cld_tile_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } cld_tile_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    cld_tile_b_t b;
    logic b_valid;
    logic ar_ready;
    cld_tile_r_t r;
    logic r_valid;
  } cld_tile_rsp_t;

  // AXI4 region port, 256-bit data; the target interface uses the low TargIdWidth id bits
  typedef struct packed {
    logic [RegionIdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
  } cld_region_ax_t;

  typedef struct packed {
    logic [RegionDataWidth-1:0] data;
    logic [RegionDataWidth/8-1:0] strb;
    logic last;
  } cld_region_w_t;

  typedef struct packed {
    logic [RegionIdWidth-1:0] id;
    logic [1:0] resp;
  } cld_region_b_t;

  typedef struct packed {
    logic [RegionIdWidth-1:0] id;
    logic [RegionDataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
  } cld_region_r_t;

  typedef struct packed {
    cld_region_ax_t aw;
    logic aw_valid;
    cld_region_w_t w;
    logic w_valid;
    logic b_ready;
    cld_region_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } cld_region_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    cld_region_b_t b;
    logic b_valid;
    logic ar_ready;
    cld_region_r_t r;
    logic r_valid;
  } cld_region_rsp_t;

  // Initiator clock crossing: packed write word from the tile side
  localparam int unsigned WordOffsetWidth = $clog2(WordBytes);

  typedef struct packed {
    logic [AddrWidth-1:WordOffsetWidth] word_addr;
    logic [WordBytes*8-1:0] data;
    logic [WordBytes-1:0] strb;
    logic chunk_last;
    logic burst_last;
  } cld_wpack_t;

  // Initiator clock crossing: one or two read beats of one 32-byte word
  typedef struct packed {
    logic [TileIdWidth-1:0] id;
    logic [WordBytes*8-1:0] data;
    logic second;
    logic [1:0] half;
    logic [1:0][1:0] resp;
    logic [1:0] last;
  } cld_rpack_t;

  // AXI burst types
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  // APB4
  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic [2:0] pprot;
    logic psel;
    logic penable;
    logic pwrite;
    logic [RegWidth-1:0] pwdata;
    logic [RegWidth/8-1:0] pstrb;
  } cld_apb_req_t;

  typedef struct packed {
    logic pready;
    logic [RegWidth-1:0] prdata;
    logic pslverr;
  } cld_apb_rsp_t;

  // AXI4-Stream tile port, 128-bit data; one type for both directions.
  // Transmit: tdest names the destination endpoint, tid and tuser are ignored.
  // Receive: tid names the source endpoint, tdest the receiving endpoint and
  // tuser marks an error beat.
  typedef struct packed {
    logic tvalid;
    logic [TileDataWidth-1:0] tdata;
    logic [TileDataWidth/8-1:0] tkeep;
    logic tlast;
    cld_endpoint_t tdest;
    cld_endpoint_t tid;
    logic tuser;
  } cld_tile_axis_t;

  // AXI4-Stream access-point port, 256-bit data, same field rules
  typedef struct packed {
    logic tvalid;
    logic [RegionDataWidth-1:0] tdata;
    logic [RegionDataWidth/8-1:0] tkeep;
    logic tlast;
    cld_endpoint_t tdest;
    cld_endpoint_t tid;
    logic tuser;
  } cld_ap_axis_t;

  typedef struct packed {logic tready;} cld_axis_ready_t;

  // Stream word between an endpoint's tile side and its network side
  typedef struct packed {
    logic [WordBytes*8-1:0] data;
    logic [WordBytes-1:0] keep;
    logic last;
    logic single;
    logic error;
    cld_endpoint_t peer;
  } cld_stream_word_t;

  // Head flit of the stream build; the routing fields match cld_header_t
  typedef struct packed {
    logic [BlockBytes-1:0] keep;
    logic [1:0] word_last;
    logic last_single;
    logic frame_last;
    logic frame_abort;
    logic [StreamWindowWidth-1:0] credits;
    logic [StreamSeqWidth-1:0] seq;
    logic express;
    cld_pkt_type_e pkt_type;
    cld_endpoint_t src;
    cld_endpoint_t dst;
  } cld_stream_header_t;

  // Configuration bus: broadcast request, one-cycle registered response per node
  typedef struct packed {
    logic valid;
    logic write;
    cld_node_t node;
    logic [CfgOffsetWidth-1:0] offset;
    logic [RegWidth-1:0] wdata;
    logic drain;
    logic [PatienceWidth-1:0] patience;
  } cld_cfgbus_req_t;

  typedef struct packed {
    logic ack;
    logic err;
    logic [RegWidth-1:0] rdata;
  } cld_cfgbus_rsp_t;

  // Node register map (offsets inside a node's block)
  localparam logic [CfgOffsetWidth-1:0] OffsetTable = 12'h000;
  localparam logic [CfgOffsetWidth-1:0] OffsetNiCtrl = 12'h400;
  localparam logic [CfgOffsetWidth-1:0] OffsetNiBucketRate = 12'h404;
  localparam logic [CfgOffsetWidth-1:0] OffsetNiBucketDepth = 12'h408;
  localparam logic [CfgOffsetWidth-1:0] OffsetNiLatReadMax = 12'h40c;
  localparam logic [CfgOffsetWidth-1:0] OffsetNiLatWriteMax = 12'h410;
  localparam logic [CfgOffsetWidth-1:0] OffsetNiLatThreshold = 12'h414;
  localparam logic [CfgOffsetWidth-1:0] OffsetNiLatStatus = 12'h418;
  localparam logic [CfgOffsetWidth-1:0] OffsetApTable = 12'h800;

  // Stream endpoint blocks (stream build): one 0x100 block per endpoint port
  localparam logic [CfgOffsetWidth-1:0] OffsetStreamBase = 12'h800;
  localparam int unsigned StreamBlockBytes = 'h100;
  localparam logic [7:0] OffsetStreamCtrl = 8'h00;
  localparam logic [7:0] OffsetStreamBucketRate = 8'h04;
  localparam logic [7:0] OffsetStreamBucketDepth = 8'h08;
  localparam logic [7:0] OffsetStreamStatus = 8'h0c;
  localparam logic [7:0] OffsetStreamTxFlow = 8'h40;
  localparam logic [7:0] OffsetStreamRxFlow = 8'h80;
  localparam logic [7:0] OffsetStreamRxWindow = 8'h84;

  // Error reports to the configuration block
  typedef struct packed {
    logic valid;
    cld_node_t node;
    cld_port_t in_port;
    cld_endpoint_t dst;
    logic rsp_class;
  } cld_route_err_t;

  typedef struct packed {
    logic valid;
    cld_node_t node;
    cld_endpoint_t dst;
  } cld_unroute_t;

  // Combined status returned through the configuration tree
  typedef struct packed {
    cld_cfgbus_rsp_t rsp;
    logic idle;
    logic irq;
    cld_route_err_t route_err;
    logic route_err_multiple;
    cld_unroute_t unroute;
    logic unroute_multiple;
  } cld_cfg_status_t;

  // Request held by a tree stage in reset, as cld_cfg drives it during its own reset
  // The patience must be 6 or more, so that a head waiting for an adaptive VC outlasts the
  // six-cycle hold of a five-flit packet on it and its allocation report.
  localparam logic [PatienceWidth-1:0] CfgPatienceReset = 8'd16;

  localparam cld_cfgbus_req_t CfgBusReqReset = '{
      valid: 1'b0,
      write: 1'b0,
      node: '0,
      offset: '0,
      wdata: '0,
      drain: 1'b1,
      patience: CfgPatienceReset
  };

  // Status of a tree input with nothing behind it
  localparam cld_cfg_status_t CfgStatusIdle = '{
      rsp: '0,
      idle: 1'b1,
      irq: 1'b0,
      route_err: '0,
      route_err_multiple: 1'b0,
      unroute: '0,
      unroute_multiple: 1'b0
  };

  // Merge two statuses of one cycle
  // Each log keeps the valid report of the lower node and flags any second report, so the
  // report that reaches cld_cfg is the lowest-numbered one of its cycle wherever they met.
  function automatic cld_cfg_status_t cfg_status_merge(cld_cfg_status_t a, cld_cfg_status_t b);
    cld_cfg_status_t merged;
    merged.rsp = a.rsp | b.rsp;
    merged.idle = a.idle & b.idle;
    merged.irq = a.irq | b.irq;

    merged.route_err_multiple = a.route_err_multiple | b.route_err_multiple |
        (a.route_err.valid & b.route_err.valid);
    if (b.route_err.valid && (!a.route_err.valid || b.route_err.node < a.route_err.node)) begin
      merged.route_err = b.route_err;
    end else begin
      merged.route_err = a.route_err;
    end

    merged.unroute_multiple = a.unroute_multiple | b.unroute_multiple |
        (a.unroute.valid & b.unroute.valid);
    if (b.unroute.valid && (!a.unroute.valid || b.unroute.node < a.unroute.node)) begin
      merged.unroute = b.unroute;
    end else begin
      merged.unroute = a.unroute;
    end
    return merged;
  endfunction

  // Topology helpers, evaluated at elaboration only

  function automatic int num_nodes(cld_cfg_t cfg);
    return cfg.mesh_x * cfg.mesh_y;
  endfunction

  function automatic int node_x(cld_cfg_t cfg, int node);
    return node % cfg.mesh_x;
  endfunction

  function automatic int node_y(cld_cfg_t cfg, int node);
    return node / cfg.mesh_x;
  endfunction

  // Return the region covering (x, y), or -1
  function automatic int region_at(cld_cfg_t cfg, int x, int y);
    int found;
    found = -1;
    for (int r = 0; r < cfg.num_regions; r++) begin
      if (x >= int'(cfg.regions[r].x0) && x < int'(cfg.regions[r].x0 + cfg.regions[r].width) &&
          y >= int'(cfg.regions[r].y0) && y < int'(cfg.regions[r].y0 + cfg.regions[r].height)) begin
        found = r;
      end
    end
    return found;
  endfunction

  function automatic bit in_mesh(cld_cfg_t cfg, int x, int y);
    return x >= 0 && y >= 0 && x < int'(cfg.mesh_x) && y < int'(cfg.mesh_y);
  endfunction

  function automatic bit node_live(cld_cfg_t cfg, int node);
    return region_at(cfg, node_x(cfg, node), node_y(cfg, node)) < 0;
  endfunction

  function automatic int dir_dx(int dir);
    return (dir == 1) ? 1 : (dir == 3) ? -1 : 0;
  endfunction

  function automatic int dir_dy(int dir);
    return (dir == 0) ? 1 : (dir == 2) ? -1 : 0;
  endfunction

  // Neighbour node in direction dir, or -1 outside the mesh
  function automatic int neighbour(cld_cfg_t cfg, int node, int dir);
    int x;
    int y;
    x = node_x(cfg, node) + dir_dx(dir);
    y = node_y(cfg, node) + dir_dy(dir);
    return in_mesh(cfg, x, y) ? y * cfg.mesh_x + x : -1;
  endfunction

  // Ports of a live router that lead somewhere (mesh neighbour or region)
  function automatic logic [NumPorts-1:0] port_present(cld_cfg_t cfg, int node);
    logic [NumPorts-1:0] mask;
    mask = '0;
    if (node_live(cfg, node)) begin
      mask[PortLocal] = 1'b1;
      for (int d = 0; d < NumDirs; d++) begin
        mask[d] = neighbour(cfg, node, d) >= 0;
      end
    end
    return mask;
  endfunction

  // Ports of a live router that face a region (access points)
  function automatic logic [NumPorts-1:0] port_region(cld_cfg_t cfg, int node);
    logic [NumPorts-1:0] mask;
    int n;
    mask = '0;
    if (node_live(cfg, node)) begin
      for (int d = 0; d < NumDirs; d++) begin
        n = neighbour(cfg, node, d);
        mask[d] = n >= 0 && !node_live(cfg, n);
      end
    end
    return mask;
  endfunction

  function automatic int num_tiles(cld_cfg_t cfg);
    int count;
    count = 0;
    for (int n = 0; n < num_nodes(cfg); n++) count += node_live(cfg, n) ? 1 : 0;
    return count;
  endfunction

  // Node of tile t, counting live nodes in id order
  function automatic int tile_node(cld_cfg_t cfg, int tile);
    int count;
    int found;
    count = 0;
    found = -1;
    for (int n = 0; n < num_nodes(cfg); n++) begin
      if (node_live(cfg, n)) begin
        if (count == tile) found = n;
        count++;
      end
    end
    return found;
  endfunction

  function automatic int node_tile(cld_cfg_t cfg, int node);
    int count;
    int found;
    count = 0;
    found = -1;
    for (int n = 0; n < num_nodes(cfg); n++) begin
      if (node_live(cfg, n)) begin
        if (n == node) found = count;
        count++;
      end
    end
    return found;
  endfunction

  // Walk the border of region r: south side west to east, east side south to
  // north, north side east to west, west side north to south. Position k of the
  // walk gives the outside router and the direction from it into the region.
  function automatic int border_length(cld_cfg_t cfg, int r);
    return 2 * int'(cfg.regions[r].width + cfg.regions[r].height);
  endfunction

  function automatic int border_x(cld_cfg_t cfg, int r, int k);
    int w;
    int h;
    w = cfg.regions[r].width;
    h = cfg.regions[r].height;
    if (k < w) return cfg.regions[r].x0 + k;
    if (k < w + h) return cfg.regions[r].x0 + w;
    if (k < 2 * w + h) return cfg.regions[r].x0 + w - 1 - (k - w - h);
    return int'(cfg.regions[r].x0) - 1;
  endfunction

  function automatic int border_y(cld_cfg_t cfg, int r, int k);
    int w;
    int h;
    w = cfg.regions[r].width;
    h = cfg.regions[r].height;
    if (k < w) return int'(cfg.regions[r].y0) - 1;
    if (k < w + h) return cfg.regions[r].y0 + (k - w);
    if (k < 2 * w + h) return cfg.regions[r].y0 + h;
    return cfg.regions[r].y0 + h - 1 - (k - 2 * w - h);
  endfunction

  function automatic int border_dir(cld_cfg_t cfg, int r, int k);
    int w;
    int h;
    w = cfg.regions[r].width;
    h = cfg.regions[r].height;
    if (k < w) return int'(PortNorth);
    if (k < w + h) return int'(PortWest);
    if (k < 2 * w + h) return int'(PortSouth);
    return int'(PortEast);
  endfunction

  function automatic bit border_is_ap(cld_cfg_t cfg, int r, int k);
    int x;
    int y;
    x = border_x(cfg, r, k);
    y = border_y(cfg, r, k);
    return in_mesh(cfg, x, y) && region_at(cfg, x, y) < 0;
  endfunction

  function automatic int num_aps(cld_cfg_t cfg, int r);
    int count;
    count = 0;
    for (int k = 0; k < border_length(cfg, r); k++) count += border_is_ap(cfg, r, k) ? 1 : 0;
    return count;
  endfunction

  // Border position of access point ap of region r
  function automatic int ap_border_pos(cld_cfg_t cfg, int r, int ap);
    int count;
    int found;
    count = 0;
    found = -1;
    for (int k = 0; k < border_length(cfg, r); k++) begin
      if (border_is_ap(cfg, r, k)) begin
        if (count == ap) found = k;
        count++;
      end
    end
    return found;
  endfunction

  function automatic int ap_node(cld_cfg_t cfg, int r, int ap);
    int k;
    k = ap_border_pos(cfg, r, ap);
    return border_y(cfg, r, k) * cfg.mesh_x + border_x(cfg, r, k);
  endfunction

  function automatic int ap_dir(cld_cfg_t cfg, int r, int ap);
    return border_dir(cfg, r, ap_border_pos(cfg, r, ap));
  endfunction

  // First global access-point index of region r
  function automatic int ap_base(cld_cfg_t cfg, int r);
    int count;
    count = 0;
    for (int q = 0; q < r; q++) count += num_aps(cfg, q);
    return count;
  endfunction

  function automatic int num_aps_total(cld_cfg_t cfg);
    return ap_base(cfg, cfg.num_regions);
  endfunction

  // Region AXI port serving access point ap of region r
  function automatic int ap_axi_port(cld_cfg_t cfg, int r, int ap);
    return (ap * int'(cfg.regions[r].num_ports)) / num_aps(cfg, r);
  endfunction

  // First global AXI port index of region r
  function automatic int axi_port_base(cld_cfg_t cfg, int r);
    int count;
    count = 0;
    for (int q = 0; q < r; q++) count += cfg.regions[q].num_ports;
    return count;
  endfunction

  function automatic int num_axi_ports_total(cld_cfg_t cfg);
    return axi_port_base(cfg, cfg.num_regions);
  endfunction

  // Access points served by one AXI port of region r
  function automatic int aps_per_axi_port_max(cld_cfg_t cfg, int r);
    int best;
    int count;
    best = 0;
    for (int p = 0; p < int'(cfg.regions[r].num_ports); p++) begin
      count = 0;
      for (int ap = 0; ap < num_aps(cfg, r); ap++) count += (ap_axi_port(cfg, r, ap) == p) ? 1 : 0;
      if (count > best) best = count;
    end
    return best;
  endfunction

  // Global access-point index of the access point at (node, dir), or -1
  function automatic int ap_index(cld_cfg_t cfg, int node, int dir);
    int found;
    found = -1;
    for (int r = 0; r < cfg.num_regions; r++) begin
      for (int ap = 0; ap < num_aps(cfg, r); ap++) begin
        if (ap_node(cfg, r, ap) == node && ap_dir(cfg, r, ap) == dir) found = ap_base(cfg, r) + ap;
      end
    end
    return found;
  endfunction

  // Access points attached to a node, as a mask over global access-point indices
  function automatic logic [MaxTotalAps-1:0] aps_at_node(cld_cfg_t cfg, int node);
    logic [MaxTotalAps-1:0] mask;
    mask = '0;
    for (int r = 0; r < cfg.num_regions; r++) begin
      for (int ap = 0; ap < num_aps(cfg, r); ap++) begin
        if (ap_node(cfg, r, ap) == node) mask[ap_base(cfg, r)+ap] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Levels of the configuration tree above the nodes: the root's block covers the mesh
  function automatic int cfg_tree_levels(cld_cfg_t cfg);
    int levels;
    levels = 1;
    while ((1 << levels) < int'(cfg.mesh_x) || (1 << levels) < int'(cfg.mesh_y)) levels++;
    return levels;
  endfunction

  // Quarters hang from the root through a repeater, because that hop spans four tiles
  function automatic bit cfg_tree_repeaters(cld_cfg_t cfg);
    return cfg_tree_levels(cfg) >= 3;
  endfunction

  // Registers from the request register of cld_cfg to the units of a node, and from a unit's
  // answer register to cld_cfg
  function automatic int cfg_tree_depth(cld_cfg_t cfg);
    return cfg_tree_levels(cfg) + 1 + (cfg_tree_repeaters(cfg) ? 1 : 0);
  endfunction

  function automatic int clog2_min1(int value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  // Index of the set bit of a one-hot vector of up to 64 bits, zero when none is set.
  // Callers pass the vector widened to 64 bits and take the low bits of the result,
  // so the OR tree that synthesis builds covers only the bits that exist.
  function automatic logic [5:0] onehot_index(logic [63:0] onehot);
    logic [5:0] index;
    index = '0;
    for (int i = 0; i < 64; i++) begin
      index = index | (onehot[i] ? 6'(i) : 6'd0);
    end
    return index;
  endfunction

endpackage
