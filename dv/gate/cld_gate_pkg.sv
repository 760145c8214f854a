// Gate-level test configuration

package cld_gate_pkg;
  import cld_pkg::*;

  // One region cell east of the only router, reached through one access point
  localparam cld_region_t RegionGate = '{
      x0: 1,
      y0: 0,
      width: 1,
      height: 1,
      addr_base: 32'h8000_0000,
      addr_mask: 32'h00ff_ffff,
      num_ports: 1
  };

  localparam cld_cfg_t CldGateCfg = '{
      mesh_x: 2,
      mesh_y: 1,
      num_regions: 1,
      regions: '{RegionNone, RegionNone, RegionNone, RegionGate},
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
endpackage
