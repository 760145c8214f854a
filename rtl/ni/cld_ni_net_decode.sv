// Initiator address decode

module cld_ni_net_decode
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    localparam int unsigned ApWidth = 4,
    localparam int unsigned ApEntries = 8
) (
    input  logic          [ AddrWidth-1:0]                             addr_i,
    input  logic          [MaxRegions-1:0][ApEntries-1:0][ApWidth-1:0] ap_table_i,
    output logic                                                       hit_o,
    output cld_endpoint_t                                              dst_o
);

  localparam int unsigned RegionIndexWidth = $clog2(MaxRegions);
  localparam int unsigned EntryIndexWidth = $clog2(ApEntries);
  localparam int unsigned EntryLow = $clog2(BlockBytes);

  typedef cld_endpoint_t [MaxRegions-1:0][MaxApsPerRegion-1:0] endpoint_table_t;

  // Endpoint of every access point, fixed by the configuration
  function automatic endpoint_table_t ap_endpoints();
    endpoint_table_t endpoints;
    endpoints = '0;
    for (int r = 0; r < int'(CFG.num_regions); r++) begin
      for (int ap = 0; ap < num_aps(CFG, r); ap++) begin
        endpoints[r][ap].node = NodeWidth'(ap_node(CFG, r, ap));
        endpoints[r][ap].port = PortWidth'(ap_dir(CFG, r, ap));
      end
    end
    return endpoints;
  endfunction

  localparam endpoint_table_t ApEndpoints = ap_endpoints();

  logic [RegionIndexWidth-1:0] region;
  logic [ EntryIndexWidth-1:0] entry;
  logic [         ApWidth-1:0] ap;

  // Match the region windows
  always_comb begin
    hit_o  = 1'b0;
    region = '0;
    for (int r = int'(CFG.num_regions) - 1; r >= 0; r--) begin
      if ((addr_i & ~CFG.regions[r].addr_mask) == CFG.regions[r].addr_base) begin
        hit_o  = 1'b1;
        region = RegionIndexWidth'(r);
      end
    end
  end

  // Pick the access point for the block
  assign entry = addr_i[EntryLow+:EntryIndexWidth];
  assign ap = ap_table_i[region][entry];
  assign dst_o = ApEndpoints[region][ap];

endmodule
