// Initiator registers and latency monitors

module cld_ni_net_regs
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    localparam int unsigned ApWidth = 4,
    localparam int unsigned ApEntries = 8,
    localparam int unsigned LatencyWidth = 16
) (
    input logic      clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input cld_node_t node_id_i,

    // Configuration bus
    // Drain and patience are taken elsewhere.
    // verilator lint_off UNUSEDSIGNAL
    input  cld_cfgbus_req_t cfg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output cld_cfgbus_rsp_t cfg_rsp_o,

    // Settings
    output logic                                              express_enable_o,
    output logic [           3:0]                             qos_threshold_o,
    output logic [           7:0]                             bucket_rate_o,
    output logic [           3:0]                             bucket_depth_o,
    output logic [MaxRegions-1:0][ApEntries-1:0][ApWidth-1:0] ap_table_o,

    // Latency samples
    input  logic                    lat_rd_valid_i,
    input  logic [LatencyWidth-1:0] lat_rd_i,
    input  logic                    lat_wr_valid_i,
    input  logic [LatencyWidth-1:0] lat_wr_i,
    output logic                    irq_o
);

  localparam logic [CfgOffsetWidth-1:0] ApTableMask = 12'hf80;
  localparam int unsigned RegionIndexWidth = $clog2(MaxRegions);
  localparam int unsigned EntryIndexWidth = $clog2(ApEntries);

  typedef logic [MaxRegions-1:0][ApEntries-1:0][ApWidth-1:0] ap_table_t;

  // Access points per region, and the reset table that spreads blocks over them
  function automatic logic [MaxRegions-1:0][ApWidth:0] ap_counts();
    logic [MaxRegions-1:0][ApWidth:0] counts;
    counts = '0;
    for (int r = 0; r < int'(CFG.num_regions); r++) begin
      counts[r] = (ApWidth + 1)'(num_aps(CFG, r));
    end
    return counts;
  endfunction

  function automatic ap_table_t ap_table_reset();
    ap_table_t table_value;
    table_value = '0;
    for (int r = 0; r < int'(CFG.num_regions); r++) begin
      for (int e = 0; e < int'(ApEntries); e++) begin
        table_value[r][e] = ApWidth'(e % num_aps(CFG, r));
      end
    end
    return table_value;
  endfunction

  localparam logic [MaxRegions-1:0][ApWidth:0] ApCounts = ap_counts();
  localparam ap_table_t ApTableReset = ap_table_reset();

  logic                             mine;
  logic                             write;
  logic      [  CfgOffsetWidth-1:0] offset;
  // Every register is narrower than the bus.
  // verilator lint_off UNUSEDSIGNAL
  logic      [        RegWidth-1:0] wdata;
  // verilator lint_on UNUSEDSIGNAL
  logic                             ap_access;
  logic      [RegionIndexWidth-1:0] ap_region;
  logic      [ EntryIndexWidth-1:0] ap_entry;
  logic                             ap_refused;
  logic                             hit;
  logic                             refused;
  logic      [        RegWidth-1:0] rdata;

  logic                             express_enable_q;
  logic      [                 3:0] qos_threshold_q;
  logic      [                 7:0] bucket_rate_q;
  logic      [                 3:0] bucket_depth_q;
  logic      [    LatencyWidth-1:0] lat_rd_max_q;
  logic      [    LatencyWidth-1:0] lat_wr_max_q;
  logic      [    LatencyWidth-1:0] lat_threshold_q;
  logic      [                 1:0] lat_status_q;
  ap_table_t                        ap_table_q;

  // Decode the access
  assign mine = cfg_req_i.valid && cfg_req_i.node == node_id_i;
  assign write = cfg_req_i.write;
  assign offset = cfg_req_i.offset;
  assign wdata = cfg_req_i.wdata;
  assign ap_region = offset[EntryIndexWidth+2+:RegionIndexWidth];
  assign ap_entry = offset[2+:EntryIndexWidth];
  assign ap_access = ((offset & ApTableMask) == OffsetApTable) && (offset[1:0] == 2'b00) &&
      (32'(ap_region) < CFG.num_regions);
  assign ap_refused = write && ({1'b0, wdata[ApWidth-1:0]} >= ApCounts[ap_region]);

  always_comb begin
    hit = 1'b1;
    refused = 1'b0;
    rdata = '0;
    unique case (offset)
      OffsetNiCtrl: rdata = {24'b0, qos_threshold_q, 3'b0, express_enable_q};
      OffsetNiBucketRate: rdata = {24'b0, bucket_rate_q};
      OffsetNiBucketDepth: rdata = {28'b0, bucket_depth_q};
      OffsetNiLatReadMax: rdata = {16'b0, lat_rd_max_q};
      OffsetNiLatWriteMax: rdata = {16'b0, lat_wr_max_q};
      OffsetNiLatThreshold: rdata = {16'b0, lat_threshold_q};
      OffsetNiLatStatus: rdata = {30'b0, lat_status_q};
      default: begin
        hit = ap_access;
        refused = ap_refused;
        rdata = {28'b0, ap_table_q[ap_region][ap_entry]};
      end
    endcase
  end

  // Answer the access
  cld_cfgbus_answer u_answer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(mine && hit),
      .write_i (write),
      .refuse_i(refused),
      .rdata_i (rdata),
      .rsp_o   (cfg_rsp_o)
  );

  // Write settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_enable_q <= 1'b0;
      qos_threshold_q <= 4'hf;
      bucket_rate_q <= 8'd13;
      bucket_depth_q <= 4'd4;
      lat_threshold_q <= '1;
      ap_table_q <= ApTableReset;
    end else if (mine && write) begin
      unique case (offset)
        OffsetNiCtrl: begin
          express_enable_q <= wdata[0];
          qos_threshold_q  <= wdata[7:4];
        end
        OffsetNiBucketRate:   bucket_rate_q <= wdata[7:0];
        OffsetNiBucketDepth:  bucket_depth_q <= wdata[3:0];
        OffsetNiLatThreshold: lat_threshold_q <= wdata[LatencyWidth-1:0];
        default: begin
          if (ap_access && !ap_refused) begin
            ap_table_q[ap_region][ap_entry] <= wdata[ApWidth-1:0];
          end
        end
      endcase
    end
  end

  // Track the largest latencies
  // A clearing write and a new sample in the same cycle keep the sample.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_rd_max_q <= '0;
      lat_wr_max_q <= '0;
      lat_status_q <= '0;
    end else begin
      if (mine && write && offset == OffsetNiLatReadMax) begin
        lat_rd_max_q <= lat_rd_valid_i ? lat_rd_i : '0;
      end else if (lat_rd_valid_i && lat_rd_i > lat_rd_max_q) begin
        lat_rd_max_q <= lat_rd_i;
      end

      if (mine && write && offset == OffsetNiLatWriteMax) begin
        lat_wr_max_q <= lat_wr_valid_i ? lat_wr_i : '0;
      end else if (lat_wr_valid_i && lat_wr_i > lat_wr_max_q) begin
        lat_wr_max_q <= lat_wr_i;
      end

      if (mine && write && offset == OffsetNiLatStatus) begin
        lat_status_q <= lat_status_q & ~wdata[1:0];
      end
      if (lat_rd_valid_i && lat_rd_i > lat_threshold_q) begin
        lat_status_q[0] <= 1'b1;
      end
      if (lat_wr_valid_i && lat_wr_i > lat_threshold_q) begin
        lat_status_q[1] <= 1'b1;
      end
    end
  end

  assign irq_o = |lat_status_q;
  assign express_enable_o = express_enable_q;
  assign qos_threshold_o = qos_threshold_q;
  assign bucket_rate_o = bucket_rate_q;
  assign bucket_depth_o = bucket_depth_q;
  assign ap_table_o = ap_table_q;

`ifndef SYNTHESIS
  // Assertions
  for (genvar r = 0; r < MaxRegions; r++) begin : gen_ap_checks
    for (genvar e = 0; e < ApEntries; e++) begin : gen_entry
      if (r < CFG.num_regions) begin : gen_live
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         {1'b0, ap_table_q[r][e]} < ApCounts[r])
        else $error("cld_ni_net_regs: access-point entry out of range");
      end
    end
  end
`endif

endmodule
