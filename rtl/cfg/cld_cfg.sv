// APB configuration block

module cld_cfg
  import cld_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter type apb_req_t = cld_apb_req_t,
    parameter type apb_rsp_t = cld_apb_rsp_t
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff, which is not a second reset use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    // Configuration tree root
    output cld_cfgbus_req_t cfg_req_o,
    input  cld_cfg_status_t status_i,

    output logic irq_o
);

  // Registers between cld_cfg and the units of a node, each way
  localparam int unsigned TreeDepth = cfg_tree_depth(CFG);

  // Access steps from the end of setup to the PREADY cycle
  localparam int unsigned AccessSteps = 3 + 2 * TreeDepth;

  // Trust the root idle flag only once DRAIN is this many cycles old. DRAIN takes TreeDepth
  // cycles to reach the nodes, a node that was starting a packet drops its idle flag within
  // two more, and the flag takes TreeDepth cycles to come back.
  localparam int unsigned DrainWindow = 2 * TreeDepth + 2;
  localparam int unsigned DrainAgeWidth = $clog2(DrainWindow + 1);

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
  localparam logic [PatienceWidth-1:0] PatienceReset = CfgPatienceReset;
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

  // Error logs
  err_event_t [NumLogs-1:0] log_events;
  err_log_t [NumLogs-1:0] log_q;
  err_log_t [NumLogs-1:0] log_next;
  logic [NumLogs-1:0] log_clear;

  logic unused_apb;

  // Reset release
  // The release passes as many stages as it does on its way to the nodes, so this block and
  // every node leave reset in the same cycle.
  // verilator lint_off SYNCASYNCNET
  logic [TreeDepth:0] rst_chain_n;
  logic rst_cfg_n;
  // verilator lint_on SYNCASYNCNET

  assign rst_chain_n[0] = rst_ni;

  for (genvar stage = 0; stage < TreeDepth; stage++) begin : g_rst_stage
    cld_rst_stage u_rst_stage (
        .clk_i (clk_i),
        .rst_ni(rst_chain_n[stage]),
        .rst_no(rst_chain_n[stage+1])
    );
  end

  assign rst_cfg_n = rst_chain_n[TreeDepth];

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
  always_ff @(posedge clk_i or negedge rst_cfg_n) begin
    if (!rst_cfg_n) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[AccessSteps-3:0], setup};
    end
  end

  // Capture the access
  always_ff @(posedge clk_i or negedge rst_cfg_n) begin
    if (!rst_cfg_n) begin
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
  always_ff @(posedge clk_i or negedge rst_cfg_n) begin
    if (!rst_cfg_n) begin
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

  // Answer the APB access
  always_ff @(posedge clk_i or negedge rst_cfg_n) begin
    if (!rst_cfg_n) begin
      apb_rsp_q <= '0;
    end else begin
      apb_rsp_q <= '0;
      if (step_q[AccessSteps-2]) begin
        apb_rsp_q.pready <= 1'b1;
        if (access_global_q) begin
          apb_rsp_q.prdata <= access_write_q ? '0 : global_rdata_q;
        end else if (access_node_q && status_i.rsp.ack && !status_i.rsp.err) begin
          apb_rsp_q.prdata <= access_write_q ? '0 : status_i.rsp.rdata;
        end else begin
          apb_rsp_q.pslverr <= 1'b1;
        end
      end
    end
  end

  assign apb_rsp_o = apb_rsp_q;

  // Global writes take effect in the PREADY cycle
  assign complete_global_write = apb_rsp_q.pready && access_global_q && access_write_q;

  always_ff @(posedge clk_i or negedge rst_cfg_n) begin
    if (!rst_cfg_n) begin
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

  // Age DRAIN so that only idle flags the nodes raised after seeing it count
  always_ff @(posedge clk_i or negedge rst_cfg_n) begin
    if (!rst_cfg_n) begin
      drain_age_q <= '0;
    end else if (!drain_q) begin
      drain_age_q <= '0;
    end else if (drain_age_q < DrainAgeWidth'(DrainWindow)) begin
      drain_age_q <= drain_age_q + 1'b1;
    end
  end

  assign drained = drain_q && (drain_age_q == DrainAgeWidth'(DrainWindow)) && status_i.idle;

  // Take the reports of the root
  assign log_events[LogRoute] = '{
          valid: status_i.route_err.valid,
          multiple: status_i.route_err_multiple,
          payload: {
            status_i.route_err.rsp_class,
            status_i.route_err.dst,
            status_i.route_err.in_port,
            status_i.route_err.node
          }
      };
  assign log_events[LogUnroute] = '{
          valid: status_i.unroute.valid,
          multiple: status_i.unroute_multiple,
          payload: LogPayloadWidth'({status_i.unroute.dst, status_i.unroute.node})
      };

  // Log the first event
  for (genvar log = 0; log < NumLogs; log++) begin : g_log
    // A clear and an arriving event in one cycle leave the event logged
    always_comb begin
      log_next[log] = log_clear[log] ? '0 : log_q[log];
      if (log_events[log].valid) begin
        if (log_next[log].valid) begin
          log_next[log].overflow = 1'b1;
        end else begin
          log_next[log].valid    = 1'b1;
          log_next[log].overflow = log_events[log].multiple;
          log_next[log].payload  = log_events[log].payload;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_cfg_n) begin
      if (!rst_cfg_n) begin
        log_q[log] <= '0;
      end else begin
        log_q[log] <= log_next[log];
      end
    end
  end

  // Interrupt status, set wins over clear
  always_ff @(posedge clk_i or negedge rst_cfg_n) begin
    if (!rst_cfg_n) begin
      irq_event_q <= '0;
    end else begin
      for (int log = 0; log < NumLogs; log++) begin
        if (log_events[log].valid) begin
          irq_event_q[log] <= 1'b1;
        end else if (complete_global_write && access_index_q == IndexIrqStatus &&
                     access_wdata_q[log]) begin
          irq_event_q[log] <= 1'b0;
        end
      end
    end
  end

  assign irq_status = {status_i.irq, irq_event_q};

  always_ff @(posedge clk_i or negedge rst_cfg_n) begin
    if (!rst_cfg_n) begin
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
  assert property (@(posedge clk_i) disable iff (!rst_cfg_n) apb_req_i.penable |-> apb_req_i.psel)
  else $error("PENABLE without PSEL");

  assert property (@(posedge clk_i) disable iff (!rst_cfg_n)
                   apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.penable)
  else $error("APB setup not followed by an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_cfg_n)
                   apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
                   $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ) && apb_req_i.psel && apb_req_i.penable)
  else $error("APB access phase changed before PREADY");

  assert property (@(posedge clk_i) disable iff (!rst_cfg_n)
                   apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("PREADY outside an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_cfg_n)
                   apb_req_i.psel && apb_req_i.penable |-> busy || $past(
      !rst_cfg_n
  ))
  else $error("APB access phase without a setup phase");

  assert property (@(posedge clk_i) disable iff (!rst_cfg_n)
                   status_i.rsp.ack |-> step_q[AccessSteps-2] && access_node_q)
  else $error("configuration bus answer outside its cycle");

  assert property (@(posedge clk_i) disable iff (!rst_cfg_n) cfg_req_o.valid |=> !cfg_req_o.valid)
  else $error("configuration bus request held for more than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_cfg_n)
                   setup && node_hit && apb_req_i.pwrite && table_offset |=>
                   cfg_req_o.valid == $past(
      drained
  ))
  else $error("table write reached the bus while not drained");

  assert property (@(posedge clk_i) disable iff (!rst_cfg_n) drained |-> drain_q)
  else $error("DRAINED without DRAIN");

  assert property (@(posedge clk_i) disable iff (!rst_cfg_n) !$isunknown({apb_rsp_o.pready, irq_o}))
  else $error("unknown PREADY or interrupt");

  assert property (@(posedge clk_i) disable iff (!rst_cfg_n)
                   status_i.unroute_multiple |-> status_i.unroute.valid)
  else $error("second unroutable report without a first");

  assert property (@(posedge clk_i) disable iff (!rst_cfg_n)
                   status_i.route_err_multiple |-> status_i.route_err.valid)
  else $error("second route error without a first");

endmodule
