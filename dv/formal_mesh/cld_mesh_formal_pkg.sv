// Mesh proof configuration and flit

package cld_mesh_formal_pkg;
  import cld_pkg::*;

  localparam int unsigned Endpoints = 12;
  localparam int unsigned EndpointIndexWidth = 4;
  localparam int unsigned SeqWidth = 3;

  // 3x3 mesh with a 1x1 region at the centre, served by one AXI port
  localparam cld_region_t RegionCentre = '{
      x0: 1,
      y0: 1,
      width: 1,
      height: 1,
      addr_base: 32'h8000_0000,
      addr_mask: 32'h00ff_ffff,
      num_ports: 1
  };

  localparam cld_cfg_t MeshCfg = '{
      mesh_x: 3,
      mesh_y: 3,
      num_regions: 1,
      regions: '{RegionNone, RegionNone, RegionNone, RegionCentre},
      flit_width: 32,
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

  // Narrow payload; the destination stays at the low bits, where the router reads it
  typedef struct packed {
    logic mark;
    logic [EndpointIndexWidth-1:0] src;
    logic [SeqWidth-1:0] seq;
    cld_endpoint_t dst;
  } mesh_tag_t;

  localparam int unsigned PayloadWidth = $bits(mesh_tag_t);

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [PayloadWidth-1:0] payload;
  } mesh_flit_t;

endpackage
