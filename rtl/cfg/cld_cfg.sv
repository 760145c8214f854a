// APB configuration block

module cld_cfg
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type apb_req_t = cld_apb_req_t,
    parameter type apb_rsp_t = cld_apb_rsp_t,
    localparam int unsigned Nodes = num_nodes(CFG)
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    // Configuration bus
    output cld_cfgbus_req_t cfg_req_o,
    input cld_cfgbus_rsp_t [Nodes-1:0] cfg_rsp_i,

    // Node status and events
    input logic [Nodes-1:0] node_idle_i,
    input cld_route_err_t [Nodes-1:0] route_err_i,
    input cld_unroute_t [Nodes-1:0] unroute_i,
    input logic [Nodes-1:0] unroute_multiple_i,
    input logic [Nodes-1:0] node_irq_i,

    output logic irq_o
);

  // Two registered tree levels of up to eight inputs
  localparam int unsigned Radix = 8;
  localparam int unsigned Groups = (Nodes + Radix - 1) / Radix;
  localparam int unsigned PaddedNodes = Groups * Radix;

  // Access steps from the end of setup to the PREADY cycle
  localparam int unsigned AccessSteps = 5;

  // Count an idle snapshot only once DRAIN is two cycles old, because a node takes one edge to
  // sample DRAIN and may register its idle signal once more.
  localparam int unsigned DrainReach = 2;
  localparam int unsigned DrainAgeWidth = 2;

  // Global register map
  localparam int unsigned GlobalIndexWidth = 4;
  localparam logic [GlobalIndexWidth-1:0] IndexId = 4'd0;
  localparam logic [GlobalIndexWidth-1:0] IndexConfig = 4'd1;
  localparam logic [GlobalIndexWidth-1:0] IndexCtrl = 4'd2;
  localparam logic [GlobalIndexWidth-1:0] IndexStatus = 4'd3;
  localparam logic [GlobalIndexWidth-1:0] IndexPatience = 4'd4;
  localparam logic [GlobalIndexWidth-1:0] IndexIrqStatus = 4'd5;
  localparam logic [GlobalIndexWidth-1:0] IndexIrqEnable = 4'd6;
  localparam logic [GlobalIndexWidth-1:0] IndexRouteErr = 4'd7;
  localparam logic [GlobalIndexWidth-1:0] IndexUnroute = 4'd8;

  localparam logic [RegWidth-1:0] IdValue = 32'hca1d_0100;
  localparam logic [PatienceWidth-1:0] PatienceReset = 8'd4;
  localparam logic [3:0] SpaceGlobal = 4'h0;
  localparam logic [3:0] SpaceNode = 4'h1;

  localparam int unsigned IrqWidth = 3;

  localparam logic [RegWidth-1:0] ConfigValue = {
    10'b0, 6'(num_tiles(CFG)), 5'b0, 3'(CFG.num_regions), 4'(CFG.mesh_y), 4'(CFG.mesh_x)
  };

  // Error logs in one shared format
  localparam int unsigned NumLogs = 2;
  localparam int unsigned LogRoute = 0;
  localparam int unsigned LogUnroute = 1;
  localparam int unsigned LogPayloadWidth = 19;
  localparam int unsigned UnroutePayloadWidth = 15;

  typedef struct packed {
    logic valid;
    logic multiple;
    logic [LogPayloadWidth-1:0] payload;
  } err_event_t;

  typedef struct packed {
    logic [LogPayloadWidth-1:0] payload;
    logic overflow;
    logic valid;
  } err_log_t;

  // Keep the lowest-numbered event and flag any other one
  function automatic err_event_t merge_events(err_event_t [Radix-1:0] events);
    err_event_t merged;
    merged = '0;
    for (int i = 0; i < Radix; i++) begin
      merged.multiple |= events[i].multiple;
      if (events[i].valid) begin
        if (merged.valid) begin
          merged.multiple = 1'b1;
        end else begin
          merged.valid   = 1'b1;
          merged.payload = events[i].payload;
        end
      end
    end
    return merged;
  endfunction

  // APB decode
  logic [ApbAddrWidth-1:0] paddr;
  logic [3:0] space;
  logic [GlobalIndexWidth-1:0] global_index;
  logic [CfgOffsetWidth-1:0] node_offset;
  logic word_aligned;
  logic global_hit;
  logic node_hit;
  logic table_offset;
  logic table_refused;
  logic setup;
  logic busy;

  // Access pipeline
  logic [AccessSteps-2:0] step_q;
  logic access_write_q;
  logic access_global_q;
  logic access_node_q;
  logic [GlobalIndexWidth-1:0] access_index_q;
  logic [RegWidth-1:0] access_wdata_q;
  logic [RegWidth-1:0] global_rdata_q;
  cld_cfgbus_req_t bus_req_q;
  apb_rsp_t apb_rsp_q;
  logic complete_global_write;

  // Global registers
  logic drain_q;
  logic [DrainAgeWidth-1:0] drain_age_q;
  logic [PatienceWidth-1:0] patience_q;
  logic [IrqWidth-1:0] irq_status;
  logic [IrqWidth-2:0] irq_event_q;
  logic [IrqWidth-1:0] irq_enable_q;
  logic irq_q;
  logic drained;
  logic [RegWidth-1:0] global_rdata;

  // Reduction trees
  logic [PaddedNodes-1:0] idle_padded;
  logic [PaddedNodes-1:0] irq_padded;
  logic [Groups-1:0] idle_level1_q;
  logic [Groups-1:0] irq_level1_q;
  logic idle_level2_q;
  logic irq_level2_q;
  logic snapshot_level1_q;
  logic snapshot_level2_q;
  cld_cfgbus_rsp_t [PaddedNodes-1:0] rsp_padded;
  cld_cfgbus_rsp_t [Groups-1:0] rsp_level1;
  cld_cfgbus_rsp_t [Groups-1:0] rsp_level1_q;
  cld_cfgbus_rsp_t rsp_level2;
  cld_cfgbus_rsp_t rsp_level2_q;

  // Error logs
  err_event_t [NumLogs-1:0][PaddedNodes-1:0] log_events;
  err_event_t [NumLogs-1:0][Groups-1:0] event_level1_q;
  err_event_t [NumLogs-1:0] event_level2_q;
  err_log_t [NumLogs-1:0] log_q;
  err_log_t [NumLogs-1:0] log_next;
  logic [NumLogs-1:0] log_clear;

  logic unused_apb;

  // Two tree levels cover the largest mesh
  if (Groups > Radix) begin : g_too_many_nodes
    $error("cld_cfg: more nodes than two tree levels cover");
  end

  // Decode the address in the setup phase
  assign paddr = apb_req_i.paddr;
  assign space = paddr[ApbAddrWidth-1-:4];
  assign global_index = paddr[2+:GlobalIndexWidth];
  assign node_offset = paddr[CfgOffsetWidth-1:0];
  assign word_aligned = paddr[1:0] == 2'b00;
  assign global_hit = (space == SpaceGlobal) && (paddr[19:6] == '0) && word_aligned &&
      (global_index <= IndexUnroute);
  assign node_hit = (space == SpaceNode) && (paddr[19:18] == 2'b00) && word_aligned;
  assign table_offset = node_offset[11] || !node_offset[10];
  assign table_refused = apb_req_i.pwrite && table_offset && !drained;

  // Start an access in its setup phase, or in its access phase when the setup phase fell in
  // the last cycles of the synchronized reset. The master holds the access phase until PREADY.
  assign busy = (step_q != '0) || apb_rsp_q.pready;
  assign setup = apb_req_i.psel && !busy;

  assign unused_apb = ^{apb_req_i.pprot, apb_req_i.pstrb};

  // Track the access through its fixed number of steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[AccessSteps-3:0], setup};
    end
  end

  // Capture the access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_write_q  <= 1'b0;
      access_global_q <= 1'b0;
      access_node_q   <= 1'b0;
      access_index_q  <= '0;
      access_wdata_q  <= '0;
      global_rdata_q  <= '0;
    end else if (setup) begin
      access_write_q  <= apb_req_i.pwrite;
      access_global_q <= global_hit;
      access_node_q   <= node_hit && !table_refused;
      access_index_q  <= global_index;
      access_wdata_q  <= apb_req_i.pwdata;
      global_rdata_q  <= global_rdata;
    end
  end

  // Broadcast node accesses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_req_q <= '0;
    end else begin
      bus_req_q.valid <= setup && node_hit && !table_refused;
      if (setup) begin
        bus_req_q.write  <= apb_req_i.pwrite;
        bus_req_q.node   <= paddr[CfgOffsetWidth+:NodeWidth];
        bus_req_q.offset <= node_offset;
        bus_req_q.wdata  <= apb_req_i.pwrite ? apb_req_i.pwdata : '0;
      end
    end
  end

  always_comb begin
    cfg_req_o          = bus_req_q;
    cfg_req_o.drain    = drain_q;
    cfg_req_o.patience = patience_q;
  end

  // Reduce node responses
  always_comb begin
    rsp_level1 = '0;
    for (int group = 0; group < Groups; group++) begin
      for (int i = 0; i < Radix; i++) begin
        rsp_level1[group] |= rsp_padded[group*Radix+i];
      end
    end
    rsp_level2 = '0;
    for (int group = 0; group < Groups; group++) begin
      rsp_level2 |= rsp_level1_q[group];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_level1_q <= '0;
      rsp_level2_q <= '0;
    end else begin
      rsp_level1_q <= rsp_level1;
      rsp_level2_q <= rsp_level2;
    end
  end

  // Answer the APB access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_rsp_q <= '0;
    end else begin
      apb_rsp_q <= '0;
      if (step_q[AccessSteps-2]) begin
        apb_rsp_q.pready <= 1'b1;
        if (access_global_q) begin
          apb_rsp_q.prdata <= access_write_q ? '0 : global_rdata_q;
        end else if (access_node_q && rsp_level2_q.ack && !rsp_level2_q.err) begin
          apb_rsp_q.prdata <= access_write_q ? '0 : rsp_level2_q.rdata;
        end else begin
          apb_rsp_q.pslverr <= 1'b1;
        end
      end
    end
  end

  assign apb_rsp_o = apb_rsp_q;

  // Global writes take effect in the PREADY cycle
  assign complete_global_write = apb_rsp_q.pready && access_global_q && access_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q      <= 1'b1;
      patience_q   <= PatienceReset;
      irq_enable_q <= '0;
    end else if (complete_global_write) begin
      unique case (access_index_q)
        IndexCtrl: drain_q <= access_wdata_q[0];
        IndexPatience: patience_q <= access_wdata_q[PatienceWidth-1:0];
        IndexIrqEnable: irq_enable_q <= access_wdata_q[IrqWidth-1:0];
        default: ;
      endcase
    end
  end

  assign log_clear[LogRoute]   = complete_global_write && (access_index_q == IndexRouteErr);
  assign log_clear[LogUnroute] = complete_global_write && (access_index_q == IndexUnroute);

  // Age DRAIN so that only snapshots the nodes took after seeing it count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_age_q <= '0;
    end else if (!drain_q) begin
      drain_age_q <= '0;
    end else if (drain_age_q < DrainAgeWidth'(DrainReach)) begin
      drain_age_q <= drain_age_q + 1'b1;
    end
  end

  // Reduce idle and latency interrupts with the same depth as the responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_level1_q     <= '0;
      irq_level1_q      <= '0;
      idle_level2_q     <= 1'b0;
      irq_level2_q      <= 1'b0;
      snapshot_level1_q <= 1'b0;
      snapshot_level2_q <= 1'b0;
    end else begin
      for (int group = 0; group < Groups; group++) begin
        idle_level1_q[group] <= &idle_padded[group*Radix+:Radix];
        irq_level1_q[group]  <= |irq_padded[group*Radix+:Radix];
      end
      idle_level2_q     <= &idle_level1_q;
      irq_level2_q      <= |irq_level1_q;
      snapshot_level1_q <= drain_q && (drain_age_q >= DrainAgeWidth'(DrainReach));
      snapshot_level2_q <= snapshot_level1_q && drain_q;
    end
  end

  assign drained = drain_q && snapshot_level2_q && idle_level2_q;

  // Pad the node inputs to whole groups
  for (genvar node = 0; node < PaddedNodes; node++) begin : g_pad
    if (node < Nodes) begin : g_node
      assign rsp_padded[node] = cfg_rsp_i[node];
      assign idle_padded[node] = node_idle_i[node];
      assign irq_padded[node] = node_irq_i[node];
      assign log_events[LogRoute][node] = '{
              valid: route_err_i[node].valid,
              multiple: 1'b0,
              payload: {
                route_err_i[node].rsp_class,
                route_err_i[node].dst,
                route_err_i[node].in_port,
                route_err_i[node].node
              }
          };
      assign log_events[LogUnroute][node] = '{
              valid: unroute_i[node].valid,
              multiple: unroute_multiple_i[node],
              payload: LogPayloadWidth'({unroute_i[node].dst, unroute_i[node].node})
          };
    end else begin : g_empty
      assign rsp_padded[node] = '0;
      assign idle_padded[node] = 1'b1;
      assign irq_padded[node] = 1'b0;
      assign log_events[LogRoute][node] = '0;
      assign log_events[LogUnroute][node] = '0;
    end
  end

  // Reduce and log the first event
  for (genvar log = 0; log < NumLogs; log++) begin : g_log
    err_event_t [Radix-1:0] level1_padded;

    for (genvar group = 0; group < Radix; group++) begin : g_group
      if (group < Groups) begin : g_used
        assign level1_padded[group] = event_level1_q[log][group];
      end else begin : g_empty
        assign level1_padded[group] = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        event_level1_q[log] <= '0;
        event_level2_q[log] <= '0;
      end else begin
        for (int group = 0; group < Groups; group++) begin
          event_level1_q[log][group] <= merge_events(log_events[log][group*Radix+:Radix]);
        end
        event_level2_q[log] <= merge_events(level1_padded);
      end
    end

    // A clear and an arriving event in one cycle leave the event logged
    always_comb begin
      log_next[log] = log_clear[log] ? '0 : log_q[log];
      if (event_level2_q[log].valid) begin
        if (log_next[log].valid) begin
          log_next[log].overflow = 1'b1;
        end else begin
          log_next[log].valid    = 1'b1;
          log_next[log].overflow = event_level2_q[log].multiple;
          log_next[log].payload  = event_level2_q[log].payload;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        log_q[log] <= '0;
      end else begin
        log_q[log] <= log_next[log];
      end
    end
  end

  // Interrupt status, set wins over clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_event_q <= '0;
    end else begin
      for (int log = 0; log < NumLogs; log++) begin
        if (event_level2_q[log].valid) begin
          irq_event_q[log] <= 1'b1;
        end else if (complete_global_write && access_index_q == IndexIrqStatus &&
                     access_wdata_q[log]) begin
          irq_event_q[log] <= 1'b0;
        end
      end
    end
  end

  assign irq_status = {irq_level2_q, irq_event_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Read global registers
  always_comb begin
    global_rdata = '0;
    unique case (global_index)
      IndexId: global_rdata = IdValue;
      IndexConfig: global_rdata = ConfigValue;
      IndexCtrl: global_rdata[0] = drain_q;
      IndexStatus: global_rdata[0] = drained;
      IndexPatience: global_rdata[PatienceWidth-1:0] = patience_q;
      IndexIrqStatus: global_rdata[IrqWidth-1:0] = irq_status;
      IndexIrqEnable: global_rdata[IrqWidth-1:0] = irq_enable_q;
      IndexRouteErr: global_rdata[2+LogPayloadWidth-1:0] = log_q[LogRoute];
      IndexUnroute:
      global_rdata[2+UnroutePayloadWidth-1:0] = log_q[LogUnroute][2+UnroutePayloadWidth-1:0];
      default: ;
    endcase
  end

  // Assertions
  logic [Nodes-1:0] node_ack;
  logic [Nodes-1:0] unroute_valid;

  for (genvar node = 0; node < Nodes; node++) begin : g_ack
    assign node_ack[node] = cfg_rsp_i[node].ack;
    assign unroute_valid[node] = unroute_i[node].valid;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel)
  else $error("PENABLE without PSEL");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.penable)
  else $error("APB setup not followed by an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
                   $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ) && apb_req_i.psel && apb_req_i.penable)
  else $error("APB access phase changed before PREADY");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("PREADY outside an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && apb_req_i.penable |-> busy || $past(
      !rst_ni
  ))
  else $error("APB access phase without a setup phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(node_ack))
  else $error("more than one node answered the configuration bus");

  assert property (@(posedge clk_i) disable iff (!rst_ni) node_ack != '0 |-> step_q[1])
  else $error("configuration bus answer outside its cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_req_o.valid |=> !cfg_req_o.valid)
  else $error("configuration bus request held for more than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   setup && node_hit && apb_req_i.pwrite && table_offset |=>
                   cfg_req_o.valid == $past(
      drained
  ))
  else $error("table write reached the bus while not drained");

  assert property (@(posedge clk_i) disable iff (!rst_ni) drained |-> drain_q)
  else $error("DRAINED without DRAIN");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({apb_rsp_o.pready, irq_o}))
  else $error("unknown PREADY or interrupt");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (unroute_multiple_i & ~unroute_valid) == '0)
  else $error("second unroutable report without a first");

endmodule
