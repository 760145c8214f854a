// Configuration block harness

module cld_cfg_harness
  import cld_pkg::*;
  import cld_cfg_tb_pkg::*;
#(
    parameter cld_cfg_t CFG  = CldSmallCfg,
    parameter string    NAME = "small"
);

  localparam int Nodes = num_nodes(CFG);
  localparam int HalfPeriod = 1042;
  localparam int History = 32;
  localparam int WatchdogCycles = 800000;
  localparam int ApbTimeout = 40;
  localparam int ErrorPrintLimit = 30;

  // Timing from the register map, for the tree depth of the configuration
  localparam int TreeDepth = (CFG.mesh_x > 4 || CFG.mesh_y > 4) ? 5 : 3;
  localparam int AccessCycles = 3 + 2 * TreeDepth;
  localparam int SnapshotAge = TreeDepth;
  localparam int DrainCycles = 2 * TreeDepth + 3;
  localparam int EventDelay = TreeDepth;
  localparam int LatencyDelay = TreeDepth;

  // Global register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00c;
  localparam logic [11:0] RegPatience = 12'h010;
  localparam logic [11:0] RegIrqStatus = 12'h014;
  localparam logic [11:0] RegIrqEnable = 12'h018;
  localparam logic [11:0] RegRouteErr = 12'h01c;
  localparam logic [11:0] RegUnroute = 12'h020;
  localparam int NumGlobals = 9;

  typedef enum int {
    AccessUnmapped,
    AccessGlobal,
    AccessNode,
    AccessRefused
  } access_kind_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit

  logic clk;
  logic rst_n;
  bit active;
  cld_apb_req_t apb_req;
  cld_apb_rsp_t apb_rsp;
  cld_cfgbus_req_t cfg_req;
  cld_cfg_status_t root_status;
  logic [Nodes-1:0] tree_rst_n;
  cld_cfgbus_req_t [Nodes-1:0] tree_req;
  cld_cfg_status_t [Nodes-1:0] node_status;
  logic [Nodes-1:0] node_rst_n;
  cld_cfgbus_req_t [Nodes-1:0] node_req;
  cld_cfgbus_rsp_t [Nodes-1:0] cfg_rsp;
  logic [Nodes-1:0] node_idle;
  cld_route_err_t [Nodes-1:0] route_err;
  cld_unroute_t [Nodes-1:0] unroute;
  logic [Nodes-1:0] unroute_multiple;
  logic [Nodes-1:0] node_irq;
  logic irq;

  // The unit with its tree and node stages. The model drives the node units' side, so a
  // second report of one node enters as an access-point report.
  cld_cfg #(
      .CFG(CFG),
      .apb_req_t(cld_apb_req_t),
      .apb_rsp_t(cld_apb_rsp_t)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .cfg_req_o(cfg_req),
      .status_i(root_status),
      .irq_o(irq)
  );

  cld_cfg_tree #(
      .CFG(CFG)
  ) u_tree (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg_req_i(cfg_req),
      .status_o(root_status),
      .node_rst_no(tree_rst_n),
      .node_cfg_req_o(tree_req),
      .node_status_i(node_status)
  );

  for (genvar n = 0; n < Nodes; n++) begin : g_node
    cld_unroute_t second;

    assign second = unroute_multiple[n] ? unroute[n] : '0;

    cld_node_status #(
        .NUM_APS(1)
    ) u_status (
        .clk_i(clk),
        .rst_ni(tree_rst_n[n]),
        .ap_mask_i(1'b1),
        .cfg_req_i(tree_req[n]),
        .status_o(node_status[n]),
        .rst_no(node_rst_n[n]),
        .cfg_req_o(node_req[n]),
        .router_cfg_rsp_i(cfg_rsp[n]),
        .router_idle_i(node_idle[n]),
        .router_route_err_i(route_err[n]),
        .ni_cfg_rsp_i('0),
        .ni_idle_i(1'b1),
        .ni_unroute_i(unroute[n]),
        .ni_irq_i(node_irq[n]),
        .ap_cfg_rsp_i('0),
        .ap_idle_i(1'b1),
        .ap_unroute_i(second),
        .ap_irq_i(1'b0)
    );
  end

  // Release of the reset as the register map gives it, TreeDepth edges after the input
  logic [TreeDepth-1:0] release_q;
  logic rst_released;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_q <= '0;
    else release_q <= {release_q[TreeDepth-2:0], 1'b1};
  end

  assign rst_released = release_q[TreeDepth-1];

  initial begin
    string which;
    clk = 1'b0;
    if (!$value$plusargs("cfg=%s", which)) which = "small";
    active = (which == NAME);
    if (active) begin
      forever #(HalfPeriod) clk = ~clk;
    end
  end

  // ---------------------------------------------------------------------------
  // Topology seen by the testbench, computed from the region rectangles

  bit live[Nodes];
  int aps[MaxRegions];
  int live_count;

  function automatic int covering_region(int x, int y);
    for (int r = 0; r < int'(CFG.num_regions); r++) begin
      if (x >= int'(CFG.regions[r].x0) && x < int'(CFG.regions[r].x0 + CFG.regions[r].width) &&
          y >= int'(CFG.regions[r].y0) && y < int'(CFG.regions[r].y0 + CFG.regions[r].height)) begin
        return r;
      end
    end
    return -1;
  endfunction

  function automatic void build_topology();
    int dx[4] = '{0, 1, 0, -1};
    int dy[4] = '{1, 0, -1, 0};
    live_count = 0;
    foreach (aps[r]) aps[r] = 0;
    for (int n = 0; n < Nodes; n++) begin
      int x = n % int'(CFG.mesh_x);
      int y = n / int'(CFG.mesh_x);
      live[n] = covering_region(x, y) < 0;
      if (live[n]) begin
        live_count++;
        for (int d = 0; d < 4; d++) begin
          int nx = x + dx[d];
          int ny = y + dy[d];
          if (nx >= 0 && ny >= 0 && nx < int'(CFG.mesh_x) && ny < int'(CFG.mesh_y)) begin
            int r = covering_region(nx, ny);
            if (r >= 0) aps[r]++;
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Node model of the routers and initiator interfaces

  logic [TableEntryWidth-1:0] route_table[Nodes][Nodes];
  logic ni_express[Nodes];
  logic [3:0] ni_qos[Nodes];
  logic [7:0] bucket_rate[Nodes];
  logic [3:0] bucket_depth[Nodes];
  logic [15:0] lat_read_max[Nodes];
  logic [15:0] lat_write_max[Nodes];
  logic [15:0] lat_threshold[Nodes];
  logic [1:0] lat_status[Nodes];
  logic [3:0] ap_table[Nodes][MaxRegions][8];
  int bus_writes[Nodes];

  function automatic void node_model_reset();
    for (int n = 0; n < Nodes; n++) begin
      for (int d = 0; d < Nodes; d++) route_table[n][d] = '0;
      ni_express[n] = 1'b0;
      ni_qos[n] = 4'hf;
      bucket_rate[n] = 8'd13;
      bucket_depth[n] = 4'd4;
      lat_read_max[n] = '0;
      lat_write_max[n] = '0;
      lat_threshold[n] = 16'hffff;
      lat_status[n] = '0;
      for (int r = 0; r < MaxRegions; r++) begin
        for (int e = 0; e < 8; e++) ap_table[n][r][e] = (aps[r] > 0) ? 4'(e % aps[r]) : '0;
      end
    end
  endfunction

  // Decode one bus access at one node, returning 1 when the node answers
  function automatic bit node_answer(int n, logic write, logic [11:0] offset, logic [31:0] wdata,
                                     output logic err, output logic [31:0] rdata);
    int region;
    int entry;
    err   = 1'b0;
    rdata = '0;
    if (!live[n] || offset[1:0] != 2'b00) return 1'b0;
    if (offset < 12'h400) begin
      int dest = int'(offset) / 4;
      if (dest >= Nodes) return 1'b0;
      if (write) begin
        route_table[n][dest] = wdata[TableEntryWidth-1:0];
        bus_writes[n]++;
      end else begin
        rdata = 32'(route_table[n][dest]);
      end
      return 1'b1;
    end
    if (offset >= 12'h800) begin
      region = (int'(offset) - 'h800) / 'h20;
      entry  = (int'(offset) % 'h20) / 4;
      if (region >= int'(CFG.num_regions)) return 1'b0;
      if (write) begin
        if (int'(wdata[3:0]) >= aps[region]) begin
          err = 1'b1;
        end else begin
          ap_table[n][region][entry] = wdata[3:0];
          bus_writes[n]++;
        end
      end else begin
        rdata = 32'(ap_table[n][region][entry]);
      end
      return 1'b1;
    end
    case (offset)
      12'h400: begin
        if (write) {ni_qos[n], ni_express[n]} = {wdata[7:4], wdata[0]};
        else rdata = {24'b0, ni_qos[n], 3'b0, ni_express[n]};
      end
      12'h404: begin
        if (write) bucket_rate[n] = wdata[7:0];
        else rdata = 32'(bucket_rate[n]);
      end
      12'h408: begin
        if (write) bucket_depth[n] = wdata[3:0];
        else rdata = 32'(bucket_depth[n]);
      end
      12'h40c: begin
        if (write) lat_read_max[n] = '0;
        else rdata = 32'(lat_read_max[n]);
      end
      12'h410: begin
        if (write) lat_write_max[n] = '0;
        else rdata = 32'(lat_write_max[n]);
      end
      12'h414: begin
        if (write) lat_threshold[n] = wdata[15:0];
        else rdata = 32'(lat_threshold[n]);
      end
      12'h418: begin
        if (write) lat_status[n] = lat_status[n] & ~wdata[1:0];
        else rdata = 32'(lat_status[n]);
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Answer exactly one cycle after the request, with zeros on writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_model_reset();
      cfg_rsp <= '0;
    end else begin
      cld_cfgbus_rsp_t [Nodes-1:0] answer;
      answer = '0;
      for (int n = 0; n < Nodes; n++) begin
        if (node_req[n].valid && int'(node_req[n].node) == n) begin
          logic err;
          logic [31:0] rdata;
          if (node_answer(
                  n, node_req[n].write, node_req[n].offset, node_req[n].wdata, err, rdata
              )) begin
            answer[n].ack   = 1'b1;
            answer[n].err   = err;
            answer[n].rdata = rdata;
          end
        end
      end
      cfg_rsp <= answer;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of the global registers, stepped at every falling edge

  int errors;
  longint cycle;
  bit m_drain;
  logic [7:0] m_patience;
  logic [2:0] m_enable;
  logic [1:0] m_events;
  logic [31:0] m_route_log;
  logic [31:0] m_unroute_log;
  bit m_irq_expected;
  bit drain_hist[History];
  bit idle_hist[History];
  bit irq_hist[History];
  cld_route_err_t [Nodes-1:0] route_hist[History];
  cld_unroute_t [Nodes-1:0] unroute_hist[History];
  logic [Nodes-1:0] multiple_hist[History];
  int route_events;
  int unroute_events;

  // APB access being tracked
  bit tr_active;
  longint tr_setup;
  bit tr_write;
  logic [23:0] tr_addr;
  logic [31:0] tr_wdata;
  access_kind_e tr_kind;
  logic [31:0] tr_rdata;
  bit tr_err;
  longint bus_expected_cycle;
  int completed_accesses;
  int refused_writes;
  int drained_reads;

  function automatic void report(string message);
    errors++;
    if (errors <= ErrorPrintLimit) $display("[%0t] %s ERROR: %s", $time, NAME, message);
  endfunction

  function automatic int slot(longint c);
    return int'(c % History);
  endfunction

  function automatic void model_reset();
    m_drain = 1'b1;
    m_patience = CfgPatienceReset;
    m_enable = '0;
    m_events = '0;
    m_route_log = '0;
    m_unroute_log = '0;
    m_irq_expected = 1'b0;
    tr_active = 1'b0;
    bus_expected_cycle = -1;
  endfunction

  // Predict DRAINED in cycle c
  cld_cfgbus_req_t req_hist[History];
  int run_cycles;

  function automatic bit model_drained(longint c);
    for (int back = 0; back < DrainCycles; back++) begin
      if (c - back < 0 || !drain_hist[slot(c-back)]) return 1'b0;
    end
    return idle_hist[slot(c-SnapshotAge)];
  endfunction

  function automatic bit model_latency(longint c);
    return (c >= LatencyDelay) && irq_hist[slot(c-LatencyDelay)];
  endfunction

  function automatic logic [31:0] config_value();
    return {10'b0, 6'(live_count), 5'b0, 3'(CFG.num_regions), 4'(CFG.mesh_y), 4'(CFG.mesh_x)};
  endfunction

  function automatic logic [31:0] model_global(logic [11:0] offset, longint c);
    case (offset)
      RegId: return 32'hca1d_0100;
      RegConfig: return config_value();
      RegCtrl: return 32'(m_drain);
      RegStatus: return 32'(model_drained(c));
      RegPatience: return 32'(m_patience);
      RegIrqStatus: return {29'b0, model_latency(c), m_events};
      RegIrqEnable: return 32'(m_enable);
      RegRouteErr: return m_route_log;
      RegUnroute: return m_unroute_log;
      default: return '0;
    endcase
  endfunction

  function automatic access_kind_e decode(logic [23:0] addr, bit write, longint c);
    logic [11:0] offset = addr[11:0];
    if (addr[1:0] != 2'b00) return AccessUnmapped;
    if (addr[23:20] == 4'h0) begin
      if (addr[19:12] != '0 || offset > RegUnroute) return AccessUnmapped;
      return AccessGlobal;
    end
    if (addr[23:20] != 4'h1 || addr[19:18] != 2'b00) return AccessUnmapped;
    if (write && (offset < 12'h400 || offset >= 12'h800) && !model_drained(c)) return AccessRefused;
    return AccessNode;
  endfunction

  // Apply the events pulsed EventDelay cycles ago
  function automatic void apply_events(longint c, bit route);
    int count = 0;
    int first = -1;
    for (int n = 0; n < Nodes; n++) begin
      bit valid = route ? route_hist[slot(c)][n].valid : unroute_hist[slot(c)][n].valid;
      if (valid) begin
        count++;
        if (first < 0) first = n;
        if (!route && multiple_hist[slot(c)][n]) count++;
      end
    end
    if (count == 0) return;
    if (route) begin
      route_events += count;
      m_events[0] = 1'b1;
      if (m_route_log[0]) begin
        m_route_log[1] = 1'b1;
      end else begin
        cld_route_err_t e = route_hist[slot(c)][first];
        m_route_log = '0;
        m_route_log[0] = 1'b1;
        m_route_log[1] = count > 1;
        m_route_log[7:2] = e.node;
        m_route_log[10:8] = e.in_port;
        m_route_log[16:11] = e.dst.node;
        m_route_log[19:17] = e.dst.port;
        m_route_log[20] = e.rsp_class;
      end
    end else begin
      unroute_events += count;
      m_events[1] = 1'b1;
      if (m_unroute_log[0]) begin
        m_unroute_log[1] = 1'b1;
      end else begin
        cld_unroute_t e = unroute_hist[slot(c)][first];
        m_unroute_log = '0;
        m_unroute_log[0] = 1'b1;
        m_unroute_log[1] = count > 1;
        m_unroute_log[7:2] = e.node;
        m_unroute_log[13:8] = e.dst.node;
        m_unroute_log[16:14] = e.dst.port;
      end
    end
  endfunction

  function automatic void apply_global_write(logic [11:0] offset, logic [31:0] wdata);
    case (offset)
      RegCtrl: m_drain = wdata[0];
      RegPatience: m_patience = wdata[7:0];
      RegIrqStatus: m_events = m_events & ~wdata[1:0];
      RegIrqEnable: m_enable = wdata[2:0];
      RegRouteErr: m_route_log = '0;
      RegUnroute: m_unroute_log = '0;
      default: ;
    endcase
  endfunction

  always @(negedge clk) begin
    if (active) begin
      longint c;
      c = cycle;

      // Every node leaves reset in the cycle that cld_cfg does
      for (int n = 0; n < Nodes && c > 0; n++) begin
        if (node_rst_n[n] !== rst_released) begin
          report($sformatf(
                 "node %0d reset %b while the unit's is %b", n, node_rst_n[n], rst_released));
        end
      end

      // Every node gets the request of TreeDepth cycles ago
      req_hist[slot(c)] = cfg_req;
      run_cycles = rst_n ? run_cycles + 1 : 0;
      if (run_cycles > 2 * TreeDepth) begin
        for (int n = 0; n < Nodes; n++) begin
          if (node_req[n] !== req_hist[slot(c-TreeDepth)]) begin
            report($sformatf(
                   "node %0d request differs from the root's %0d cycles earlier", n, TreeDepth));
          end
        end
      end

      if (!rst_released) begin
        // Clear the model in reset
        model_reset();
        drain_hist[slot(c)] = 1'b0;
        idle_hist[slot(c)] = 1'b0;
        irq_hist[slot(c)] = 1'b0;
        route_hist[slot(c)] = '0;
        unroute_hist[slot(c)] = '0;
        multiple_hist[slot(c)] = '0;
      end else begin
        bit irq_next;

        // Record the inputs of this cycle
        drain_hist[slot(c)] = m_drain;
        idle_hist[slot(c)] = &node_idle;
        irq_hist[slot(c)] = |node_irq;
        route_hist[slot(c)] = route_err;
        unroute_hist[slot(c)] = unroute;
        multiple_hist[slot(c)] = unroute_multiple;

        // Check the level outputs
        if (cfg_req.drain !== m_drain)
          report($sformatf("cfg_req.drain %b, expected %b", cfg_req.drain, m_drain));
        if (cfg_req.patience !== m_patience) begin
          report($sformatf("cfg_req.patience %0d, expected %0d", cfg_req.patience, m_patience));
        end
        if (irq !== m_irq_expected) report($sformatf("irq_o %b, expected %b", irq, m_irq_expected));

        // Check the bus request
        if (c == bus_expected_cycle) begin
          if (cfg_req.valid !== 1'b1) begin
            report($sformatf("no bus request for %06h", tr_addr));
          end else if (cfg_req.write !== tr_write || cfg_req.node !== tr_addr[17:12] ||
                       cfg_req.offset !== tr_addr[11:0] || (tr_write && cfg_req.wdata !== tr_wdata)) begin
            report($sformatf(
                   "bus request w%b node %0d offset %03h data %08h for %06h",
                   cfg_req.write,
                   cfg_req.node,
                   cfg_req.offset,
                   cfg_req.wdata,
                   tr_addr
                   ));
          end
        end else if (cfg_req.valid !== 1'b0) begin
          report($sformatf(
                 "unexpected bus request node %0d offset %03h", cfg_req.node, cfg_req.offset));
        end

        // Take the node answer one cycle after the request
        if (tr_active && tr_kind == AccessNode && c == tr_setup + 2 + TreeDepth) begin
          cld_cfgbus_rsp_t merged;
          merged = '0;
          for (int n = 0; n < Nodes; n++) merged |= cfg_rsp[n];
          tr_err   = !merged.ack || merged.err;
          tr_rdata = (tr_err || tr_write) ? '0 : merged.rdata;
        end

        // Follow the APB access
        if (apb_req.psel && !apb_req.penable) begin
          if (tr_active) report("setup phase during an access");
          tr_active = 1'b1;
          tr_setup = c;
          tr_write = apb_req.pwrite;
          tr_addr = apb_req.paddr;
          tr_wdata = apb_req.pwdata;
          tr_kind = decode(apb_req.paddr, apb_req.pwrite, c);
          tr_err = tr_kind != AccessGlobal;
          tr_rdata = (tr_kind == AccessGlobal && !tr_write) ? model_global(tr_addr[11:0], c) : '0;
          if (tr_kind == AccessNode) bus_expected_cycle = c + 1;
          if (tr_kind == AccessRefused) refused_writes++;
          if (tr_kind == AccessGlobal && !tr_write && tr_addr[11:0] == RegStatus && tr_rdata[0]) begin
            drained_reads++;
          end
        end

        if (apb_rsp.pready === 1'b1) begin
          if (!(tr_active && apb_req.psel && apb_req.penable)) begin
            report("PREADY outside an access");
          end else begin
            if (c != tr_setup + AccessCycles) begin
              report($sformatf(
                     "PREADY for %06h after %0d access cycles, expected %0d",
                     tr_addr,
                     c - tr_setup,
                     AccessCycles
                     ));
            end
            if (apb_rsp.pslverr !== tr_err || apb_rsp.prdata !== tr_rdata) begin
              report($sformatf(
                     "%s %06h: PSLVERR %b data %08h, expected %b %08h",
                     tr_write ? "write" : "read",
                     tr_addr,
                     apb_rsp.pslverr,
                     apb_rsp.prdata,
                     tr_err,
                     tr_rdata
                     ));
            end
          end
          tr_active = 1'b0;
          completed_accesses++;
        end else if (tr_active && c >= tr_setup + AccessCycles) begin
          report($sformatf("no PREADY for %06h in access cycle %0d", tr_addr, AccessCycles));
          tr_active = 1'b0;
        end

        // The interrupt register follows the status of this cycle
        irq_next = |({model_latency(c), m_events} & m_enable);

        // Writes take effect in their PREADY cycle, then arriving events
        if (apb_rsp.pready === 1'b1 && tr_write && tr_kind == AccessGlobal) begin
          apply_global_write(tr_addr[11:0], tr_wdata);
        end
        if (c >= EventDelay) begin
          apply_events(c - EventDelay, 1'b1);
          apply_events(c - EventDelay, 1'b0);
        end
        m_irq_expected = irq_next;
      end

      cycle = c + 1;
      if (cycle > WatchdogCycles) begin
        $display("%s FAIL: watchdog after %0d cycles", NAME, cycle);
        $fatal(1, "watchdog");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus

  cfg_random rng;

  task automatic idle_cycles(int count);
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Run one APB transfer from one step after a rising edge
  task automatic apb_access(bit write, logic [23:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err, input int gap = 0);
    int waited;
    if (gap > 0) idle_cycles(gap);
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.paddr = addr;
    apb_req.pwrite = write;
    apb_req.pwdata = wdata;
    apb_req.pstrb = write ? 4'hf : 4'h0;
    apb_req.pprot = 3'(rng.below(8));
    idle_cycles(1);
    apb_req.penable = 1'b1;
    waited = 0;
    forever begin
      @(negedge clk);
      if (apb_rsp.pready === 1'b1) break;
      if (++waited > ApbTimeout) begin
        report($sformatf("APB timeout at %06h", addr));
        break;
      end
    end
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    @(posedge clk);
    #1;
    apb_req = '0;
  endtask

  // Read back to back, each setup in the cycle after the last PREADY
  task automatic apb_chain_read(logic [23:0] addr, int count, output logic [31:0] values[$]);
    values = {};
    for (int i = 0; i < count; i++) begin
      logic [31:0] rdata;
      apb_req = '0;
      apb_req.psel = 1'b1;
      apb_req.paddr = addr;
      idle_cycles(1);
      apb_req.penable = 1'b1;
      do @(negedge clk); while (apb_rsp.pready !== 1'b1);
      rdata = apb_rsp.prdata;
      values.push_back(rdata);
      @(posedge clk);
      #1;
    end
    apb_req = '0;
  endtask

  task automatic reg_write(logic [23:0] addr, logic [31:0] wdata, bit expect_err = 1'b0,
                           int gap = 0);
    logic [31:0] rdata;
    bit err;
    apb_access(1'b1, addr, wdata, rdata, err, gap);
    if (err != expect_err) begin
      report($sformatf("write %06h = %08h: PSLVERR %b, expected %b", addr, wdata, err, expect_err));
    end
  endtask

  task automatic reg_read(logic [23:0] addr, output logic [31:0] rdata, input bit expect_err = 1'b0,
                          input int gap = 0);
    bit err;
    apb_access(1'b0, addr, '0, rdata, err, gap);
    if (err != expect_err) begin
      report($sformatf("read %06h: PSLVERR %b, expected %b", addr, err, expect_err));
    end
  endtask

  task automatic reg_check(logic [23:0] addr, logic [31:0] expected, string what);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    if (rdata !== expected)
      report($sformatf("%s reads %08h, expected %08h", what, rdata, expected));
  endtask

  function automatic logic [23:0] node_addr(int node, int offset);
    return 24'h10_0000 | 24'(node << 12) | 24'(offset);
  endfunction

  // Reset the unit while a transfer waits on the port
  task automatic reset_unit(int cycles_in_reset);
    rst_n = 1'b0;
    apb_req = '0;
    node_idle = '1;
    route_err = '0;
    unroute = '0;
    unroute_multiple = '0;
    node_irq = '0;
    apb_req.psel = 1'b1;
    apb_req.paddr = 24'(RegId);
    for (int i = 0; i < cycles_in_reset; i++) begin
      @(negedge clk);
      if (apb_rsp.pready !== 1'b0) report("PREADY during reset");
      @(posedge clk);
      #1;
      apb_req.penable = 1'b1;
    end
    apb_req = '0;
    rst_n   = 1'b1;
    wait_release();
  endtask

  // Wait out the reset release stages, checking that the port stays closed
  task automatic wait_release();
    while (rst_released !== 1'b1) begin
      @(negedge clk);
      if (apb_rsp.pready !== 1'b0) report("PREADY while the reset is released");
      @(posedge clk);
      #1;
    end
  endtask

  // Wait until STATUS.DRAINED reads 1
  task automatic wait_drained();
    logic [31:0] rdata;
    for (int i = 0; i < 50; i++) begin
      reg_read(12'(RegStatus), rdata);
      if (rdata[0]) return;
    end
    report("STATUS.DRAINED never read 1");
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  typedef struct {
    logic [11:0] offset;
    string name;
    logic [31:0] reset;
    logic [31:0] writable;
  } global_reg_t;

  global_reg_t globals[NumGlobals];

  typedef struct {
    string name;
    int unsigned value;
  } header_const_t;

  function automatic void build_globals();
    globals[0] = '{RegId, "ID", 32'hca1d_0100, '0};
    globals[1] = '{RegConfig, "CONFIG", config_value(), '0};
    globals[2] = '{RegCtrl, "CTRL", 32'h1, 32'h1};
    globals[3] = '{RegStatus, "STATUS", 32'h1, '0};
    globals[4] = '{RegPatience, "PATIENCE", 32'(CfgPatienceReset), 32'hff};
    globals[5] = '{RegIrqStatus, "IRQ_STATUS", 32'h0, '0};
    globals[6] = '{RegIrqEnable, "IRQ_ENABLE", 32'h0, 32'h7};
    globals[7] = '{RegRouteErr, "ROUTE_ERR", 32'h0, '0};
    globals[8] = '{RegUnroute, "UNROUTE", 32'h0, '0};
  endfunction

  // Compare the C header with the register map
  task automatic test_header();
    header_const_t expected[$];
    int unsigned   value;

    $display("%s: checking the register header", NAME);
    expected = '{
        '{"CLD_SPACE_SHIFT", 20},
        '{"CLD_SPACE_MASK", 'h00f0_0000},
        '{"CLD_SPACE_GLOBAL", 0},
        '{"CLD_SPACE_NODE", 1},
        '{"CLD_NODE_SHIFT", 12},
        '{"CLD_NODE_MASK", 'h0003_f000},
        '{"CLD_OFFSET_MASK", 'hfff},
        '{"CLD_GLOBAL_BASE", 0},
        '{"CLD_ID", 'h000},
        '{"CLD_CONFIG", 'h004},
        '{"CLD_CTRL", 'h008},
        '{"CLD_STATUS", 'h00c},
        '{"CLD_PATIENCE", 'h010},
        '{"CLD_IRQ_STATUS", 'h014},
        '{"CLD_IRQ_ENABLE", 'h018},
        '{"CLD_ROUTE_ERR", 'h01c},
        '{"CLD_UNROUTE", 'h020},
        '{"CLD_ID_VALUE", 'hca1d_0100},
        '{"CLD_CONFIG_MESH_X_SHIFT", 0},
        '{"CLD_CONFIG_MESH_X_MASK", 'hf},
        '{"CLD_CONFIG_MESH_Y_SHIFT", 4},
        '{"CLD_CONFIG_MESH_Y_MASK", 'hf0},
        '{"CLD_CONFIG_NUM_REGIONS_SHIFT", 8},
        '{"CLD_CONFIG_NUM_REGIONS_MASK", 'h700},
        '{"CLD_CONFIG_NUM_TILES_SHIFT", 16},
        '{"CLD_CONFIG_NUM_TILES_MASK", 'h3f_0000},
        '{"CLD_CTRL_DRAIN_SHIFT", 0},
        '{"CLD_CTRL_DRAIN_MASK", 1},
        '{"CLD_CTRL_RESET", 1},
        '{"CLD_STATUS_DRAINED_SHIFT", 0},
        '{"CLD_STATUS_DRAINED_MASK", 1},
        '{"CLD_PATIENCE_CYCLES_SHIFT", 0},
        '{"CLD_PATIENCE_CYCLES_MASK", 'hff},
        '{"CLD_PATIENCE_RESET", int'(CfgPatienceReset)},
        '{"CLD_IRQ_ROUTE_ERR_SHIFT", 0},
        '{"CLD_IRQ_ROUTE_ERR_MASK", 1},
        '{"CLD_IRQ_UNROUTE_SHIFT", 1},
        '{"CLD_IRQ_UNROUTE_MASK", 2},
        '{"CLD_IRQ_LATENCY_SHIFT", 2},
        '{"CLD_IRQ_LATENCY_MASK", 4},
        '{"CLD_IRQ_STATUS_W1C_MASK", 3},
        '{"CLD_IRQ_ENABLE_MASK", 7},
        '{"CLD_IRQ_ENABLE_RESET", 0},
        '{"CLD_ROUTE_ERR_VALID_SHIFT", 0},
        '{"CLD_ROUTE_ERR_VALID_MASK", 'h1},
        '{"CLD_ROUTE_ERR_OVERFLOW_SHIFT", 1},
        '{"CLD_ROUTE_ERR_OVERFLOW_MASK", 'h2},
        '{"CLD_ROUTE_ERR_NODE_SHIFT", 2},
        '{"CLD_ROUTE_ERR_NODE_MASK", 'hfc},
        '{"CLD_ROUTE_ERR_IN_PORT_SHIFT", 8},
        '{"CLD_ROUTE_ERR_IN_PORT_MASK", 'h700},
        '{"CLD_ROUTE_ERR_DST_NODE_SHIFT", 11},
        '{"CLD_ROUTE_ERR_DST_NODE_MASK", 'h1_f800},
        '{"CLD_ROUTE_ERR_DST_PORT_SHIFT", 17},
        '{"CLD_ROUTE_ERR_DST_PORT_MASK", 'he_0000},
        '{"CLD_ROUTE_ERR_CLASS_SHIFT", 20},
        '{"CLD_ROUTE_ERR_CLASS_MASK", 'h10_0000},
        '{"CLD_UNROUTE_VALID_SHIFT", 0},
        '{"CLD_UNROUTE_VALID_MASK", 'h1},
        '{"CLD_UNROUTE_OVERFLOW_SHIFT", 1},
        '{"CLD_UNROUTE_OVERFLOW_MASK", 'h2},
        '{"CLD_UNROUTE_SRC_NODE_SHIFT", 2},
        '{"CLD_UNROUTE_SRC_NODE_MASK", 'hfc},
        '{"CLD_UNROUTE_DST_NODE_SHIFT", 8},
        '{"CLD_UNROUTE_DST_NODE_MASK", 'h3f00},
        '{"CLD_UNROUTE_DST_PORT_SHIFT", 14},
        '{"CLD_UNROUTE_DST_PORT_MASK", 'h1_c000},
        '{"CLD_PORT_NORTH", 0},
        '{"CLD_PORT_EAST", 1},
        '{"CLD_PORT_SOUTH", 2},
        '{"CLD_PORT_WEST", 3},
        '{"CLD_PORT_LOCAL", 4},
        '{"CLD_NI_CTRL", 'h400},
        '{"CLD_BUCKET_RATE", 'h404},
        '{"CLD_BUCKET_DEPTH", 'h408},
        '{"CLD_LAT_READ_MAX", 'h40c},
        '{"CLD_LAT_WRITE_MAX", 'h410},
        '{"CLD_LAT_THRESHOLD", 'h414},
        '{"CLD_LAT_STATUS", 'h418},
        '{"CLD_TABLE_FIRST", 'h000},
        '{"CLD_TABLE_LAST", 'h3ff},
        '{"CLD_AP_TABLE_FIRST", 'h800},
        '{"CLD_AP_TABLE_LAST", 'hfff},
        '{"CLD_TABLE_REQ_VALID_SHIFT", 0},
        '{"CLD_TABLE_REQ_VALID_MASK", 'h1},
        '{"CLD_TABLE_REQ_ESCAPE_SHIFT", 1},
        '{"CLD_TABLE_REQ_ESCAPE_MASK", 'he},
        '{"CLD_TABLE_RSP_VALID_SHIFT", 4},
        '{"CLD_TABLE_RSP_VALID_MASK", 'h10},
        '{"CLD_TABLE_RSP_ESCAPE_SHIFT", 5},
        '{"CLD_TABLE_RSP_ESCAPE_MASK", 'he0},
        '{"CLD_TABLE_ADAPTIVE_SHIFT", 8},
        '{"CLD_TABLE_ADAPTIVE_MASK", 'hf00},
        '{"CLD_TABLE_ADAPTIVE_NORTH", 'h100},
        '{"CLD_TABLE_ADAPTIVE_EAST", 'h200},
        '{"CLD_TABLE_ADAPTIVE_SOUTH", 'h400},
        '{"CLD_TABLE_ADAPTIVE_WEST", 'h800},
        '{"CLD_TABLE_RESET", 0},
        '{"CLD_NI_CTRL_EXPRESS_SHIFT", 0},
        '{"CLD_NI_CTRL_EXPRESS_MASK", 1},
        '{"CLD_NI_CTRL_QOS_THRESHOLD_SHIFT", 4},
        '{"CLD_NI_CTRL_QOS_THRESHOLD_MASK", 'hf0},
        '{"CLD_NI_CTRL_RESET", 'hf0},
        '{"CLD_BUCKET_RATE_SHIFT", 0},
        '{"CLD_BUCKET_RATE_MASK", 'hff},
        '{"CLD_BUCKET_RATE_RESET", 13},
        '{"CLD_BUCKET_DEPTH_SHIFT", 0},
        '{"CLD_BUCKET_DEPTH_MASK", 'hf},
        '{"CLD_BUCKET_DEPTH_RESET", 4},
        '{"CLD_LAT_MAX_SHIFT", 0},
        '{"CLD_LAT_MAX_MASK", 'hffff},
        '{"CLD_LAT_THRESHOLD_SHIFT", 0},
        '{"CLD_LAT_THRESHOLD_MASK", 'hffff},
        '{"CLD_LAT_THRESHOLD_RESET", 'hffff},
        '{"CLD_LAT_STATUS_READ_SHIFT", 0},
        '{"CLD_LAT_STATUS_READ_MASK", 1},
        '{"CLD_LAT_STATUS_WRITE_SHIFT", 1},
        '{"CLD_LAT_STATUS_WRITE_MASK", 2},
        '{"CLD_AP_TABLE_AP_SHIFT", 0},
        '{"CLD_AP_TABLE_AP_MASK", 'hf},
        '{"CLD_AP_TABLE_ENTRIES", 8},
        '{"CLD_AP_TABLE_SELECT_SHIFT", 7},
        '{"CLD_AP_TABLE_SELECT_MASK", 'h380}
    };
    foreach (expected[i]) begin
      if (!cld_regs_lookup(expected[i].name, value)) begin
        report($sformatf("header lacks %s", expected[i].name));
      end else if (value != expected[i].value) begin
        report($sformatf("header %s = %0h, expected %0h", expected[i].name, value, expected[i].value
               ));
      end
    end
    if (cld_regs_lookup("CLD_NO_SUCH_REGISTER", value)) report("header lookup accepts any name");

    // Address macros
    for (int n = 0; n < MaxNodes; n += 7) begin
      for (int offset = 0; offset < 'h1000; offset += 'h1a4) begin
        if (cld_regs_node_reg(n, offset) != 32'(node_addr(n, offset))) begin
          report($sformatf(
                 "header node address %0d %03h = %06h", n, offset, cld_regs_node_reg(n, offset)));
        end
      end
    end
    for (int d = 0; d < MaxNodes; d++) begin
      if (cld_regs_table(d) != 4 * d)
        report($sformatf("header TABLE(%0d) = %03h", d, cld_regs_table(d)));
    end
    for (int r = 0; r < MaxRegions; r++) begin
      for (int e = 0; e < 8; e++) begin
        if (cld_regs_ap_table(r, e) != 'h800 + 'h20 * r + 4 * e) report("header AP_TABLE address");
      end
    end

    // Table entry fields against the shared entry type
    begin
      cld_table_entry_t entry;
      entry = '0;
      entry.req_valid = 1'b1;
      entry.adaptive = 4'b1000;
      void'(cld_regs_lookup("CLD_TABLE_REQ_VALID_MASK", value));
      if (value != 32'(TableEntryWidth'(1))) report("table entry request valid bit");
      void'(cld_regs_lookup("CLD_TABLE_ADAPTIVE_WEST", value));
      if ((value | 1) != 32'(entry)) report("table entry west adaptive bit");
      entry = '0;
      entry.rsp_escape = 3'h7;
      void'(cld_regs_lookup("CLD_TABLE_RSP_ESCAPE_MASK", value));
      if (value != 32'(entry)) report("table entry response escape field");
    end

    // Reset values as read from the unit
    begin
      logic [31:0] rdata;
      int unsigned offset;
      void'(cld_regs_lookup("CLD_ID_VALUE", value));
      void'(cld_regs_lookup("CLD_ID", offset));
      reg_read(24'(offset), rdata);
      if (rdata != value) report("ID does not match the header");
      void'(cld_regs_lookup("CLD_PATIENCE_RESET", value));
      reg_check(12'(RegPatience), value, "PATIENCE against the header");
      void'(cld_regs_lookup("CLD_CTRL_RESET", value));
      reg_check(12'(RegCtrl), value, "CTRL against the header");
    end

    // Fields of live registers decoded with the header
    begin
      logic [31:0] rdata;
      int last = Nodes - 1;
      reg_read(header_addr("CLD_CONFIG"), rdata);
      if (header_field(
              rdata, "CLD_CONFIG_MESH_X"
          ) != CFG.mesh_x || header_field(
              rdata, "CLD_CONFIG_MESH_Y"
          ) != CFG.mesh_y || header_field(
              rdata, "CLD_CONFIG_NUM_REGIONS"
          ) != CFG.num_regions || header_field(
              rdata, "CLD_CONFIG_NUM_TILES"
          ) != live_count) begin
        report($sformatf("CONFIG %08h does not decode with the header", rdata));
      end

      route_err[last] = '{
          valid: 1'b1,
          node: 6'(last),
          in_port: 3'd3,
          dst: '{port: 3'd6, node: 6'h2a},
          rsp_class: 1'b1
      };
      unroute[last] = '{valid: 1'b1, node: 6'(last), dst: '{port: 3'd5, node: 6'h15}};
      idle_cycles(1);
      route_err = '0;
      unroute   = '0;
      idle_cycles(EventDelay + 2);
      reg_read(header_addr("CLD_ROUTE_ERR"), rdata);
      if (header_field(
              rdata, "CLD_ROUTE_ERR_VALID"
          ) != 1 || header_field(
              rdata, "CLD_ROUTE_ERR_OVERFLOW"
          ) != 0 || header_field(
              rdata, "CLD_ROUTE_ERR_NODE"
          ) != last || header_field(
              rdata, "CLD_ROUTE_ERR_IN_PORT"
          ) != 3 || header_field(
              rdata, "CLD_ROUTE_ERR_DST_NODE"
          ) != 'h2a || header_field(
              rdata, "CLD_ROUTE_ERR_DST_PORT"
          ) != 6 || header_field(
              rdata, "CLD_ROUTE_ERR_CLASS"
          ) != 1) begin
        report($sformatf("ROUTE_ERR %08h does not decode with the header", rdata));
      end
      reg_read(header_addr("CLD_UNROUTE"), rdata);
      if (header_field(
              rdata, "CLD_UNROUTE_VALID"
          ) != 1 || header_field(
              rdata, "CLD_UNROUTE_SRC_NODE"
          ) != last || header_field(
              rdata, "CLD_UNROUTE_DST_NODE"
          ) != 'h15 || header_field(
              rdata, "CLD_UNROUTE_DST_PORT"
          ) != 5) begin
        report($sformatf("UNROUTE %08h does not decode with the header", rdata));
      end
      reg_read(header_addr("CLD_IRQ_STATUS"), rdata);
      if (header_field(
              rdata, "CLD_IRQ_ROUTE_ERR"
          ) != 1 || header_field(
              rdata, "CLD_IRQ_UNROUTE"
          ) != 1) begin
        report($sformatf("IRQ_STATUS %08h does not decode with the header", rdata));
      end
    end
  endtask

  function automatic logic [23:0] header_addr(string name);
    int unsigned value;
    if (!cld_regs_lookup(name, value)) report($sformatf("header lacks %s", name));
    return 24'(value);
  endfunction

  // Extract a field with the header's mask and shift
  function automatic int unsigned header_field(logic [31:0] data, string field);
    int unsigned mask;
    int unsigned shift;
    if (!cld_regs_lookup(
            {field, "_MASK"}, mask
        ) || !cld_regs_lookup(
            {field, "_SHIFT"}, shift
        )) begin
      report($sformatf("header lacks %s", field));
    end
    return (data & mask) >> shift;
  endfunction

  // Reset values of every register
  task automatic test_reset_values();
    $display("%s: reading reset values of the global registers", NAME);
    foreach (globals[i]) begin
      if (globals[i].offset == RegStatus) wait_drained();
      else reg_check(24'(globals[i].offset), globals[i].reset, globals[i].name);
    end

    $display("%s: reading reset values of %0d nodes", NAME, live_count);
    for (int n = 0; n < Nodes; n++) begin
      logic [31:0] rdata;
      if (!live[n]) begin
        reg_read(node_addr(n, 'h400), rdata, 1'b1);
        reg_read(node_addr(n, 'h000), rdata, 1'b1);
        continue;
      end
      for (int d = 0; d < Nodes; d += (Nodes > 16 ? 5 : 1))
      reg_check(node_addr(n, 4 * d), 0, "TABLE");
      reg_check(node_addr(n, 'h400), 32'hf0, "NI_CTRL");
      reg_check(node_addr(n, 'h404), 32'd13, "BUCKET_RATE");
      reg_check(node_addr(n, 'h408), 32'd4, "BUCKET_DEPTH");
      reg_check(node_addr(n, 'h40c), 32'd0, "LAT_READ_MAX");
      reg_check(node_addr(n, 'h410), 32'd0, "LAT_WRITE_MAX");
      reg_check(node_addr(n, 'h414), 32'hffff, "LAT_THRESHOLD");
      reg_check(node_addr(n, 'h418), 32'd0, "LAT_STATUS");
      for (int r = 0; r < int'(CFG.num_regions); r++) begin
        for (int e = 0; e < 8; e++)
        reg_check(node_addr(n, 'h800 + 'h20 * r + 4 * e), e % aps[r], "AP_TABLE");
      end
    end
  endtask

  // Access types of the global registers, and unmapped addresses
  task automatic test_access();
    logic [31:0] rdata;
    logic [23:0] unmapped[$];

    $display("%s: writing and reading back the global registers", NAME);
    for (int round = 0; round < 8; round++) begin
      foreach (globals[i]) begin
        logic [31:0] value = rng.next();
        logic [31:0] previous;
        if (globals[i].offset inside {RegIrqStatus, RegRouteErr, RegUnroute, RegStatus}) continue;
        reg_read(24'(globals[i].offset), previous);
        reg_write(24'(globals[i].offset), value);
        reg_check(24'(globals[i].offset),
                  (previous & ~globals[i].writable) | (value & globals[i].writable),
                  globals[i].name);
      end
    end
    reg_write(12'(RegCtrl), 32'h1);
    reg_write(12'(RegPatience), 32'(CfgPatienceReset));
    reg_write(12'(RegIrqEnable), 32'h0);

    $display("%s: checking PSLVERR on unmapped addresses", NAME);
    unmapped = '{
        24'h00_0024,
        24'h00_0028,
        24'h00_003c,
        24'h00_0040,
        24'h00_0ffc,
        24'h00_1000,
        24'h0f_f000,
        24'h04_0000,
        24'h00_0001,
        24'h00_0006,
        24'h00_000b,
        24'h20_0000,
        24'h30_0004,
        24'hf0_0000,
        24'h90_0400,
        24'h14_0400,
        24'h18_0400,
        24'h10_0402,
        24'h10_041c,
        24'h10_07fc,
        24'h10_05a0
    };
    // Access-point tables of regions that do not exist
    unmapped.push_back(24'h10_0800 + 24'(CFG.num_regions * 'h20));
    unmapped.push_back(24'h10_0ffc);
    // Nodes covered by a region, and node numbers past the mesh
    for (int n = 0; n < MaxNodes; n++) begin
      if (n >= Nodes || !live[n]) unmapped.push_back(node_addr(n, 'h400));
    end
    // Table entries past the last destination
    if (Nodes < MaxNodes) unmapped.push_back(node_addr(0, 4 * Nodes));
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], rdata, 1'b1);
      if (rdata != 0) report($sformatf("unmapped read %06h returned %08h", unmapped[i], rdata));
      reg_write(unmapped[i], rng.next(), 1'b1);
    end
    foreach (globals[i])
      reg_check(24'(globals[i].offset), globals[i].offset == RegStatus ? 1 : globals[i].reset,
                globals[i].name);
  endtask

  // Node registers through the bus, with refused access-point entries
  task automatic test_node_access();
    int rounds = (Nodes > 16) ? 1 : 3;
    $display("%s: writing node registers of %0d nodes", NAME, live_count);
    wait_drained();
    for (int round = 0; round < rounds; round++) begin
      for (int n = 0; n < Nodes; n++) begin
        logic [31:0] value;
        int d;
        if (!live[n]) continue;

        // Routing-table entry
        d = rng.below(Nodes);
        value = rng.next();
        reg_write(node_addr(n, 4 * d), value);
        reg_check(node_addr(n, 4 * d), value & 32'hfff, "TABLE read back");

        // Interface settings
        value = rng.next();
        reg_write(node_addr(n, 'h400), value);
        reg_check(node_addr(n, 'h400), value & 32'hf1, "NI_CTRL read back");
        value = rng.next();
        reg_write(node_addr(n, 'h404), value);
        reg_check(node_addr(n, 'h404), value & 32'hff, "BUCKET_RATE read back");
        value = rng.next();
        reg_write(node_addr(n, 'h414), value);
        reg_check(node_addr(n, 'h414), value & 32'hffff, "LAT_THRESHOLD read back");

        // Read-only monitors clear on any write
        lat_read_max[n] = 16'(rng.next());
        reg_check(node_addr(n, 'h40c), 32'(lat_read_max[n]), "LAT_READ_MAX");
        reg_write(node_addr(n, 'h40c), rng.next());
        reg_check(node_addr(n, 'h40c), 0, "LAT_READ_MAX after a write");

        // Access-point entries, in range and refused
        for (int r = 0; r < int'(CFG.num_regions); r++) begin
          logic [23:0] entry = node_addr(n, 'h800 + 'h20 * r + 4 * rng.below(8));
          logic [31:0] accepted = 32'(rng.below(aps[r]));
          reg_write(entry, accepted);
          reg_check(entry, accepted, "AP_TABLE read back");
          reg_write(entry, 32'(aps[r] + rng.below(16 - aps[r])), 1'b1);
          reg_check(entry, accepted, "AP_TABLE after a refused write");
        end
      end
    end
  endtask

  // Table writes only while drained
  task automatic test_table_refusal();
    int writes_before;
    int node = 0;
    while (!live[node]) node++;

    $display("%s: table writes while drained", NAME);
    wait_drained();
    reg_write(node_addr(node, 4), 32'h123);
    reg_write(node_addr(node, 'h800), 32'h1);
    reg_check(node_addr(node, 4), 32'h123, "TABLE written while drained");

    $display("%s: table writes with one node busy", NAME);
    node_idle[Nodes-1] = 1'b0;
    idle_cycles(SnapshotAge + 2);
    writes_before = bus_writes[node];
    reg_write(node_addr(node, 4), 32'h456, 1'b1);
    reg_write(node_addr(node, 'h3fc), 32'h456, 1'b1);
    reg_write(node_addr(node, 'h800), 32'h0, 1'b1);
    reg_write(node_addr(node, 'hffc), 32'h0, 1'b1);
    reg_check(node_addr(node, 4), 32'h123, "TABLE after a refused write");
    reg_write(node_addr(node, 'h404), 32'h21);
    reg_check(node_addr(node, 'h404), 32'h21, "BUCKET_RATE written while not drained");
    if (bus_writes[node] != writes_before) report("a refused table write reached the node");

    $display("%s: table writes with DRAIN clear", NAME);
    node_idle[Nodes-1] = 1'b1;
    wait_drained();
    reg_write(12'(RegCtrl), 32'h0);
    reg_write(node_addr(node, 4), 32'h789, 1'b1);
    reg_write(node_addr(node, 'h800), 32'h1, 1'b1);
    reg_check(node_addr(node, 4), 32'h123, "TABLE after a write with DRAIN clear");

    $display("%s: table writes after draining again", NAME);
    reg_write(12'(RegCtrl), 32'h1);
    wait_drained();
    reg_write(node_addr(node, 4), 32'h789);
    reg_check(node_addr(node, 4), 32'h789, "TABLE after draining again");
  endtask

  // A snapshot taken before the nodes saw DRAIN never counts
  task automatic test_drain_race();
    logic [31:0] rdata;
    logic [31:0] values[$];
    int racing = Nodes / 2;

    $display("%s: reading STATUS right after DRAIN is set, every node idle", NAME);
    node_idle = '1;
    for (int gap = 0; gap <= DrainCycles + 2; gap++) begin
      reg_write(12'(RegCtrl), 32'h0);
      reg_check(12'(RegStatus), 32'h0, "STATUS with DRAIN clear");
      reg_write(12'(RegCtrl), 32'h1);
      reg_read(12'(RegStatus), rdata, 1'b0, gap);
      if (rdata[0] != (gap >= DrainCycles - 1)) begin
        report($sformatf("STATUS %0d cycles after DRAIN was set reads %0d", gap + 1, rdata[0]));
      end
    end

    $display("%s: table write in the cycle after DRAIN is set", NAME);
    reg_write(12'(RegCtrl), 32'h0);
    reg_write(12'(RegCtrl), 32'h1);
    reg_write(node_addr(0, 'h8), 32'h3, 1'b1);

    $display("%s: node %0d injects as DRAIN reaches it", NAME, racing);
    for (int hold = 1; hold <= 6; hold++) begin
      reg_write(12'(RegCtrl), 32'h0);
      fork
        begin
          // The node drops idle two cycles after it first sees DRAIN, once the clear before
          // has reached it
          @(negedge clk);
          while (node_req[racing].drain) @(negedge clk);
          while (!node_req[racing].drain) @(negedge clk);
          @(posedge clk);
          #1;
          @(posedge clk);
          #1;
          node_idle[racing] = 1'b0;
          idle_cycles(hold);
          node_idle[racing] = 1'b1;
        end
        begin
          reg_write(12'(RegCtrl), 32'h1);
          apb_chain_read(12'(RegStatus), 4, values);
        end
      join
      // The second read uses the idle snapshot of the fifth cycle after DRAIN
      if (values[0][0]) report("STATUS reads 1 in the cycle after DRAIN is set");
      if (values[1][0] != (hold < 3)) begin
        report($sformatf(
               "second STATUS read %0d with the node busy for %0d cycles", values[1][0], hold));
      end
    end

    $display("%s: dropping one idle bit while drained", NAME);
    wait_drained();
    node_idle[0] = 1'b0;
    apb_chain_read(12'(RegStatus), 3, values);
    if (values[values.size()-1][0]) report("STATUS still 1 after a node left idle");
    node_idle[0] = 1'b1;
    wait_drained();
  endtask

  // Background noise on the node inputs, one step after each rising edge
  bit idle_noise;
  bit event_noise;

  always begin
    @(posedge clk);
    #1;
    if (idle_noise) begin
      if (rng.chance(20)) node_idle[rng.below(Nodes)] ^= 1'b1;
      if (rng.chance(10)) node_idle = '1;
    end
    if (event_noise) begin
      for (int n = 0; n < Nodes; n++) begin
        route_err[n] = '0;
        unroute[n] = '0;
        unroute_multiple[n] = 1'b0;
        if (rng.chance(1)) begin
          route_err[n].valid = 1'b1;
          route_err[n].node = 6'(n);
          route_err[n].in_port = 3'(rng.below(5));
          route_err[n].dst = 9'(rng.next());
          route_err[n].rsp_class = 1'(rng.below(2));
        end
        if (rng.chance(1)) begin
          unroute[n].valid = 1'b1;
          unroute[n].node = 6'(n);
          unroute[n].dst = 9'(rng.next());
          unroute_multiple[n] = rng.chance(25);
        end
        if (rng.chance(1)) node_irq[n] = !node_irq[n];
        if (rng.chance(1)) node_idle[n] = !node_idle[n];
      end
      if (rng.chance(5)) node_idle = '1;
    end
  end

  // Random idle, drain and status traffic checked by the model
  task automatic test_drain_random(int accesses);
    $display("%s: %0d random accesses against random idle levels", NAME, accesses);
    idle_noise = 1'b1;
    for (int i = 0; i < accesses; i++) begin
      int gap = rng.below(6);
      int pick = rng.below(10);
      logic [31:0] rdata;
      bit err;
      if (pick < 3) begin
        apb_access(1'b1, 12'(RegCtrl), 32'(rng.chance(70)), rdata, err, gap);
      end else if (pick < 7) begin
        apb_access(1'b0, 12'(RegStatus), '0, rdata, err, gap);
      end else begin
        int n = rng.below(Nodes);
        apb_access(1'b1, node_addr(n, rng.chance(50) ? 4 * rng.below(Nodes) : 'h800), 32'(rng.below(
                   2)), rdata, err, gap);
      end
    end
    idle_noise = 1'b0;
    node_idle  = '1;
    $display("%s: %0d table writes refused, %0d STATUS reads returned 1", NAME, refused_writes,
             drained_reads);
    if (refused_writes == 0 || drained_reads == 0) report("random drain run missed a case");
  endtask

  // One-cycle event pulses at the start of the next cycle
  task automatic pulse_route(int nodes[$], int cycles = 1);
    foreach (nodes[i]) begin
      route_err[nodes[i]].valid = 1'b1;
      route_err[nodes[i]].node = 6'(nodes[i]);
      route_err[nodes[i]].in_port = 3'(rng.below(5));
      route_err[nodes[i]].dst = 9'(rng.next());
      route_err[nodes[i]].rsp_class = 1'(rng.below(2));
    end
    idle_cycles(cycles);
    route_err = '0;
  endtask

  task automatic pulse_unroute(int nodes[$], int cycles = 1, bit multiple = 1'b0);
    foreach (nodes[i]) begin
      unroute[nodes[i]].valid = 1'b1;
      unroute[nodes[i]].node = 6'(nodes[i]);
      unroute[nodes[i]].dst = 9'(rng.next());
      unroute_multiple[nodes[i]] = multiple;
    end
    idle_cycles(cycles);
    unroute = '0;
    unroute_multiple = '0;
  endtask

  // Error logs, overflow, clearing and the interrupt
  task automatic test_err_log();
    logic [31:0] rdata;
    int last = Nodes - 1;

    $display("%s: single route error and unroutable destination", NAME);
    reg_write(12'(RegIrqEnable), 32'h7);
    pulse_route('{last});
    pulse_unroute('{3});
    idle_cycles(EventDelay + 2);
    reg_read(12'(RegRouteErr), rdata);
    if (rdata[1:0] != 2'b01 || rdata[7:2] != 6'(last)) report("ROUTE_ERR after one event");
    reg_read(12'(RegUnroute), rdata);
    if (rdata[1:0] != 2'b01 || rdata[7:2] != 6'd3) report("UNROUTE after one event");
    reg_check(12'(RegIrqStatus), 32'h3, "IRQ_STATUS after two events");
    if (irq !== 1'b1) report("irq_o low with enabled events");

    $display("%s: repeated events set overflow", NAME);
    pulse_route('{1});
    idle_cycles(EventDelay + 2);
    reg_read(12'(RegRouteErr), rdata);
    if (rdata[1:0] != 2'b11 || rdata[7:2] != 6'(last)) report("ROUTE_ERR after a repeat");

    $display("%s: clearing logs and interrupt status", NAME);
    reg_write(12'(RegRouteErr), 32'h0);
    reg_write(12'(RegUnroute), 32'hffff_ffff);
    reg_check(12'(RegRouteErr), 0, "ROUTE_ERR after a clear");
    reg_check(12'(RegUnroute), 0, "UNROUTE after a clear");
    reg_check(12'(RegIrqStatus), 32'h3, "IRQ_STATUS before its clear");
    reg_write(12'(RegIrqStatus), 32'h1);
    reg_check(12'(RegIrqStatus), 32'h2, "IRQ_STATUS after clearing bit 0");
    reg_write(12'(RegIrqStatus), 32'h2);
    reg_check(12'(RegIrqStatus), 32'h0, "IRQ_STATUS after clearing bit 1");

    $display("%s: simultaneous events log the lowest node", NAME);
    pulse_route('{last, 2, 0});
    pulse_unroute('{last, 1});
    idle_cycles(EventDelay + 2);
    reg_read(12'(RegRouteErr), rdata);
    if (rdata[1:0] != 2'b11 || rdata[7:2] != 6'd0) report("ROUTE_ERR after simultaneous events");
    reg_read(12'(RegUnroute), rdata);
    if (rdata[1:0] != 2'b11 || rdata[7:2] != 6'd1) report("UNROUTE after simultaneous events");

    // Pairs that meet in a quad, in a quarter or at the root, where the lower node sits in
    // the later child of the stage they meet in
    $display("%s: two reports that meet in one tree stage", NAME);
    begin
      int pairs[$][2];
      if (Nodes == 64) pairs = '{'{0, 1}, '{11, 2}, '{8, 2}, '{33, 7}, '{12, 3}, '{63, 62}};
      else pairs = '{'{0, 1}, '{4, 2}, '{13, 7}, '{15, 14}};
      foreach (pairs[i]) begin
        int low = (pairs[i][0] < pairs[i][1]) ? pairs[i][0] : pairs[i][1];
        reg_write(12'(RegRouteErr), 32'h0);
        reg_write(12'(RegUnroute), 32'h0);
        pulse_route('{pairs[i][0], pairs[i][1]});
        pulse_unroute('{pairs[i][0], pairs[i][1]});
        idle_cycles(EventDelay + 2);
        reg_read(12'(RegRouteErr), rdata);
        if (rdata[1:0] != 2'b11 || rdata[7:2] != 6'(low)) begin
          report($sformatf("ROUTE_ERR %08h after nodes %0d and %0d", rdata, pairs[i][0], pairs[i][1]
                 ));
        end
        reg_read(12'(RegUnroute), rdata);
        if (rdata[1:0] != 2'b11 || rdata[7:2] != 6'(low)) begin
          report($sformatf("UNROUTE %08h after nodes %0d and %0d", rdata, pairs[i][0], pairs[i][1]
                 ));
        end
      end
    end

    $display("%s: two reports of one node in one cycle set overflow", NAME);
    reg_write(12'(RegUnroute), 32'h0);
    pulse_unroute('{last}, 1, 1'b1);
    idle_cycles(EventDelay + 2);
    reg_read(12'(RegUnroute), rdata);
    if (rdata[1:0] != 2'b11 || rdata[7:2] != 6'(last))
      report("UNROUTE after two reports of one node");

    $display("%s: events in consecutive cycles", NAME);
    reg_write(12'(RegRouteErr), 32'h0);
    pulse_route('{last}, 3);
    idle_cycles(EventDelay + 2);
    reg_read(12'(RegRouteErr), rdata);
    if (rdata[1:0] != 2'b11) report("ROUTE_ERR after events in consecutive cycles");

    $display("%s: event arriving as the log is cleared", NAME);
    for (int offset = -2; offset <= 2; offset++) begin
      reg_write(12'(RegRouteErr), 32'h0);
      fork
        reg_write(12'(RegRouteErr), 32'h0);
        begin
          // Pulse so the event reaches the log near the PREADY cycle of the clear
          idle_cycles(AccessCycles - EventDelay + offset);
          pulse_route('{last});
        end
      join
      idle_cycles(EventDelay + 2);
      reg_read(12'(RegRouteErr), rdata);
      if (rdata[0] != (offset >= 0))
        report($sformatf("ROUTE_ERR valid %0d, clear offset %0d", rdata[0], offset));
    end

    $display("%s: latency interrupt from the nodes", NAME);
    reg_write(12'(RegIrqStatus), 32'h7);
    reg_write(12'(RegIrqEnable), 32'h4);
    node_irq[last] = 1'b1;
    idle_cycles(LatencyDelay + 1);
    reg_check(12'(RegIrqStatus), 32'h4, "IRQ_STATUS with a latency interrupt");
    reg_write(12'(RegIrqStatus), 32'h4);
    reg_check(12'(RegIrqStatus), 32'h4, "latency bit after a write of 1");
    if (irq !== 1'b1) report("irq_o low with a latency interrupt");
    node_irq[last] = 1'b0;
    idle_cycles(LatencyDelay + 1);
    reg_check(12'(RegIrqStatus), 32'h0, "IRQ_STATUS after the latency interrupt ends");
    reg_write(12'(RegIrqEnable), 32'h0);
  endtask

  // Random events, interrupts and accesses checked by the model
  task automatic test_random(int accesses);
    $display("%s: %0d random accesses with random events", NAME, accesses);
    event_noise = 1'b1;
    for (int i = 0; i < accesses; i++) begin
      int gap = rng.chance(50) ? 0 : rng.below(4);
      bit write = rng.chance(50);
      logic [23:0] addr;
      logic [31:0] rdata;
      bit err;
      case (rng.below(
          4
      ))
        0: addr = 24'(globals[rng.below(NumGlobals)].offset);
        1: addr = node_addr(rng.below(Nodes), 'h400 + 4 * rng.below(8));
        2:
        addr = node_addr(rng.below(Nodes),
                         rng.chance(50) ? 4 * rng.below(Nodes) : 'h800 + 4 * rng.below(32));
        default: addr = 24'(rng.next());
      endcase
      apb_access(write, addr, rng.next(), rdata, err, gap);
      if (i % 500 == 499)
        $display(
            "%s: %0d accesses, %0d route and %0d unroute events",
            NAME,
            i + 1,
            route_events,
            unroute_events
        );
    end
    event_noise = 1'b0;
    idle_cycles(1);
    route_err = '0;
    unroute = '0;
    unroute_multiple = '0;
    node_irq = '0;
    node_idle = '1;
  endtask

  // Reset in the middle of accesses and events, then an access in the first cycle after it
  task automatic test_reset_mid_access();
    logic [31:0] rdata;
    bit err;
    for (int when = 0; when < 7; when++) begin
      $display("%s: reset %0d cycles into an access", NAME, when);
      reg_write(12'(RegPatience), 32'h99);
      reg_write(12'(RegIrqEnable), 32'h3);
      pulse_route('{1});
      fork : mid
        apb_access(1'b0, node_addr(0, 'h404), '0, rdata, err);
        begin
          idle_cycles(when);
          pulse_unroute('{0});
        end
      join_any
      disable mid;
      reset_unit(2 + when % 3);
      // Read in the first cycle after reset
      reg_check(12'(RegPatience), 32'(CfgPatienceReset), "PATIENCE in the first access after reset");
      reg_check(12'(RegRouteErr), 32'h0, "ROUTE_ERR after reset");
      reg_check(12'(RegUnroute), 32'h0, "UNROUTE after reset");
      reg_check(12'(RegIrqEnable), 32'h0, "IRQ_ENABLE after reset");
      reg_check(node_addr(0, 'h404), 32'd13, "BUCKET_RATE after reset");
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    rst_n = 1'b1;
    #1;
    if (active) begin
      if (!$value$plusargs("test=%s", test)) test = "random";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      rng = new(seed);
      build_topology();
      build_globals();
      cycle  = 0;
      errors = 0;
      model_reset();
      $display("%s: test %s, seed %0d, %0d nodes, %0d tiles", NAME, test, seed, Nodes, live_count);

      // Keep assertions off until flops have seen a few edges in reset
      $assertoff;
      rst_n = 1'b0;
      apb_req = '0;
      node_idle = '1;
      route_err = '0;
      unroute = '0;
      unroute_multiple = '0;
      node_irq = '0;
      idle_cycles(4);
      $asserton;
      idle_cycles(2);
      rst_n = 1'b1;
      wait_release();

      case (test)
        "header": test_header();
        "reset_values": test_reset_values();
        "access": test_access();
        "node_access": test_node_access();
        "table_refusal": test_table_refusal();
        "drain_race": test_drain_race();
        "drain_random": test_drain_random(1500);
        "err_log": test_err_log();
        "reset_mid_access": test_reset_mid_access();
        "random": test_random(3000);
        default: report($sformatf("unknown test %s", test));
      endcase

      idle_cycles(8);
      $display("%s: %0d accesses in %0d cycles", NAME, completed_accesses, cycle);
      if (errors == 0) begin
        $display("%s %s PASS", NAME, test);
        $finish;
      end else begin
        $display("%s %s FAIL with %0d errors", NAME, test, errors);
        $fatal(1, "test failed");
      end
    end
  end

endmodule
