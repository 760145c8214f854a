// Initiator chunk decode

module cld_ni_net_decode
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    localparam int unsigned ApWidth = 4,
    localparam int unsigned ApEntries = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Chunk at the head of its stream
    input logic                 valid_i,
    input logic                 issue_i,
    input logic                 clear_i,
    input logic [AddrWidth-1:0] addr_i,
    input logic [          3:0] qos_i,
    input logic                 forbidden_i,
    input logic                 hazard_i,

    // Tables and settings
    input logic [MaxRegions-1:0][ApEntries-1:0][ApWidth-1:0] ap_table_i,
    input logic [  MaxNodes-1:0]                             dest_valid_i,
    input logic                                              express_enable_i,
    input logic [           3:0]                             qos_threshold_i,

    // Decoded chunk
    output logic                issuable_o,
    output logic                local_o,
    output logic          [1:0] resp_o,
    output logic                unroutable_o,
    output cld_endpoint_t       dst_o,
    output logic                express_o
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

  logic                                 hit;
  logic          [RegionIndexWidth-1:0] region;
  logic          [ EntryIndexWidth-1:0] entry;
  logic          [         ApWidth-1:0] ap;
  cld_endpoint_t                        dst;

  logic                                 hit_q;
  logic                                 routable_q;
  logic                                 express_q;
  logic                                 hazard_q;
  logic                                 fresh_q;
  cld_endpoint_t                        dst_q;

  // Match the region windows
  always_comb begin
    hit    = 1'b0;
    region = '0;
    for (int r = int'(CFG.num_regions) - 1; r >= 0; r--) begin
      if ((addr_i & ~CFG.regions[r].addr_mask) == CFG.regions[r].addr_base) begin
        hit    = 1'b1;
        region = RegionIndexWidth'(r);
      end
    end
  end

  // Pick the access point for the block
  assign entry = addr_i[EntryLow+:EntryIndexWidth];
  assign ap = ap_table_i[region][entry];
  assign dst = ApEndpoints[region][ap];

  // Decode one cycle ahead of issue
  // The decode is redone every cycle while a chunk waits, so it sees table and hazard
  // changes at most one cycle late, and a new chunk gets one cycle of decode first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q      <= 1'b0;
      routable_q <= 1'b0;
      express_q  <= 1'b0;
      hazard_q   <= 1'b0;
      fresh_q    <= 1'b0;
    end else begin
      hit_q      <= hit;
      routable_q <= dest_valid_i[dst.node];
      express_q  <= express_enable_i && (qos_i >= qos_threshold_i);
      hazard_q   <= hazard_i;
      fresh_q    <= valid_i && !issue_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    dst_q <= dst;
  end

  // Classify the chunk
  always_comb begin
    local_o = 1'b1;
    resp_o  = RespOkay;
    if (forbidden_i) begin
      resp_o = RespSlvErr;
    end else if (!hit_q || !routable_q) begin
      resp_o = RespDecErr;
    end else begin
      local_o = 1'b0;
    end
  end

  assign issuable_o = valid_i && fresh_q && !hazard_q;
  assign unroutable_o = hit_q && !routable_q && !forbidden_i;
  assign dst_o = dst_q;
  assign express_o = express_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> issuable_o)
  else $error("cld_ni_net_decode: chunk issued before its decode settled");
`endif

endmodule
